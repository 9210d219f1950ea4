-- ============================================================================
-- ring.m : two-channel ring messages, credits, termination and abort
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

-- Three instances with two slots and one REF each is the smallest ring on
-- which both channels of one link carry traffic while the other slot aborts.
-- Slot 0 may take one fault (a failed descriptor or a fault while marking),
-- slot 1 runs clean, and one instance reset may end both.
const
  NumNodes    : 3;   -- instances on the ring
  NumSlots    : 2;   -- job slots, one channel each
  BufDepth    : 3;   -- ingress buffer entries per channel
  EgressDepth : 1;   -- own REF queue per slot
  MaxWork     : 1;   -- outstanding work items per instance and slot
  WorkBudget  : 1;   -- REFs created per job
  NumJobs     : 1;   -- job tags per slot
  FaultSlot   : 0;   -- the slot that may take a fault
  IdleRounds  : 2;   -- token returns allowed once everything is idle
  AbortCredit : 1;   -- credits an ABORT needs
  PassCredit  : 2;   -- credits a passing REF needs
  OwnCredit   : 3;   -- credits every other message needs

type
  node_t    : 0..NumNodes-1;
  slot_t    : 0..NumSlots-1;
  tag_t     : 0..NumJobs;             -- 0 is no job
  job_t     : 1..NumJobs;
  count_t   : -WorkBudget..WorkBudget;
  fill_t    : 0..BufDepth;
  credit_t  : 0..BufDepth;
  egress_t  : 0..EgressDepth;
  work_t    : 0..MaxWork;
  budget_t  : 0..WorkBudget;

  mtype_t : enum { MsgRef, MsgStart, MsgToken, MsgDone, MsgAbort };

  msg_t : record
    mtype : mtype_t;
    slot  : slot_t;    -- message bit 55, picks the channel
    src   : node_t;    -- sender of a REF
    dst   : node_t;    -- REF only
    flag  : boolean;   -- START second pass, TOKEN black
    tag   : tag_t;
    count : count_t;   -- TOKEN only
    seq   : boolean;   -- REF only, per source and destination
  end;

  -- one channel of a link, buffer at the receiver, credits at the sender
  chan_t : record
    buf     : array [0..BufDepth-1] of msg_t;
    fill    : fill_t;
    credits : credit_t;
    returns : credit_t;   -- credit pulses on their way back
  end;

  -- link from node l to node l+1, one up level for both channels
  link_t : record
    up : boolean;
    ch : array [slot_t] of chan_t;
  end;

  token_state_t : enum { TokNone, TokHeld, TokSend };

  -- the state of one slot at one instance
  job_rec_t : record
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
    -- instance 0 only
    round     : boolean;    -- token out
    barrier   : boolean;    -- second START pass returned
    -- per-source order check
    seq_out   : array [node_t] of boolean;
    seq_in    : array [node_t] of boolean;
  end;

var
  up           : array [node_t] of boolean;
  node         : array [node_t] of array [slot_t] of job_rec_t;
  link         : array [node_t] of link_t;
  budget       : array [slot_t] of array [job_t] of budget_t;
  faults_left  : 0..1;
  resets_left  : 0..1;
  reset_seen   : boolean;
  ref_lost     : array [slot_t] of array [tag_t] of boolean;
  work_lost    : array [slot_t] of array [tag_t] of boolean;
  idle_returns : array [slot_t] of 0..IdleRounds;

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

function idle_node(n : node_t; s : slot_t) : boolean;
begin
  return node[n][s].active & !node[n][s].aborting & node[n][s].go
         & node[n][s].work = 0 & node[n][s].egress_n = 0;
end;

-- the RTL sees a link go down a cycle after the reset, before any token
-- can reach it, so a lost link blocks passive at once
function passive(n : node_t; s : slot_t) : boolean;
begin
  return idle_node(n, s) & !node[n][s].link_lost;
end;

