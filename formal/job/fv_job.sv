// ============================================================================
// fv_job.sv : job unit requests, windows and record ordering
// ============================================================================

module fv_job
  import sbg_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            s_axil_awvalid_i,
    input logic        [LiteAddrWidth-1:0] s_axil_awaddr_i,
    input logic                            s_axil_wvalid_i,
    input logic        [LiteDataWidth-1:0] s_axil_wdata_i,
    input logic        [              3:0] s_axil_wstrb_i,
    input logic                            s_axil_bready_i,
    input logic                            s_axil_arvalid_i,
    input logic        [LiteAddrWidth-1:0] s_axil_araddr_i,
    input logic                            s_axil_rready_i,
    input logic                            rd_req_ready_i,
    input logic                            rd_rsp_valid_i,
    input mem_rd_rsp_t                     rd_rsp_i,
    input logic                            wr_req_ready_i,
    input logic        [     NumSlots-1:0] mem_rd_idle_i,
    input logic        [     NumSlots-1:0] mem_wr_idle_i,
    input logic        [     NumSlots-1:0] mark_wb_idle_i,
    input logic        [     NumSlots-1:0] mark_mshr_idle_i,
    input logic        [     NumSlots-1:0] live_wb_idle_i,
    input logic                            mem_fault_valid_i,
    input mem_fault_t                      mem_fault_i,
    input logic        [     NumSlots-1:0] term_done_i,
    input logic        [     NumSlots-1:0] term_abort_i,
    input logic        [     NumSlots-1:0] abort_drained_i,
    input logic        [     NumSlots-1:0] mark_flush_done_i,
    input logic        [     NumSlots-1:0] live_flush_done_i,
    input logic        [     NumSlots-1:0] list_flush_done_i,
    input logic        [     NumSlots-1:0] go_i,
    input logic        [     NumSlots-1:0] stack_overflow_i,
    input logic                            satb_fault_valid_i,
    input slot_t                           satb_fault_slot_i,
    input addr_t                           satb_fault_addr_i
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic past_valid = 1'b0;

  always_ff @(posedge clk_i) past_valid <= 1'b1;

  always_comb begin
    if (!past_valid) assume (!rst_ni);
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  typedef logic [AddrWidth:0] limit_t;

  job_ctx_t    [NumSlots-1:0]                ctx;
  mem_range_t  [NumSlots-1:0][NumRanges-1:0] ranges;
  satb_cfg_t   [NumSlots-1:0]                satb_cfg;
  logic        [NumSlots-1:0]                job_load;
  logic        [NumSlots-1:0]                job_active;
  logic        [NumSlots-1:0]                job_abort;
  logic        [NumSlots-1:0]                job_flush;
  logic        [NumSlots-1:0]                abort_req;
  logic        [NumSlots-1:0]                irq;
  logic                                      split;
  logic                                      rd_req_valid;
  mem_rd_req_t                               rd_req;
  logic                                      rd_room;
  addr_t                                     rd_fault_addr;
  logic                                      wr_req_valid;
  mem_wr_req_t                               wr_req;
  logic                                      awready;
  logic                                      wready;
  logic                                      bvalid;
  logic        [          1:0]               bresp;
  logic                                      arready;
  logic                                      rvalid;
  logic        [         31:0]               rdata;
  logic        [          1:0]               rresp;

  sbg_job u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .instance_id_i     (2'd0),
      .egress_up_i       (1'b1),
      .ingress_up_i      (1'b1),
      .s_axil_awvalid_i  (s_axil_awvalid_i),
      .s_axil_awready_o  (awready),
      .s_axil_awaddr_i   (s_axil_awaddr_i),
      .s_axil_awprot_i   (3'd0),
      .s_axil_wvalid_i   (s_axil_wvalid_i),
      .s_axil_wready_o   (wready),
      .s_axil_wdata_i    (s_axil_wdata_i),
      .s_axil_wstrb_i    (s_axil_wstrb_i),
      .s_axil_bvalid_o   (bvalid),
      .s_axil_bready_i   (s_axil_bready_i),
      .s_axil_bresp_o    (bresp),
      .s_axil_arvalid_i  (s_axil_arvalid_i),
      .s_axil_arready_o  (arready),
      .s_axil_araddr_i   (s_axil_araddr_i),
      .s_axil_arprot_i   (3'd0),
      .s_axil_rvalid_o   (rvalid),
      .s_axil_rready_i   (s_axil_rready_i),
      .s_axil_rdata_o    (rdata),
      .s_axil_rresp_o    (rresp),
      .ctx_o             (ctx),
      .ranges_o          (ranges),
      .satb_cfg_o        (satb_cfg),
      .satb_cons_i       ('0),
      .job_load_o        (job_load),
      .job_active_o      (job_active),
      .job_abort_o       (job_abort),
      .mem_abort_o       (),
      .job_flush_o       (job_flush),
      .split_o           (split),
      .go_i              (go_i),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_o          (rd_req),
      .rd_req_ready_i    (rd_req_ready_i),
      .rd_rsp_valid_i    (rd_rsp_valid_i),
      .rd_rsp_i          (rd_rsp_i),
      .rd_room_o         (rd_room),
      .rd_fault_addr_o   (rd_fault_addr),
      .wr_req_valid_o    (wr_req_valid),
      .wr_req_o          (wr_req),
      .wr_req_ready_i    (wr_req_ready_i),
      .mem_rd_idle_i     (mem_rd_idle_i),
      .mem_wr_idle_i     (mem_wr_idle_i),
      .mark_wb_idle_i    (mark_wb_idle_i),
      .mark_mshr_idle_i  (mark_mshr_idle_i),
      .live_wb_idle_i    (live_wb_idle_i),
      .mem_fault_valid_i (mem_fault_valid_i),
      .mem_fault_i       (mem_fault_i),
      .term_done_i       (term_done_i),
      .term_abort_i      (term_abort_i),
      .abort_drained_i   (abort_drained_i),
      .abort_req_o       (abort_req),
      .mark_flush_done_i (mark_flush_done_i),
      .live_flush_done_i (live_flush_done_i),
      .list_flush_done_i (list_flush_done_i),
      .filter_bad_valid_i(1'b0),
      .filter_bad_slot_i (1'b0),
      .filter_bad_ref_i  ('0),
      .scan_bad_valid_i  (1'b0),
      .scan_bad_slot_i   (1'b0),
      .scan_bad_ref_i    ('0),
      .live_stat_valid_i (1'b0),
      .live_stat_slot_i  (1'b0),
      .live_stat_bytes_i ('0),
      .stack_spill_i     ('0),
      .stack_overflow_i  (stack_overflow_i),
      .satb_fault_valid_i(satb_fault_valid_i),
      .satb_fault_slot_i (satb_fault_slot_i),
      .satb_fault_addr_i (satb_fault_addr_i),
      .irq_o             (irq)
  );

  // ==========================================================================
  // Memory responses and windows
  // ==========================================================================

  // A read is answered with beat 0 and then beat 1, in its own slot, and only
  // while one is outstanding.
  logic  read_open_q;
  logic  read_beat_q;
  slot_t read_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q <= 1'b0;
      read_beat_q <= 1'b0;
      read_slot_q <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready_i) begin
        read_open_q <= 1'b1;
        read_beat_q <= 1'b0;
        read_slot_q <= rd_req.slot;
      end else if (rd_rsp_valid_i) begin
        read_beat_q <= 1'b1;
        if (rd_rsp_i.last) read_open_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rd_rsp_valid_i) begin
      assume (read_open_q);
      assume (rd_rsp_i.beat == read_beat_q);
      assume (rd_rsp_i.last == read_beat_q);
      assume (rd_rsp_i.slot == read_slot_q);
    end
  end

  // The management side moves a window only while both slots are idle.
  logic idle_all;

  assign idle_all = (u_dut.g_slot[0].u_slot.state_q == 4'd0)
                    && (u_dut.g_slot[1].u_slot.state_q == 4'd0);

  always_comb begin
    if (u_dut.u_regs.mgmt_write) assume (idle_all);
  end

  // ==========================================================================
  // Record ordering reference, per slot
  // ==========================================================================

  // allowed_q: the record may be written. It is set once the flush has been
  // reported complete by the bitmap, live-byte and list units with the slot's
  // writes idle for two cycles, or once an
  // abort has drained for two cycles, or when the job never loaded.
  logic [NumSlots-1:0] loaded_q;
  logic [NumSlots-1:0] flushing_q;
  logic [NumSlots-1:0] flush_run_q;
  logic [NumSlots-1:0] drain_run_q;
  logic [NumSlots-1:0] allowed_q;
  logic [NumSlots-1:0] done_seen_q;
  logic [NumSlots-1:0] flush_run;
  logic [NumSlots-1:0] drain_run;
  logic [NumSlots-1:0] fetch_start;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_ref
    assign fetch_start[slot] = u_dut.grant[slot];
    assign flush_run[slot] = flushing_q[slot] && mark_flush_done_i[slot]
                             && live_flush_done_i[slot] && list_flush_done_i[slot]
                             && mem_wr_idle_i[slot];
    assign drain_run[slot] = job_abort[slot] && mem_rd_idle_i[slot] && mem_wr_idle_i[slot]
                             && mark_wb_idle_i[slot] && live_wb_idle_i[slot]
                             && abort_drained_i[slot];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        loaded_q[slot]    <= 1'b0;
        flushing_q[slot]  <= 1'b0;
        flush_run_q[slot] <= 1'b0;
        drain_run_q[slot] <= 1'b0;
        allowed_q[slot]   <= 1'b0;
        done_seen_q[slot] <= 1'b0;
      end else begin
        if (fetch_start[slot]) begin
          loaded_q[slot]    <= 1'b0;
          flushing_q[slot]  <= 1'b0;
          allowed_q[slot]   <= 1'b0;
          done_seen_q[slot] <= 1'b0;
        end
        if (job_load[slot]) loaded_q[slot] <= 1'b1;
        if (job_flush[slot]) begin
          flushing_q[slot]  <= 1'b1;
          done_seen_q[slot] <= 1'b1;
        end
        flush_run_q[slot] <= flush_run[slot];
        drain_run_q[slot] <= drain_run[slot];
        if ((flush_run_q[slot] && flush_run[slot]) || (drain_run_q[slot] && drain_run[slot])) begin
          allowed_q[slot] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  function automatic logic in_window(input slot_t slot, input addr_t addr, input limit_t bytes);
    return ({1'b0, addr} >= {1'b0, u_dut.win_base[slot], 12'd0})
           && (limit_t'(addr) + bytes <= {1'b0, u_dut.win_limit[slot], 12'd0});
  endfunction

  // the host keeps both rings below the top of the address space
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      assume (ranges[slot][RngJobRing].limit <= limit_t'(1) << AddrWidth);
      assume (ranges[slot][RngCplRing].limit <= limit_t'(1) << AddrWidth);
    end
  end

  always_comb begin
    if (rst_ni && past_valid) begin
      // every read and write of the unit lies in its ring and its window
      if (rd_req_valid) begin
        assert (rd_req.rng == RngJobRing);
        assert (rd_req.line);
        assert (rd_req.addr >= ranges[rd_req.slot][RngJobRing].base);
        assert (limit_t'(rd_req.addr) + limit_t'(LineBytes) <= ranges[rd_req.slot][RngJobRing].limit);
        assert (in_window(rd_req.slot, rd_req.addr, limit_t'(LineBytes)));
      end
      if (wr_req_valid) begin
        assert (wr_req.rng == RngCplRing);
        assert (!wr_req.line);
        assert (wr_req.addr >= ranges[wr_req.slot][RngCplRing].base);
        assert (limit_t'(wr_req.addr) + limit_t'(32) <= ranges[wr_req.slot][RngCplRing].limit);
        assert (in_window(wr_req.slot, wr_req.addr, limit_t'(32)));
        assert (allowed_q[wr_req.slot] || !loaded_q[wr_req.slot]);
      end
      for (int slot = 0; slot < NumSlots; slot++) begin
        // no fault, CTRL abort or ABORT message after DONE aborts the job
        if (done_seen_q[slot]) begin
          assert (!abort_req[slot]);
          assert (!job_abort[slot]);
        end
      end
      // the descriptor read's fault address is the one issued
      if (u_dut.seq_q == 3'd3) assert (rd_fault_addr == u_dut.desc_addr);
    end
  end

  // STATUS bit 1 is clear from a job's completion to the next load
  logic [NumSlots-1:0] ended_q;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_status
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        ended_q[slot] <= 1'b0;
      end else if (u_dut.g_slot[slot].u_slot.finish) begin
        ended_q[slot] <= 1'b1;
      end else if (job_load[slot]) begin
        ended_q[slot] <= 1'b0;
      end
    end

    always_comb begin
      if (rst_ni && past_valid && ended_q[slot]) begin
        assert (!u_dut.g_slot[slot].u_slot.u_page.job_abort_i);
      end
    end
  end

endmodule
