-- ============================================================================
-- ring_tags.m : one slot's back-to-back jobs, reused tags and kept ABORTs
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

-- Three instances run one slot's jobs back to back with a two-bit tag, so a
-- tag returns every four jobs. A tag ahead of another by 1 stands for the
-- RTL's 1 to 127, and one behind by 2 or 3 for its 128 to 255. REFs and the
-- token count are left out, so the token goes round once and comes back
-- white, and every instance is passive from its go on.
const
  NumNodes    : 3;   -- instances on the ring
  NumTags     : 4;   -- job tags, the sequence index modulo 4
  BufDepth    : 2;   -- ingress buffer entries of the slot's channel
  AbortCredit : 1;   -- credits an ABORT needs
  OwnCredit   : 2;   -- credits START, TOKEN and DONE need
  QueueDepth  : 2;   -- ABORTs waiting to be sent
  SentDepth   : 2;   -- tags of the last ABORTs sent

  -- kept-tag rule, set to 0 to keep a tag until reset
  END_RECORDED : 1;  -- a recorded tag ends at the next job load
  END_SENT     : 1;  -- a sent tag ends at a load of its tag not recorded

  -- set to 0 to remove a fix that the model found
  FIX_FAIL_TAG : 1;  -- a failed descriptor takes the place of the loaded job
  FIX_SENT     : 1;  -- a load or failure keeps the tag before, and its own
                     -- tag if recorded
  FIX_FREE     : 1;  -- a sent tag takes a free entry before the older one

type
  node_t  : 0..NumNodes-1;
  tag_t   : 0..NumTags-1;
  queue_t : 0..QueueDepth;
  fill_t  : 0..BufDepth;

  -- Ghost job of a message or register, counted back from the job the host
  -- rang last: 0 is that job, 1 the one before and 2 any older one.
  age_t   : 0..2;

  mtype_t : enum { MsgStart, MsgToken, MsgDone, MsgAbort };

  msg_t : record
    mtype  : mtype_t;
    origin : node_t;    -- ABORT and DONE
    flag   : boolean;   -- START second pass
    tag    : tag_t;
    age    : age_t;
  end;

  abort_entry_t : record
    tag    : tag_t;
    age    : age_t;
    origin : node_t;
  end;

  -- channel of the link from node l to node l+1, credits are returned as
  -- soon as an entry leaves the buffer
  chan_t : record
    buf  : array [0..BufDepth-1] of msg_t;
    fill : fill_t;
  end;

  token_state_t : enum { TokNone, TokHeld, TokSend };

  node_rec_t : record
    -- host
    rung      : boolean;   -- doorbell of the host's last job not yet taken
    written   : boolean;   -- record of the host's last job written
    failed    : boolean;   -- descriptor failed, its record not yet written
    -- loaded job
    loaded    : boolean;   -- a job was loaded since reset
    tag       : tag_t;
    age       : age_t;
    active    : boolean;
    aborting  : boolean;
    aborted   : boolean;   -- the loaded job was aborted
    go        : boolean;
    barrier   : boolean;   -- instance 0 only
    round     : boolean;   -- instance 0 only
    tok       : token_state_t;
    -- held START
    start_v   : boolean;
    start_tag : tag_t;
    start_age : age_t;
    start_2nd : boolean;
    -- DONE to forward or send
    done_v    : boolean;
    done_tag  : tag_t;
    done_age  : age_t;
    -- control output register
    out_v     : boolean;
    out       : msg_t;
    -- ABORTs waiting, sent tags and the recorded tag
    queue     : array [0..QueueDepth-1] of abort_entry_t;
    queue_n   : queue_t;
    sent_v    : array [0..SentDepth-1] of boolean;
    sent_tag  : array [0..SentDepth-1] of tag_t;
    recorded  : boolean;
    rec_tag   : tag_t;
    rec_age   : age_t;
    -- ghost: ABORT sent for the host's last job and for the one before
    sent_now  : boolean;
    sent_last : boolean;
  end;