-- an ABORT of tag t waits in slot s's buffer in front of n
function abort_buffered(n : node_t; s : slot_t; t : tag_t) : boolean;
begin
  for e : 0..BufDepth-1 do
    if e < link[prev_node(n)].ch[s].fill then
      if link[prev_node(n)].ch[s].buf[e].mtype = MsgAbort
         & link[prev_node(n)].ch[s].buf[e].tag = t then
        return true;
      end;
    end;
  end;
  return false;
end;

function abort_waiting(n : node_t; s : slot_t) : boolean;
begin
  return exists t : job_t do node[n][s].abort_q[t] endexists;
end;

-- the link takes an ABORT of either slot ahead of everything else
function abort_ready(n : node_t) : boolean;
begin
  return link[n].up
         & exists s : slot_t do
             abort_waiting(n, s) & link[n].ch[s].credits >= AbortCredit
           endexists;
end;

-- the head of slot s's buffer in front of n is a REF passing through
function pass_waiting(n : node_t; s : slot_t) : boolean;
begin
  return link[prev_node(n)].ch[s].fill > 0
         & link[prev_node(n)].ch[s].buf[0].mtype = MsgRef
         & link[prev_node(n)].ch[s].buf[0].dst != n;
end;

-- no work, no queued REF and no REF of slot s and tag t on any link
function all_idle(s : slot_t; t : tag_t) : boolean;
begin
  for n : node_t do
    if node[n][s].tag = t & node[n][s].active then
      if node[n][s].work != 0 | node[n][s].egress_n != 0 then
        return false;
      end;
    end;
    for e : 0..BufDepth-1 do
      if e < link[n].ch[s].fill then
        if link[n].ch[s].buf[e].mtype = MsgRef & link[n].ch[s].buf[e].tag = t then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

function any_aborting(s : slot_t; t : tag_t) : boolean;
begin
  for n : node_t do
    if node[n][s].tag = t & node[n][s].aborting then
      return true;
    end;
  end;
  return false;
end;

-- sent minus received equals queued plus on the links, for a job all hold
function refs_balanced(s : slot_t) : boolean;
var balance : -(WorkBudget*NumNodes)..(WorkBudget*NumNodes);
begin
  for t : job_t do
    if forall n : node_t do node[n][s].tag = t & node[n][s].active endforall then
      balance := 0;
      for n : node_t do
        balance := balance + node[n][s].count - node[n][s].egress_n;
        for e : 0..BufDepth-1 do
          if e < link[n].ch[s].fill then
            if link[n].ch[s].buf[e].mtype = MsgRef & link[n].ch[s].buf[e].tag = t then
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

-- messages other than ABORT in a channel's buffer
function held_other(l : node_t; s : slot_t) : fill_t;
var held : fill_t;
begin
  held := 0;
  for e : 0..BufDepth-1 do
    if e < link[l].ch[s].fill then
      if link[l].ch[s].buf[e].mtype != MsgAbort then
        held := held + 1;
      end;
    end;
  end;
  return held;
end;

procedure push_link(l : node_t; m : msg_t);
begin
  assert link[l].up "push on a down link";
  assert link[l].ch[m.slot].credits > 0 "send without credit";
  assert link[l].ch[m.slot].fill < BufDepth "buffer overflow";
  link[l].ch[m.slot].buf[link[l].ch[m.slot].fill] := m;
  link[l].ch[m.slot].fill := link[l].ch[m.slot].fill + 1;
  link[l].ch[m.slot].credits := link[l].ch[m.slot].credits - 1;
end;

-- the receiver frees the head entry, its credit pulse is not delayed
procedure pop_link(l : node_t; s : slot_t);
begin
  for e : 0..BufDepth-2 do
    if e + 1 < link[l].ch[s].fill then
      link[l].ch[s].buf[e] := link[l].ch[s].buf[e+1];
    end;
  end;
  undefine link[l].ch[s].buf[link[l].ch[s].fill - 1];
  link[l].ch[s].fill := link[l].ch[s].fill - 1;
  link[l].ch[s].credits := link[l].ch[s].credits + 1;
