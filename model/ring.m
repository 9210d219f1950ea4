-- ============================================================================
-- ring.m : ring messages, credits, start, token, done and abort
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  NumNodes    : 3;   -- instances on the ring
  BufDepth    : 3;   -- ingress buffer slots
  EgressDepth : 1;   -- own REF queue
  MaxWork     : 1;   -- outstanding work items per instance
  WorkBudget  : 1;   -- REFs created per job
  NumJobs     : 2;   -- job tags 1 and 2
  IdleRounds  : 2;   -- token returns allowed once everything is idle
  AbortCredit : 1;   -- credits an ABORT needs
  PassCredit  : 2;   -- credits a passing REF needs
  OwnCredit   : 3;   -- credits every other message needs

type
  node_t    : 0..NumNodes-1;
  tag_t     : 0..NumJobs;             -- 0 is no job
  job_t     : 1..NumJobs;
  count_t   : -WorkBudget..WorkBudget;
  slot_t    : 0..BufDepth;
  credit_t  : 0..BufDepth;
  egress_t  : 0..EgressDepth;
  work_t    : 0..MaxWork;
  budget_t  : 0..WorkBudget;

  mtype_t : enum { MsgRef, MsgStart, MsgToken, MsgDone, MsgAbort };

  msg_t : record
    mtype : mtype_t;
    src   : node_t;    -- sender of a REF, originator of a control message
    dst   : node_t;    -- REF only
    flag  : boolean;   -- START second pass, TOKEN black
    tag   : tag_t;
    count : count_t;   -- TOKEN only
    seq   : boolean;   -- REF only, per source and destination
  end;

  -- link from node l to node l+1, buffer at the receiver
  link_t : record
    up      : boolean;
    buf     : array [0..BufDepth-1] of msg_t;
    fill    : slot_t;
    credits : credit_t;   -- at the sender
    returns : credit_t;   -- credit pulses on their way back
  end;

  token_state_t : enum { TokNone, TokHeld, TokSend };

  node_rec_t : record
    up        : boolean;
    tag       : tag_t;      -- tag of the loaded job
    next_tag  : tag_t;      -- job the host hands over next, 0 when none
    active    : boolean;
    aborting  : boolean;
    aborted   : boolean;    -- the loaded job was aborted
    go        : boolean;
    work      : work_t;
    egress    : array [0..EgressDepth-1] of node_t;
    egress_n  : egress_t;
    count     : count_t;
    black     : boolean;
    -- held START
    start_v   : boolean;
    start_tag : tag_t;
    start_2nd : boolean;
    -- token
    tok       : token_state_t;
    tok_tag   : tag_t;
    tok_count : count_t;
    tok_black : boolean;
    -- DONE to forward
    done_v    : boolean;
    done_tag  : tag_t;
    -- ABORT to send, and sent or dropped, per tag
    abort_q   : array [job_t] of boolean;
    abort_out : array [job_t] of boolean;
    recorded  : tag_t;      -- aborted tag not yet loaded
    link_lost : boolean;    -- a link went down while the job was active
    late      : boolean;    -- job loaded after the reset of another instance
    -- instance 0 only
    round     : boolean;    -- token out
    barrier   : boolean;    -- second START pass returned
    -- per-source order check
    seq_out   : array [node_t] of boolean;
    seq_in    : array [node_t] of boolean;
  end;

var
  node         : array [node_t] of node_rec_t;
  link         : array [node_t] of link_t;
  budget       : array [job_t] of budget_t;
  faults_left  : 0..1;
  resets_left  : 0..1;
  reset_seen   : boolean;
  ref_lost     : array [tag_t] of boolean;  -- a passing REF of the tag was dropped
  work_lost    : array [tag_t] of boolean;  -- a reset dropped work of the tag
  idle_returns : 0..IdleRounds;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function next_node(n : node_t) : node_t;
begin
  return (n + 1) % NumNodes;