var
  host_tag     : tag_t;                 -- tag of the job the host rang last
  aborted_now  : boolean;               -- ghost: that job was aborted
  aborted_last : boolean;               -- ghost: the one before was aborted
  node         : array [node_t] of node_rec_t;
  link         : array [node_t] of chan_t;

-- ----------------------------------------------------------------------------
-- Tag order and ghosts
-- ----------------------------------------------------------------------------

function tag_ahead(a : tag_t; b : tag_t) : boolean;
begin
  return (a + NumTags - b) % NumTags = 1;
end;

function tag_behind(a : tag_t; b : tag_t) : boolean;
begin
  return (a + NumTags - b) % NumTags >= NumTags / 2;
end;

function older(a : age_t) : age_t;
begin
  return (a = 2) ? 2 : a + 1;
end;

function job_aborted(a : age_t) : boolean;
begin
  return (a = 0 & aborted_now) | (a = 1 & aborted_last);
end;

function prev_node(n : node_t) : node_t;
begin
  return (n + NumNodes - 1) % NumNodes;
end;

function next_node(n : node_t) : node_t;
begin
  return (n + 1) % NumNodes;
end;

function running(n : node_t) : boolean;
begin
  return node[n].loaded & node[n].active & !node[n].aborting;
end;

function abort_buffered(n : node_t) : boolean;
begin
  for e : 0..BufDepth-1 do
    if e < link[prev_node(n)].fill then
      if link[prev_node(n)].buf[e].mtype = MsgAbort then
        return true;
      end;
    end;
  end;
  return false;
end;

-- a non-leader forwards a held START once it runs the same tag
function start_ready(n : node_t) : boolean;
begin
  return node[n].start_v
         & (n = 0 | (running(n) & node[n].start_tag = node[n].tag));
end;

-- a message of the job before the host's last one is still on the ring
function old_traffic() : boolean;
begin
  for n : node_t do
    for e : 0..BufDepth-1 do
      if e < link[n].fill then
        if link[n].buf[e].age > 0 then
          return true;
        end;
      end;
    end;
    for i : 0..QueueDepth-1 do
      if i < node[n].queue_n then
        if node[n].queue[i].age > 0 then
          return true;
        end;
      end;
    end;
    if (node[n].out_v & node[n].out.age > 0)
       | (node[n].done_v & node[n].done_age > 0)
       | (node[n].start_v & node[n].start_age > 0) then
      return true;
    end;
  end;
  return false;
end;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

procedure drop_start(n : node_t);
begin
  node[n].start_v := false;
  undefine node[n].start_tag;
  undefine node[n].start_age;
  undefine node[n].start_2nd;
end;

procedure hold_start(n : node_t; t : tag_t; a : age_t; second : boolean);
begin
  node[n].start_v := true;
  node[n].start_tag := t;
  node[n].start_age := a;
  node[n].start_2nd := second;
end;

procedure push_link(l : node_t; m : msg_t);
begin
  assert link[l].fill < BufDepth "buffer overflow";
  link[l].buf[link[l].fill] := m;
  link[l].fill := link[l].fill + 1;
end;

procedure pop_link(l : node_t);
begin
  for e : 0..BufDepth-2 do
    if e + 1 < link[l].fill then
      link[l].buf[e] := link[l].buf[e+1];
    end;
  end;
  undefine link[l].buf[link[l].fill - 1];
  link[l].fill := link[l].fill - 1;
end;

-- an ABORT is queued unless its tag waits or was sent
procedure queue_abort(n : node_t; t : tag_t; a : age_t; o : node_t);
var known : boolean;
begin
  known := false;
  for i : 0..QueueDepth-1 do
    if i < node[n].queue_n then
      if node[n].queue[i].tag = t then
        known := true;
      end;
    end;
  end;
  for i : 0..SentDepth-1 do
    if node[n].sent_v[i] & node[n].sent_tag[i] = t then
      known := true;
    end;
  end;
  if !known then
    assert node[n].queue_n < QueueDepth "ABORT queue overflows";
    node[n].queue[node[n].queue_n].tag := t;
    node[n].queue[node[n].queue_n].age := a;
    node[n].queue[node[n].queue_n].origin := o;
    node[n].queue_n := node[n].queue_n + 1;
  end;