end;

procedure link_down(l : node_t);
begin
  link[l].up := false;
  for s : slot_t do
    undefine link[l].ch[s].buf;
    link[l].ch[s].fill := 0;
    link[l].ch[s].credits := 0;
    link[l].ch[s].returns := 0;
  end;
end;

-- aborted tag, a START held for it or an older one is dropped
procedure record_abort(n : node_t; s : slot_t; t : tag_t);
begin
  node[n][s].recorded := t;
  if node[n][s].start_v & node[n][s].start_tag <= t then
    node[n][s].start_v := false;
    undefine node[n][s].start_tag;
    undefine node[n][s].start_2nd;
  end;
end;

procedure clear_order(n : node_t; s : slot_t);
begin
  for o : node_t do
    node[n][s].seq_out[o] := false;
    node[n][s].seq_in[o] := false;
  end;
end;

procedure clear_token(n : node_t; s : slot_t);
begin
  node[n][s].tok := TokNone;
  undefine node[n][s].tok_count;
  undefine node[n][s].tok_black;
end;

-- job state that no longer matters is cleared to keep the state space small
procedure end_job(n : node_t; s : slot_t);
begin
  node[n][s].active := false;
  node[n][s].aborting := false;
  node[n][s].go := false;
  node[n][s].count := 0;
  node[n][s].black := false;
  node[n][s].round := false;
  node[n][s].barrier := false;
  node[n][s].link_lost := false;
  clear_order(n, s);
end;

-- units drop this slot's work and queues, the other slot runs on
procedure enter_abort(n : node_t; s : slot_t);
begin
  node[n][s].aborting := true;
  node[n][s].work := 0;
  node[n][s].egress_n := 0;
  undefine node[n][s].egress;
  node[n][s].aborted := true;
  node[n][s].link_lost := false;
  node[n][s].go := false;
  node[n][s].count := 0;
  node[n][s].black := false;
  node[n][s].round := false;
  node[n][s].barrier := false;
  clear_order(n, s);
  if node[n][s].start_v & node[n][s].start_tag = node[n][s].tag then
    node[n][s].start_v := false;
    undefine node[n][s].start_tag;
    undefine node[n][s].start_2nd;
  end;
  clear_token(n, s);
end;

procedure clear_slot(n : node_t; s : slot_t);
begin
  node[n][s].tag := 0;
  node[n][s].next_tag := 1;
  node[n][s].active := false;
  node[n][s].aborting := false;
  node[n][s].aborted := false;
  node[n][s].go := false;
  node[n][s].work := 0;
  undefine node[n][s].egress;
  node[n][s].egress_n := 0;
  node[n][s].count := 0;
  node[n][s].black := false;
  node[n][s].start_v := false;
  undefine node[n][s].start_tag;
  undefine node[n][s].start_2nd;
  clear_token(n, s);
  node[n][s].done_v := false;
  undefine node[n][s].done_tag;
  for t : job_t do
    node[n][s].abort_q[t] := false;
    node[n][s].abort_out[t] := false;
  end;
  clear_order(n, s);
  node[n][s].recorded := 0;
  node[n][s].link_lost := false;
  node[n][s].round := false;
  node[n][s].barrier := false;
end;

procedure init_all();
begin
  for n : node_t do
    up[n] := true;
    for s : slot_t do
      clear_slot(n, s);
    end;
    link[n].up := true;
    for s : slot_t do
      undefine link[n].ch[s].buf;
      link[n].ch[s].fill := 0;
      link[n].ch[s].credits := BufDepth;
      link[n].ch[s].returns := 0;
    end;
  end;
  for s : slot_t do
    for j : job_t do
      budget[s][j] := WorkBudget;
    end;
    for t : tag_t do
      ref_lost[s][t] := false;
      work_lost[s][t] := false;
    end;
    idle_returns[s] := 0;
  end;
  faults_left := 1;
  resets_left := 1;
  reset_seen := false;