end;

function prev_node(n : node_t) : node_t;
begin
  return (n + NumNodes - 1) % NumNodes;
end;

-- after a reset the host starts the next job only once every link is up
function host_ready(n : node_t) : boolean;
begin
  return !reset_seen | node[n].next_tag != 2
         | forall l : node_t do link[l].up endforall;
end;

function idle_node(n : node_t) : boolean;
begin
  return node[n].active & !node[n].aborting & node[n].go
         & node[n].work = 0 & node[n].egress_n = 0;
end;

-- the RTL sees a link go down a cycle after the reset, before any token
-- can reach it, so a lost link blocks passive at once
function passive(n : node_t) : boolean;
begin
  return idle_node(n) & !node[n].link_lost;
end;

-- an ABORT of tag t waits in the buffer in front of n
function abort_buffered(n : node_t; t : tag_t) : boolean;
begin
  for s : 0..BufDepth-1 do
    if s < link[prev_node(n)].fill then
      if link[prev_node(n)].buf[s].mtype = MsgAbort
         & link[prev_node(n)].buf[s].tag = t then
        return true;
      end;
    end;
  end;
  return false;
end;

function abort_waiting(n : node_t) : boolean;
begin
  return exists t : job_t do node[n].abort_q[t] endexists;
end;

-- no work, no queued REF and no REF of tag t on any link
function all_idle(t : tag_t) : boolean;
begin
  for n : node_t do
    if node[n].tag = t & node[n].active then
      if node[n].work != 0 | node[n].egress_n != 0 then
        return false;
      end;
    end;
    for s : 0..BufDepth-1 do
      if s < link[n].fill then
        if link[n].buf[s].mtype = MsgRef & link[n].buf[s].tag = t then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

function any_aborting(t : tag_t) : boolean;
begin
  for n : node_t do
    if node[n].tag = t & node[n].aborting then
      return true;
    end;
  end;
  return false;
end;

-- sent minus received equals queued plus on the links, for a job all hold
function refs_balanced() : boolean;
var balance : -(WorkBudget*NumNodes)..(WorkBudget*NumNodes);
begin
  for t : job_t do
    if forall n : node_t do node[n].tag = t & node[n].active endforall then
      balance := 0;
      for n : node_t do
        balance := balance + node[n].count - node[n].egress_n;
        for s : 0..BufDepth-1 do
          if s < link[n].fill then
            if link[n].buf[s].mtype = MsgRef & link[n].buf[s].tag = t then
              balance := balance - 1;
            end;
          end;
        end;
      end;
      if balance != 0 then
        return false;
      end;
    end;
  end;
  return true;
end;

procedure push_link(l : node_t; m : msg_t);
begin
  assert link[l].up "push on a down link";
  assert link[l].credits > 0 "send without credit";
  assert link[l].fill < BufDepth "buffer overflow";
  link[l].buf[link[l].fill] := m;
  link[l].fill := link[l].fill + 1;
  link[l].credits := link[l].credits - 1;
end;

-- the receiver frees the head slot, its credit pulse is not delayed
procedure pop_link(l : node_t);
begin
  for s : 0..BufDepth-2 do
    if s + 1 < link[l].fill then
      link[l].buf[s] := link[l].buf[s+1];
    end;
  end;
  undefine link[l].buf[link[l].fill - 1];
  link[l].fill := link[l].fill - 1;
  link[l].credits := link[l].credits + 1;
end;

procedure link_down(l : node_t);
begin
  link[l].up := false;
  undefine link[l].buf;
  link[l].fill := 0;
  link[l].credits := 0;
  link[l].returns := 0;
end;

-- aborted tag, a START held for it or an older one is dropped
procedure record_abort(n : node_t; t : tag_t);
begin
  node[n].recorded := t;
  if node[n].start_v & node[n].start_tag <= t then
    node[n].start_v := false;
    undefine node[n].start_tag;
    undefine node[n].start_2nd;
  end;
