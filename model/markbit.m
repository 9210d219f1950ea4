-- ============================================================================
-- markbit.m : two-slot mark-bit pipeline, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  SLOTS    : 2;
  SETS     : 1;   -- cache sets
  WAYS     : 2;   -- ways per set, WAYS / SLOTS of them per slot while split
  LPS      : 2;   -- bitmap lines per slot (set = line mod SETS)
  WPL      : 2;   -- RAM words per line, one read beat each
  GPW      : 1;   -- granules per RAM word
  MSHRS    : 2;
  POOL     : 2;
  PUSHQ    : 1;   -- push queue in front of the stack
  MARKS    : 2;   -- mark requests offered to the slot that runs on
  MARKS_AB : 1;   -- mark requests offered to the slot that may abort
  AB_SLOT  : 0;   -- the slot that may abort

  -- set to 0 to remove a fix; the victim compare alone fails nothing,
  -- because a victim holds stage 2 while stage 1 looks up again
  FIX_VICTIM_CMP  : 1;  -- stage 1 compared with the victim of stage 2
  FIX_ALLOC_CMP   : 1;  -- stage 1 compared with the line allocating in stage 2
  FIX_FORWARD     : 1;  -- stage 3 forwarded from the write in stage 4
  FIX_CLEAR_RULE  : 1;  -- a clear checks slot and lock in its own cycle
  FIX_SPLIT_ADMIT : 1;  -- admission counts the slot's own ways while split
  FIX_FILL_BLOCK  : 1;  -- stage 2 reads nothing with room or a first beat
  FIX_VICTIM_WAIT : 1;  -- a miss with a victim reads after the buffer's release

  LINES : SLOTS * LPS;
  HALF  : WAYS / SLOTS;
  GPL   : WPL * GPW;
  NG    : LINES * GPL;
  NLOC  : SETS * WAYS;

type
  slot_t  : 0 .. SLOTS - 1;
  set_t   : 0 .. SETS - 1;
  way_t   : 0 .. WAYS - 1;
  line_t  : 0 .. LINES - 1;
  gbit_t  : 0 .. GPL - 1;
  word_t  : 0 .. WPL - 1;
  wbit_t  : 0 .. GPW - 1;
  mshr_t  : 0 .. MSHRS - 1;
  pool_t  : 0 .. POOL - 1;
  ptr_t   : 0 .. NLOC;
  pushq_t : 0 .. PUSHQ;
  cnt_t   : 0 .. 8;

  word_data_t : array [wbit_t] of boolean;
  line_data_t : array [word_t] of word_data_t;
  word_has_t  : array [word_t] of boolean;

  op_kind_t : enum { OpMark, OpClear, OpFill, OpVictim, OpFlush };

  -- one pipeline stage register; a fill beat in stage 4 is an OpFill
  op_t : record
    valid  : boolean;
    kind   : op_kind_t;
    line   : line_t;
    gbit   : gbit_t;      -- requests
    replay : boolean;     -- requests
    pidx   : pool_t;      -- replays
    set    : set_t;
    way    : way_t;       -- hit way, fill way, victim way
    beat   : word_t;      -- victim and flush beats, fill beat in stage 4
    hit    : boolean;     -- stage 2 lookup result
    mhit   : boolean;     -- stage 2 MSHR match
    midx   : mshr_t;
    resv   : boolean;     -- write-back buffer reserved (flush)
    fslot  : slot_t;      -- slot of a flush
    data   : word_data_t; -- stages 3 and 4
    write  : boolean;     -- stage 4 writes the RAM
    fresh  : boolean;     -- stage 4 newly set mark
  end;

  -- MRead from the read pick until the last beat, MFill until the fill's
  -- pass through stage 2
  mshr_state_t : enum { MWaitWb, MReady, MRead, MFill, MDone };

  mshr_entry_t : record
    valid : boolean;
    line  : line_t;
    way   : way_t;
    state : mshr_state_t;
  end;

  mshr_table_t : array [mshr_t] of mshr_entry_t;

  pool_entry_t : record
    valid  : boolean;
    mshr   : mshr_t;
    gbit   : gbit_t;
    issued : boolean;
  end;

  pool_table_t : array [pool_t] of pool_entry_t;

  way_flags_t : array [set_t] of array [way_t] of boolean;
  way_lines_t : array [set_t] of array [way_t] of line_t;

  wb_state_t : enum { WbFree, WbReserved, WbFull };

  job_t : enum { JRun, JFlushWait, JFlush, JDone, JAbort, JEnded };

  walk_t : enum { FlIdle, FlStart, FlWalk, FlDrain };