end;

-- a tag ahead of the loaded one, a START held for it or an older one is
-- dropped
procedure record_tag(n : node_t; t : tag_t; a : age_t);
begin
  node[n].recorded := true;
  node[n].rec_tag := t;
  node[n].rec_age := a;
  if node[n].start_v & !tag_ahead(node[n].start_tag, t) then
    drop_start(n);
  end;
end;

procedure clear_record(n : node_t);
begin
  node[n].recorded := false;
  undefine node[n].rec_tag;
  undefine node[n].rec_age;
end;

procedure enter_abort(n : node_t);
begin
  node[n].aborting := true;
  node[n].aborted := true;
  node[n].go := false;
  node[n].barrier := false;
  node[n].round := false;
  node[n].tok := TokNone;
  if node[n].start_v & node[n].start_tag = node[n].tag then
    drop_start(n);
  end;
end;

-- the record of the host's last job is written
procedure end_job(n : node_t);
begin
  assert node[n].age = 0 "record of a job the host has left behind";
  node[n].active := false;
  node[n].aborting := false;
  node[n].go := false;
  node[n].barrier := false;
  node[n].round := false;
  node[n].tok := TokNone;
  node[n].written := true;
end;

-- At a job's load or failed descriptor only the tag before and, when an
-- ABORT for this job came first, its own tag are kept. Older ABORTs have
-- left the ring, and a sent tag equal to the job's own with no record
-- belongs to the job four earlier.
procedure keep_sent(n : node_t; hit : boolean);
begin
  for i : 0..SentDepth-1 do
    if node[n].sent_v[i]
       & node[n].sent_tag[i] != (host_tag + NumTags - 1) % NumTags
       & !(hit & node[n].sent_tag[i] = host_tag) then
      node[n].sent_v[i] := false;
      undefine node[n].sent_tag[i];
    end;
  end;
end;

procedure load_job(n : node_t);
var hit : boolean;
    hit_age : age_t;
begin
  assert !node[n].active "load while a job is active";
  hit := node[n].recorded & node[n].rec_tag = host_tag;
  if hit then
    hit_age := node[n].rec_age;
  end;

  -- kept tags of one job
  if END_SENT = 1 & !hit then
    for i : 0..SentDepth-1 do
      if node[n].sent_v[i] & node[n].sent_tag[i] = host_tag then
        node[n].sent_v[i] := false;
        undefine node[n].sent_tag[i];
      end;
    end;
  end;
  if END_RECORDED = 1 then
    clear_record(n);
  end;
  if FIX_SENT = 1 then
    keep_sent(n, hit);
  end;

  node[n].rung := false;
  node[n].loaded := true;
  node[n].tag := host_tag;
  node[n].age := 0;
  node[n].active := true;
  node[n].aborting := false;
  node[n].aborted := false;
  node[n].go := false;
  node[n].barrier := false;
  node[n].round := false;
  node[n].tok := TokNone;

  if n = 0 & !hit then
    hold_start(n, host_tag, 0, false);
  elsif node[n].start_v & tag_behind(node[n].start_tag, host_tag) then
    drop_start(n);
  end;

  -- REMOTE_ABORT at load
  if hit then
    assert hit_age = 0 "an ABORT of an earlier job aborts a later job at its load";
    enter_abort(n);
  end;
end;

-- ----------------------------------------------------------------------------
-- Control message at the head of the ingress buffer
-- ----------------------------------------------------------------------------

procedure take_control(n : node_t; m : msg_t);
var convert : boolean;
    current : boolean;