end;

-- job state that no longer matters is cleared to keep the state space small
procedure end_job(n : node_t);
begin
  node[n].active := false;
  node[n].aborting := false;
  node[n].go := false;
  node[n].count := 0;
  node[n].black := false;
  node[n].round := false;
  node[n].barrier := false;
  node[n].link_lost := false;
  for o : node_t do
    node[n].seq_out[o] := false;
    node[n].seq_in[o] := false;
  end;
end;

-- units drop their work and queues
procedure enter_abort(n : node_t);
begin
  node[n].aborting := true;
  node[n].work := 0;
  node[n].egress_n := 0;
  undefine node[n].egress;
  node[n].aborted := true;
  node[n].link_lost := false;
  node[n].go := false;
  node[n].count := 0;
  node[n].black := false;
  node[n].round := false;
  node[n].barrier := false;
  for o : node_t do
    node[n].seq_out[o] := false;
    node[n].seq_in[o] := false;
  end;
  if node[n].start_v & node[n].start_tag = node[n].tag then
    node[n].start_v := false;
    undefine node[n].start_tag;
    undefine node[n].start_2nd;
  end;
  node[n].tok := TokNone;
  undefine node[n].tok_tag;
  undefine node[n].tok_count;
  undefine node[n].tok_black;
end;

procedure clear_node(n : node_t);
begin
  node[n].up := true;
  node[n].tag := 0;
  node[n].next_tag := 1;
  node[n].active := false;
  node[n].aborting := false;
  node[n].aborted := false;
  node[n].go := false;
  node[n].work := 0;
  undefine node[n].egress;
  node[n].egress_n := 0;
  node[n].count := 0;
  node[n].black := false;
  node[n].start_v := false;
  undefine node[n].start_tag;
  undefine node[n].start_2nd;
  node[n].tok := TokNone;
  undefine node[n].tok_tag;
  undefine node[n].tok_count;
  undefine node[n].tok_black;
  node[n].done_v := false;
  undefine node[n].done_tag;
  for t : job_t do
    node[n].abort_q[t] := false;
    node[n].abort_out[t] := false;
  end;
  for o : node_t do
    node[n].seq_out[o] := false;
    node[n].seq_in[o] := false;
  end;
  node[n].recorded := 0;
  node[n].link_lost := false;
  node[n].late := false;
  node[n].round := false;
  node[n].barrier := false;
end;

procedure init_all();
begin
  for n : node_t do
    clear_node(n);
    link[n].up := true;
    undefine link[n].buf;
    link[n].fill := 0;
    link[n].credits := BufDepth;
    link[n].returns := 0;
  end;
  for j : job_t do
    budget[j] := WorkBudget;
  end;
  faults_left := 1;
  resets_left := 1;
  reset_seen := false;
  for t : tag_t do
    ref_lost[t] := false;
    work_lost[t] := false;
  end;
  idle_returns := 0;
end;

-- at most one ABORT per tag leaves an instance, later ones are dropped
procedure send_abort(n : node_t; t : job_t);
begin
  if !node[n].abort_out[t] then
    node[n].abort_q[t] := true;
  end;
end;

-- an ABORT for the running job takes effect as it enters the buffer
procedure abort_at_entry(l : node_t; m : msg_t);
var r : node_t;
begin
  r := next_node(l);
  if m.mtype = MsgAbort & node[r].tag = m.tag & node[r].active
     & !node[r].aborting then
    enter_abort(r);
  end;
end;

-- ----------------------------------------------------------------------------
-- Termination detector: one control message from the ingress
-- ----------------------------------------------------------------------------