var
  -- tag array; a line index names its slot
  tag_valid : way_flags_t;
  tag_line  : way_lines_t;
  dirty     : way_flags_t;
  locked    : way_flags_t;
  ram       : array [set_t] of array [way_t] of line_data_t;

  -- pipeline
  s1 : op_t;
  s2 : op_t;
  s3 : op_t;
  s4 : op_t;

  mshr : mshr_table_t;
  pool : pool_table_t;

  -- fill slot: the line between its first beat and its tag write
  room        : boolean;
  fill_held   : boolean;
  fill_full   : boolean;
  fill_issued : boolean;
  fill_mshr   : mshr_t;

  -- memory delivery register: the beat presented in this cycle
  del_valid : boolean;
  del_mshr  : mshr_t;
  del_beat  : word_t;
  del_data  : line_data_t;

  -- write-back buffer
  wb_state : wb_state_t;
  wb_line  : line_t;
  wb_data  : line_data_t;

  -- memory (each slot's bitmap) and its one outstanding write
  mem      : array [line_t] of line_data_t;
  mw_valid : boolean;
  mw_line  : line_t;
  mw_data  : line_data_t;

  pushq : pushq_t;

  -- input port, held until accepted
  in_valid : boolean;
  in_line  : line_t;
  in_gbit  : gbit_t;
  marks_left : array [slot_t] of 0 .. MARKS;

  -- jobs and the flush walker
  job        : array [slot_t] of job_t;
  walk       : walk_t;
  walk_slot  : slot_t;
  walk_ptr   : ptr_t;

  -- ghost state
  ghost       : array [line_t] of array [gbit_t] of boolean;
  ram_has     : array [set_t] of array [way_t] of word_has_t;
  ram_line    : array [set_t] of array [way_t] of line_t;
  outstanding : array [slot_t] of cnt_t;
  met_flush   : boolean;
  met_abort   : boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function SlotOf(l : line_t) : slot_t;
begin
  return l / LPS;
end;

function SetOf(l : line_t) : set_t;
begin
  return l % SETS;
end;

function WordOf(b : gbit_t) : word_t;
begin
  return b / GPW;
end;

function BitOf(b : gbit_t) : wbit_t;
begin
  return b % GPW;
end;

-- while split, slot s allocates only in its own half of the ways
function Allowed(w : way_t; s : slot_t; split : boolean) : boolean;
begin
  return !split | w / HALF = s;
end;

function Aborting(s : slot_t) : boolean;
begin
  return job[s] = JAbort;
end;

procedure ClearOp(var o : op_t);
begin
  undefine o;
  o.valid := false;
end;

function IsReq(o : op_t) : boolean;
begin
  return o.valid & (o.kind = OpMark | o.kind = OpClear);
end;

function IsExt(o : op_t) : boolean;
begin
  return IsReq(o) & !o.replay;
end;

function Writes(o : op_t) : boolean;
begin
  return o.valid & o.write;
end;

function FreeMshrs(t : mshr_table_t) : cnt_t;
var n : cnt_t;
begin
  n := 0;
  for m : mshr_t do
    if !t[m].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function FreePool(t : pool_table_t) : cnt_t;
var n : cnt_t;
begin
  n := 0;
  for p : pool_t do
    if !t[p].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function UnlockedWays(lk : way_flags_t; s : set_t; sl : slot_t; own : boolean) : cnt_t;
var n : cnt_t;
begin
  n := 0;
  for w : way_t do
    if !lk[s][w] & (!own | w / HALF = sl) then n := n + 1; endif;
  endfor;
  return n;
end;

function ReadsOpen(t : mshr_table_t) : boolean;
begin
  for m : mshr_t do
    if t[m].valid & t[m].state = MRead then return true; endif;
  endfor;
  return false;
end;

-- a set bit is held by memory, a write in flight, the write-back buffer,
-- a RAM word holding the line, or the write in stage 4
function Held(l : line_t; b : gbit_t) : boolean;
begin
  if mem[l][WordOf(b)][BitOf(b)] then return true; endif;
  if mw_valid & mw_line = l then
    if mw_data[WordOf(b)][BitOf(b)] then return true; endif;
  endif;
  if wb_state != WbFree & wb_line = l then
    if !isundefined(wb_data[WordOf(b)][BitOf(b)]) then
      if wb_data[WordOf(b)][BitOf(b)] then return true; endif;
    endif;
  endif;
  for s : set_t do
    for w : way_t do
      if ram_has[s][w][WordOf(b)] & ram_line[s][w] = l then
        if ram[s][w][WordOf(b)][BitOf(b)] then return true; endif;
      endif;
    endfor;
  endfor;
  if IsReq(s4) & s4.write & s4.line = l & WordOf(s4.gbit) = WordOf(b) then
    if s4.data[BitOf(b)] then return true; endif;
  endif;
  return false;
end;

-- nothing of slot s is left in the unit
function SlotEmpty(s : slot_t) : boolean;
begin
  for m : mshr_t do
    if mshr[m].valid & SlotOf(mshr[m].line) = s then return false; endif;
  endfor;
  if wb_state != WbFree & SlotOf(wb_line) = s then return false; endif;
  if s1.valid & s1.kind != OpFlush & SlotOf(s1.line) = s then return false; endif;
  if s1.valid & s1.kind = OpFlush & s1.fslot = s then return false; endif;
  if s2.valid & s2.kind = OpFlush & s2.fslot = s then return false; endif;
  if s2.valid & s2.kind != OpFlush & SlotOf(s2.line) = s then return false; endif;
  if s3.valid & SlotOf(s3.line) = s then return false; endif;
  if s4.valid & SlotOf(s4.line) = s then return false; endif;
  if del_valid & SlotOf(mshr[del_mshr].line) = s then return false; endif;
  for st : set_t do
    for w : way_t do
      if tag_valid[st][w] & SlotOf(tag_line[st][w]) = s then return false; endif;
    endfor;
  endfor;
  return true;
end;

-- slot s has no MSHR and no request or result in the pipeline
function Drained(s : slot_t) : boolean;
begin
  for m : mshr_t do
    if mshr[m].valid & SlotOf(mshr[m].line) = s then return false; endif;
  endfor;
  if IsReq(s1) & SlotOf(s1.line) = s then return false; endif;
  if IsReq(s2) & SlotOf(s2.line) = s then return false; endif;
  if s3.valid & SlotOf(s3.line) = s then return false; endif;
  if s4.valid & SlotOf(s4.line) = s then return false; endif;
  return true;
end;

-- no write-back of slot s between its victim choice and the memory unit
function WbIdle(s : slot_t) : boolean;
begin
  if wb_state != WbFree & SlotOf(wb_line) = s then return false; endif;
  if Aborting(s) then
    for m : mshr_t do
      if mshr[m].valid & SlotOf(mshr[m].line) = s then return false; endif;
    endfor;
  endif;
  if s1.valid & s1.kind = OpFlush & s1.fslot = s then return false; endif;
  if s2.valid & s2.kind = OpFlush & s2.fslot = s then return false; endif;
  if s2.valid & s2.kind = OpVictim & SlotOf(s2.line) = s then return false; endif;
  return true;
end;

-- a replay leaves the pool, and the last one of an MSHR frees it
procedure RetireReplay(pidx : pool_t; var ev_free : boolean; var ev_free_mshr : mshr_t);
var
  m      : mshr_t;
  others : boolean;
begin
  m := pool[pidx].mshr;
  pool[pidx].valid := false;
  undefine pool[pidx].mshr;
  undefine pool[pidx].gbit;
  undefine pool[pidx].issued;
  others := false;
  for i : pool_t do
    if pool[i].valid & pool[i].mshr = m then others := true; endif;
  endfor;
  if !others then
    locked[SetOf(mshr[m].line)][mshr[m].way] := false;
    undefine mshr[m];
    mshr[m].valid := false;
    ev_free := true;
    ev_free_mshr := m;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Stage 1 lookup against the tag flops and MSHRs
-- ----------------------------------------------------------------------------

procedure Lookup(var o : op_t);
var s : set_t;
begin
  s := SetOf(o.line);
  o.set := s;
  o.hit := false;
  o.mhit := false;
  for w : way_t do
    if tag_valid[s][w] & tag_line[s][w] = o.line then
      o.hit := true;
      o.way := w;
    endif;
  endfor;
  for m : mshr_t do
    if mshr[m].valid & mshr[m].line = o.line then
      o.mhit := true;
      o.midx := m;
    endif;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle
-- ----------------------------------------------------------------------------

-- Every decision reads the flops as they stood at the start of the cycle:
-- the stage registers o1 to o4 and the copies ending in 0. The live
-- variables take the updates.
procedure Cycle(req : 0 .. NG; mem_pick : 0 .. MSHRS; mem_wr_done : boolean;
                stack_ready : boolean; split : boolean);
var
  o1 : op_t;
  o2 : op_t;
  o3 : op_t;
  o4 : op_t;
  n  : op_t;
  s1_next : op_t;
  s2_next : op_t;
  s3_next : op_t;
  s4_next : op_t;
  s2_done : boolean;
  -- flops at the start of the cycle
  mshr0        : mshr_table_t;
  pool0        : pool_table_t;
  locked0      : way_flags_t;
  valid0       : way_flags_t;
  dirty0       : way_flags_t;
  lines0       : way_lines_t;
  wb_state0    : wb_state_t;
  room0        : boolean;
  fill_held0   : boolean;
  fill_full0   : boolean;
  fill_issued0 : boolean;
  fill_mshr0   : mshr_t;
  -- stage 2 events seen by stage 1
  ev_alloc      : boolean;
  ev_alloc_line : line_t;
  ev_alloc_mshr : mshr_t;
  ev_inval      : boolean;
  ev_inval_set  : set_t;
  ev_inval_way  : way_t;
  ev_fill       : boolean;
  ev_fill_line  : line_t;
  ev_fill_way   : way_t;
  ev_free       : boolean;
  ev_free_mshr  : mshr_t;
  -- the returned beat of this cycle
  rsp_fire   : boolean;
  rsp_first  : boolean;
  fill_cut   : boolean;
  fill_block : boolean;
  room_yield : boolean;
  held_next  : boolean;
  beat_op    : op_t;
  -- the abort clear decided on this cycle's flops
  clr_valid : way_flags_t;
  found   : boolean;
  stepped : boolean;
  m       : mshr_t;
  p       : pool_t;
  vw      : way_t;
  bit     : boolean;
  credit  : 0 .. 8;
  ext     : 0 .. 2;
  same    : 0 .. 2;
  own     : 0 .. 2;
  s1_free : boolean;
  fs      : set_t;
  fw      : way_t;
  sl      : slot_t;
begin
  o1 := s1;
  o2 := s2;
  o3 := s3;
  o4 := s4;
  mshr0 := mshr;
  pool0 := pool;
  locked0 := locked;
  valid0 := tag_valid;
  dirty0 := dirty;
  lines0 := tag_line;
  wb_state0 := wb_state;
  room0 := room;
  fill_held0 := fill_held;
  fill_full0 := fill_full;
  fill_issued0 := fill_issued;
  if isundefined(fill_mshr) then
    undefine fill_mshr0;
  else
    fill_mshr0 := fill_mshr;
  endif;
  ClearOp(s2_next);
  ClearOp(s3_next);
  ClearOp(s4_next);
  ClearOp(beat_op);
  ev_alloc := false;
  ev_inval := false;
  ev_fill := false;
  ev_free := false;
  undefine ev_alloc_line;
  undefine ev_alloc_mshr;
  undefine ev_inval_set;
  undefine ev_inval_way;
  undefine ev_fill_line;
  undefine ev_fill_way;
  undefine ev_free_mshr;
  rsp_fire := false;
  rsp_first := false;
  fill_cut := false;
  room_yield := false;

  -- ---- abort clear of this cycle
  for st : set_t do
    for w : way_t do
      clr_valid[st][w] := valid0[st][w] & Aborting(SlotOf(lines0[st][w]));
      if FIX_CLEAR_RULE = 1 & locked0[st][w] then
        clr_valid[st][w] := false;
      endif;
    endfor;
  endfor;

  -- an aborting slot's new requests leave stages 1 and 2; its replays go
  -- on to stage 2 and retire there without a read
  if IsExt(o1) & Aborting(SlotOf(o1.line)) then ClearOp(o1); endif;
  if IsExt(o2) & Aborting(SlotOf(o2.line)) then ClearOp(o2); endif;

  if IsReq(o1) then
    Lookup(o1);
  endif;

  -- ---- MSHRs held behind a write-back wake once the buffer is free
  if wb_state0 = WbFree then
    for i : mshr_t do
      if mshr0[i].valid & mshr0[i].state = MWaitWb then
        mshr[i].state := MReady;
      endif;
    endfor;
  endif;

  -- ---- returned beat
  -- A kept beat goes straight to stage 4. A beat of an aborting slot is
  -- dropped, and a line cut off after its first beat frees the fill slot.
  if del_valid then
    m := del_mshr;
    if !Aborting(SlotOf(mshr0[m].line)) then
      assert mshr0[m].valid & mshr0[m].state = MRead "beat for an MSHR without a read";
      rsp_fire := true;
      if del_beat = 0 then
        assert !fill_held0 "a line arrived before the line ahead wrote its tags";
        rsp_first := true;
      else
        assert fill_held0 & fill_mshr0 = m "second beat without its first";
      endif;
      beat_op.valid := true;
      beat_op.kind := OpFill;
      beat_op.line := mshr0[m].line;
      beat_op.set := SetOf(mshr0[m].line);
      beat_op.way := mshr0[m].way;
      beat_op.midx := m;
      beat_op.beat := del_beat;
      beat_op.data := del_data[del_beat];
      beat_op.write := true;
      fill_mshr := m;
      if del_beat = WPL - 1 then
        mshr[m].state := MFill;
        fill_full := true;
      endif;
    elsif del_beat = WPL - 1 then
      mshr[m].state := MDone;
      if fill_held0 & !fill_full0 & fill_mshr0 = m then
        fill_cut := true;
      endif;
    endif;
    if del_beat < WPL - 1 then
      del_beat := del_beat + 1;
    else
      del_valid := false;
      undefine del_mshr;
      undefine del_beat;
      undefine del_data;
    endif;
  endif;

  fill_block := FIX_FILL_BLOCK = 1 & (room0 | rsp_first);

  -- ---- stage 4: RAM write, dirty, write-back buffer, push
  if o4.valid then
    if o4.write then
      ram[o4.set][o4.way][o4.beat] := o4.data;
      if o4.kind = OpFill then
        assert !(o2.valid & (o2.kind = OpVictim | (o2.kind = OpFlush & o2.resv))
                 & o2.set = o4.set & o2.way = o4.way)
          "a fill beat overwrote a word that its victim has not read";
        if isundefined(ram_line[o4.set][o4.way]) | ram_line[o4.set][o4.way] != o4.line then
          for d : word_t do
            ram_has[o4.set][o4.way][d] := false;
          endfor;
        endif;
        ram_has[o4.set][o4.way][o4.beat] := true;
        ram_line[o4.set][o4.way] := o4.line;
      elsif !Aborting(SlotOf(o4.line)) then
        assert ram_has[o4.set][o4.way][o4.beat] & ram_line[o4.set][o4.way] = o4.line
          "a request wrote a way of another line";
        dirty[o4.set][o4.way] := true;
      endif;
    endif;
    if o4.kind = OpMark & o4.fresh & !Aborting(SlotOf(o4.line)) then
      assert pushq < PUSHQ "push queue overflow";
      pushq := pushq + 1;
    endif;
    if o4.kind = OpVictim | o4.kind = OpFlush then
      assert wb_state = WbReserved "victim without a reserved buffer";
      wb_data[o4.beat] := o4.data;
      if o4.beat = WPL - 1 then
        if dirty0[o4.set][o4.way] & !Aborting(SlotOf(o4.line)) then
          wb_state := WbFull;
        else
          wb_state := WbFree;
          undefine wb_line;
          undefine wb_data;
        endif;
        dirty[o4.set][o4.way] := false;
      endif;
    endif;
  endif;

  -- ---- stage 3: test and modify, forwarding from stage 4
  if o3.valid then
    n := o3;
    if FIX_FORWARD = 1 & Writes(o4) & o4.set = o3.set & o4.way = o3.way & o4.beat = o3.beat then
      n.data := o4.data;
    endif;
    n.write := false;
    n.fresh := false;
    if n.kind = OpMark | n.kind = OpClear then
      bit := n.data[BitOf(n.gbit)];
      sl := SlotOf(n.line);
      if !Aborting(sl) then
        assert bit = ghost[n.line][n.gbit] "stage 3 read a stale mark bit";
      endif;
      if n.kind = OpMark then
        if !bit then
          n.data[BitOf(n.gbit)] := true;
          n.write := true;
          n.fresh := true;
          ghost[n.line][n.gbit] := true;
        endif;
      else
        if bit then
          n.data[BitOf(n.gbit)] := false;
          n.write := true;
          ghost[n.line][n.gbit] := false;
        endif;
      endif;
      if !Aborting(sl) then
        assert outstanding[sl] > 0 "result without a request";
        outstanding[sl] := outstanding[sl] - 1;
      endif;
    endif;
    s4_next := n;
  endif;
  if rsp_fire then
    assert !o3.valid "a fill beat met an operation in stage 3";
    s4_next := beat_op;
  endif;

  -- ---- stage 2: hit, join, allocate, victim and flush beats, fill tags
  s2_done := true;
  if o2.valid then
    credit := pushq;
    if o3.valid & o3.kind = OpMark then credit := credit + 1; endif;
    if o4.valid & o4.kind = OpMark then credit := credit + 1; endif;

    if IsReq(o2) & o2.replay & Aborting(SlotOf(o2.line)) then
      RetireReplay(o2.pidx, ev_free, ev_free_mshr);

    elsif IsReq(o2) & o2.hit then
      room_yield := room0;
      if Writes(o4) | fill_block | credit + 1 > PUSHQ then
        s2_done := false;
      else
        n := o2;
        n.beat := WordOf(o2.gbit);
        n.data := ram[o2.set][o2.way][n.beat];
        assert valid0[o2.set][o2.way] & lines0[o2.set][o2.way] = o2.line
          "a request took another line's way";
        s3_next := n;
        if o2.replay then
          RetireReplay(o2.pidx, ev_free, ev_free_mshr);
        endif;
      endif;

    elsif IsReq(o2) & o2.mhit then
      assert !o2.replay "replay missed";
      assert mshr0[o2.midx].valid & mshr0[o2.midx].state != MDone "join after the fill";
      assert mshr0[o2.midx].line = o2.line "a request joined another line's MSHR";
      found := false;
      for i : pool_t do
        if !found & !pool[i].valid then
          found := true;
          p := i;
        endif;
      endfor;
      assert found "pool full at join";
      pool[p].valid := true;
      pool[p].mshr := o2.midx;
      pool[p].gbit := o2.gbit;
      pool[p].issued := false;

    elsif IsReq(o2) then
      assert !o2.replay "replay missed";
      sl := SlotOf(o2.line);
      -- victim: an invalid unlocked way of the slot's own ways first, then
      -- the lowest unlocked one of them; a request admitted before the split
      -- rose may find its own ways locked and takes any unlocked way
      found := false;
      for i : way_t do
        if !found & !locked0[o2.set][i] & !valid0[o2.set][i] & Allowed(i, sl, split) then
          found := true;
          vw := i;
        endif;
      endfor;
      for i : way_t do
        if !found & !locked0[o2.set][i] & Allowed(i, sl, split) then
          found := true;
          vw := i;
        endif;
      endfor;
      for i : way_t do
        if !found & !locked0[o2.set][i] then
          found := true;
          vw := i;
        endif;
      endfor;
      assert found "no unlocked way at allocation";
      if valid0[o2.set][vw] & wb_state0 != WbFree then
        s2_done := false;
      else
        found := false;
        for i : mshr_t do
          if !found & !mshr[i].valid then
            found := true;
            m := i;
          endif;
        endfor;
        assert found "no MSHR at allocation";
        found := false;
        for i : pool_t do
          if !found & !pool[i].valid then
            found := true;
            p := i;
          endif;
        endfor;
        assert found "pool full at allocation";
        if job[1 - sl] = JFlush | clr_valid[o2.set][vw] then
          met_flush := met_flush | job[1 - sl] = JFlush;
          met_abort := met_abort | clr_valid[o2.set][vw];
        endif;
        mshr[m].valid := true;
        mshr[m].line := o2.line;
        mshr[m].way := vw;
        if wb_state0 != WbFree | (FIX_VICTIM_WAIT = 1 & valid0[o2.set][vw]) then
          mshr[m].state := MWaitWb;
        else
          mshr[m].state := MReady;
        endif;
        pool[p].valid := true;
        pool[p].mshr := m;
        pool[p].gbit := o2.gbit;
        pool[p].issued := false;
        locked[o2.set][vw] := true;
        ev_alloc := true;
        ev_alloc_line := o2.line;
        ev_alloc_mshr := m;
        -- the victim choice wins over a clear of the same way
        if FIX_CLEAR_RULE = 1 then
          clr_valid[o2.set][vw] := false;
        endif;
        if valid0[o2.set][vw] then
          -- every victim, clean or dirty, goes down the pipeline
          ClearOp(n);
          n.valid := true;
          n.kind := OpVictim;
          n.line := lines0[o2.set][vw];
          n.set := o2.set;
          n.way := vw;
          n.beat := 0;
          n.resv := true;
          tag_valid[o2.set][vw] := false;
          undefine tag_line[o2.set][vw];
          wb_state := WbReserved;
          wb_line := n.line;
          ev_inval := true;
          ev_inval_set := o2.set;
          ev_inval_way := vw;
          s2_next := n;
          s2_done := false;
        endif;
      endif;

    elsif o2.kind = OpFill then
      -- one pass: write the tag and mark the MSHR done
      assert locked0[o2.set][o2.way] & !valid0[o2.set][o2.way] "fill of an unlocked way";
      assert fill_held0 & !rsp_fire "fill pass without its line";
      assert mshr0[o2.midx].state = MFill "fill pass twice";
      tag_valid[o2.set][o2.way] := true;
      tag_line[o2.set][o2.way] := o2.line;
      mshr[o2.midx].state := MDone;
      fill_full := false;
      fill_issued := false;
      ev_fill := true;
      ev_fill_line := o2.line;
      ev_fill_way := o2.way;

    elsif o2.kind = OpFlush & !o2.resv & !isundefined(o2.line) & FIX_CLEAR_RULE = 1
          & !(valid0[o2.set][o2.way] & !locked0[o2.set][o2.way]
              & SlotOf(lines0[o2.set][o2.way]) = o2.fslot & dirty0[o2.set][o2.way]) then
      -- the way was taken or cleared since the walker chose it
      room_yield := room0;

    elsif o2.kind = OpFlush & !o2.resv & isundefined(o2.line) then
      room_yield := room0;

    elsif o2.kind = OpVictim | o2.kind = OpFlush then
      room_yield := room0;
      if !o2.resv & wb_state0 != WbFree then
        s2_done := false;
      elsif Writes(o4) | fill_block then
        s2_done := false;
      else
        n := o2;
        if !o2.resv then
          -- the flush clears the way as it takes it
          wb_state := WbReserved;
          wb_line := o2.line;
          n.resv := true;
          tag_valid[o2.set][o2.way] := false;
          undefine tag_line[o2.set][o2.way];
          if FIX_CLEAR_RULE = 0 then
            locked[o2.set][o2.way] := false;
          endif;
        endif;
        n.data := ram[o2.set][o2.way][o2.beat];
        s3_next := n;
        if o2.beat < WPL - 1 then
          n.beat := o2.beat + 1;
          undefine n.data;
          s2_next := n;
          s2_done := false;
        endif;
      endif;
    endif;

    if !s2_done & !s2_next.valid then
      s2_next := o2;
    endif;
  endif;

  -- ---- stage 1 to stage 2, with the stage 2 events of this cycle
  s1_free := true;
  ClearOp(s1_next);
  if o1.valid then
    if s2_done then
      n := o1;
      if IsReq(n) then
        if FIX_ALLOC_CMP = 1 & ev_alloc & n.line = ev_alloc_line then
          n.mhit := true;
          n.midx := ev_alloc_mshr;
        endif;
        if FIX_VICTIM_CMP = 1 & ev_inval & n.hit & n.set = ev_inval_set & n.way = ev_inval_way then
          n.hit := false;
          undefine n.way;
        endif;
        if ev_fill & n.line = ev_fill_line then
          n.hit := true;
          n.way := ev_fill_way;
        endif;
        if ev_free & n.mhit & n.midx = ev_free_mshr then
          n.mhit := false;
          undefine n.midx;
        endif;
        if !n.hit then undefine n.way; endif;
        if !n.mhit then undefine n.midx; endif;
        if n.replay & !n.hit & !Aborting(SlotOf(n.line)) then
          error "replay lookup missed";
        endif;
      elsif n.kind = OpFlush then
        if valid0[n.set][n.way] then
          n.line := lines0[n.set][n.way];
        else
          undefine n.line;
        endif;
      endif;
      s2_next := n;
    else
      s1_free := false;
      s1_next := o1;
    endif;
  endif;

  -- ---- stage 0: fill, replay, flush walk, input
  found := false;
  stepped := false;
  if s1_free & fill_full0 & !fill_issued0 then
    found := true;
    ClearOp(n);
    n.valid := true;
    n.kind := OpFill;
    n.line := mshr0[fill_mshr0].line;
    n.set := SetOf(mshr0[fill_mshr0].line);
    n.way := mshr0[fill_mshr0].way;
    n.midx := fill_mshr0;
    fill_issued := true;
    s1_next := n;
  endif;
  if s1_free & !found then
    for i : pool_t do
      if !found & pool0[i].valid & !pool0[i].issued then
        if mshr0[pool0[i].mshr].state = MDone then
          found := true;
          ClearOp(n);
          n.valid := true;
          n.kind := OpMark;
          n.line := mshr0[pool0[i].mshr].line;
          n.gbit := pool0[i].gbit;
          n.replay := true;
          n.pidx := i;
          pool[i].issued := true;
          s1_next := n;
        endif;
      endif;
    endfor;
  endif;
  -- the walk steps past a clean way even while stage 0 is taken
  if walk = FlWalk & walk_ptr < NLOC then
    fs := walk_ptr / WAYS;
    fw := walk_ptr % WAYS;
    if valid0[fs][fw] & dirty0[fs][fw] & SlotOf(lines0[fs][fw]) = walk_slot then
      if s1_free & !found then
        found := true;
        stepped := true;
        ClearOp(n);
        n.valid := true;
        n.kind := OpFlush;
        n.set := fs;
        n.way := fw;
        n.beat := 0;
        n.resv := false;
        n.fslot := walk_slot;
        s1_next := n;
      endif;
    else
      stepped := true;
    endif;
    if stepped then
      walk_ptr := walk_ptr + 1;
    endif;
  endif;
  if s1_free & !found & in_valid & !Aborting(SlotOf(in_line)) then
    -- reserve for every request ahead that may still allocate
    sl := SlotOf(in_line);
    ext := 0;
    if IsExt(s1) then ext := ext + 1; endif;
    if IsExt(s2) then ext := ext + 1; endif;
    same := 0;
    own := 0;
    if IsExt(s1) & SetOf(s1.line) = SetOf(in_line) then
      same := same + 1;
      if SlotOf(s1.line) = sl then own := own + 1; endif;
    endif;
    if IsExt(s2) & SetOf(s2.line) = SetOf(in_line) then
      same := same + 1;
      if SlotOf(s2.line) = sl then own := own + 1; endif;
    endif;
    if FreeMshrs(mshr0) >= 1 + ext & FreePool(pool0) >= 1 + ext
       & UnlockedWays(locked0, SetOf(in_line), sl, false) >= 1 + same
       & (FIX_SPLIT_ADMIT = 0 | !split
          | UnlockedWays(locked0, SetOf(in_line), sl, true) >= 1 + own) then
      found := true;
      ClearOp(n);
      n.valid := true;
      n.kind := OpMark;
      n.line := in_line;
      n.gbit := in_gbit;
      n.replay := false;
      in_valid := false;
      undefine in_line;
      undefine in_gbit;
      outstanding[sl] := outstanding[sl] + 1;
      s1_next := n;
    endif;
  endif;

  s1 := s1_next;
  s2 := s2_next;
  s3 := s3_next;
  s4 := s4_next;

  -- ---- abort clear: lines, input, MSHRs and the write-back buffer
  for st : set_t do
    for w : way_t do
      if clr_valid[st][w] then
        tag_valid[st][w] := false;
        undefine tag_line[st][w];
        dirty[st][w] := false;
        if FIX_CLEAR_RULE = 0 then
          locked[st][w] := false;
        endif;
      endif;
    endfor;
  endfor;
  if in_valid then
    if Aborting(SlotOf(in_line)) then
      in_valid := false;
      undefine in_line;
      undefine in_gbit;
    endif;
  endif;
  -- an aborting slot's MSHRs that wait to read go to done without a fill,
  -- and their replays then retire
  for i : mshr_t do
    if mshr0[i].valid & mshr[i].valid then
      if Aborting(SlotOf(mshr0[i].line))
         & (mshr0[i].state = MWaitWb | mshr0[i].state = MReady) then
        mshr[i].state := MDone;
      endif;
    endif;
  endfor;
  if wb_state0 = WbFull & wb_state = WbFull then
    if Aborting(SlotOf(wb_line)) then
      wb_state := WbFree;
      undefine wb_line;
      undefine wb_data;
    endif;
  endif;

  -- ---- memory: write hand-over and completion, read pick, line start
  if mem_wr_done & mw_valid then
    mem[mw_line] := mw_data;
    mw_valid := false;
    undefine mw_line;
    undefine mw_data;
  endif;
  if wb_state0 = WbFull & wb_state = WbFull & !mw_valid then
    mw_valid := true;
    mw_line := wb_line;
    mw_data := wb_data;
    wb_state := WbFree;
    undefine wb_line;
    undefine wb_data;
  endif;
  found := false;
  for i : mshr_t do
    if !found & mshr0[i].valid & mshr0[i].state = MReady then
      if !Aborting(SlotOf(mshr0[i].line)) then
        found := true;
        mshr[i].state := MRead;
      endif;
    endif;
  endfor;
  -- a line starts on room, or without it for an aborting slot, and its
  -- beats follow in the next two cycles
  if mem_pick < MSHRS then
    del_valid := true;
    del_mshr := mem_pick;
    del_beat := 0;
    if Aborting(SlotOf(mshr0[mem_pick].line)) then
      undefine del_data;
    else
      del_data := mem[mshr0[mem_pick].line];
    endif;
  endif;

  -- ---- room flop
  held_next := (fill_held0 & !ev_fill & !fill_cut) | rsp_first;
  room := !held_next & ReadsOpen(mshr0) & !(room0 & room_yield);
  fill_held := held_next;
  if !fill_held & !fill_full then
    undefine fill_mshr;
  endif;

  -- ---- stack drain
  if stack_ready & pushq > 0 then
    pushq := pushq - 1;
  endif;

  -- ---- jobs: DONE once every request has its result, then the walk
  for s : slot_t do
    if job[s] = JRun & marks_left[s] = 0 & outstanding[s] = 0 then
      if !(in_valid & SlotOf(in_line) = s) then
        job[s] := JFlushWait;
      endif;
    endif;
    if job[s] = JAbort & SlotEmpty(s) then
      job[s] := JEnded;
    endif;
  endfor;
  if walk != FlIdle & job[walk_slot] != JFlush then
    -- an abort stops the walk of its slot
    walk := FlIdle;
    walk_ptr := 0;
    undefine walk_slot;
  elsif walk = FlStart & Drained(walk_slot) then
    walk := FlWalk;
  elsif walk = FlWalk & walk_ptr = NLOC then
    walk := FlDrain;
  elsif walk = FlDrain & WbIdle(walk_slot) then
    job[walk_slot] := JDone;
    walk := FlIdle;
    walk_ptr := 0;
    undefine walk_slot;
  elsif walk = FlIdle then
    found := false;
    for s : slot_t do
      if !found & job[s] = JFlushWait then
        found := true;
        job[s] := JFlush;
        walk := FlStart;
        walk_slot := s;
        walk_ptr := 0;
      endif;
    endfor;
  endif;

  -- ---- next input request
  if !in_valid & req > 0 then
    sl := SlotOf((req - 1) / GPL);
    if marks_left[sl] > 0 & job[sl] = JRun then
      in_valid := true;
      in_line := (req - 1) / GPL;
      in_gbit := (req - 1) % GPL;
      marks_left[sl] := marks_left[sl] - 1;
    endif;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Start state and rules
-- ----------------------------------------------------------------------------

procedure Reset();
begin
  for s : set_t do
    for w : way_t do
      tag_valid[s][w] := false;
      undefine tag_line[s][w];
      dirty[s][w] := false;
      locked[s][w] := false;
      for d : word_t do
        for b : wbit_t do
          ram[s][w][d][b] := false;
        endfor;
        ram_has[s][w][d] := false;
      endfor;
      undefine ram_line[s][w];
    endfor;
  endfor;
  ClearOp(s1);
  ClearOp(s2);
  ClearOp(s3);
  ClearOp(s4);
  for m : mshr_t do
    undefine mshr[m];
    mshr[m].valid := false;
  endfor;
  for p : pool_t do
    undefine pool[p];
    pool[p].valid := false;
  endfor;
  room := false;
  fill_held := false;
  fill_full := false;
  fill_issued := false;
  undefine fill_mshr;
  del_valid := false;
  undefine del_mshr;
  undefine del_beat;
  undefine del_data;
  wb_state := WbFree;
  undefine wb_line;
  undefine wb_data;
  for l : line_t do
    for d : word_t do
      for b : wbit_t do
        mem[l][d][b] := false;
      endfor;
    endfor;
    for g : gbit_t do
      ghost[l][g] := false;
    endfor;
  endfor;
  mw_valid := false;
  undefine mw_line;
  undefine mw_data;
  pushq := 0;
  in_valid := false;
  undefine in_line;
  undefine in_gbit;
  for s : slot_t do
    if s = AB_SLOT then marks_left[s] := MARKS_AB; else marks_left[s] := MARKS; endif;
    job[s] := JRun;
    outstanding[s] := 0;
  endfor;
  walk := FlIdle;
  undefine walk_slot;
  walk_ptr := 0;
  met_flush := false;
  met_abort := false;
end;

function Ended(s : slot_t) : boolean;
begin
  return job[s] = JDone | job[s] = JEnded;
end;

-- the memory may start a line of an open read on room, and a line of an
-- aborting slot at any time, but never in the cycle of a first beat
function CanStart(m : mshr_t) : boolean;
begin
  if !mshr[m].valid | mshr[m].state != MRead then return false; endif;
  if del_valid & del_beat = 0 then return false; endif;
  if Aborting(SlotOf(mshr[m].line)) then return true; endif;
  -- a read waits behind a write of its line handed to the memory unit
  return room & !(mw_valid & mw_line = mshr[m].line);
end;

startstate "reset"
begin
  Reset();
end;

ruleset req : 0 .. NG; mem_pick : 0 .. MSHRS; mem_wr_done : boolean;
        stack_ready : boolean; split : boolean do
  -- choices that change nothing are left out to keep the rule count down,
  -- and the stack takes every push at once
  rule "cycle"
    (!(Ended(0) & Ended(1)) | mw_valid)
    & (req = 0 | (!in_valid & marks_left[SlotOf((req - 1) / GPL)] > 0
                  & job[SlotOf((req - 1) / GPL)] = JRun))
    & (mem_pick = MSHRS | CanStart(mem_pick))
    & (!mem_wr_done | mw_valid)
    & (stack_ready = (pushq > 0))
  ==>
  begin
    Cycle(req, mem_pick, mem_wr_done, stack_ready, split);
  end;
endruleset;

-- the abort of one slot, held until that slot has nothing left in the unit
rule "abort"
  job[AB_SLOT] = JRun | job[AB_SLOT] = JFlushWait | job[AB_SLOT] = JFlush
==>
begin
  job[AB_SLOT] := JAbort;
end;

-- both jobs over and memory quiet: start over, so a stuck state is a deadlock
rule "next jobs"
  Ended(0) & Ended(1) & !mw_valid
==>
begin
  Reset();
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "no set bit lost in a slot that is not aborting"
  forall l : line_t do
    forall b : gbit_t do
      (ghost[l][b] & !Aborting(SlotOf(l)) & job[SlotOf(l)] != JEnded) -> Held(l, b)
    endforall
  endforall;

invariant "memory holds every mark of a finished slot"
  forall s : slot_t do
    (job[s] = JDone & !(mw_valid & SlotOf(mw_line) = s)) ->
      forall l : line_t do
        forall b : gbit_t do
          SlotOf(l) = s -> mem[l][WordOf(b)][BitOf(b)] = ghost[l][b]
        endforall
      endforall
  endforall;

invariant "every request answered at DONE"
  forall s : slot_t do
    job[s] = JDone -> outstanding[s] = 0
  endforall;

invariant "a finished slot keeps no dirty line"
  forall s : slot_t do
    job[s] = JDone ->
      forall st : set_t do
        forall w : way_t do
          !(tag_valid[st][w] & dirty[st][w] & SlotOf(tag_line[st][w]) = s)
        endforall
      endforall
  endforall;

invariant "an MSHR holds a locked way"
  forall m : mshr_t do
    mshr[m].valid -> locked[SetOf(mshr[m].line)][mshr[m].way]
  endforall;

invariant "an invalid line is never dirty outside its eviction"
  forall s : set_t do
    forall w : way_t do
      (!tag_valid[s][w] & dirty[s][w]) ->
        (wb_state = WbReserved | exists m : mshr_t do
           mshr[m].valid & SetOf(mshr[m].line) = s & mshr[m].way = w endexists)
    endforall
  endforall;

invariant "the fill slot names a read or a filled MSHR"
  (fill_held | fill_full) ->
    (mshr[fill_mshr].valid & (mshr[fill_mshr].state = MRead | mshr[fill_mshr].state = MFill
                              | (mshr[fill_mshr].state = MDone & Aborting(SlotOf(mshr[fill_mshr].line)))));

invariant "no room while a line waits for its tags"
  fill_held -> !room;

cover "a flush meets an allocation of the other slot"
  met_flush;

cover "an abort clear meets a victim choice of the other slot"
  met_abort;

cover "a dirty line of one slot is written back"
  mw_valid & SlotOf(mw_line) = 0;

cover "a dirty line of the other slot is written back"
  mw_valid & SlotOf(mw_line) = 1;

cover "an aborting slot is emptied"
  job[AB_SLOT] = JEnded;

cover "a flush finishes while the other slot runs"
  (job[0] = JDone & job[1] = JRun) | (job[1] = JDone & job[0] = JRun);

cover "a hit waits in stage 2 on room"
  room & IsReq(s2) & s2.hit;

cover "a fill beat is written while a hit waits in stage 2"
  s4.valid & s4.kind = OpFill & IsReq(s2) & s2.hit;

cover "a miss waits for its victim's release"
  (exists m : mshr_t do mshr[m].valid & mshr[m].state = MWaitWb endexists)
  & wb_state = WbReserved;

cover "a line of an aborting slot is dropped"
  del_valid & Aborting(SlotOf(mshr[del_mshr].line));
