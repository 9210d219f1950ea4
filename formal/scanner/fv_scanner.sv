// ============================================================================
// fv_scanner.sv : scanner reads, read ids and work count harness
// ============================================================================

module fv_scanner
  import sbg_pkg::*;
  import sbg_scanner_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input job_ctx_t             ctx_i,
    input logic                 pop_valid_i,
    input stack_entry_t         pop_entry_i,
    input logic                 cont_ready_i,
    input logic                 ref_ready_i,
    input logic                 clear_ready_i,
    input logic                 live_alloc_ready_i,
    input logic                 live_add_ready_i,
    input logic                 rd_req_ready_i,
    input logic                 deliver_i,
    input client_id_t           deliver_id_i,
    input logic         [255:0] deliver_data_i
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
      DescEntries: 64,
      ScanLines: 16,
      ScanHeaderReads: 4,
      ScanFillReads: 2,
      ScanSlotReads: 2,
      ChunkSlots: 4,
      WorkWidth: 36
  };

  localparam int unsigned Ids = 64;

  // one job context keeps the address arithmetic small, with a heap of
  // 64 KiB placed so that its device addresses carry into bit 24
  localparam addr_t FvBase = 48'h0000_00ff_c000;
  localparam offset_t FvLimit = 41'h1_0000;
  localparam offset_t FvTams = 41'h0_c000;
  localparam logic [63:0] FvVa = 64'h0000_7fff_ffff_8000;
  localparam int unsigned CountWidth = 8;

  typedef logic signed [CountWidth-1:0] count_t;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                            pop_ready;
  logic                            cont_valid;
  stack_entry_t                    cont_entry;
  logic                            ref_valid;
  ref_t                            ref_value;
  logic                            clear_valid;
  granule_t                        clear_granule;
  logic                            alloc_valid;
  region_t                         alloc_region;
  logic                            add_valid;
  region_t                         add_region;
  logic         [            35:0] add_bytes;
  logic                            add_ok;
  logic                            rd_req_valid;
  mem_rd_req_t                     rd_req;
  logic                            rd_rsp_valid;
  mem_rd_rsp_t                     rd_rsp;
  logic         [NumScanReads-1:0] rd_room;
  logic                            bad_valid;
  ref_t                            bad_ref;
  work_delta_t                     work_inc;
  work_delta_t                     work_dec;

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
      .rd_rsp_valid_i     (rd_rsp_valid),
      .rd_rsp_i           (rd_rsp),
      .rd_room_o          (rd_room),
      .bad_valid_o        (bad_valid),
      .bad_ref_o          (bad_ref),
      .work_inc_o         (work_inc),
      .work_dec_o         (work_dec)
  );

  // ==========================================================================
  // Job context and entries
  // ==========================================================================

  logic     past_valid = 1'b0;
  job_ctx_t ctx_q;

  always_ff @(posedge clk_i) begin
    past_valid <= 1'b1;
    ctx_q      <= ctx_i;
  end

  logic [48:0] heap_end;
  assign heap_end = {1'b0, ctx_i.heap_pa_base} + 49'(ctx_i.heap_limit);

  always_comb begin
    if (!past_valid) begin
      assume (!rst_ni);
    end else begin
      assume (ctx_i == ctx_q);
    end
    assume (ctx_i.heap_pa_base == FvBase);
    assume (ctx_i.heap_limit == FvLimit);
    assume (ctx_i.tams == FvTams);
    assume (ctx_i.heap_va_base == FvVa);
    assume (pop_entry_i.reserved == '0);
    if (pop_valid_i) begin
      assume (offset_t'({pop_entry_i.granule, 4'd0}) < ctx_i.tams);
      assume (pop_entry_i.kind inside {EntryObject, EntryContinuation});
      if (pop_entry_i.kind == EntryObject) begin
        assume (pop_entry_i.chunk == '0);
      end else begin
        assume (pop_entry_i.chunk != '0);
      end
    end
  end

  // ==========================================================================
  // Memory: reads held by id, started only into room
  // ==========================================================================

  // A line starts in a cycle in which its kind has room, its first beat is
  // presented in the next cycle and its second beat in the one after. Only
  // one line is ever between its start and its first beat, and a line starts
  // no earlier than the cycle of the last beat before it. A read may start as
  // early as the cycle in which its request is taken, earlier than any memory,
  // so that the first dispatch falls within the depth.
  logic       [Ids-1:0] busy_q;
  logic       [Ids-1:0] waiting_q;
  logic       [Ids-1:0] long_q;
  logic                 first_q;
  logic                 first_long_q;
  client_id_t           first_id_q;
  logic                 second_q;
  client_id_t           second_id_q;
  logic                 start;
  logic                 accept;
  logic                 accept_start;
  logic                 start_long;
  scan_read_e           deliver_kind;

  assign accept = rd_req_valid && rd_req_ready_i;
  assign accept_start = accept && (rd_req.id == deliver_id_i);
  assign deliver_kind = scan_read_e'(deliver_id_i[ScanKindLsb+:2]);
  assign start        = deliver_i && (waiting_q[deliver_id_i] || accept_start)
                     && (deliver_id_i[5:4] != 2'd3) && rd_room[deliver_kind]
                     && !(first_q && first_long_q);
  assign start_long = accept_start ? rd_req.line : long_q[deliver_id_i];

  always_comb begin
    rd_rsp_valid = first_q || second_q;
    rd_rsp       = '0;
    rd_rsp.data  = deliver_data_i;
    rd_rsp.id    = second_q ? second_id_q : first_id_q;
    rd_rsp.beat  = second_q;
    rd_rsp.last  = second_q || !first_long_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      waiting_q    <= '0;
      long_q       <= '0;
      first_q      <= 1'b0;
      first_long_q <= 1'b0;
      first_id_q   <= '0;
      second_q     <= 1'b0;
      second_id_q  <= '0;
    end else begin
      first_q  <= start;
      second_q <= first_q && first_long_q;
      if (first_q) begin
        second_id_q <= first_id_q;
      end
      if (rd_rsp_valid && rd_rsp.last) begin
        busy_q[rd_rsp.id] <= 1'b0;
      end
      if (accept) begin
        busy_q[rd_req.id]    <= 1'b1;
        waiting_q[rd_req.id] <= 1'b1;
        long_q[rd_req.id]    <= rd_req.line;
      end
      if (start) begin
        first_id_q              <= deliver_id_i;
        first_long_q            <= start_long;
        waiting_q[deliver_id_i] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Work count as the termination detector sees it
  // ==========================================================================

  count_t work_q;
  count_t work_next;

  assign work_next = work_q + count_t'(pop_valid_i && pop_ready) + count_t'(work_inc)
                   - count_t'(work_dec) - count_t'(add_valid && live_add_ready_i)
                   - count_t'(clear_valid && clear_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q <= '0;
    end else begin
      work_q <= work_next;
    end
  end

  logic holds;
  assign holds = u_dut.store_busy || u_dut.obj_busy || u_dut.gen_busy || u_dut.list_busy
              || (busy_q != '0) || (u_dut.header_busy_q != '0) || (u_dut.fill_busy_q != '0)
              || (u_dut.slot_busy_q != '0) || u_dut.low_valid_q || u_dut.pick_valid
              || rd_req_valid || ref_valid || cont_valid || clear_valid || add_valid
              || bad_valid || alloc_valid || u_dut.list_head_valid;

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(posedge clk_i) begin
    if (past_valid && rst_ni) begin
      // the count never goes below zero and holds while anything is held
      assert (work_q >= 0);
      assert (!holds || (work_q > 0));
      assert (holds || (u_dut.owed_q != '0) || (work_q == 0));

      // one beat a cycle, and every stored line finds a free line and buffer room
      assert (!(first_q && second_q));
      if (u_dut.u_store.rsp_line_first) begin
        assert (!rd_rsp.last);
        assert (u_dut.u_store.free_q[u_dut.u_store.alloc_line]);
      end
      if (u_dut.u_store.buffer_push) begin
        assert (u_dut.u_store.buffer_count_q <= 2'd1);
      end

      // every read in the heap, aligned, and on an id not in flight
      if (rd_req_valid) begin
        assert (rd_req.rng == RngHeap);
        assert (rd_req.addr >= ctx_i.heap_pa_base);
        assert ({1'b0, rd_req.addr} < heap_end);
        assert (rd_req.line ? (rd_req.addr[5:0] == '0) : (rd_req.addr[4:0] == '0));
        assert (!busy_q[rd_req.id]);
        assert (rd_req.id[5:4] != 2'd3);
      end
    end
  end

`ifdef FV_COVER
  // the last beat of a header line and a dispatch
  always @(posedge clk_i) begin
    if (past_valid && rst_ni) begin
      cover (rd_rsp_valid && (rd_rsp.id[5:4] == 2'd0) && rd_rsp.last);
      cover (u_dut.u_object.dispatch);
    end
  end
`endif

  logic unused_bits;
  assign unused_bits = ^{cont_entry, ref_value, clear_granule, alloc_region, add_region,
                         add_bytes, add_ok, bad_ref, live_alloc_ready_i};

endmodule