procedure take_control(n : node_t; m : msg_t);
begin
  switch m.mtype
  case MsgStart:
    if n = 0 then
      -- own START back
      if node[n].tag = m.tag & node[n].active & !node[n].aborting then
        if !m.flag then
          assert !node[n].start_v "instance 0 holds a START already";
          node[n].start_v := true;
          node[n].start_tag := m.tag;
          node[n].start_2nd := true;
          node[n].go := true;
        else
          node[n].barrier := true;
        end;
      end;
    elsif m.tag < node[n].tag | m.tag < node[n].recorded then
      -- START of a job already left behind is dropped
    elsif node[n].recorded = m.tag | (node[n].tag = m.tag & node[n].aborted) then
      -- START of an aborted tag becomes ABORT, unless one was sent
      send_abort(n, m.tag);
    else
      -- a newer START replaces one held since before a reset
      assert !node[n].start_v | reset_seen "START while a START is held";
      node[n].start_v := true;
      node[n].start_tag := m.tag;
      node[n].start_2nd := m.flag;
    end;

  case MsgToken:
    if node[n].tag = m.tag & node[n].active & !node[n].aborting then
      assert node[n].tok = TokNone "TOKEN while a token is held";
      assert n != 0 | node[n].round "TOKEN at instance 0 with no round out";
      assert node[n].go "TOKEN before the second START pass";
      node[n].tok := TokHeld;
      node[n].tok_tag := m.tag;
      node[n].tok_count := m.count;
      node[n].tok_black := m.flag;
    end;

  case MsgDone:
    if m.src != n then
      if node[n].tag = m.tag & node[n].active & !node[n].aborting then
        assert idle_node(n) "DONE at an instance that is not passive";
        end_job(n);
      end;
      assert !node[n].done_v "DONE while a DONE is held";
      node[n].done_v := true;
      node[n].done_tag := m.tag;
    end;

  case MsgAbort:
    -- the running job aborted when the message entered the buffer, unless
    -- it was loaded while the message waited
    if node[n].tag = m.tag & node[n].active & !node[n].aborting then
      enter_abort(n);
    elsif node[n].tag != m.tag & m.tag > node[n].tag & m.tag > node[n].recorded then
      -- only a tag ahead of the loaded and the recorded one counts
      record_abort(n, m.tag);
    end;
    send_abort(n, m.tag);

  else
    error "REF handed to the termination detector";
  endswitch;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate "idle ring"
  init_all();
endstartstate;

-- ----------------------------------------------------------------------------
-- Rules
-- ----------------------------------------------------------------------------

