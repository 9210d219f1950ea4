// ============================================================================
// fv_scanner.sv : scanner read range and retirement harness
// ============================================================================

module fv_scanner
  import sbg_pkg::*;
  import sbg_scanner_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input job_ctx_t     ctx_i,
    input logic         pop_valid_i,
    input stack_entry_t pop_entry_i,
    input logic         cont_ready_i,
    input logic         ref_ready_i,
    input logic         clear_ready_i,
    input logic         live_alloc_ready_i,
    input logic         live_add_ready_i,
    input logic         rd_req_ready_i,
    input logic         rd_rsp_valid_i,
    input mem_rd_rsp_t  rd_rsp_i
);

  // ==========================================================================
  // Small configuration
  // ==========================================================================

  localparam sbg_cfg_t FvCfg = '{
      NumInstances: 4,
      ReadTags: 32,
      MaxWrites: 8,
      ScanIngestTagCap: 22,
      RingDepth: 8,
      EgressDepth: 16,
      BitmapSets: 32,
      BitmapWays: 4,
      Mshrs: 8,
      PoolEntries: 32,
      LiveEntries: 16,
      StackEntries: 512,
      StackHighMark: 496,
      StackLowMark: 16,
      DescEntries: 4,
      ScanObjects: 4,
      ChunkSlots: 4,
      WorkWidth: 36
  };

  localparam int unsigned Slots = FvCfg.ScanObjects;
  localparam int unsigned MaxIds = 16;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                pop_ready;
  logic                cont_valid;
  stack_entry_t        cont_entry;
  logic                ref_valid;
  ref_t                ref_value;
  logic                clear_valid;
  granule_t            clear_granule;
  logic                alloc_valid;
  region_t             alloc_region;
  logic                add_valid;
  region_t             add_region;
  logic         [35:0] add_bytes;
  logic                add_ok;
  logic                rd_req_valid;
  mem_rd_req_t         rd_req;
  logic                rd_rsp_ready;
  logic                bad_valid;
  ref_t                bad_ref;
  work_delta_t         work_inc;
  work_delta_t         work_dec;

  sbg_scanner #(
      .Cfg(FvCfg)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctx_i              (ctx_i),
      .job_load_i         (1'b0),
      .job_abort_i        (1'b0),
      .pop_valid_i        (pop_valid_i),
      .pop_entry_i        (pop_entry_i),
      .pop_ready_o        (pop_ready),
      .cont_valid_o       (cont_valid),
      .cont_entry_o       (cont_entry),
      .cont_ready_i       (cont_ready_i),
      .ref_valid_o        (ref_valid),
      .ref_o              (ref_value),
      .ref_ready_i        (ref_ready_i),
      .clear_valid_o      (clear_valid),
      .clear_granule_o    (clear_granule),
      .clear_ready_i      (clear_ready_i),
      .live_alloc_valid_o (alloc_valid),
      .live_alloc_region_o(alloc_region),
      .live_alloc_ready_i (live_alloc_ready_i),
      .live_add_valid_o   (add_valid),
      .live_add_region_o  (add_region),
      .live_add_bytes_o   (add_bytes),
      .live_add_ok_o      (add_ok),
      .live_add_ready_i   (live_add_ready_i),
      .rd_req_valid_o     (rd_req_valid),
      .rd_req_o           (rd_req),
      .rd_req_ready_i     (rd_req_ready_i),
      .rd_rsp_valid_i     (rd_rsp_valid_i),
      .rd_rsp_i           (rd_rsp_i),
      .rd_rsp_ready_o     (rd_rsp_ready),
      .bad_valid_o        (bad_valid),
      .bad_ref_o          (bad_ref),
      .work_inc_o         (work_inc),
      .work_dec_o         (work_dec)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic     past_valid = 1'b0;
  job_ctx_t ctx_q;

  always_ff @(posedge clk_i) begin
    past_valid <= 1'b1;
    ctx_q      <= ctx_i;
  end

  logic [48:0] heap_end;
  assign heap_end = {1'b0, ctx_i.heap_pa_base} + 49'(ctx_i.heap_limit);

  // a job that passed the descriptor checks, and entries as the stack gives them
  logic [7:0] stacked_q;
  logic       pop_take;
  logic       cont_take;

  assign pop_take  = pop_valid_i && pop_ready;
  assign cont_take = cont_valid && cont_ready_i;

  always_comb begin
    if (!past_valid) begin
      assume (!rst_ni);
    end else begin
      assume (ctx_i == ctx_q);
    end
`ifdef FV_CONTEXT
    // one job context per task keeps the address arithmetic concrete
    assume (ctx_i.heap_pa_base == `FV_BASE);
    assume (ctx_i.heap_limit == `FV_LIMIT);
    assume (ctx_i.tams == `FV_TAMS);
`endif
    assume (ctx_i.heap_limit != '0);
    assume (ctx_i.heap_limit <= offset_t'(HeapLimitMax));
    assume (ctx_i.heap_limit[3:0] == '0);
    assume (ctx_i.tams <= ctx_i.heap_limit);
    assume (ctx_i.tams[3:0] == '0);
    // line reads are aligned in the heap, so the heap base is taken line aligned
    assume (ctx_i.heap_pa_base[5:0] == '0);
    assume (heap_end <= 49'h1_0000_0000_0000);
    assume (pop_entry_i.reserved == '0);
    if (pop_valid_i) begin
      assume (offset_t'({pop_entry_i.granule, 4'd0}) < ctx_i.tams);
      if (pop_entry_i.kind == EntryObject) begin
        assume (pop_entry_i.chunk == '0);
      end else begin
        assume (pop_entry_i.kind == EntryContinuation);
        assume (stacked_q != '0);
        assume (pop_entry_i.chunk != '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stacked_q <= '0;
    end else begin
      stacked_q <= stacked_q + 8'(cont_take)
                 - 8'(pop_take && (pop_entry_i.kind == EntryContinuation));
    end
  end

  // read responses only for reads outstanding, beats in order
  logic [MaxIds-1:0] outstanding_q;
  logic [MaxIds-1:0] line_q;
  logic [MaxIds-1:0] beat_q;
  logic [       3:0] rsp_id;

  assign rsp_id = rd_rsp_i.id[3:0];

  always_comb begin
    if (rd_rsp_valid_i) begin
      assume (rd_rsp_i.id < client_id_t'(MaxIds));
      assume (outstanding_q[rsp_id]);
      assume (rd_rsp_i.beat == beat_q[rsp_id]);
      assume (rd_rsp_i.last == (!line_q[rsp_id] || beat_q[rsp_id]));
      assume (!rd_rsp_i.err && !rd_rsp_i.poison);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      line_q        <= '0;
      beat_q        <= '0;
    end else begin
      if (rd_req_valid && rd_req_ready_i) begin
        outstanding_q[rd_req.id[3:0]] <= 1'b1;
        line_q[rd_req.id[3:0]]        <= rd_req.line;
        beat_q[rd_req.id[3:0]]        <= 1'b0;
      end
      if (rd_rsp_valid_i && rd_rsp_ready) begin
        beat_q[rsp_id] <= 1'b1;
        if (rd_rsp_i.last) begin
          outstanding_q[rsp_id] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Counts
  // ==========================================================================

  logic [7:0] allocs_q;
  logic [7:0] adds_q;
  logic [7:0] cont_pops_q;
  logic [7:0] cont_decs_q;
  logic       idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocs_q    <= '0;
      adds_q      <= '0;
      cont_pops_q <= '0;
      cont_decs_q <= '0;
    end else begin
      allocs_q    <= allocs_q + 8'(alloc_valid && live_alloc_ready_i);
      adds_q      <= adds_q + 8'(add_valid && live_add_ready_i);
      cont_pops_q <= cont_pops_q + 8'(pop_take && (pop_entry_i.kind == EntryContinuation));
      cont_decs_q <= cont_decs_q + 8'(work_dec);
    end
  end

  always_comb begin
    idle = !alloc_valid && !add_valid && !cont_valid && !u_dut.s1_valid_q && !u_dut.s2_valid_q;
    for (int i = 0; i < Slots; i++) begin
      // the free state encodes as zero
      if (u_dut.state_q[i] != '0) begin
        idle = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // State encodings of the window, as in the design
  localparam logic [3:0] StFree = 4'd0;
  localparam logic [3:0] StHeader = 4'd1;
  localparam logic [3:0] StHeaderWait = 4'd2;
  localparam logic [3:0] StLookup = 4'd3;
  localparam logic [3:0] StDescWait = 4'd4;
  localparam logic [3:0] StSize = 4'd5;
  localparam logic [3:0] StEnd = 4'd6;
  localparam logic [3:0] StLimit = 4'd7;
  localparam logic [3:0] StBad = 4'd8;
  localparam logic [3:0] StListWait = 4'd9;
  localparam logic [3:0] StLines = 4'd10;
  localparam logic [3:0] StHeaderJob = 4'd11;
  localparam logic [3:0] StDrain = 4'd12;

  function automatic logic stepping(logic [3:0] state);
    return !(state inside {StFree, StHeaderWait, StDescWait, StListWait});
  endfunction

  logic [ 1:0] slot_log2;
  logic [41:0] tams;
  logic [41:0] limit;

  assign slot_log2 = ctx_i.compressed ? 2'd2 : 2'd3;
  assign tams      = 42'(ctx_i.tams);
  assign limit     = 42'(ctx_i.heap_limit);

  // ==========================================================================
  // Window records
  // ==========================================================================

  // records joined from the field arrays, with the chunk bounds as the step
  // pipeline rebuilds them
  record_t record    [Slots];
  elem_t   elem_first[Slots];
  elem_t   elem_end  [Slots];

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      record[i] =
          join_record(u_dut.object_q[i], u_dut.word1_q[i], u_dut.extent_q[i], u_dut.cursor_q[i]);
      elem_first[i] = elem_t'(record[i].chunk) << $clog2(FvCfg.ChunkSlots);
      elem_end[i] = record[i].cont_needed ? (elem_t'(record[i].chunk) + elem_t'(1)) <<
          $clog2(FvCfg.ChunkSlots) : elem_t'(record[i].length);
    end
  end

  for (genvar i = 0; i < Slots; i++) begin : g_record
    logic [ 3:0] state;
    logic [40:0] offset;
    logic [41:0] line_base;
    logic        scans;
    logic [35:0] array_size;

    assign state = u_dut.state_q[i];
    assign offset = {record[i].granule, 4'd0};
    assign line_base = 42'({offset[40:6], 6'd0});
    assign scans      = ((record[i].entry == EntryContinuation)
                         || !record[i].invalid)
                        && !record[i].empty
                        && !((record[i].kind == KindInstance)
                             && record[i].offset_list);
    assign array_size = ((36'(record[i].length) << slot_log2) + 36'd31) & ~36'd15;

    always_comb begin
      if (past_valid && rst_ni) begin
        if (state != StFree) begin
          assert (42'(offset) < tams);
          assert (record[i].entry inside {EntryObject, EntryContinuation});
          if (record[i].entry == EntryContinuation) begin
            assert (record[i].kind == KindRefArray);
            assert (!record[i].invalid);
            assert (!(state inside {StLookup, StDescWait, StBad, StListWait, StHeaderJob}));
          end
        end
        if ((state == StEnd) && scans) begin
          assert (record[i].kind inside {KindInstance, KindRefArray});
          if (record[i].kind == KindInstance) begin
            assert (record[i].length[15:0] != '0);
            assert (record[i].size == 36'({record[i].length[15:0], 4'd0}));
          end else begin
            assert (elem_first[i] < elem_end[i]);
            assert (elem_end[i] <= 33'(record[i].length));
            assert (record[i].size == array_size);
          end
        end
        if ((state inside {StEnd, StLimit}) && (record[i].entry == EntryObject)
            && !record[i].invalid && (record[i].kind == KindInstance)
            && record[i].offset_list) begin
          assert (record[i].word1[5:0] == '0);
        end
        if (state == StLimit) begin
          assert (record[i].finish == 42'(offset) + 42'(record[i].size));
          if (scans) begin
            assert (record[i].line_next <= 30'(record[i].range_last >> 6));
            assert (line_base + 42'(record[i].range_last) < record[i].finish);
          end
        end
        if (state == StLines) begin
          assert (line_base + 42'(record[i].range_last) < tams);
          assert (record[i].line_next <= 30'(record[i].range_last >> 6));
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [47:0] low_addr;
  logic [ 2:0] open_objects;
  logic [ 2:0] open_conts;
  logic [ 2:0] pending_allocs;

  always_comb begin
    open_objects   = '0;
    open_conts     = '0;
    pending_allocs = '0;
    for (int i = 0; i < Slots; i++) begin
      if (u_dut.state_q[i] != StFree) begin
        if (record[i].entry == EntryObject) begin
          open_objects = open_objects + 3'(!u_dut.alloc_pending_q[i]);
        end else begin
          open_conts = open_conts + 3'd1;
        end
      end
      pending_allocs = pending_allocs + 3'(u_dut.alloc_pending_q[i]);
    end
  end

  assign low_addr = {
    u_dut.u_req.low_high_q + ctx_i.heap_pa_base[47:24] + 24'(u_dut.u_req.low_carry_q),
    u_dut.u_req.low_sum_q
  };

  always_comb begin
    if (past_valid && rst_ni) begin

      // every read lies in the heap and uses a free id
      if (rd_req_valid) begin
        assert (rd_req.rng == RngHeap);
        assert ({1'b0, rd_req.addr} >= {1'b0, ctx_i.heap_pa_base});
        assert ({1'b0, rd_req.addr} < heap_end);
        assert (rd_req.line ? (rd_req.addr[5:0] == '0) : (rd_req.addr[4:0] == '0));
        assert (rd_req.id < client_id_t'(MaxIds));
      end

      // one live add per live allocation
      if (add_valid && live_add_ready_i) begin
        assert (allocs_q != adds_q);
      end
      assert (8'(allocs_q - adds_q) <= 8'(Slots + 2));
      if (idle) begin
        assert (allocs_q == adds_q);
      end

      // continuation work events
      assert (work_dec <= work_delta_t'(1));
      assert (work_inc == work_delta_t'(cont_take));
      assert (8'(cont_pops_q - cont_decs_q) <= 8'(Slots));
      if (idle) begin
        assert (cont_decs_q == cont_pops_q);
      end

      // ----------------------------------------------------------------------
      // Supporting invariants
      // ----------------------------------------------------------------------

      // queue pointers
      assert (u_dut.u_req.u_step.count_q <= 3'd4);
      assert (u_dut.u_req.u_list.count_q <= 2'd2);
      assert (u_dut.u_alloc_fifo.count_q <= 2'd2);
      assert (u_dut.u_add_fifo.count_q <= 2'd2);
      assert (u_dut.u_req.u_step.tail_q == 2'(u_dut.u_req.u_step.head_q
                                                + 2'(u_dut.u_req.u_step.count_q)));
      assert (u_dut.u_req.u_list.tail_q == 1'(u_dut.u_req.u_list.head_q
                                                + 1'(u_dut.u_req.u_list.count_q)));
      assert (u_dut.u_alloc_fifo.tail_q == 1'(u_dut.u_alloc_fifo.head_q
                                               + 1'(u_dut.u_alloc_fifo.count_q)));
      assert (u_dut.u_add_fifo.tail_q == 1'(u_dut.u_add_fifo.head_q
                                             + 1'(u_dut.u_add_fifo.count_q)));

      // request path
      if (u_dut.u_req.low_valid_q) begin
        assert ({1'b0, low_addr} >= {1'b0, ctx_i.heap_pa_base});
        assert ({1'b0, low_addr} < heap_end);
        assert (u_dut.u_req.low_line_q ? (low_addr[5:0] == '0) : (low_addr[4:0] == '0));
        assert (u_dut.u_req.low_id_q < client_id_t'(MaxIds));
      end
      for (int k = 0; k < 4; k++) begin
        if (3'(k) < u_dut.u_req.u_step.count_q) begin
          assert (42'(u_dut.u_req.u_step.storage_q[2'(u_dut.u_req.u_step.head_q + 2'(k))].offset)
                  < limit);
          assert (u_dut.u_req.u_step.storage_q[2'(u_dut.u_req.u_step.head_q + 2'(k))].id
                  < client_id_t'(MaxIds));
          if (u_dut.u_req.u_step.storage_q[2'(u_dut.u_req.u_step.head_q+2'(k))].line) begin
            assert (u_dut.u_req.u_step.storage_q[2'(u_dut.u_req.u_step.head_q + 2'(k))].offset[5:0]
                    == '0);
          end else begin
            assert (u_dut.u_req.u_step.storage_q[2'(u_dut.u_req.u_step.head_q + 2'(k))].offset[4:0]
                    == '0);
          end
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (2'(k) < u_dut.u_req.u_list.count_q) begin
          assert (42'(u_dut.u_req.u_list.storage_q[1'(u_dut.u_req.u_list.head_q + 1'(k))].offset)
                  < limit);
          assert (u_dut.u_req.u_list.storage_q[1'(u_dut.u_req.u_list.head_q + 1'(k))].id
                  < client_id_t'(MaxIds));
          assert (u_dut.u_req.u_list.storage_q[1'(u_dut.u_req.u_list.head_q + 1'(k))].offset[5:0]
                  == '0);
        end
      end

      // step pipeline
      for (int i = 0; i < Slots; i++) begin
        assert (u_dut.state_q[i] <= StDrain);
      end
      if (u_dut.s1_valid_q) begin
        assert (stepping(u_dut.state_q[u_dut.s1_slot_q]));
        assert (u_dut.busy_q[u_dut.s1_slot_q]);
      end
      if (u_dut.s2_valid_q) begin
        assert (stepping(u_dut.state_q[u_dut.s2_slot_q]));
        assert (u_dut.busy_q[u_dut.s2_slot_q]);
        assert (u_dut.s2_state_q == u_dut.state_q[u_dut.s2_slot_q]);
        assert (u_dut.s2_record_q == record[u_dut.s2_slot_q]);
        assert (u_dut.s2_elem_first_q == elem_first[u_dut.s2_slot_q]);
        assert (u_dut.s2_elem_end_q == elem_end[u_dut.s2_slot_q]);
        assert ((u_dut.s2_limit_cmp_q.hi_lt || u_dut.s2_limit_cmp_q.hi_eq && u_dut.s2_limit_cmp_q.lo_lt)
                == (42'(u_dut.s2_record_q.word1[40:0]) < limit));
        assert ((u_dut.s2_tams_cmp_q.hi_lt || u_dut.s2_tams_cmp_q.hi_eq && u_dut.s2_tams_cmp_q.lo_lt)
                == (tams < u_dut.s2_record_q.finish));
        assert ({u_dut.s2_finish_carry_q, u_dut.s2_finish_lo_q}
                == 22'({u_dut.s2_record_q.granule[16:0], 4'd0})
                   + 22'(u_dut.s2_record_q.size[20:0]));
      end
      if (u_dut.s1_valid_q && u_dut.s2_valid_q) begin
        assert (u_dut.s1_slot_q != u_dut.s2_slot_q);
      end
      for (int i = 0; i < Slots; i++) begin
        assert (u_dut.busy_q[i] == ((u_dut.s1_valid_q && (u_dut.s1_slot_q == 2'(i)))
                                    || (u_dut.s2_valid_q && (u_dut.s2_slot_q == 2'(i)))));
      end

      // live allocations and continuations held in the window
      assert (8'(allocs_q - adds_q) == 8'(open_objects) + 8'(u_dut.u_add_fifo.count_q));
      assert (8'(cont_pops_q - cont_decs_q) == 8'(open_conts));
      assert (u_dut.u_alloc_fifo.count_q == 2'(pending_allocs));
      for (int k = 0; k < 2; k++) begin
        if (2'(k) < u_dut.u_alloc_fifo.count_q) begin
          assert (u_dut.alloc_pending_q[u_dut.u_alloc_fifo.storage_q[1'(u_dut.u_alloc_fifo.head_q
                                                                        + 1'(k))].slot]);
        end
      end
      if (u_dut.u_alloc_fifo.count_q == 2'd2) begin
        assert (u_dut.u_alloc_fifo.storage_q[0].slot != u_dut.u_alloc_fifo.storage_q[1].slot);
      end
      for (int i = 0; i < Slots; i++) begin
        if (u_dut.alloc_pending_q[i]) begin
          assert (u_dut.state_q[i] != StFree);
          assert (record[i].entry == EntryObject);
        end
      end
      if (u_dut.s1_valid_q && (u_dut.state_q[u_dut.s1_slot_q] == StDrain)) begin
        assert (!u_dut.alloc_pending_q[u_dut.s1_slot_q]);
      end
      if (u_dut.s2_valid_q && (u_dut.s2_state_q == StDrain)) begin
        assert (!u_dut.alloc_pending_q[u_dut.s2_slot_q]);
      end

      // offset list walker
      if (!u_dut.u_list.active_q) begin
        assert (!u_dut.u_list.stage_valid_q && !u_dut.u_list.cur_valid_q);
      end
      if (u_dut.u_list.active_q) begin
        assert (42'(u_dut.u_list.header_q) + 42'({u_dut.u_list.pos_q, 4'd0})
                + 42'(u_dut.u_list.size_q) <= tams);
        assert (u_dut.u_list.header_q[5:0] == '0);
        assert (u_dut.u_list.next_offset_q[5:0] == '0);
        if (u_dut.u_list.stage_valid_q && u_dut.u_list.stage_end_q) begin
          assert (u_dut.u_list.walk_end_q);
        end
        if (u_dut.u_list.stage_valid_q && u_dut.u_list.stage_hit_q) begin
          assert (37'(u_dut.u_list.stage_pos_q) < 37'({u_dut.u_list.pos_q, 4'd0})
                                                  + 37'(u_dut.u_list.size_q));
        end
        if (u_dut.u_list.cur_valid_q) begin
          assert (37'({u_dut.u_list.cur_line_q, 6'd0}) < 37'({u_dut.u_list.pos_q, 4'd0})
                                                         + 37'(u_dut.u_list.size_q));
        end
      end
    end
  end

endmodule
