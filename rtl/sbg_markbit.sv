// ============================================================================
// sbg_markbit.sv : bitmap cache with test-and-set pipeline
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_markbit
  import sbg_pkg::*;
#(
    parameter sbg_cfg_t Cfg      = SbgDefaultCfg,
    parameter type      rd_req_t = mem_rd_req_t,
    parameter type      rd_rsp_t = mem_rd_rsp_t,
    parameter type      wr_req_t = mem_wr_req_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // only the bitmap base is used
    input  job_ctx_t     [NumSlots-1:0] ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NumSlots-1:0] job_load_i,
    input  logic         [NumSlots-1:0] job_abort_i,
    input  logic         [NumSlots-1:0] flush_i,
    output logic         [NumSlots-1:0] flush_done_o,
    input  logic                        split_i,
    input  logic                        ring_valid_i,
    input  slot_t                       ring_slot_i,
    input  granule_t                    ring_granule_i,
    output logic                        ring_ready_o,
    input  logic                        local_valid_i,
    input  slot_t                       local_slot_i,
    input  granule_t                    local_granule_i,
    output logic                        local_ready_o,
    input  logic                        clear_valid_i,
    input  slot_t                       clear_slot_i,
    input  granule_t                    clear_granule_i,
    output logic                        clear_ready_o,
    output logic                        push_valid_o,
    output stack_entry_t                push_entry_o,
    input  logic                        push_ready_i,
    output logic                        rd_req_valid_o,
    output rd_req_t                     rd_req_o,
    input  logic                        rd_req_ready_i,
    input  logic                        rd_rsp_valid_i,
    input  rd_rsp_t                     rd_rsp_i,
    output logic                        rd_room_o,
    output addr_t                       rd_fault_addr_o,
    output logic                        wr_req_valid_o,
    output wr_req_t                     wr_req_o,
    input  logic                        wr_req_ready_i,
    output logic         [NumSlots-1:0] wb_idle_o,
    output logic         [NumSlots-1:0] mshr_idle_o,
    output work_delta_t  [NumSlots-1:0] work_dec_o,
    output logic         [NumSlots-1:0] obs_mark_o
);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned Sets = Cfg.BitmapSets;
  localparam int unsigned Ways = Cfg.BitmapWays;
  localparam int unsigned Mshrs = Cfg.Mshrs;
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned WayWidth = $clog2(Ways);
  localparam int unsigned MshrWidth = $clog2(Mshrs);
  localparam int unsigned PoolWidth = $clog2(Cfg.PoolEntries);
  localparam int unsigned LineBitWidth = 9;
  localparam int unsigned WordBitWidth = 8;
  localparam int unsigned IndexWidth = GranuleWidth - LineBitWidth;
  localparam int unsigned LineWidth = IndexWidth + 1;
  localparam int unsigned HalfWays = Ways / NumSlots;
  localparam int unsigned LineTagWidth = LineWidth - SetWidth;
  localparam int unsigned OwnerLsb = 7;
  localparam int unsigned OwnerWidth = 2;
  localparam int unsigned StoredTagWidth = LineTagWidth - OwnerWidth;
  localparam int unsigned WordsPerLine = 2;
  localparam int unsigned RamWords = Sets * Ways * WordsPerLine;
  localparam int unsigned RamAddrWidth = SetWidth + WayWidth + 1;
  localparam int unsigned InFlightWidth = 2;

  // a line is its slot above its index in that slot's bitmap
  typedef logic [LineWidth-1:0] line_t;
  typedef logic [StoredTagWidth-1:0] stored_tag_t;
  typedef logic [OwnerWidth-1:0] owner_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [Ways-1:0] way_vec_t;
  typedef logic [MshrWidth-1:0] mshr_id_t;
  typedef logic [PoolWidth-1:0] pool_id_t;
  typedef logic [LineBitWidth-1:0] line_bit_t;
  typedef logic [RamAddrWidth-1:0] ram_addr_t;
  typedef logic [DataWidth-1:0] word_t;
  typedef logic [InFlightWidth-1:0] in_flight_t;

  typedef enum logic [2:0] {
    OpMark   = 3'd0,
    OpClear  = 3'd1,
    OpFill   = 3'd2,
    OpVictim = 3'd3,
    OpFlush  = 3'd4
  } op_kind_e;

  typedef struct packed {
    op_kind_e  kind;
    logic      replay;
    pool_id_t  pool;
    mshr_id_t  mshr;
    line_t     line;
    line_bit_t bit_index;
    way_t      way;
  } op_t;


  /* verilator lint_off UNUSEDSIGNAL */  // each helper takes one field of its argument
  function automatic set_t set_of(line_t line);
    return line[SetWidth-1:0];
  endfunction

  // Heap offset bits 21:20 (line bits 8:7) name the owning instance. They
  // are the same for every line of a job, so the tags leave them out.
  function automatic stored_tag_t tag_of(line_t line);
    return {line[LineWidth-1:OwnerLsb+OwnerWidth], line[OwnerLsb-1:SetWidth]};
  endfunction

  function automatic owner_t owner_of(line_t line);
    return line[OwnerLsb+:OwnerWidth];
  endfunction

  function automatic line_t line_from(stored_tag_t tag, owner_t owner, set_t set);
    return {
      tag[StoredTagWidth-1-:LineWidth-OwnerLsb-OwnerWidth], owner, tag[OwnerLsb-SetWidth-1:0], set
    };
  endfunction

  function automatic line_t line_of(slot_t slot, granule_t granule);
    return {slot, granule[GranuleWidth-1:LineBitWidth]};
  endfunction

  function automatic slot_t slot_of(line_t line);
    return line[LineWidth-1];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_request(op_kind_e kind);
    return (kind == OpMark) || (kind == OpClear);
  endfunction

  function automatic way_t way_index(way_vec_t vec);
    way_t index;
    index = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (vec[w]) index = way_t'(w);
    end
    return index;
  endfunction

  function automatic logic [WayWidth:0] way_count(way_vec_t vec);
    logic [WayWidth:0] count;
    count = '0;
    for (int w = 0; w < Ways; w++) begin
      count = count + (WayWidth + 1)'(vec[w]);
    end
    return count;
  endfunction

  // a load or an abort clears that slot's lines, requests and write-backs
  logic [NumSlots-1:0] kill;
  assign kill = job_load_i | job_abort_i;

  // ways a slot may allocate in
  function automatic way_vec_t own_ways(logic split, slot_t slot);
    way_vec_t vec;
    for (int w = 0; w < Ways; w++) begin
      vec[w] = !split || ((w / HalfWays) == int'(slot));
    end
    return vec;
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // ---- tag array
  way_vec_t                      s1_tag_hit;
  stored_tag_t                   s1_tags        [ Ways];
  set_t                          tag_read_set;
  logic                          victim_first;
  line_t                         wb_line;
  owner_t                        owner_q;
  way_vec_t                      s2_valid;
  way_vec_t                      s2_locked;
  way_vec_t                      s2_dirty;
  way_vec_t                      s2_slot_vec;
  way_vec_t                      admit_unlocked;
  way_t                          victim_ptr_q;

  // ---- pipeline registers
  logic                          s1_valid_q;
  op_t                           s1_op_q;
  logic                          s2_valid_q;
  op_t                           s2_op_q;
  logic                          s2_hit_q;
  way_t                          s2_way_q;
  logic                          s2_mhit_q;
  mshr_id_t                      s2_mshr_q;
  logic                          s2_beat_q;
  logic                          s2_resv_q;
  logic        [   NumSlots-1:0] s34_busy;
  logic                          ram_busy;
  logic                          credit_ok;
  ram_addr_t                     s4_addr;
  word_t                         s4_data;
  granule_t                      s4_granule;
  slot_t                         s4_slot;
  logic                          s4_dirty;
  logic                          s4_fresh;
  logic                          s4_unmark;

  // ---- miss handling
  logic                          alloc;
  logic                          join_wait;
  logic                          retire;
  logic                          freed;
  mshr_id_t                      freed_mshr;
  mshr_id_t                      alloc_mshr;
  logic                          filled;
  logic                          room_yield;
  logic                          fill_block;
  logic                          beat_valid;
  line_t                         beat_line;
  way_t                          beat_way;
  logic        [      Mshrs-1:0] mshr_valid;
  line_t                         mshr_line      [Mshrs];
  way_t                          mshr_way       [Mshrs];
  logic        [    MshrWidth:0] mshr_free;
  logic        [    PoolWidth:0] pool_free;
  logic        [   NumSlots-1:0] mshr_busy;
  logic                          replay_valid;
  pool_id_t                      replay_pool;
  line_t                         replay_line;
  line_bit_t                     replay_bit;
  logic                          replay_clear;
  logic                          replay_take;
  logic                          fill_valid;
  mshr_id_t                      fill_mshr;
  line_t                         fill_line;
  way_t                          fill_way;
  logic                          fill_take;

  // ---- write-back buffer
  logic                          wb_busy;
  logic                          wb_reserve;
  line_t                         evict_line;
  logic                          wb_line_load;
  logic                          wb_beat;
  logic                          wb_beat_dirty;
  slot_t                         wb_slot;

  // ---- flush walk
  slot_t                         flush_slot;

  // ---- RAM port
  logic                          s2_read;
  ram_addr_t                     s2_addr;

  // ==========================================================================
  // Input buffers
  // ==========================================================================

  // Each source passes a one-entry register whose ready is a flop, so no
  // stall of the lookup pipeline reaches the filter, the ring or the scanner.
  typedef struct packed {
    slot_t    slot;
    granule_t granule;
  } in_item_t;

  in_item_t ring_item;
  in_item_t local_item;
  in_item_t clear_item;
  logic     ring_valid;
  logic     local_valid;
  logic     clear_valid;
  granule_t ring_granule;
  granule_t local_granule;
  granule_t clear_granule;
  logic     ring_take;
  logic     local_take;
  logic     clear_take;

  sbg_bypass #(
      .T(in_item_t)
  ) u_ring_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (ring_valid_i),
      .in_data_i  ({ring_slot_i, ring_granule_i}),
      .in_ready_o (ring_ready_o),
      .out_valid_o(ring_valid),
      .out_data_o (ring_item),
      .out_ready_i(ring_take)
  );

  sbg_bypass #(
      .T(in_item_t)
  ) u_local_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (local_valid_i),
      .in_data_i  ({local_slot_i, local_granule_i}),
      .in_ready_o (local_ready_o),
      .out_valid_o(local_valid),
      .out_data_o (local_item),
      .out_ready_i(local_take)
  );

  sbg_bypass #(
      .T(in_item_t)
  ) u_clear_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (clear_valid_i),
      .in_data_i  ({clear_slot_i, clear_granule_i}),
      .in_ready_o (clear_ready_o),
      .out_valid_o(clear_valid),
      .out_data_o (clear_item),
      .out_ready_i(clear_take)
  );

  assign ring_granule  = ring_item.granule;
  assign local_granule = local_item.granule;
  assign clear_granule = clear_item.granule;

  // ==========================================================================
  // Stage 0: source selection and admission
  // ==========================================================================

  logic       s1_free;
  logic       s1_advance;
  logic       s1_kill;
  logic       s1_live;
  logic       s2_kill;
  logic       s2_gone;
  logic       flush_walk;
  set_t       flush_set;
  way_t       flush_way;
  logic       flush_dirty;
  logic       flush_take;
  logic       flush_step;
  in_flight_t ext_ahead;
  logic       ext_room;
  granule_t   admit_granule;
  logic       admit_fits;
  logic       internal_busy;

  assign s1_free = !s1_valid_q || s1_advance || s1_kill;


  assign fill_take = s1_free && fill_valid;
  assign replay_take = s1_free && !fill_valid && replay_valid;
  assign flush_take = s1_free && !fill_valid && !replay_valid && flush_walk && flush_dirty;
  assign flush_step = flush_walk && (flush_take || !flush_dirty);

  assign internal_busy = fill_valid || replay_valid || flush_take;

  // Requests ahead in stages 1 and 2 may still allocate, so each one keeps
  // an MSHR, a pool entry and, in its own set, a way in reserve.
  /* verilator lint_off UNUSEDSIGNAL */  // only the kind and replay flag are used
  function automatic logic ext_in(logic valid, op_t op);
    return valid && is_request(op.kind) && !op.replay;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // While split, the slot's own ways must also cover its own requests ahead.
  function automatic logic set_fits(line_t line, way_vec_t unlocked, logic split, logic s1_ext,
                                    line_t s1_line, logic s2_ext, line_t s2_line);
    in_flight_t count;
    in_flight_t own;
    logic       s1_same;
    logic       s2_same;
    s1_same = s1_ext && (set_of(s1_line) == set_of(line));
    s2_same = s2_ext && (set_of(s2_line) == set_of(line));
    count = in_flight_t'(s1_same) + in_flight_t'(s2_same);
    own = in_flight_t'(s1_same && (slot_of(s1_line) == slot_of(line))) +
        in_flight_t'(s2_same && (slot_of(s2_line) == slot_of(line)));
    return (way_count(unlocked) > (WayWidth + 1)'(count)) &&
        (!split || (way_count(unlocked & own_ways(1'b1, slot_of(line))) > (WayWidth + 1)'(own)));
  endfunction

  logic s1_ext;
  logic s2_ext;

  assign s1_ext = ext_in(s1_valid_q, s1_op_q);
  assign s2_ext = ext_in(s2_valid_q, s2_op_q);
  assign ext_ahead = in_flight_t'(s1_ext) + in_flight_t'(s2_ext);
  assign ext_room = s1_free && !internal_busy &&
      (mshr_free > (MshrWidth + 1)'(ext_ahead)) && (pool_free > (PoolWidth + 1)'(ext_ahead));

  // An item of a loading or aborting slot is taken and dropped.
  logic  ring_ok;
  logic  local_ok;
  logic  clear_ok;
  logic  ring_admit;
  logic  local_admit;
  logic  clear_admit;
  logic  admit;
  slot_t admit_slot;
  line_t admit_line;

  assign ring_ok  = ring_valid && !kill[ring_item.slot];
  assign local_ok = local_valid && !kill[local_item.slot];
  assign clear_ok = clear_valid && !kill[clear_item.slot];

  // ring first, then the filter, then the scanner's clears
  always_comb begin
    if (ring_ok) begin
      admit_granule = ring_granule;
      admit_slot    = ring_item.slot;
    end else if (local_ok) begin
      admit_granule = local_granule;
      admit_slot    = local_item.slot;
    end else begin
      admit_granule = clear_granule;
      admit_slot    = clear_item.slot;
    end
  end

  assign admit_line = line_of(admit_slot, admit_granule);
  assign admit_fits = set_fits(
      admit_line, admit_unlocked, split_i, s1_ext, s1_op_q.line, s2_ext, s2_op_q.line
  );

  assign ring_admit = ext_room && ring_ok && admit_fits;
  assign local_admit = ext_room && !ring_ok && local_ok && admit_fits;
  assign clear_admit = ext_room && !ring_ok && !local_ok && clear_ok && admit_fits;
  assign admit = ring_admit || local_admit || clear_admit;

  assign ring_take = ring_admit || (ring_valid && kill[ring_item.slot]);
  assign local_take = local_admit || (local_valid && kill[local_item.slot]);
  assign clear_take = clear_admit || (clear_valid && kill[clear_item.slot]);

  op_t s0_op;

  always_comb begin
    s0_op = '0;
    if (fill_valid) begin
      s0_op.kind = OpFill;
      s0_op.mshr = fill_mshr;
      s0_op.line = fill_line;
      s0_op.way  = fill_way;
    end else if (replay_valid) begin
      s0_op.kind      = replay_clear ? OpClear : OpMark;
      s0_op.replay    = 1'b1;
      s0_op.pool      = replay_pool;
      s0_op.line      = replay_line;
      s0_op.bit_index = replay_bit;
    end else if (flush_take) begin
      s0_op.kind = OpFlush;
      s0_op.line = {flush_slot, (LineWidth - 1)'(flush_set)};
      s0_op.way  = flush_way;
    end else begin
      s0_op.kind      = (ring_ok || local_ok) ? OpMark : OpClear;
      s0_op.line      = admit_line;
      s0_op.bit_index = admit_granule[LineBitWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (s1_free) begin
      s1_valid_q <= fill_take || replay_take || flush_take || admit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_free) s1_op_q <= s0_op;
    if (admit) owner_q <= owner_of(s0_op.line);
  end

  // A new request of a loading or aborting slot leaves stage 1 or 2. A
  // replay goes on to stage 2 and retires there, freeing its pool entry.
  assign s1_kill = s1_valid_q && is_request(s1_op_q.kind) && !s1_op_q.replay &&
      kill[slot_of(s1_op_q.line)];
  assign s1_live = s1_valid_q && !s1_kill;

  // ==========================================================================
  // Stage 1: tag and MSHR compare
  // ==========================================================================

  set_t                 s1_set;
  way_vec_t             s1_hit_vec;
  logic     [Mshrs-1:0] s1_mshr_vec;
  logic                 s1_same_line;
  logic                 s1_same_set;

  // stage 2 events of this cycle
  logic                 ev_alloc;
  logic                 ev_victim;
  way_t                 victim_way;
  logic                 ev_fill;

  assign s1_set = set_of(s1_op_q.line);
  assign s1_same_line = s2_valid_q && (s2_op_q.line == s1_op_q.line);
  assign s1_same_set = s2_valid_q && (set_of(s2_op_q.line) == s1_set);

  // The lookup uses the flops of this cycle, so it is patched with whatever
  // stage 2 changes in the same cycle: a line it allocates joins the new
  // MSHR, its victim misses and a line it fills hits.
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      s1_hit_vec[w] = s1_tag_hit[w];
    end
    for (int m = 0; m < Mshrs; m++) begin
      s1_mshr_vec[m] = mshr_valid[m] && (mshr_line[m] == s1_op_q.line);
    end
    if (ev_alloc && s1_same_line) begin
      s1_mshr_vec = '0;
      s1_mshr_vec[alloc_mshr] = 1'b1;
    end
    if (ev_victim && s1_same_set) begin
      s1_hit_vec[victim_way] = 1'b0;
    end
    if (ev_fill && s1_same_line) begin
      s1_hit_vec = '0;
      s1_hit_vec[s2_op_q.way] = 1'b1;
    end
    if (freed) begin
      s1_mshr_vec[freed_mshr] = 1'b0;
    end
  end

  // ==========================================================================
  // Stage 2: hit, join, allocate, victim beats and fill tags
  // ==========================================================================

  set_t     s2_set;
  logic     s2_request;
  logic     s2_is_mark;
  way_vec_t s2_unlocked;
  way_vec_t s2_empty;
  way_vec_t s2_rotated;
  logic     victim_valid;
  logic     s2_stall;
  logic     s2_leave;
  logic     s2_next_beat;
  way_t     s2_ram_way;
  logic     s2_ram_word;
  slot_t    s2_slot;
  way_vec_t s2_own;
  way_vec_t s2_choice;
  logic     s2_dead_replay;
  logic     flush_ok;
  logic     flush_clear;
  slot_t    victim_slot;

  assign s2_set = set_of(s2_op_q.line);
  assign s2_request = is_request(s2_op_q.kind);
  assign s2_is_mark = s2_op_q.kind == OpMark;
  assign s2_slot = slot_of(s2_op_q.line);
  assign s2_kill = s2_valid_q && s2_request && !s2_op_q.replay && kill[s2_slot];
  assign s2_dead_replay = s2_request && s2_op_q.replay && kill[s2_slot];

  // ---- victim choice: the slot's own ways while split, an empty way
  // first, else round robin. A request admitted before the split rose may
  // find its own ways locked, and then takes any unlocked way.
  always_comb begin
    s2_unlocked = ~s2_locked;
    s2_own = s2_unlocked & own_ways(split_i, s2_slot);
    s2_choice = (s2_own != '0) ? s2_own : s2_unlocked;
    s2_empty = s2_choice & ~s2_valid;
    s2_rotated = '0;
    for (int w = 0; w < Ways; w++) begin
      s2_rotated[w] = s2_choice[way_t'(way_t'(w)+victim_ptr_q)];
    end
    if (s2_empty != '0) begin
      victim_way = way_index(s2_empty);
    end else begin
      victim_way = way_index(s2_rotated) + victim_ptr_q;
    end
  end

  assign victim_valid = s2_valid[victim_way];
  assign victim_slot = s2_slot_vec[victim_way];

  // A flush takes its way only if the way still holds a dirty line of the
  // flushing slot and is unlocked, checked in the cycle it takes it.
  assign flush_ok = s2_valid[s2_op_q.way] && !s2_locked[s2_op_q.way] &&
      s2_dirty[s2_op_q.way] && (s2_slot_vec[s2_op_q.way] == flush_slot);

  always_comb begin
    s2_stall     = 1'b0;
    s2_read      = 1'b0;
    s2_leave     = 1'b0;
    s2_next_beat = 1'b0;
    ev_alloc     = 1'b0;
    ev_victim    = 1'b0;
    ev_fill      = 1'b0;
    join_wait    = 1'b0;
    retire       = 1'b0;
    wb_reserve   = 1'b0;
    flush_clear  = 1'b0;
    if (s2_valid_q && !s2_kill) begin
      if (s2_dead_replay) begin
        retire   = 1'b1;
        s2_leave = 1'b1;
      end else if (s2_request && s2_hit_q) begin
        s2_stall = ram_busy || fill_block || (s2_is_mark && !credit_ok);
        s2_read  = !s2_stall;
        s2_leave = !s2_stall;
        retire   = !s2_stall && s2_op_q.replay;
      end else if (s2_request && s2_mhit_q) begin
        join_wait = 1'b1;
        s2_leave  = 1'b1;
      end else if (s2_request) begin
        s2_stall   = victim_valid && wb_busy;
        ev_alloc   = !s2_stall;
        ev_victim  = !s2_stall && victim_valid;
        wb_reserve = ev_victim;
        s2_leave   = !s2_stall && !victim_valid;
      end else if (s2_op_q.kind == OpFill) begin
        ev_fill  = 1'b1;
        s2_leave = 1'b1;
      end else if ((s2_op_q.kind == OpFlush) && !s2_resv_q && !flush_ok) begin
        s2_leave = 1'b1;
      end else begin
        s2_stall     = ram_busy || fill_block || (!s2_resv_q && wb_busy);
        s2_read      = !s2_stall;
        wb_reserve   = !s2_stall && !s2_resv_q;
        flush_clear  = !s2_stall && !s2_resv_q;
        s2_next_beat = !s2_stall && !s2_beat_q;
        s2_leave     = !s2_stall && s2_beat_q;
      end
    end
  end

  // A fill beat may arrive in the cycle after one with room, and the second
  // beat follows the first, so stage 2 reads nothing in either cycle.
  assign fill_block = rd_room_o || (beat_valid && !rd_rsp_i.beat);
  assign room_yield = rd_room_o && s2_valid_q && !s2_kill && !s2_dead_replay &&
      ((s2_request && s2_hit_q) || (s2_op_q.kind == OpVictim) || (s2_op_q.kind == OpFlush));

  assign s2_gone = s2_leave || s2_kill;
  assign s1_advance = s1_live && (!s2_valid_q || s2_gone);
  assign alloc = ev_alloc;
  assign filled = ev_fill;

  assign s2_ram_way = (s2_request) ? s2_way_q : s2_op_q.way;
  assign s2_ram_word = (s2_request) ? s2_op_q.bit_index[WordBitWidth] : s2_beat_q;
  assign s2_addr = {s2_set, s2_ram_way, s2_ram_word};

  // A victim keeps the requester's line in stage 2 and rebuilds its own
  // from the way's tag. Its first beat borrows the stage 1 tag read, which
  // is free because stage 1 cannot advance in that cycle, and the second
  // beat takes the line from the write-back buffer.
  assign victim_first = s2_valid_q && (s2_op_q.kind == OpVictim) && !s2_beat_q;
  assign tag_read_set = victim_first ? s2_set : s1_set;

  always_comb begin
    if (s2_op_q.kind != OpVictim) begin
      evict_line = s2_op_q.line;
    end else if (s2_beat_q) begin
      evict_line = wb_line;
    end else begin
      evict_line = line_from(s1_tags[s2_op_q.way], owner_q, s2_set);
    end
  end
  assign wb_line_load = s2_read && !s2_request && !s2_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (s1_advance) begin
      s2_valid_q <= 1'b1;
    end else if (s2_gone) begin
      s2_valid_q <= 1'b0;
    end
  end

  // The set tags travel from stage 1 for the victim's line. Only a fill in
  // stage 2 writes tags, and none can pass while another operation holds
  // stage 2, so the copy stays current.
  always_ff @(posedge clk_i) begin
    if (s1_advance) begin
      s2_op_q <= s1_op_q;
      if (s1_op_q.kind == OpFlush) s2_op_q.line <= line_from(s1_tags[s1_op_q.way], owner_q, s1_set);
      s2_hit_q  <= s1_hit_vec != '0;
      s2_way_q  <= way_index(s1_hit_vec);
      s2_mhit_q <= s1_mshr_vec != '0;
      s2_mshr_q <= '0;
      for (int m = Mshrs - 1; m >= 0; m--) begin
        if (s1_mshr_vec[m]) s2_mshr_q <= mshr_id_t'(m);
      end
      s2_beat_q <= 1'b0;
      s2_resv_q <= 1'b0;
    end else if (ev_victim) begin
      s2_op_q.kind <= OpVictim;
      s2_op_q.way  <= victim_way;
      s2_beat_q    <= 1'b0;
      s2_resv_q    <= 1'b1;
    end else if (s2_next_beat) begin
      s2_beat_q <= 1'b1;
      s2_resv_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Tags, valid, dirty and lock bits
  // ==========================================================================

  set_t s4_set;
  way_t s4_way;
  logic s4_last_beat;
  set_t freed_set;

  assign s4_set = s4_addr[RamAddrWidth-1-:SetWidth];
  assign s4_way = s4_addr[WayWidth:1];
  assign s4_last_beat = s4_addr[0];

  assign freed_set = set_of(mshr_line[freed_mshr]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_ptr_q <= '0;
    end else if (ev_alloc) begin
      victim_ptr_q <= victim_ptr_q + 1'b1;
    end
  end

  sbg_markbit_tags #(
      .Sets        (Sets),
      .Ways        (Ways),
      .LineTagWidth(StoredTagWidth)
  ) u_tags (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .kill_i          (kill),
      .lookup_set_i    (tag_read_set),
      .lookup_tag_i    (tag_of(s1_op_q.line)),
      .lookup_hit_o    (s1_tag_hit),
      .lookup_tag_o    (s1_tags),
      .s2_set_i        (s2_set),
      .s2_valid_o      (s2_valid),
      .s2_locked_o     (s2_locked),
      .s2_dirty_o      (s2_dirty),
      .s2_slot_o       (s2_slot_vec),
      .lock_i          (ev_alloc),
      .invalidate_i    (ev_victim),
      .lock_way_i      (victim_way),
      .take_i          (flush_clear),
      .take_way_i      (s2_op_q.way),
      .fill_i          (ev_fill),
      .fill_way_i      (s2_op_q.way),
      .fill_tag_i      (tag_of(s2_op_q.line)),
      .unlock_i        (freed),
      .unlock_set_i    (freed_set),
      .unlock_way_i    (mshr_way[freed_mshr]),
      .s4_set_i        (s4_set),
      .s4_way_i        (s4_way),
      .dirty_set_i     (s4_dirty),
      .dirty_clear_i   (wb_beat && s4_last_beat),
      .s4_dirty_o      (wb_beat_dirty),
      .admit_set_i     (set_of(admit_line)),
      .admit_unlocked_o(admit_unlocked),
      .flush_slot_i    (flush_slot),
      .flush_set_i     (flush_set),
      .flush_way_i     (flush_way),
      .flush_dirty_o   (flush_dirty)
  );

  // ==========================================================================
  // Data RAM, test and set
  // ==========================================================================

  sbg_markbit_data #(
      .RamWords    (RamWords),
      .LineBitWidth(LineBitWidth)
  ) u_data (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .kill_i        (kill),
      .read_i        (s2_read),
      .addr_i        (s2_addr),
      .op_mark_i     (s2_op_q.kind == OpMark),
      .op_clear_i    (s2_op_q.kind == OpClear),
      .op_evict_i    ((s2_op_q.kind == OpVictim) || (s2_op_q.kind == OpFlush)),
      .slot_i        (slot_of(evict_line)),
      .line_i        (evict_line[IndexWidth-1:0]),
      .bit_i         (s2_op_q.bit_index),
      .beat_valid_i  (beat_valid),
      .beat_addr_i   ({set_of(beat_line), beat_way, rd_rsp_i.beat}),
      .beat_slot_i   (slot_of(beat_line)),
      .beat_data_i   (rd_rsp_i.data),
      .ram_busy_o    (ram_busy),
      .credit_ok_o   (credit_ok),
      .busy_o        (s34_busy),
      .s4_addr_o     (s4_addr),
      .dirty_o       (s4_dirty),
      .evict_beat_o  (wb_beat),
      .evict_data_o  (s4_data),
      .fresh_o       (s4_fresh),
      .unmark_o      (s4_unmark),
      .slot_o        (s4_slot),
      .granule_o     (s4_granule),
      .push_valid_o  (push_valid_o),
      .push_entry_o  (push_entry_o),
      .push_ready_i  (push_ready_i),
      .work_dec_o    (work_dec_o)
  );

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      obs_mark_o[s] = s4_fresh && (s4_slot == slot_t'(s));
    end
  end

  // ==========================================================================
  // Miss handling and write-back
  // ==========================================================================

  // A miss with a victim holds its read until the victim has left the data
  // RAM, because the fill's beats are written there as they arrive.
  sbg_markbit_miss #(
      .Cfg         (Cfg),
      .rd_req_t    (rd_req_t),
      .rd_rsp_t    (rd_rsp_t),
      .LineWidth   (LineWidth),
      .LineBitWidth(LineBitWidth),
      .WayWidth    (WayWidth)
  ) u_miss (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .kill_i        (kill),
      .bitmap_base_i ({ctx_i[1].bitmap_base, ctx_i[0].bitmap_base}),
      .alloc_i       (alloc),
      .alloc_line_i  (s2_op_q.line),
      .alloc_way_i   (victim_way),
      .alloc_wait_i  (wb_busy || victim_valid),
      .alloc_mshr_o  (alloc_mshr),
      .join_i        (join_wait),
      .join_mshr_i   (s2_mshr_q),
      .wait_bit_i    (s2_op_q.bit_index),
      .wait_clear_i  (s2_op_q.kind == OpClear),
      .retire_i      (retire),
      .retire_pool_i (s2_op_q.pool),
      .freed_o       (freed),
      .freed_mshr_o  (freed_mshr),
      .filled_i      (filled),
      .filled_mshr_i (s2_op_q.mshr),
      .room_yield_i  (room_yield),
      .wb_busy_i     (wb_busy),
      .mshr_valid_o  (mshr_valid),
      .mshr_line_o   (mshr_line),
      .mshr_way_o    (mshr_way),
      .mshr_free_o   (mshr_free),
      .pool_free_o   (pool_free),
      .busy_o        (mshr_busy),
      .replay_valid_o(replay_valid),
      .replay_pool_o (replay_pool),
      .replay_line_o (replay_line),
      .replay_bit_o  (replay_bit),
      .replay_clear_o(replay_clear),
      .replay_take_i (replay_take),
      .fill_valid_o  (fill_valid),
      .fill_mshr_o   (fill_mshr),
      .fill_line_o   (fill_line),
      .fill_way_o    (fill_way),
      .fill_take_i   (fill_take),
      .beat_valid_o  (beat_valid),
      .beat_line_o   (beat_line),
      .beat_way_o    (beat_way),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_o      (rd_req_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .rd_room_o     (rd_room_o),
      .rd_fault_addr_o(rd_fault_addr_o)
  );

  sbg_markbit_wb #(
      .wr_req_t (wr_req_t),
      .LineWidth(LineWidth)
  ) u_wb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .kill_i        (kill),
      .bitmap_base_i ({ctx_i[1].bitmap_base, ctx_i[0].bitmap_base}),
      .reserve_i     (wb_reserve),
      .line_load_i   (wb_line_load),
      .line_i        (evict_line),
      .beat_valid_i  (wb_beat),
      .beat_word_i   (s4_last_beat),
      .beat_data_i   (s4_data),
      .beat_dirty_i  (wb_beat_dirty),
      .busy_o        (wb_busy),
      .line_o        (wb_line),
      .slot_o        (wb_slot),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_o      (wr_req_o),
      .wr_req_ready_i(wr_req_ready_i)
  );

  // ==========================================================================
  // Flush
  // ==========================================================================

  // A slot's write-backs are counted from the victim choice or flush pick
  // until the memory unit takes the write.
  logic [NumSlots-1:0] flush_in_pipe;
  logic [NumSlots-1:0] wb_held;
  logic [NumSlots-1:0] wb_idle_q;
  logic [NumSlots-1:0] drained;
  logic                wb_write;
  logic                victim_wait_q;
  slot_t               victim_wait_slot_q;

  assign wb_write = wr_req_valid_o && wr_req_ready_i;

  // A victim's line is loaded into the buffer a cycle or more after the
  // buffer is reserved, and until then the buffer names the slot of the line
  // before it. The victim's slot is kept here for that gap.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_wait_q      <= 1'b0;
      victim_wait_slot_q <= '0;
    end else if (ev_victim) begin
      victim_wait_q      <= 1'b1;
      victim_wait_slot_q <= victim_slot;
    end else if (wb_line_load) begin
      victim_wait_q <= 1'b0;
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      flush_in_pipe[s] = (flush_slot == slot_t'(s)) &&
          ((s1_valid_q && (s1_op_q.kind == OpFlush)) ||
           (s2_valid_q && (s2_op_q.kind == OpFlush)));
      // Once a slot's flush is done its lines are clean, so the other
      // slot's requests evict them without a write and they are not counted.
      wb_held[s] = flush_in_pipe[s] ||
          (flush_take && (flush_slot == slot_t'(s))) ||
          (ev_victim && (victim_slot == slot_t'(s)) && !flush_done_o[s]) ||
          (victim_wait_q && (victim_wait_slot_q == slot_t'(s)) && !flush_done_o[s]) ||
          (wb_busy && !victim_wait_q && (wb_slot == slot_t'(s)) && !wb_write &&
           !flush_done_o[s]);
      drained[s] = !mshr_busy[s] && !s34_busy[s] &&
          !(s1_valid_q && is_request(s1_op_q.kind) && (slot_of(s1_op_q.line) == slot_t'(s))) &&
          !(s2_valid_q && is_request(s2_op_q.kind) && (s2_slot == slot_t'(s)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_idle_q <= '1;
    end else begin
      wb_idle_q <= ~wb_held;
    end
  end

  assign wb_idle_o = wb_idle_q;

  // An aborted slot's MSHRs and pool entries retire through stages 1 and 2,
  // which may wait for the other slot's write-back. The record does not wait
  // for them, and the job unit holds the slot's next fetch until they have
  // retired, so nothing of the aborted job meets the next one.
  logic [NumSlots-1:0] mshr_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_idle_q <= '1;
    end else begin
      mshr_idle_q <= ~mshr_busy;
    end
  end

  assign mshr_idle_o = mshr_idle_q;

  sbg_markbit_flush #(
      .Sets(Sets),
      .Ways(Ways)
  ) u_flush (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .kill_i   (kill),
      .flush_i  (flush_i),
      .drained_i(drained),
      .idle_i   (wb_idle_q & ~flush_in_pipe),
      .step_i   (flush_step),
      .walk_o   (flush_walk),
      .slot_o   (flush_slot),
      .set_o    (flush_set),
      .way_o    (flush_way),
      .done_o   (flush_done_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // ---- pipeline invariants
  a_victim_read_holds_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_first |-> !s1_advance);

  a_replay_hits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (s2_valid_q && s2_request && s2_op_q.replay && !s2_dead_replay) |-> s2_hit_q);

  a_one_hit_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |-> $onehot0(s1_hit_vec));

  a_one_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |-> $onehot0(s1_mshr_vec));

  // a request hits and joins only lines of its own slot
  a_own_slot_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (s2_valid_q && s2_request && s2_hit_q && !s2_kill && !s2_dead_replay) |->
                   (s2_valid[s2_way_q] && (s2_slot_vec[s2_way_q] == s2_slot)));

  a_own_slot_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   join_wait |-> (slot_of(mshr_line[s2_mshr_q]) == s2_slot));

  // every line of a job has the owner bits of the first one taken
  logic owner_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_known_q <= 1'b0;
    end else if (job_load_i != '0) begin
      owner_known_q <= 1'b0;
    end else if (admit) begin
      owner_known_q <= 1'b1;
    end
  end

  a_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (job_load_i != '0))
                   (owner_known_q && admit) |-> (owner_of(s0_op.line) == owner_q));

  // a victim's slot is kept only while the buffer is reserved for it
  a_victim_wait_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_wait_q |-> wb_busy);

  for (genvar g = 0; g < NumSlots; g++) begin : g_slot_checks
    a_flush_done_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (flush_done_o[g] && !kill[g]) |=> flush_done_o[g]);

    // a write-back is counted from its victim choice to the memory unit
    a_wb_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (wr_req_valid_o && (wr_req_o.slot == slot_t'(g))) |-> !wb_idle_o[g]);

    a_victim_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (ev_victim && (victim_slot == slot_t'(g)) && !flush_done_o[g])
                     |=> !wb_idle_o[g]);

    a_done_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) flush_done_o[g] |-> wb_idle_o[g]);
  end

  // ---- watched granule: the first one newly set after a load
  logic     watch_valid_q;
  slot_t    watch_slot_q;
  granule_t watch_q;
  logic     watch_set_q;
  logic     watch_cached_q;
  logic     watch_fresh;
  logic     watch_cleared;
  logic     watch_line_beat;
  logic     watch_line_write;
  /* verilator lint_off UNUSEDSIGNAL */  // the slot bit is compared apart
  line_t    watch_line;
  /* verilator lint_on UNUSEDSIGNAL */

  assign watch_line = line_of(watch_slot_q, watch_q);
  assign watch_fresh = s4_fresh && watch_valid_q && (s4_granule == watch_q) &&
      (s4_slot == watch_slot_q);
  assign watch_cleared = s4_unmark && watch_valid_q && (s4_granule == watch_q) &&
      (s4_slot == watch_slot_q);
  assign watch_line_beat = wb_beat && watch_valid_q &&
      (line_of(s4_slot, s4_granule) == watch_line) && (s4_addr[0] == watch_q[WordBitWidth]);
  assign watch_line_write = wr_req_valid_o && wr_req_ready_i && watch_valid_q &&
      (wr_req_o.slot == watch_slot_q) &&
      (wr_req_o.addr == (ctx_i[watch_slot_q].bitmap_base +
                         (addr_t'(watch_line[IndexWidth-1:0]) << $clog2(LineBytes))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_valid_q  <= 1'b0;
      watch_set_q    <= 1'b0;
      watch_cached_q <= 1'b0;
    end else if (watch_valid_q && kill[watch_slot_q]) begin
      watch_valid_q  <= 1'b0;
      watch_set_q    <= 1'b0;
      watch_cached_q <= 1'b0;
    end else begin
      if (s4_fresh && !watch_valid_q) begin
        watch_valid_q  <= 1'b1;
        watch_slot_q   <= s4_slot;
        watch_q        <= s4_granule;
        watch_set_q    <= 1'b1;
        watch_cached_q <= 1'b1;
      end
      if (watch_fresh) begin
        watch_set_q    <= 1'b1;
        watch_cached_q <= 1'b1;
      end
      if (watch_cleared) watch_set_q <= 1'b0;
      if (watch_line_write) watch_cached_q <= 1'b0;
    end
  end

  a_never_marked_twice :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill[watch_slot_q])
                   watch_fresh |-> !watch_set_q);

  // a victim holding the only copy of the watched bit carries it out
  a_victim_keeps_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill[watch_slot_q])
                   (watch_line_beat && watch_set_q && watch_cached_q) |->
                   (s4_data[watch_q[WordBitWidth-1:0]] && wb_beat_dirty));

  // the flush writes back the line holding the only copy of the watched bit
  logic watch_done;

  assign watch_done = flush_done_o[watch_slot_q];

  a_flush_keeps_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill[watch_slot_q])
                   (watch_valid_q && $rose(watch_done)) |->
                   !(watch_set_q && watch_cached_q));
`endif

endmodule