ruleset n : node_t do

  -- job load (the host has rung the doorbell)
  rule "load"
    node[n].up & !node[n].active & node[n].next_tag != 0 & host_ready(n)
  ==>
  begin
    node[n].tag := node[n].next_tag;
    node[n].next_tag := (node[n].next_tag = NumJobs) ? 0 : node[n].next_tag + 1;
    node[n].active := true;
    node[n].late := reset_seen;
    node[n].aborting := false;
    node[n].aborted := false;
    node[n].go := false;
    node[n].count := 0;
    node[n].black := false;
    node[n].tok := TokNone;
    undefine node[n].tok_tag;
    undefine node[n].tok_count;
    undefine node[n].tok_black;
    node[n].round := false;
    node[n].barrier := false;
    for o : node_t do
      node[n].seq_out[o] := false;
      node[n].seq_in[o] := false;
    end;
    node[n].work := (n = 0) ? 1 : 0;
    -- a START held for an older tag is stale once a job loads
    if node[n].start_v & node[n].start_tag < node[n].tag then
      node[n].start_v := false;
      undefine node[n].start_tag;
      undefine node[n].start_2nd;
    end;
    if node[n].recorded = node[n].tag then
      enter_abort(n);
    elsif n = 0 then
      node[n].start_v := true;
      node[n].start_tag := node[n].tag;
      node[n].start_2nd := false;
      idle_returns := 0;
    end;
  end;

  -- descriptor fetch fails: the job is never loaded but its tag is aborted
  rule "descriptor fault"
    node[n].up & !node[n].active & node[n].next_tag != 0 & faults_left > 0
    & host_ready(n)
  ==>
  begin
    faults_left := 0;
    send_abort(n, node[n].next_tag);
    record_abort(n, node[n].next_tag);
    node[n].next_tag := (node[n].next_tag = NumJobs) ? 0 : node[n].next_tag + 1;
  end;

  -- fault while marking
  rule "fault abort"
    node[n].active & !node[n].aborting & faults_left > 0
  ==>
  begin
    faults_left := 0;
    enter_abort(n);
    send_abort(n, node[n].tag);
  end;

  -- the host aborts an instance that loaded the job after the reset, which
  -- no link-down abort reaches
  rule "host abort"
    node[n].late & node[n].active & !node[n].aborting & node[n].tag = 1
  ==>
  begin
    enter_abort(n);
    send_abort(n, node[n].tag);
  end;

  -- a link of the instance went down while its job was active
  rule "link-down abort"
    node[n].link_lost
  ==>
  begin
    node[n].link_lost := false;
    if node[n].active & !node[n].aborting then
      enter_abort(n);
      send_abort(n, node[n].tag);
    end;
  end;

  -- abort drained: own ABORT sent or dropped, credits back or link down
  rule "abort complete"
    node[n].aborting & !node[n].abort_q[node[n].tag]
    & !abort_buffered(n, node[n].tag)
    & (link[n].credits = BufDepth | !link[n].up)
  ==>
  begin
    end_job(n);
  end;

  -- abstract work
  ruleset d : node_t do
    rule "remote work"
      d != n & node[n].active & !node[n].aborting & node[n].work > 0
      & node[n].egress_n < EgressDepth & budget[node[n].tag] > 0
    ==>
    begin
      budget[node[n].tag] := budget[node[n].tag] - 1;
      node[n].egress[node[n].egress_n] := d;
      node[n].egress_n := node[n].egress_n + 1;
      node[n].count := node[n].count + 1;
    end;
  endruleset;

  rule "retire"
    node[n].active & !node[n].aborting & node[n].work > 0
  ==>
  begin
    node[n].work := node[n].work - 1;
  end;

  -- ingress head: deliver, pass on or hand to the detector
  rule "ingress"
    link[prev_node(n)].fill > 0
    & (link[prev_node(n)].buf[0].mtype != MsgRef
       | (link[prev_node(n)].buf[0].dst = n & node[n].work < MaxWork)
       | (link[prev_node(n)].buf[0].dst != n
          & ((link[n].credits >= PassCredit
              & !(abort_waiting(n) & link[n].credits >= AbortCredit))
             | !link[n].up | node[n].aborted)))
  ==>
  var m : msg_t;
      l : node_t;
  begin
    l := prev_node(n);
    m := link[l].buf[0];
    pop_link(l);
    if m.mtype = MsgRef then
      if m.dst = n then
        if node[n].tag = m.tag & node[n].active & !node[n].aborting then
          assert m.seq = node[n].seq_in[m.src] | reset_seen | ref_lost[m.tag]
            "REF lost, doubled or out of order";
          if !reset_seen then
            node[n].seq_in[m.src] := !m.seq;
          end;
          node[n].work := node[n].work + 1;
          node[n].count := node[n].count - 1;
          node[n].black := true;
        else
          assert reset_seen | node[n].tag >= m.tag | node[n].aborting
                 | any_aborting(m.tag)
            "REF for a job the instance has not loaded";
        end;
      elsif link[n].up & !node[n].aborted then
        push_link(n, m);
      elsif link[n].up then
        ref_lost[m.tag] := true;
      end;
      -- a pass-through REF facing a down egress link, or passing an
      -- instance whose job is aborted and not yet followed by a load, is
      -- dropped
    else
      take_control(n, m);
    end;
  end;

  -- ABORT first, on the credit kept for it, older tag first
  rule "send abort"
    link[n].up & link[n].credits >= AbortCredit & abort_waiting(n)
  ==>
  var m    : msg_t;
      sent : boolean;
  begin
    sent := false;
    undefine m;
    for t : job_t do
      if !sent & node[n].abort_q[t] then
        m.mtype := MsgAbort;
        m.src := 0;
        m.flag := false;
        m.tag := t;
        node[n].abort_q[t] := false;
        node[n].abort_out[t] := true;
        sent := true;
      end;
    end;
    push_link(n, m);
    abort_at_entry(n, m);
  end;

  -- own traffic, three credits, behind ABORT and passing REFs
  rule "inject"
    link[n].up & link[n].credits >= OwnCredit & !abort_waiting(n)
    & !(link[prev_node(n)].fill > 0
        & link[prev_node(n)].buf[0].mtype = MsgRef
        & link[prev_node(n)].buf[0].dst != n)
  ==>
  var m    : msg_t;
      sent : boolean;
  begin
    sent := false;
    undefine m;
    if !sent & node[n].done_v then
      m.mtype := MsgDone;
      m.src := 0;
      m.flag := false;
      m.tag := node[n].done_tag;
      node[n].done_v := false;
      undefine node[n].done_tag;
      sent := true;
    end;
    if !sent & node[n].start_v
       & (n = 0 | (node[n].tag = node[n].start_tag & node[n].active)) then
      m.mtype := MsgStart;
      m.src := 0;
      m.flag := node[n].start_2nd;
      m.tag := node[n].start_tag;
      if n != 0 & node[n].start_2nd then
        node[n].go := true;
      end;
      node[n].start_v := false;
      undefine node[n].start_tag;
      undefine node[n].start_2nd;
      sent := true;
    end;
    if !sent & node[n].tok = TokSend then
      m.mtype := MsgToken;
      m.src := 0;
      m.flag := node[n].tok_black;
      m.tag := node[n].tok_tag;
      m.count := node[n].tok_count;
      node[n].tok := TokNone;
      undefine node[n].tok_tag;
      undefine node[n].tok_count;
      undefine node[n].tok_black;
      sent := true;
    end;
    if !sent & node[n].egress_n > 0 & node[n].go then
      m.mtype := MsgRef;
      m.src := n;
      m.dst := node[n].egress[0];
      m.flag := false;
      m.tag := node[n].tag;
      m.seq := node[n].seq_out[m.dst];
      if !reset_seen then
        node[n].seq_out[m.dst] := !m.seq;
      end;
      for s : 0..EgressDepth-1 do
        if s + 1 < node[n].egress_n then
          node[n].egress[s] := node[n].egress[s+1];
        end;
      end;
      undefine node[n].egress[node[n].egress_n - 1];
      node[n].egress_n := node[n].egress_n - 1;
      sent := true;
    end;
    if sent then
      push_link(n, m);
    end;
  end;

  -- an ABORT facing a down link is dropped and counts as sent
  rule "drop abort on down link"
    !link[n].up & abort_waiting(n)
  ==>
  begin
    for t : job_t do
      if node[n].abort_q[t] then
        node[n].abort_q[t] := false;
        node[n].abort_out[t] := true;
      end;
    end;
  end;

  -- an aborting instance drops the other control messages facing a down link
  rule "drop on down link"
    node[n].aborting & !link[n].up
    & (node[n].done_v | node[n].start_v)
  ==>
  begin
    node[n].done_v := false;
    undefine node[n].done_tag;
    node[n].start_v := false;
    undefine node[n].start_tag;
    undefine node[n].start_2nd;
  end;

  -- credit pulse reaches the sender
  rule "credit"
    link[n].up & link[n].returns > 0
  ==>
  begin
    link[n].returns := link[n].returns - 1;
    link[n].credits := link[n].credits + 1;
  end;

  -- receiver raises link-up and returns its full depth
  rule "link up"
    !link[n].up & node[n].up & node[next_node(n)].up
  ==>
  begin
    link[n].up := true;
    link[n].returns := BufDepth;
  end;

  -- token at an instance other than 0: add, blacken, whiten
  rule "token pass"
    n != 0 & node[n].tok = TokHeld & passive(n)
  ==>
  begin
    node[n].tok_count := node[n].tok_count + node[n].count;
    node[n].tok_black := node[n].tok_black | node[n].black;
    node[n].black := false;
    node[n].tok := TokSend;
  end;

  -- first round from instance 0
  rule "token start"
    n = 0 & node[n].barrier & !node[n].round & node[n].tok = TokNone & passive(n)
  ==>
  begin
    node[n].round := true;
    node[n].black := false;
    node[n].tok := TokSend;
    node[n].tok_tag := node[n].tag;
    node[n].tok_count := 0;
    node[n].tok_black := false;
  end;

  -- token back at instance 0: declare or go round again
  rule "token return"
    n = 0 & node[n].tok = TokHeld & passive(n)
  ==>
  begin
    if !node[n].tok_black & !node[n].black
       & node[n].tok_count + node[n].count = 0 then
      assert all_idle(node[n].tag) "termination with work in flight";
      assert !work_lost[node[n].tag] "DONE with a REF lost in a reset";
      end_job(n);
      node[n].done_v := true;
      node[n].done_tag := node[n].tag;
      node[n].tok := TokNone;
      undefine node[n].tok_tag;
      undefine node[n].tok_count;
      undefine node[n].tok_black;
    else
      if all_idle(node[n].tag) & !reset_seen & !any_aborting(node[n].tag) then
        assert idle_returns < IdleRounds "token rounds past the bound once idle";
        idle_returns := idle_returns + 1;
      end;
      node[n].black := false;
      node[n].tok := TokSend;
      node[n].tok_count := 0;
      node[n].tok_black := false;
    end;
  end;

  -- reset of one instance during the first job
  -- the host resets an instance only while no instance has begun job 2
  rule "reset"
    resets_left > 0 & faults_left > 0
    & forall o : node_t do node[o].tag <= 1 & node[o].next_tag != 0 endforall
  ==>
  begin
    resets_left := 0;
    faults_left := 0;
    reset_seen := true;
    if node[n].active & !node[n].aborting & !all_idle(node[n].tag) then
      work_lost[node[n].tag] := true;
    end;
    -- neighbours with a job running see a link go down
    if node[next_node(n)].active & !node[next_node(n)].aborting & link[n].up then
      node[next_node(n)].link_lost := true;
    end;
    if node[prev_node(n)].active & !node[prev_node(n)].aborting
       & link[prev_node(n)].up then
      node[prev_node(n)].link_lost := true;
    end;
    clear_node(n);
    node[n].up := false;
    node[n].next_tag := 2;
    link_down(n);
    link_down(prev_node(n));
  end;

  rule "reset release"
    !node[n].up
  ==>
  begin
    node[n].up := true;
  end;

endruleset;

-- both jobs finished everywhere and the ring is empty: start again
rule "restart"
  forall n : node_t do
    node[n].up & !node[n].active & node[n].next_tag = 0
    & link[n].up & link[n].fill = 0 & link[n].credits = BufDepth
    & !node[n].start_v & node[n].tok = TokNone & !node[n].done_v
    & !abort_waiting(n)
  endforall
==>
begin
  init_all();
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "credit loop closed"
  forall l : node_t do
    link[l].up
      -> link[l].credits + link[l].returns + link[l].fill = BufDepth
  endforall;

invariant "down link is empty"
  forall l : node_t do
    !link[l].up -> (link[l].fill = 0 & link[l].credits = 0 & link[l].returns = 0)
  endforall;

invariant "REF counts match"
  reset_seen | faults_left = 0 | refs_balanced();

liveness "jobs finish"
  forall n : node_t do
    !node[n].active & node[n].next_tag = 0
  endforall;