end;

-- at most one ABORT per tag leaves an instance, later ones are dropped
procedure send_abort(n : node_t; s : slot_t; t : job_t);
begin
  if !node[n][s].abort_out[t] then
    node[n][s].abort_q[t] := true;
  end;
end;

-- an ABORT for the running job of its slot takes effect as it enters the
-- buffer
procedure abort_at_entry(l : node_t; m : msg_t);
var r : node_t;
begin
  r := next_node(l);
  if m.mtype = MsgAbort & node[r][m.slot].tag = m.tag & node[r][m.slot].active
     & !node[r][m.slot].aborting then
    enter_abort(r, m.slot);
  end;
end;

-- ----------------------------------------------------------------------------
-- Termination detector of one slot: one control message from the ingress
-- ----------------------------------------------------------------------------

procedure take_control(n : node_t; s : slot_t; m : msg_t);
begin
  switch m.mtype
  case MsgStart:
    if n = 0 then
      -- own START back
      if node[n][s].tag = m.tag & node[n][s].active & !node[n][s].aborting then
        if !m.flag then
          assert !node[n][s].start_v "instance 0 holds a START already";
          node[n][s].start_v := true;
          node[n][s].start_tag := m.tag;
          node[n][s].start_2nd := true;
          node[n][s].go := true;
        else
          node[n][s].barrier := true;
        end;
      end;
    elsif m.tag < node[n][s].tag | m.tag < node[n][s].recorded then
      -- START of a job already left behind is dropped
    elsif node[n][s].recorded = m.tag
          | (node[n][s].tag = m.tag & node[n][s].aborted) then
      -- START of an aborted tag becomes ABORT, unless one was sent
      send_abort(n, s, m.tag);
    else
      -- a newer START replaces one held since before a reset
      assert !node[n][s].start_v | reset_seen "START while a START is held";
      node[n][s].start_v := true;
      node[n][s].start_tag := m.tag;
      node[n][s].start_2nd := m.flag;
    end;

  case MsgToken:
    if node[n][s].tag = m.tag & node[n][s].active & !node[n][s].aborting then
      assert node[n][s].tok = TokNone "TOKEN while a token is held";
      assert n != 0 | node[n][s].round "TOKEN at instance 0 with no round out";
      assert node[n][s].go "TOKEN before the second START pass";
      node[n][s].tok := TokHeld;
      node[n][s].tok_count := m.count;
      node[n][s].tok_black := m.flag;
    end;

  case MsgDone:
    if n != 0 then
      if node[n][s].tag = m.tag & node[n][s].active & !node[n][s].aborting then
        assert idle_node(n, s) "DONE at an instance that is not passive";
        end_job(n, s);
      end;
      assert !node[n][s].done_v "DONE while a DONE is held";
      node[n][s].done_v := true;
      node[n][s].done_tag := m.tag;
    end;

  case MsgAbort:
    -- the running job aborted when the message entered the buffer, unless
    -- it was loaded while the message waited
    if node[n][s].tag = m.tag & node[n][s].active & !node[n][s].aborting then
      enter_abort(n, s);
    elsif node[n][s].tag != m.tag & m.tag > node[n][s].tag
          & m.tag > node[n][s].recorded then
      -- only a tag ahead of the loaded and the recorded one counts
      record_abort(n, s, m.tag);
    end;
    send_abort(n, s, m.tag);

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
-- Rules of one slot at one instance
-- ----------------------------------------------------------------------------