begin
  current := node[n].loaded & m.tag = node[n].tag;
  switch m.mtype
  case MsgStart:
    if n = 0 then
      if running(n) & current then
        assert m.age = node[n].age "START of an earlier job taken by a later one";
        if !m.flag then
          assert !node[n].start_v "START while a START is held";
          hold_start(n, m.tag, m.age, true);
        else
          node[n].barrier := true;
        end;
      else
        assert job_aborted(m.age) "START of a live job dropped";
      end;
    else
      convert := (node[n].recorded & node[n].rec_tag = m.tag)
                 | (current & node[n].aborted);
      if convert then
        assert job_aborted(m.age) "START of a live job turned into ABORT";
        queue_abort(n, m.tag, m.age, n);
      elsif !((node[n].loaded & tag_behind(m.tag, node[n].tag))
              | (node[n].recorded & tag_behind(m.tag, node[n].rec_tag))) then
        assert !node[n].start_v "START while a START is held";
        hold_start(n, m.tag, m.age, m.flag);
      else
        assert job_aborted(m.age) "START of a live job dropped";
      end;
    end;

  case MsgToken:
    if running(n) & node[n].go & current & (n != 0 | node[n].round) then
      assert m.age = node[n].age "TOKEN of an earlier job taken by a later one";
      assert node[n].tok = TokNone "TOKEN while a token is held";
      node[n].tok := TokHeld;
    else
      assert job_aborted(m.age) "TOKEN of a live job dropped";
    end;

  case MsgDone:
    if n != 0 then
      if running(n) & current then
        assert m.age = node[n].age "DONE of an earlier job ends a later one";
        end_job(n);
      else
        assert job_aborted(m.age) "DONE of a live job ignored";
      end;
      assert !node[n].done_v "DONE while a DONE is held";
      node[n].done_v := true;
      node[n].done_tag := m.tag;
      node[n].done_age := m.age;
    end;

  case MsgAbort:
    -- an instance drops its own ABORT when it comes back
    if m.origin != n then
      if current & running(n) then
        assert m.age = node[n].age "ABORT of an earlier job aborts a later one";
        enter_abort(n);
      end;
      if !current & (!node[n].loaded | tag_ahead(m.tag, node[n].tag))
         & (!node[n].recorded | tag_ahead(m.tag, node[n].rec_tag)) then
        record_tag(n, m.tag, m.age);
      end;
      queue_abort(n, m.tag, m.age, m.origin);
    end;
  endswitch;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate "reset, first job rung"
  host_tag := 0;
  aborted_now := false;
  aborted_last := false;
  for n : node_t do
    undefine node[n];
    node[n].rung := true;
    node[n].written := false;
    node[n].failed := false;
    node[n].loaded := false;
    node[n].active := false;
    node[n].aborting := false;
    node[n].aborted := false;
    node[n].go := false;
    node[n].barrier := false;
    node[n].round := false;
    node[n].tok := TokNone;
    node[n].start_v := false;
    node[n].done_v := false;
    node[n].out_v := false;
    node[n].queue_n := 0;
    for i : 0..SentDepth-1 do
      node[n].sent_v[i] := false;
    end;
    node[n].recorded := false;
    node[n].sent_now := false;
    node[n].sent_last := false;
    undefine link[n].buf;
    link[n].fill := 0;
  end;
endstartstate;

-- ----------------------------------------------------------------------------
-- Host
-- ----------------------------------------------------------------------------

-- The next job is rung at every instance once every record is written.
-- Messages of a job may still be on the ring then, but those of the job
-- before have left it, as they do in the RTL within a ring's crossing.
rule "ring next job"
  forall n : node_t do node[n].written endforall & !old_traffic()
==>
begin
  host_tag := (host_tag + 1) % NumTags;
  aborted_last := aborted_now;
  aborted_now := false;
  for n : node_t do
    node[n].rung := true;
    node[n].written := false;
    if node[n].loaded then
      node[n].age := older(node[n].age);
    end;
    if node[n].start_v then
      node[n].start_age := older(node[n].start_age);
    end;
    if node[n].done_v then
      node[n].done_age := older(node[n].done_age);
    end;
    if node[n].out_v then
      node[n].out.age := older(node[n].out.age);
    end;
    for i : 0..QueueDepth-1 do
      if i < node[n].queue_n then
        node[n].queue[i].age := older(node[n].queue[i].age);
      end;
    end;
    if node[n].recorded then
      node[n].rec_age := older(node[n].rec_age);
    end;
    node[n].sent_last := node[n].sent_now;
    node[n].sent_now := false;
    for e : 0..BufDepth-1 do
      if e < link[n].fill then
        link[n].buf[e].age := older(link[n].buf[e].age);
      end;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Rules of one instance
