// ============================================================================
// fv_job.sv : job unit request ranges and record ordering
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
    input logic                            mem_rd_idle_i,
    input logic                            mem_wr_idle_i,
    input logic                            mem_fault_valid_i,
    input mem_fault_t                      mem_fault_i,
    input logic                            term_done_i,
    input logic                            term_abort_i,
    input logic                            abort_drained_i,
    input logic                            mark_flush_done_i,
    input logic                            live_flush_done_i,
    input logic                            stack_overflow_i,
    input logic                            satb_fault_valid_i,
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

  job_ctx_t                    ctx;
  mem_range_t  [NumRanges-1:0] ranges;
  satb_cfg_t                   satb_cfg;
  logic                        job_load;
  logic                        job_active;
  logic                        job_abort;
  logic                        job_flush;
  logic                        rd_req_valid;
  mem_rd_req_t                 rd_req;
  logic                        rd_room;
  logic                        wr_req_valid;
  mem_wr_req_t                 wr_req;
  logic                        abort_req;
  logic                        irq;
  logic                        awready;
  logic                        wready;
  logic                        bvalid;
  logic        [          1:0] bresp;
  logic                        arready;
  logic                        rvalid;
  logic        [         31:0] rdata;
  logic        [          1:0] rresp;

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
      .satb_cons_i       (32'd0),
      .job_load_o        (job_load),
      .job_active_o      (job_active),
      .job_abort_o       (job_abort),
      .mem_abort_o       (),
      .job_flush_o       (job_flush),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_o          (rd_req),
      .rd_req_ready_i    (rd_req_ready_i),
      .rd_rsp_valid_i    (rd_rsp_valid_i),
      .rd_rsp_i          (rd_rsp_i),
      .rd_room_o         (rd_room),
      .wr_req_valid_o    (wr_req_valid),
      .wr_req_o          (wr_req),
      .wr_req_ready_i    (wr_req_ready_i),
      .mem_rd_idle_i     (mem_rd_idle_i),
      .mem_wr_idle_i     (mem_wr_idle_i),
      .mem_fault_valid_i (mem_fault_valid_i),
      .mem_fault_i       (mem_fault_i),
      .term_done_i       (term_done_i),
      .term_abort_i      (term_abort_i),
      .abort_drained_i   (abort_drained_i),
      .abort_req_o       (abort_req),
      .mark_flush_done_i (mark_flush_done_i),
      .live_flush_done_i (live_flush_done_i),
      .filter_bad_valid_i(1'b0),
      .filter_bad_ref_i  ('0),
      .scan_bad_valid_i  (1'b0),
      .scan_bad_ref_i    ('0),
      .live_stat_valid_i (1'b0),
      .live_stat_bytes_i ('0),
      .stack_spill_i     (1'b0),
      .stack_overflow_i  (stack_overflow_i),
      .satb_fault_valid_i(satb_fault_valid_i),
      .satb_fault_addr_i (satb_fault_addr_i),
      .irq_o             (irq)
  );

  // ==========================================================================
  // Memory responses
  // ==========================================================================

  // A read is answered with beat 0 and then beat 1, and only while one is
  // outstanding.
  logic read_open_q;
  logic read_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q <= 1'b0;
      read_beat_q <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready_i) begin
        read_open_q <= 1'b1;
        read_beat_q <= 1'b0;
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
    end
  end

  // ==========================================================================
  // Record ordering reference
  // ==========================================================================

  // allowed_q: the record may be written. It is set once the flush has been
  // reported complete with the writes idle for two cycles, or once an abort
  // has drained for two cycles, or when the job never loaded.
  logic loaded_q;
  logic flushing_q;
  logic flush_run_q;
  logic drain_run_q;
  logic allowed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q    <= 1'b0;
      flushing_q  <= 1'b0;
      flush_run_q <= 1'b0;
      drain_run_q <= 1'b0;
      allowed_q   <= 1'b0;
    end else begin
      if (rd_req_valid) begin
        loaded_q   <= 1'b0;
        flushing_q <= 1'b0;
        allowed_q  <= 1'b0;
      end
      if (job_load) begin
        loaded_q <= 1'b1;
      end
      if (job_flush) begin
        flushing_q <= 1'b1;
      end
      flush_run_q <= flushing_q && mark_flush_done_i && live_flush_done_i && mem_wr_idle_i;
      drain_run_q <= job_abort && mem_rd_idle_i && mem_wr_idle_i && abort_drained_i;
      if ((flush_run_q && flushing_q && mark_flush_done_i && live_flush_done_i && mem_wr_idle_i)
          || (drain_run_q && job_abort && mem_rd_idle_i && mem_wr_idle_i && abort_drained_i)) begin
        allowed_q <= 1'b1;
      end
    end
  end

  // done_seen_q: DONE has been taken for the loaded job, from its flush pulse
  // to the next descriptor fetch.
  logic done_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_seen_q <= 1'b0;
    end else if (rd_req_valid) begin
      done_seen_q <= 1'b0;
    end else if (job_flush) begin
      done_seen_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  typedef logic [AddrWidth:0] limit_t;

  // the host keeps both rings below the top of the address space
  always_comb begin
    assume (ranges[RngJobRing].limit <= limit_t'(1) << AddrWidth);
    assume (ranges[RngCplRing].limit <= limit_t'(1) << AddrWidth);
  end

  always_comb begin
    if (rst_ni && past_valid) begin
      if (rd_req_valid) begin
        assert (rd_req.rng == RngJobRing);
        assert (rd_req.line);
        assert (rd_req.addr >= ranges[RngJobRing].base);
        assert (limit_t'(rd_req.addr) + limit_t'(LineBytes) <= ranges[RngJobRing].limit);
      end
      if (wr_req_valid) begin
        assert (wr_req.rng == RngCplRing);
        assert (!wr_req.line);
        assert (wr_req.addr >= ranges[RngCplRing].base);
        assert (limit_t'(wr_req.addr) + limit_t'(32) <= ranges[RngCplRing].limit);
        assert (allowed_q || !loaded_q);
      end
      // no fault, CTRL abort or ABORT message after DONE aborts the job
      if (done_seen_q) begin
        assert (!abort_req);
        assert (!job_abort);
      end
    end
  end

endmodule