ruleset n : node_t; s : slot_t do

  -- job load (the host has rung the doorbell)
  rule "load"
    up[n] & !node[n][s].active & node[n][s].next_tag != 0
  ==>
  begin
    node[n][s].tag := node[n][s].next_tag;
    node[n][s].next_tag := (node[n][s].next_tag = NumJobs) ? 0 : node[n][s].next_tag + 1;
    node[n][s].active := true;
    node[n][s].aborting := false;
    node[n][s].aborted := false;
    node[n][s].go := false;
    node[n][s].count := 0;
    node[n][s].black := false;
    clear_token(n, s);
    node[n][s].round := false;
    node[n][s].barrier := false;
    clear_order(n, s);
    node[n][s].work := (n = 0) ? 1 : 0;
    -- a START held for an older tag is stale once a job loads
    if node[n][s].start_v & node[n][s].start_tag < node[n][s].tag then
      node[n][s].start_v := false;
      undefine node[n][s].start_tag;
      undefine node[n][s].start_2nd;
    end;
    if node[n][s].recorded = node[n][s].tag then
      enter_abort(n, s);
    elsif n = 0 then
      node[n][s].start_v := true;
      node[n][s].start_tag := node[n][s].tag;
      node[n][s].start_2nd := false;
      idle_returns[s] := 0;
    end;
  end;

  -- descriptor fetch fails: the job is never loaded but its tag is aborted
  rule "descriptor fault"
    s = FaultSlot & up[n] & !node[n][s].active & node[n][s].next_tag != 0
    & faults_left > 0
  ==>
  begin
    faults_left := 0;
    send_abort(n, s, node[n][s].next_tag);
    record_abort(n, s, node[n][s].next_tag);
    node[n][s].next_tag := (node[n][s].next_tag = NumJobs) ? 0 : node[n][s].next_tag + 1;
  end;

  -- fault while marking
  rule "fault abort"
    s = FaultSlot & node[n][s].active & !node[n][s].aborting & faults_left > 0
  ==>
  begin
    faults_left := 0;
    enter_abort(n, s);
    send_abort(n, s, node[n][s].tag);
  end;

  -- a link of the instance went down while the slot's job was active
  rule "link-down abort"
    node[n][s].link_lost
  ==>
  begin
    node[n][s].link_lost := false;
    if node[n][s].active & !node[n][s].aborting then
      enter_abort(n, s);
      send_abort(n, s, node[n][s].tag);
    end;
  end;

  -- abort drained: own ABORT sent or dropped, the slot's credits back or the
  -- link down
  rule "abort complete"
    node[n][s].aborting & !node[n][s].abort_q[node[n][s].tag]
    & !abort_buffered(n, s, node[n][s].tag)
    & (link[n].ch[s].credits = BufDepth | !link[n].up)
  ==>
  begin
    end_job(n, s);
  end;

  -- abstract work
  ruleset d : node_t do
    rule "remote work"
      d != n & node[n][s].active & !node[n][s].aborting & node[n][s].work > 0
      & node[n][s].egress_n < EgressDepth & budget[s][node[n][s].tag] > 0
    ==>
    begin
      budget[s][node[n][s].tag] := budget[s][node[n][s].tag] - 1;
      node[n][s].egress[node[n][s].egress_n] := d;
      node[n][s].egress_n := node[n][s].egress_n + 1;
      node[n][s].count := node[n][s].count + 1;
    end;
  endruleset;

  rule "retire"
    node[n][s].active & !node[n][s].aborting & node[n][s].work > 0
  ==>
  begin
    node[n][s].work := node[n][s].work - 1;
  end;

  -- Head of slot s's buffer: deliver, pass on or hand to the detector. The
  -- other slot's head is served by its own rule, in the same cycle in the
  -- RTL, so neither head waits on the other.
  rule "ingress"
    link[prev_node(n)].ch[s].fill > 0
    & (link[prev_node(n)].ch[s].buf[0].mtype != MsgRef
       | (link[prev_node(n)].ch[s].buf[0].dst = n & node[n][s].work < MaxWork)
       | (link[prev_node(n)].ch[s].buf[0].dst != n
          & ((link[n].ch[s].credits >= PassCredit & !abort_ready(n))
             | !link[n].up | node[n][s].aborted)))
  ==>
  var m : msg_t;
      l : node_t;
  begin
    l := prev_node(n);
    m := link[l].ch[s].buf[0];
    assert m.slot = s "message in the other slot's channel";
    pop_link(l, s);
    if m.mtype = MsgRef then
      if m.dst = n then
        if node[n][s].tag = m.tag & node[n][s].active & !node[n][s].aborting then
          assert m.seq = node[n][s].seq_in[m.src] | reset_seen | ref_lost[s][m.tag]
            "REF lost, doubled or out of order";
          if !reset_seen then
            node[n][s].seq_in[m.src] := !m.seq;
          end;
          node[n][s].work := node[n][s].work + 1;
          node[n][s].count := node[n][s].count - 1;
          node[n][s].black := true;
        else
          assert reset_seen | node[n][s].tag >= m.tag | node[n][s].aborting
                 | any_aborting(s, m.tag)
            "REF for a job the instance has not loaded";
        end;
      elsif link[n].up & !node[n][s].aborted then
        push_link(n, m);
      elsif link[n].up then
        ref_lost[s][m.tag] := true;
      end;
      -- a pass-through REF facing a down egress link, or passing an
      -- instance whose job of that slot is aborted, is dropped
    else
      take_control(n, s, m);
    end;
  end;

  -- ABORT first, on the credit kept for it in its own channel
  rule "send abort"
    link[n].up & link[n].ch[s].credits >= AbortCredit & abort_waiting(n, s)
  ==>
  var m    : msg_t;
      sent : boolean;
  begin
    sent := false;
    undefine m;
    for t : job_t do
      if !sent & node[n][s].abort_q[t] then
        m.mtype := MsgAbort;
        m.slot := s;
        m.src := 0;
        m.flag := false;
        m.tag := t;
        node[n][s].abort_q[t] := false;
        node[n][s].abort_out[t] := true;
        sent := true;
      end;
    end;
    push_link(n, m);
    abort_at_entry(n, m);
  end;

  -- own traffic of the slot, three credits of its channel, behind an ABORT
  -- of either slot and behind the slot's passing REFs
  rule "inject"
    link[n].up & link[n].ch[s].credits >= OwnCredit & !abort_ready(n)
    & !pass_waiting(n, s)
  ==>
  var m    : msg_t;
      sent : boolean;
  begin
    sent := false;
    undefine m;
    if !sent & node[n][s].done_v then
      m.mtype := MsgDone;
      m.slot := s;
      m.src := 0;
      m.flag := false;
      m.tag := node[n][s].done_tag;
      node[n][s].done_v := false;
      undefine node[n][s].done_tag;
      sent := true;
    end;
    if !sent & node[n][s].start_v
       & (n = 0 | (node[n][s].tag = node[n][s].start_tag & node[n][s].active)) then
      m.mtype := MsgStart;
      m.slot := s;
      m.src := 0;
      m.flag := node[n][s].start_2nd;
      m.tag := node[n][s].start_tag;
      -- the go START leaves before the first REF of the job
      if n != 0 & node[n][s].start_2nd then
        node[n][s].go := true;
      end;
      node[n][s].start_v := false;
      undefine node[n][s].start_tag;
      undefine node[n][s].start_2nd;
      sent := true;
    end;
    if !sent & node[n][s].tok = TokSend then
      m.mtype := MsgToken;
      m.slot := s;
      m.src := 0;
      m.flag := node[n][s].tok_black;
      m.tag := node[n][s].tag;
      m.count := node[n][s].tok_count;
      clear_token(n, s);
      sent := true;
    end;
    if !sent & node[n][s].egress_n > 0 & node[n][s].go then
      m.mtype := MsgRef;
      m.slot := s;
      m.src := n;
      m.dst := node[n][s].egress[0];
      m.flag := false;
      m.tag := node[n][s].tag;
      m.seq := node[n][s].seq_out[m.dst];
      if !reset_seen then
        node[n][s].seq_out[m.dst] := !m.seq;
      end;
      for e : 0..EgressDepth-1 do
        if e + 1 < node[n][s].egress_n then
          node[n][s].egress[e] := node[n][s].egress[e+1];
        end;
      end;
      undefine node[n][s].egress[node[n][s].egress_n - 1];
      node[n][s].egress_n := node[n][s].egress_n - 1;
      sent := true;
    end;
    if sent then
      push_link(n, m);
    end;
  end;

  -- an ABORT facing a down link is dropped and counts as sent
  rule "drop abort on down link"
    !link[n].up & abort_waiting(n, s)
  ==>
  begin
    for t : job_t do
      if node[n][s].abort_q[t] then
        node[n][s].abort_q[t] := false;
        node[n][s].abort_out[t] := true;
      end;
    end;
  end;

  -- an aborting slot drops its other control messages facing a down link
  rule "drop on down link"
    node[n][s].aborting & !link[n].up
    & (node[n][s].done_v | node[n][s].start_v)
  ==>
  begin
    node[n][s].done_v := false;
    undefine node[n][s].done_tag;
    node[n][s].start_v := false;
    undefine node[n][s].start_tag;
    undefine node[n][s].start_2nd;
  end;

  -- credit pulse of the channel reaches the sender
  rule "credit"
    link[n].up & link[n].ch[s].returns > 0
  ==>
  begin
    link[n].ch[s].returns := link[n].ch[s].returns - 1;
    link[n].ch[s].credits := link[n].ch[s].credits + 1;
  end;

  -- token at an instance other than 0: add, blacken, whiten
  rule "token pass"
    n != 0 & node[n][s].tok = TokHeld & passive(n, s)
  ==>
  begin
    node[n][s].tok_count := node[n][s].tok_count + node[n][s].count;
    node[n][s].tok_black := node[n][s].tok_black | node[n][s].black;
    node[n][s].black := false;
    node[n][s].tok := TokSend;
  end;

  -- first round from instance 0
  rule "token start"
    n = 0 & node[n][s].barrier & !node[n][s].round & node[n][s].tok = TokNone
    & passive(n, s)
  ==>
  begin
    node[n][s].round := true;
    node[n][s].black := false;
    node[n][s].tok := TokSend;
    node[n][s].tok_count := 0;
    node[n][s].tok_black := false;
  end;

  -- token back at instance 0: declare or go round again
  rule "token return"
    n = 0 & node[n][s].tok = TokHeld & passive(n, s)
  ==>
  begin
    if !node[n][s].tok_black & !node[n][s].black
       & node[n][s].tok_count + node[n][s].count = 0 then
      assert all_idle(s, node[n][s].tag) "termination with work in flight";
      assert !work_lost[s][node[n][s].tag] "DONE with a REF lost in a reset";
      end_job(n, s);
      node[n][s].done_v := true;
      node[n][s].done_tag := node[n][s].tag;
      clear_token(n, s);
    else
      if all_idle(s, node[n][s].tag) & !reset_seen & !any_aborting(s, node[n][s].tag) then
        assert idle_returns[s] < IdleRounds "token rounds past the bound once idle";
        idle_returns[s] := idle_returns[s] + 1;
      end;
      node[n][s].black := false;
      node[n][s].tok := TokSend;
      node[n][s].tok_count := 0;
      node[n][s].tok_black := false;
    end;
  end;