-- ----------------------------------------------------------------------------

ruleset n : node_t do

  rule "load"
    node[n].rung
  ==>
  begin
    load_job(n);
  end;

  -- failed descriptor: an ABORT and the tag recorded
  rule "descriptor fault"
    node[n].rung
  ==>
  begin
    node[n].rung := false;
    node[n].failed := true;
    aborted_now := true;
    if FIX_SENT = 1 then
      keep_sent(n, node[n].recorded & node[n].rec_tag = host_tag);
    end;
    if FIX_FAIL_TAG = 1 then
      node[n].loaded := true;
      node[n].tag := host_tag;
      node[n].age := 0;
      node[n].aborted := true;
    end;
    queue_abort(n, host_tag, 0, n);
    record_tag(n, host_tag, 0);
  end;

  -- The record of a failed descriptor waits for the ABORT queue to empty,
  -- as the job unit waits for abort_drained_o.
  rule "descriptor record"
    node[n].failed & node[n].queue_n = 0
  ==>
  begin
    node[n].failed := false;
    node[n].written := true;
  end;

  -- CTRL abort before DONE
  rule "host abort"
    running(n)
  ==>
  begin
    aborted_now := true;
    enter_abort(n);
    queue_abort(n, node[n].tag, node[n].age, n);
  end;

  -- own and forwarded ABORTs sent, none waiting in the ingress buffer, the
  -- output register empty and every egress credit back
  rule "abort complete"
    node[n].aborting & node[n].queue_n = 0 & !abort_buffered(n)
    & !node[n].out_v & link[n].fill = 0
  ==>
  begin
    end_job(n);
  end;

  rule "ingress"
    link[prev_node(n)].fill > 0
  ==>
  var m : msg_t;
  begin
    m := link[prev_node(n)].buf[0];
    pop_link(prev_node(n));
    take_control(n, m);
  end;

  rule "send abort"
    node[n].queue_n > 0 & link[n].fill + AbortCredit <= BufDepth
  ==>
  var m : msg_t;
      r : node_t;
  begin
    undefine m;
    m.mtype := MsgAbort;
    m.origin := node[n].queue[0].origin;
    m.flag := false;
    m.tag := node[n].queue[0].tag;
    m.age := node[n].queue[0].age;

    -- one ABORT per tag and job
    assert m.age < 2 "ABORT of a job two jobs back";
    if m.age = 0 then
      assert !node[n].sent_now "second ABORT for one job";
      node[n].sent_now := true;
    else
      assert !node[n].sent_last "second ABORT for one job";
      node[n].sent_last := true;
    end;

    for i : 0..QueueDepth-2 do
      if i + 1 < node[n].queue_n then
        node[n].queue[i] := node[n].queue[i+1];
      end;
    end;
    undefine node[n].queue[node[n].queue_n - 1];
    node[n].queue_n := node[n].queue_n - 1;
    -- the newest tag in entry 0, the older one moves on unless entry 0 was
    -- free
    if FIX_FREE = 0 | node[n].sent_v[0] then
      for i : 1..SentDepth-1 do
        node[n].sent_v[SentDepth - i] := node[n].sent_v[SentDepth - i - 1];
        if node[n].sent_v[SentDepth - i - 1] then
          node[n].sent_tag[SentDepth - i] := node[n].sent_tag[SentDepth - i - 1];
        else
          undefine node[n].sent_tag[SentDepth - i];
        end;
      end;
    end;
    node[n].sent_v[0] := true;
    node[n].sent_tag[0] := m.tag;
    push_link(n, m);

    -- an ABORT for the running job takes effect as it enters the buffer
    r := next_node(n);
    if running(r) & node[r].tag = m.tag then
      assert m.age = node[r].age "ABORT of an earlier job aborts a later one";
      enter_abort(r);
    end;
  end;

  -- DONE, then START, then TOKEN into the output register
  rule "select control"
    !node[n].out_v
    & (node[n].done_v | start_ready(n) | node[n].tok = TokSend)
  ==>
  begin
    node[n].out_v := true;
    node[n].out.origin := 0;
    node[n].out.flag := false;
    if node[n].done_v then
      node[n].out.mtype := MsgDone;
      node[n].out.tag := node[n].done_tag;
      node[n].out.age := node[n].done_age;
      node[n].done_v := false;
      undefine node[n].done_tag;
      undefine node[n].done_age;
    elsif start_ready(n) then
      if n != 0 then
        assert node[n].start_age = node[n].age
          "START of an earlier job forwarded for a later one";
      end;
      node[n].out.mtype := MsgStart;
      node[n].out.flag := node[n].start_2nd;
      node[n].out.tag := node[n].start_tag;
      node[n].out.age := node[n].start_age;
      if node[n].start_2nd then
        node[n].go := true;
      end;
      drop_start(n);
    else
      node[n].out.mtype := MsgToken;
      node[n].out.tag := node[n].tag;
      node[n].out.age := node[n].age;
      node[n].tok := TokNone;
    end;
  end;

  -- ABORT first
  rule "send control"
    node[n].out_v & node[n].queue_n = 0 & link[n].fill + OwnCredit <= BufDepth
  ==>
  begin
    push_link(n, node[n].out);
    node[n].out_v := false;
    undefine node[n].out;
  end;

  -- the START of an aborting job follows no ABORT of its own tag
  rule "drop aborted START"
    node[n].out_v & node[n].out.mtype = MsgStart & node[n].aborting
    & node[n].out.tag = node[n].tag
  ==>
  begin
    node[n].out_v := false;
    undefine node[n].out;
  end;

  rule "token pass"
    n != 0 & node[n].tok = TokHeld & running(n) & node[n].go
  ==>
  begin
    node[n].tok := TokSend;
  end;

  rule "token start"
    n = 0 & node[n].barrier & !node[n].round & node[n].tok = TokNone & running(n)
  ==>
  begin
    node[n].round := true;
    node[n].tok := TokSend;
  end;

  -- a white token with a zero sum: termination
  rule "token return"
    n = 0 & node[n].tok = TokHeld & running(n)
  ==>
  begin
    end_job(n);
    node[n].done_v := true;
    node[n].done_tag := node[n].tag;
    node[n].done_age := node[n].age;
  end;

