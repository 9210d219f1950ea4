// ============================================================================
// sbg_markbit_miss.sv : bitmap MSHRs, replay pool and line fills
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_markbit_miss
  import sbg_pkg::*;
#(
    parameter  sbg_cfg_t    Cfg          = SbgDefaultCfg,
    parameter  type         rd_req_t     = mem_rd_req_t,
    parameter  type         rd_rsp_t     = mem_rd_rsp_t,
    parameter  int unsigned LineWidth    = 28,
    parameter  int unsigned LineBitWidth = 9,
    parameter  int unsigned WayWidth     = 2,
    localparam int unsigned MshrWidth    = $clog2(Cfg.Mshrs),
    localparam int unsigned PoolWidth    = $clog2(Cfg.PoolEntries)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic    [    NumSlots-1:0] kill_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the base is line aligned
    input  addr_t   [    NumSlots-1:0] bitmap_base_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // allocation, join and replay retire from lookup stage 2
    input  logic                       alloc_i,
    input  logic    [   LineWidth-1:0] alloc_line_i,
    input  logic    [    WayWidth-1:0] alloc_way_i,
    input  logic                       alloc_wait_i,
    output logic    [   MshrWidth-1:0] alloc_mshr_o,
    input  logic                       join_i,
    input  logic    [   MshrWidth-1:0] join_mshr_i,
    input  logic    [LineBitWidth-1:0] wait_bit_i,
    input  logic                       wait_clear_i,
    input  logic                       retire_i,
    input  logic    [   PoolWidth-1:0] retire_pool_i,
    output logic                       freed_o,
    output logic    [   MshrWidth-1:0] freed_mshr_o,
    input  logic                       filled_i,
    input  logic    [   MshrWidth-1:0] filled_mshr_i,
    input  logic                       room_yield_i,
    input  logic                       wb_busy_i,
    // state seen by lookup stage 1 and admission
    output logic    [   Cfg.Mshrs-1:0] mshr_valid_o,
    output logic    [   LineWidth-1:0] mshr_line_o   [Cfg.Mshrs],
    output logic    [    WayWidth-1:0] mshr_way_o    [Cfg.Mshrs],
    output logic    [     MshrWidth:0] mshr_free_o,
    output logic    [     PoolWidth:0] pool_free_o,
    output logic    [    NumSlots-1:0] busy_o,
    // replay and fill sources for stage 0
    output logic                       replay_valid_o,
    output logic    [   PoolWidth-1:0] replay_pool_o,
    output logic    [   LineWidth-1:0] replay_line_o,
    output logic    [LineBitWidth-1:0] replay_bit_o,
    output logic                       replay_clear_o,
    input  logic                       replay_take_i,
    output logic                       fill_valid_o,
    output logic    [   MshrWidth-1:0] fill_mshr_o,
    output logic    [   LineWidth-1:0] fill_line_o,
    output logic    [    WayWidth-1:0] fill_way_o,
    input  logic                       fill_take_i,
    // fill beats, written to the data RAM as they arrive
    output logic                       beat_valid_o,
    output logic    [   LineWidth-1:0] beat_line_o,
    output logic    [    WayWidth-1:0] beat_way_o,
    // memory reads
    output logic                       rd_req_valid_o,
    output rd_req_t                    rd_req_o,
    input  logic                       rd_req_ready_i,
    input  logic                       rd_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the client id is the MSHR
    input  rd_rsp_t                    rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       rd_room_o,
    output addr_t                      rd_fault_addr_o
);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned Mshrs = Cfg.Mshrs;
  localparam int unsigned PoolEntries = Cfg.PoolEntries;
  localparam int unsigned LineLsb = $clog2(LineBytes);
  localparam int unsigned LowWidth = 21;
  localparam int unsigned HighWidth = AddrWidth - LineLsb - LowWidth;
  localparam int unsigned IndexWidth = LineWidth - 1;
  localparam int unsigned LineHighWidth = IndexWidth - LowWidth;
  localparam int unsigned LineAddrWidth = AddrWidth - LineLsb;
  localparam int unsigned CountWidth = PoolWidth + 1;

  typedef logic [LineWidth-1:0] line_t;
  typedef logic [MshrWidth-1:0] mshr_id_t;
  typedef logic [PoolWidth-1:0] pool_id_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef enum logic [2:0] {
    MshrFree  = 3'd0,
    MshrWait  = 3'd1,
    MshrReady = 3'd2,
    MshrRead  = 3'd3,
    MshrFill  = 3'd4,
    MshrDone  = 3'd5,
    MshrFault = 3'd6
  } mshr_state_e;

  function automatic slot_t slot_of(line_t line);
    return line[LineWidth-1];
  endfunction

  // ==========================================================================
  // MSHR table
  // ==========================================================================

  mshr_state_e                state_q     [Mshrs];
  line_t                      line_q      [Mshrs];
  logic        [WayWidth-1:0] way_q       [Mshrs];
  count_t                     waiters_q   [Mshrs];
  logic        [ MshrWidth:0] mshr_free_q;

  logic        [   Mshrs-1:0] free_vec;
  logic        [   Mshrs-1:0] ready_vec;
  logic        [   Mshrs-1:0] waiting_vec;
  mshr_id_t                   free_id;
  mshr_id_t                   ready_id;
  logic                       read_pick;
  mshr_id_t                   retire_mshr;
  logic                       last_waiter;
  logic                       rsp_fire;
  logic                       rsp_drop;
  mshr_id_t                   rsp_mshr;
  logic        [   Mshrs-1:0] mshr_kill;
  logic        [   Mshrs-1:0] mshr_slot;
  logic        [   Mshrs-1:0] done_vec;
  logic                       sel_kill;
  logic                       pick_kill;
  logic                       req_kill;
  mshr_id_t                   sel_mshr_q;
  mshr_id_t                   pick_mshr_q;
  mshr_id_t                   req_mshr_q;

  always_comb begin
    free_vec  = '0;
    ready_vec = '0;
    for (int m = 0; m < Mshrs; m++) begin
      mshr_slot[m]    = slot_of(line_q[m]);
      mshr_kill[m]    = kill_i[mshr_slot[m]];
      free_vec[m]     = state_q[m] == MshrFree;
      ready_vec[m]    = (state_q[m] == MshrReady) && !mshr_kill[m];
      mshr_valid_o[m] = state_q[m] != MshrFree;
      mshr_line_o[m]  = line_q[m];
      mshr_way_o[m]   = way_q[m];
      waiting_vec[m]  = state_q[m] == MshrWait;
      done_vec[m]     = state_q[m] == MshrDone;
    end
  end

  always_comb begin
    free_id  = '0;
    ready_id = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (free_vec[m]) free_id = mshr_id_t'(m);
      if (ready_vec[m]) ready_id = mshr_id_t'(m);
    end
  end

  assign alloc_mshr_o = free_id;
  assign mshr_free_o  = mshr_free_q;

  // ---- replay retire and MSHR release
  // Packed, so that every tool keeps the pool in plain flops.
  logic     [PoolEntries-1:0]                   pool_valid_q;
  logic     [PoolEntries-1:0]                   pool_issued_q;
  mshr_id_t [PoolEntries-1:0]                   pool_mshr_q;
  logic     [PoolEntries-1:0][LineBitWidth-1:0] pool_bit_q;
  logic     [PoolEntries-1:0]                   pool_clear_q;

  assign retire_mshr  = pool_mshr_q[retire_pool_i];
  assign last_waiter  = retire_i && (waiters_q[retire_mshr] == count_t'(1));
  assign freed_o      = last_waiter;
  assign freed_mshr_o = retire_mshr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int m = 0; m < Mshrs; m++) begin
        state_q[m]   <= MshrFree;
        waiters_q[m] <= '0;
      end
      mshr_free_q <= (MshrWidth + 1)'(Mshrs);
    end else begin
      // held reads leave once the write-back buffer has handed its line over
      if (!wb_busy_i) begin
        for (int m = 0; m < Mshrs; m++) begin
          if (waiting_vec[m]) state_q[m] <= MshrReady;
        end
      end
      // A loading or aborting slot reads nothing more. Its MSHRs go to done
      // without a fill, and its waiters then retire through stage 2.
      for (int m = 0; m < Mshrs; m++) begin
        if (mshr_kill[m] && (state_q[m] inside {MshrWait, MshrReady, MshrFault})) begin
          state_q[m] <= MshrDone;
        end
      end
      if (sel_kill) state_q[sel_mshr_q] <= MshrDone;
      if (pick_kill) state_q[pick_mshr_q] <= MshrDone;
      if (req_kill) state_q[req_mshr_q] <= MshrDone;
      if (read_pick) state_q[ready_id] <= MshrRead;
      if (rsp_fire && rd_rsp_i.last) state_q[rsp_mshr] <= MshrFill;
      if (rsp_drop && rd_rsp_i.last) begin
        state_q[rsp_mshr] <= kill_i[rd_rsp_i.slot] ? MshrDone : MshrFault;
      end
      if (filled_i) state_q[filled_mshr_i] <= MshrDone;
      if (alloc_i) begin
        state_q[free_id]   <= alloc_wait_i ? MshrWait : MshrReady;
        waiters_q[free_id] <= count_t'(1);
      end
      if (join_i) waiters_q[join_mshr_i] <= waiters_q[join_mshr_i] + count_t'(1);
      if (retire_i) waiters_q[retire_mshr] <= waiters_q[retire_mshr] - count_t'(1);
      if (last_waiter) state_q[retire_mshr] <= MshrFree;
      if (alloc_i && !last_waiter) mshr_free_q <= mshr_free_q - 1'b1;
      if (last_waiter && !alloc_i) mshr_free_q <= mshr_free_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[free_id] <= alloc_line_i;
      way_q[free_id]  <= alloc_way_i;
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      busy_o[s] = 1'b0;
      for (int m = 0; m < Mshrs; m++) begin
        if (!free_vec[m] && (mshr_slot[m] == slot_t'(s))) busy_o[s] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Replay pool
  // ==========================================================================

  logic     [PoolEntries-1:0] pool_free_vec;
  logic     [PoolEntries-1:0] pool_ready_vec;
  pool_id_t                   pool_free_id;
  pool_id_t                   pool_ready_id;
  logic     [    PoolWidth:0] pool_free_q;
  logic                       pool_take;

  always_comb begin
    for (int p = 0; p < PoolEntries; p++) begin
      pool_free_vec[p] = !pool_valid_q[p];
      pool_ready_vec[p] = pool_valid_q[p] && !pool_issued_q[p] && done_vec[pool_mshr_q[p]];
    end
  end

  always_comb begin
    pool_free_id  = '0;
    pool_ready_id = '0;
    for (int p = PoolEntries - 1; p >= 0; p--) begin
      if (pool_free_vec[p]) pool_free_id = pool_id_t'(p);
      if (pool_ready_vec[p]) pool_ready_id = pool_id_t'(p);
    end
  end

  assign pool_take      = alloc_i || join_i;
  assign pool_free_o    = pool_free_q;

  assign replay_valid_o = pool_ready_vec != '0;
  assign replay_pool_o  = pool_ready_id;
  assign replay_line_o  = line_q[pool_mshr_q[pool_ready_id]];
  assign replay_bit_o   = pool_bit_q[pool_ready_id];
  assign replay_clear_o = pool_clear_q[pool_ready_id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_valid_q  <= '0;
      pool_issued_q <= '0;
      pool_free_q   <= (PoolWidth + 1)'(PoolEntries);
    end else begin
      if (replay_take_i) pool_issued_q[pool_ready_id] <= 1'b1;
      if (retire_i) pool_valid_q[retire_pool_i] <= 1'b0;
      if (pool_take) begin
        pool_valid_q[pool_free_id]  <= 1'b1;
        pool_issued_q[pool_free_id] <= 1'b0;
      end
      if (pool_take && !retire_i) pool_free_q <= pool_free_q - 1'b1;
      if (retire_i && !pool_take) pool_free_q <= pool_free_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pool_take) begin
      pool_mshr_q[pool_free_id]  <= alloc_i ? free_id : join_mshr_i;
      pool_bit_q[pool_free_id]   <= wait_bit_i;
      pool_clear_q[pool_free_id] <= wait_clear_i;
    end
  end

  // ==========================================================================
  // Read requests
  // ==========================================================================

  // The line address base + line * 64 is added in two halves over two
  // cycles. Each half of the slot's base is selected into a register of its
  // own a cycle ahead of its add, and the line is read from its MSHR, which
  // holds it unchanged while the read is in these stages.
  logic                         sel_valid_q;
  slot_t                        sel_slot;
  logic     [     LowWidth-1:0] sel_base_low_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the slot bit is taken apart
  line_t                        pick_line;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         pick_valid_q;
  slot_t                        pick_slot_q;
  logic     [       LowWidth:0] pick_low_q;
  logic     [LineHighWidth-1:0] pick_high_line_q;
  logic     [    HighWidth-1:0] pick_high_base_q;
  logic                         req_valid_q;
  slot_t                        req_slot_q;
  logic     [LineAddrWidth-1:0] req_line_addr_q;
  logic                         req_free;
  logic                         pick_free;
  logic                         sel_free;
  logic                         sel_live;
  logic                         pick_live;
  logic                         req_live;

  assign sel_slot  = mshr_slot[sel_mshr_q];
  assign pick_line = line_q[sel_mshr_q];
  assign sel_kill  = sel_valid_q && kill_i[sel_slot];
  assign pick_kill = pick_valid_q && kill_i[pick_slot_q];
  assign req_kill  = req_valid_q && kill_i[req_slot_q];
  assign sel_live  = sel_valid_q && !sel_kill;
  assign pick_live = pick_valid_q && !pick_kill;
  assign req_live  = req_valid_q && !req_kill;
  assign req_free  = !req_live || rd_req_ready_i;
  assign pick_free = !pick_live || req_free;
  assign sel_free  = !sel_live || pick_free;
  assign read_pick = sel_free && (ready_vec != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q  <= 1'b0;
      pick_valid_q <= 1'b0;
      req_valid_q  <= 1'b0;
    end else begin
      if (sel_free) sel_valid_q <= read_pick;
      if (pick_free) pick_valid_q <= sel_live;
      if (req_free) req_valid_q <= pick_live;
    end
  end

  // per MSHR, the carry between the address halves as issued, so a fault
  // report adds both halves side by side
  logic [Mshrs-1:0] issued_carry_q;

  always_ff @(posedge clk_i) begin
    if (read_pick) begin
      sel_mshr_q     <= ready_id;
      sel_base_low_q <= bitmap_base_i[mshr_slot[ready_id]][LineLsb+:LowWidth];
    end
    if (pick_free && sel_live) begin
      pick_mshr_q <= sel_mshr_q;
      pick_slot_q <= sel_slot;
      pick_low_q <= {1'b0, sel_base_low_q} + {1'b0, pick_line[LowWidth-1:0]};
      pick_high_line_q <= pick_line[IndexWidth-1:LowWidth];
      pick_high_base_q <= bitmap_base_i[sel_slot][AddrWidth-1-:HighWidth];
    end
    if (req_free && pick_live) begin
      req_mshr_q <= pick_mshr_q;
      req_slot_q <= pick_slot_q;
      req_line_addr_q <= {
        pick_high_base_q + HighWidth'(pick_high_line_q) + HighWidth'(pick_low_q[LowWidth]),
        pick_low_q[LowWidth-1:0]
      };
      issued_carry_q[pick_mshr_q] <= pick_low_q[LowWidth];
    end
  end

  always_comb begin
    rd_req_o      = '0;
    rd_req_o.slot = req_slot_q;
    rd_req_o.rng  = RngBitmap;
    rd_req_o.addr = {req_line_addr_q, LineLsb'(0)};
    rd_req_o.line = 1'b1;
    rd_req_o.id   = client_id_t'(req_mshr_q);
  end

  assign rd_req_valid_o = req_live;

  // ==========================================================================
  // Fill beats
  // ==========================================================================

  // The beats of a line go to the data RAM as they arrive, so only the
  // line's MSHR is held until its tags are written in stage 2. Room is given
  // only while a read is open and no line is held, and stage 2 reads nothing
  // in a cycle with room, so a beat always finds stage 3 empty. Room is
  // taken back for a cycle whenever it held off a read in stage 2.
  logic     fill_held_q;
  logic     fill_held_d;
  logic     fill_full_q;
  logic     fill_issued_q;
  logic     fill_room_q;
  logic     reads_open;
  mshr_id_t fill_mshr_q;

  // A faulted beat or a beat of a loading or aborting slot comes without
  // room and is dropped. A line cut off after its first beat frees the fill slot.
  logic fill_cut;

  assign rsp_drop = rd_rsp_valid_i &&
      (rd_rsp_i.err || rd_rsp_i.poison || kill_i[rd_rsp_i.slot]);
  assign rsp_fire = rd_rsp_valid_i && !rsp_drop;
  assign rsp_mshr = mshr_id_t'(rd_rsp_i.id);
  assign fill_cut = rsp_drop && rd_rsp_i.last && fill_held_q && !fill_full_q &&
      (fill_mshr_q == rsp_mshr);
  assign fill_held_d = (fill_held_q && !filled_i && !fill_cut) ||
      (rsp_fire && !rd_rsp_i.beat);

  always_comb begin
    reads_open = 1'b0;
    for (int m = 0; m < Mshrs; m++) begin
      if (state_q[m] == MshrRead) reads_open = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_held_q   <= 1'b0;
      fill_full_q   <= 1'b0;
      fill_issued_q <= 1'b0;
      fill_room_q   <= 1'b0;
    end else begin
      if (fill_take_i) fill_issued_q <= 1'b1;
      if (filled_i) begin
        fill_full_q   <= 1'b0;
        fill_issued_q <= 1'b0;
      end
      if (rsp_fire && rd_rsp_i.last) fill_full_q <= 1'b1;
      fill_held_q <= fill_held_d;
      fill_room_q <= !fill_held_d && reads_open && !(fill_room_q && room_yield_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_fire) fill_mshr_q <= rsp_mshr;
  end

  assign beat_valid_o = rsp_fire;
  assign beat_line_o  = line_q[rsp_mshr];
  assign beat_way_o   = way_q[rsp_mshr];

  assign rd_room_o    = fill_room_q;

  // ---- fault address, the cycle after the first faulted beat
  mshr_id_t fault_mshr;
  /* verilator lint_off UNUSEDSIGNAL */  // the slot bit is kept apart
  line_t    fault_line;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fault_mshr = rsp_mshr;
  assign fault_line = line_q[fault_mshr];

  /* verilator lint_off UNUSEDSIGNAL */  // the base is line aligned
  addr_t fault_base;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fault_base = bitmap_base_i[mshr_slot[fault_mshr]];

  always_ff @(posedge clk_i) begin
    if (rd_rsp_valid_i && (rd_rsp_i.err || rd_rsp_i.poison) && !rd_rsp_i.beat) begin
      rd_fault_addr_o <= {
        fault_base[AddrWidth-1-:HighWidth] + HighWidth'(fault_line[IndexWidth-1:LowWidth]) +
            HighWidth'(issued_carry_q[fault_mshr]),
        fault_base[LineLsb+:LowWidth] + fault_line[LowWidth-1:0],
        LineLsb'(0)
      };
    end
  end
  assign fill_valid_o = fill_full_q && !fill_issued_q;
  assign fill_mshr_o  = fill_mshr_q;
  assign fill_line_o  = line_q[fill_mshr_q];
  assign fill_way_o   = way_q[fill_mshr_q];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_alloc_has_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> (free_vec != '0));

  a_wait_has_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pool_take |-> (pool_free_vec != '0));

  // A faulted MSHR still matches its line until the slot's abort, so a join
  // may reach it. The abort then retires the join as a dead replay.
  a_join_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   join_i |-> (state_q[join_mshr_i] inside {
                       MshrWait, MshrReady, MshrRead, MshrFill, MshrFault
                   }));

  for (genvar m = 0; m < Mshrs; m++) begin : g_fault_held
    a_fault_until_kill :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (state_q[m] == MshrFault) |=> ((state_q[m] == MshrFault) ||
                                                    ($past(mshr_kill[m]) && (state_q[m] == MshrDone))));
  end

  a_retire_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retire_i |-> (pool_valid_q[retire_pool_i] && pool_issued_q[retire_pool_i]));

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill_i != '0))
                   rsp_fire |-> (state_q[rsp_mshr] == MshrRead));

  // ---- fill slot: a line arrives only once the line before has its tags
  a_fill_first_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rsp_fire && !rd_rsp_i.beat) |-> !fill_held_q);

  a_fill_second_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill_i != '0))
                   (rsp_fire && rd_rsp_i.beat) |-> (fill_held_q && (fill_mshr_q == rsp_mshr)));

  a_fill_room_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   filled_i |-> (fill_held_q && !rsp_fire));

  a_fill_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   filled_i |-> (state_q[filled_mshr_i] == MshrFill));

  a_rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill_i != '0))
                   (rd_req_valid_o && !rd_req_ready_i) |=> (rd_req_valid_o && $stable(
      rd_req_o
  )));
`endif

endmodule