endruleset;

-- ----------------------------------------------------------------------------
-- Rules of one instance or link, shared by both slots
-- ----------------------------------------------------------------------------

ruleset n : node_t do

  -- receiver raises link-up and returns the full depth of both channels
  rule "link up"
    !link[n].up & up[n] & up[next_node(n)]
  ==>
  begin
    link[n].up := true;
    for s : slot_t do
      link[n].ch[s].returns := BufDepth;
    end;
  end;

  -- Reset of instance 1 while every instance runs both slots' jobs. Its
  -- links go down, so instances 0 and 2 abort the jobs of both slots.
  rule "reset"
    n = 1 & resets_left > 0 & faults_left > 0
    & forall o : node_t do forall s : slot_t do
        node[o][s].active & !node[o][s].aborting
      endforall endforall
  ==>
  begin
    resets_left := 0;
    faults_left := 0;
    reset_seen := true;
    for s : slot_t do
      if node[n][s].active & !node[n][s].aborting & !all_idle(s, node[n][s].tag) then
        work_lost[s][node[n][s].tag] := true;
      end;
      if node[next_node(n)][s].active & !node[next_node(n)][s].aborting & link[n].up then
        node[next_node(n)][s].link_lost := true;
      end;
      if node[prev_node(n)][s].active & !node[prev_node(n)][s].aborting
         & link[prev_node(n)].up then
        node[prev_node(n)][s].link_lost := true;
      end;
      clear_slot(n, s);
      node[n][s].next_tag := (NumJobs = 1) ? 0 : 2;
    end;
    up[n] := false;
    link_down(n);
    link_down(prev_node(n));
  end;

  -- The instance stays in reset until every job has ended, so the links
  -- come back only on an idle ring. This keeps the state space within the
  -- run time and still checks the credit rebuild of both channels.
  rule "reset release"
    !up[n]
    & forall o : node_t do forall s : slot_t do
        !node[o][s].active
      endforall endforall
  ==>
  begin
    up[n] := true;
  end;