endruleset;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

-- messages of the host's last job carry its tag, those of the job before
-- carry the tag before, and none is older
invariant "messages of the last two jobs only"
  forall l : node_t do
    forall e : 0..BufDepth-1 do
      e < link[l].fill
        -> (link[l].buf[e].age < 2
            & link[l].buf[e].tag = (host_tag + NumTags - link[l].buf[e].age) % NumTags)
    endforall
  endforall;

-- Some rule other than a doorbell or a host abort can fire. A CTRL abort
-- can end any job, so the deadlock check alone would pass a job that waits
-- for a message that never comes.
function ring_moves() : boolean;
begin
  return exists n : node_t do
    link[n].fill > 0 | node[n].queue_n > 0 | node[n].out_v | node[n].done_v
    | start_ready(n) | node[n].tok != TokNone
    | (node[n].barrier & !node[n].round & running(n))
    | node[n].aborting | node[n].failed
  endexists;
end;

invariant "no job waits on a still ring"
  ring_moves()
  | (exists n : node_t do node[n].rung endexists)
  | (forall n : node_t do node[n].written endforall);

-- every job ends at every instance
liveness "every record written"
  forall n : node_t do node[n].written endforall;

cover "ABORT for a job not yet loaded"
  exists n : node_t do
    node[n].rung & node[n].recorded & node[n].rec_tag = host_tag
  endexists;

cover "ABORT of the job before meets the next job"
  exists l : node_t do
    link[l].fill > 0 & link[l].buf[0].mtype = MsgAbort & link[l].buf[0].age = 1
    & running(next_node(l)) & node[next_node(l)].age = 0
  endexists;

cover "two tags kept as sent"
  exists n : node_t do node[n].sent_v[0] & node[n].sent_v[1] endexists;