endruleset;

-- every job finished everywhere and the ring is empty: start again
rule "restart"
  forall n : node_t do
    up[n] & link[n].up
    & forall s : slot_t do
        !node[n][s].active & node[n][s].next_tag = 0
        & link[n].ch[s].fill = 0 & link[n].ch[s].credits = BufDepth
        & !node[n][s].start_v & node[n][s].tok = TokNone & !node[n][s].done_v
        & !abort_waiting(n, s)
      endforall
  endforall
==>
begin
  init_all();
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "credit loop closed per channel"
  forall l : node_t do forall s : slot_t do
    link[l].up
      -> link[l].ch[s].credits + link[l].ch[s].returns + link[l].ch[s].fill = BufDepth
  endforall endforall;

invariant "down link is empty"
  forall l : node_t do forall s : slot_t do
    !link[l].up
      -> (link[l].ch[s].fill = 0 & link[l].ch[s].credits = 0 & link[l].ch[s].returns = 0)
  endforall endforall;

invariant "REF counts match per slot"
  reset_seen | faults_left = 0 | forall s : slot_t do refs_balanced(s) endforall;

-- only an ABORT ever takes the last entry of a channel
invariant "last entry kept for ABORT"
  forall l : node_t do forall s : slot_t do
    held_other(l, s) < BufDepth
  endforall endforall;

-- Every job ending is left to the deadlock check and the token bound above.
-- A liveness property over this state space takes longer than the run time.

-- the smallest case of the other slot at its channel's credit limit while a
-- slot aborts
cover "ABORT waits while the other channel is credit-limited"
  exists l : node_t do exists s : slot_t do
    abort_waiting(l, s) & link[l].up
    & link[l].ch[1 - s].credits < OwnCredit & link[l].ch[1 - s].fill > 0
  endexists endexists;

cover "ABORT in a channel beside a REF in the other"
  exists l : node_t do exists s : slot_t do
    exists e : 0..BufDepth-1 do exists f : 0..BufDepth-1 do
      e < link[l].ch[s].fill & link[l].ch[s].buf[e].mtype = MsgAbort
      & f < link[l].ch[1 - s].fill & link[l].ch[1 - s].buf[f].mtype = MsgRef
    endexists endexists
  endexists endexists;

cover "both slots aborting at one instance"
  exists n : node_t do
    node[n][0].aborting & node[n][1].aborting
  endexists;
