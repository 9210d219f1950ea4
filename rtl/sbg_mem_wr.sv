// ============================================================================
// sbg_mem_wr.sv : write queue, AW/W issue and write tracking
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_mem_wr
  import sbg_pkg::*;
#(
    parameter sbg_cfg_t    Cfg          = SbgDefaultCfg,
    parameter type         wr_req_t     = mem_wr_req_t,
    parameter int unsigned TrackEntries = 12
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input mem_range_t [NumRanges-1:0] ranges_i,
    input logic                       job_abort_i,

    // clients
    input  logic    [NumWrClients-1:0] wr_req_valid_i,
    input  wr_req_t [NumWrClients-1:0] wr_req_i,
    output logic    [NumWrClients-1:0] wr_req_ready_o,

    // writes in flight, for the read-after-write hold
    output logic [TrackEntries-1:0]                track_valid_o,
    output logic [TrackEntries-1:0][AddrWidth-7:0] track_line_o,

    // AXI write channels
    output logic                   m_axi_awvalid_o,
    input  logic                   m_axi_awready_i,
    output logic  [AxiIdWidth-1:0] m_axi_awid_o,
    output addr_t                  m_axi_awaddr_o,
    output logic  [           7:0] m_axi_awlen_o,
    output logic  [           2:0] m_axi_awsize_o,
    output logic  [           1:0] m_axi_awburst_o,
    output logic  [           3:0] m_axi_awcache_o,
    output logic  [           2:0] m_axi_awprot_o,
    output logic                   m_axi_wvalid_o,
    input  logic                   m_axi_wready_i,
    output logic  [ DataWidth-1:0] m_axi_wdata_o,
    output logic  [ StrbWidth-1:0] m_axi_wstrb_o,
    output logic                   m_axi_wlast_o,
    input  logic                   m_axi_bvalid_i,
    output logic                   m_axi_bready_o,
    input  logic  [AxiIdWidth-1:0] m_axi_bid_i,
    input  logic  [           1:0] m_axi_bresp_i,

    // status and faults
    output logic       idle_o,
    output logic       range_fault_o,
    output addr_t      range_fault_addr_o,
    output logic       resp_fault_o,
    output mem_fault_e resp_fault_kind_o,
    output addr_t      resp_fault_addr_o
);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned SlotWidth = $clog2(TrackEntries);
  localparam int unsigned CountWidth = $clog2(Cfg.MaxWrites + 1);
  localparam int unsigned LineLsb = 6;
  localparam int unsigned BeatLsb = 5;

  localparam logic [2:0] BeatSize = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [AddrWidth-LineLsb-1:0] line_addr_t;
  typedef logic [AddrWidth-BeatLsb-1:0] beat_addr_t;

  typedef struct packed {
    slot_t                  slot;
    addr_t                  addr;
    logic                   line;
    logic [2*DataWidth-1:0] data;
    logic [2*StrbWidth-1:0] strb;
  } queue_entry_t;

  localparam count_t MaxOutstanding = count_t'(Cfg.MaxWrites);

  // ==========================================================================
  // Write tracker
  // ==========================================================================

  // Every write is tracked from acceptance until its B response (or its drop),
  // so that a later read of the same line is held.
  logic       [TrackEntries-1:0] track_valid_q;
  beat_addr_t [TrackEntries-1:0] track_addr_q;
  logic       [TrackEntries-1:0] track_alloc;
  logic       [TrackEntries-1:0] track_free;
  logic                          any_slot;
  slot_t                         free_slot;

  always_comb begin
    any_slot  = 1'b0;
    free_slot = '0;
    for (int i = TrackEntries - 1; i >= 0; i--) begin
      if (!track_valid_q[i]) begin
        any_slot  = 1'b1;
        free_slot = slot_t'(i);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < TrackEntries; i++) begin
      track_line_o[i] = line_addr_t'(track_addr_q[i] >> (LineLsb - BeatLsb));
    end
  end

  assign track_valid_o = track_valid_q;

  // ==========================================================================
  // Accept
  // ==========================================================================

  logic    [NumWrClients-1:0] eligible;
  logic    [NumWrClients-1:0] accept_gnt;
  logic                       s1_ready;
  logic                       accept;
  wr_req_t                    accept_req;

  assign eligible = wr_req_valid_i & {NumWrClients{any_slot}};
  assign accept   = s1_ready && !job_abort_i && (eligible != '0);

  sbg_rr_arb #(
      .N(NumWrClients)
  ) u_accept_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (eligible),
      .ack_i (accept),
      .gnt_o (accept_gnt)
  );

  // Requests are taken and dropped during an abort so that no client stalls.
  assign wr_req_ready_o = job_abort_i ? '1 : (accept_gnt & {NumWrClients{s1_ready}});

  always_comb begin
    accept_req = '0;
    for (int c = 0; c < NumWrClients; c++) begin
      if (accept_gnt[c]) begin
        accept_req = accept_req | wr_req_i[c];
      end
    end
  end

  // ==========================================================================
  // Stage 1: range check
  // ==========================================================================

  logic         s1_valid_q;
  mem_range_e   s1_rng_q;
  queue_entry_t s1_entry_q;
  logic         s1_advance;

  logic         s2_valid_q;
  queue_entry_t s2_entry_q;
  logic         s2_leave;

  assign s1_ready   = !s1_valid_q || s1_advance;
  assign s1_advance = s1_valid_q && (!s2_valid_q || s2_leave);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (accept) begin
      s1_valid_q <= 1'b1;
    end else if (s1_advance) begin
      s1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_rng_q        <= accept_req.rng;
      s1_entry_q.slot <= free_slot;
      s1_entry_q.addr <= accept_req.addr;
      s1_entry_q.line <= accept_req.line;
      s1_entry_q.data <= accept_req.data;
      s1_entry_q.strb <= accept_req.strb;
    end
  end

  logic range_ok;

  sbg_mem_guard u_guard (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ranges_i(ranges_i),
      .load_i  (s1_advance),
      .rng_i   (s1_rng_q),
      .addr_i  (s1_entry_q.addr),
      .line_i  (s1_entry_q.line),
      .ok_o    (range_ok)
  );

  // ==========================================================================
  // Stage 2: drop or queue
  // ==========================================================================

  logic queue_push_ready;
  logic s2_drop;
  logic s2_issue;

  assign s2_drop  = s2_valid_q && (job_abort_i || !range_ok);
  assign s2_issue = s2_valid_q && !job_abort_i && range_ok && queue_push_ready;
  assign s2_leave = s2_drop || s2_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (s1_advance) begin
      s2_valid_q <= 1'b1;
    end else if (s2_leave) begin
      s2_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_advance) begin
      s2_entry_q <= s1_entry_q;
    end
  end

  assign range_fault_o      = s2_valid_q && !job_abort_i && !range_ok;
  assign range_fault_addr_o = s2_entry_q.addr;

  // ==========================================================================
  // Write queue
  // ==========================================================================

  queue_entry_t queue_head;
  logic         queue_head_valid;
  logic         queue_pop;

  /* verilator lint_off PINCONNECTEMPTY */  // the queue count is not needed
  sbg_fifo #(
      .T    (queue_entry_t),
      .Depth(2)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (s2_issue),
      .in_data_i  (s2_entry_q),
      .in_ready_o (queue_push_ready),
      .out_valid_o(queue_head_valid),
      .out_data_o (queue_head),
      .out_ready_i(queue_pop),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // AW and W
  // ==========================================================================

  logic   aw_done_q;
  logic   aw_hold_q;
  logic   w_beat_q;
  count_t outstanding_q;
  logic   aw_fire;
  logic   w_fire;
  logic   w_end;
  logic   queue_drop;
  logic   b_push_ready;

  // An AW already presented stays valid through an abort, as AXI requires.
  assign m_axi_awvalid_o = queue_head_valid && !aw_done_q &&
                           (aw_hold_q || (!job_abort_i && (outstanding_q < MaxOutstanding)));
  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign queue_drop = queue_head_valid && !aw_done_q && !aw_hold_q && job_abort_i;

  assign m_axi_wvalid_o = queue_head_valid && aw_done_q;
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign w_end = w_fire && m_axi_wlast_o;
  assign queue_pop = w_end || queue_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_done_q <= 1'b0;
      aw_hold_q <= 1'b0;
      w_beat_q  <= 1'b0;
    end else begin
      aw_hold_q <= m_axi_awvalid_o && !m_axi_awready_i;
      if (aw_fire) begin
        aw_done_q <= 1'b1;
      end else if (w_end) begin
        aw_done_q <= 1'b0;
      end
      if (w_end) begin
        w_beat_q <= 1'b0;
      end else if (w_fire) begin
        w_beat_q <= 1'b1;
      end
    end
  end

  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = queue_head.addr;
  assign m_axi_awlen_o = {7'd0, queue_head.line};
  assign m_axi_awsize_o = BeatSize;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awcache_o = CacheBufferable;
  assign m_axi_awprot_o = '0;

  assign m_axi_wdata_o = w_beat_q ? queue_head.data[DataWidth+:DataWidth] : queue_head.data[0+:DataWidth];
  assign m_axi_wstrb_o = w_beat_q ? queue_head.strb[StrbWidth+:StrbWidth] : queue_head.strb[0+:StrbWidth];
  assign m_axi_wlast_o = w_beat_q == queue_head.line;

  // ==========================================================================
  // B channel
  // ==========================================================================

  logic        bready_q;
  logic        b_valid_q;
  logic  [1:0] b_resp_q;
  slot_t       b_slot;
  logic        b_slot_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q  <= '0;
    end else begin
      bready_q  <= 1'b1;
      b_valid_q <= m_axi_bvalid_i && bready_q;
      if (m_axi_bvalid_i && bready_q) begin
        b_resp_q <= m_axi_bresp_i;
      end
    end
  end

  assign m_axi_bready_o = bready_q;

  // slots of issued writes, oldest first
  /* verilator lint_off PINCONNECTEMPTY */  // the queue count is not needed
  sbg_fifo #(
      .T    (slot_t),
      .Depth(Cfg.MaxWrites)
  ) u_b_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (aw_fire),
      .in_data_i  (queue_head.slot),
      .in_ready_o (b_push_ready),
      .out_valid_o(b_slot_valid),
      .out_data_o (b_slot),
      .out_ready_i(b_valid_q),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + count_t'(aw_fire) - count_t'(b_valid_q);
    end
  end

  assign resp_fault_o      = b_valid_q && b_resp_q[1];
  assign resp_fault_kind_o = (b_resp_q == RespSlvErr) ? FaultSlvErr : FaultDecErr;
  assign resp_fault_addr_o = {track_addr_q[b_slot], BeatLsb'(0)};

  // ==========================================================================
  // Tracker update
  // ==========================================================================

  always_comb begin
    track_alloc = '0;
    track_free  = '0;
    if (accept) begin
      track_alloc[free_slot] = 1'b1;
    end
    if (s2_drop) begin
      track_free[s2_entry_q.slot] = 1'b1;
    end
    if (queue_drop) begin
      track_free[queue_head.slot] = 1'b1;
    end
    if (b_valid_q) begin
      track_free[b_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q <= '0;
    end else begin
      track_valid_q <= (track_valid_q | track_alloc) & ~track_free;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      track_addr_q[free_slot] <= beat_addr_t'(accept_req.addr >> BeatLsb);
    end
  end

  assign idle_o = (track_valid_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // range class of the request in stage 2, for the checks only
  mem_range_e               s2_rng_check_q;
  logic       [AddrWidth:0] s2_end_check;

  always_ff @(posedge clk_i) begin
    if (s1_advance) begin
      s2_rng_check_q <= s1_rng_q;
    end
  end

  assign s2_end_check = {1'b0, s2_entry_q.addr} + (s2_entry_q.line ? 49'd64 : 49'd32);

  a_issue_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s2_issue |-> ((s2_rng_check_q < mem_range_e'(NumRanges)) &&
                                (ranges_i[s2_rng_check_q].base <= s2_entry_q.addr) &&
                                (s2_end_check <= ranges_i[s2_rng_check_q].limit)));

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (m_axi_awvalid_o && !m_axi_awready_i)
                   |=> (m_axi_awvalid_o && $stable(
      m_axi_awaddr_o
  ) && $stable(
      m_axi_awlen_o
  )));

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (m_axi_wvalid_o && !m_axi_wready_i)
                   |=> (m_axi_wvalid_o && $stable(
      m_axi_wdata_o
  ) && $stable(
      m_axi_wstrb_o
  ) && $stable(
      m_axi_wlast_o
  )));

  a_outstanding_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= MaxOutstanding);

  a_b_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |-> b_push_ready);

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> b_slot_valid);

  a_bid_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (m_axi_bvalid_i && bready_q) |-> (m_axi_bid_i == '0));

  a_track_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((track_alloc & track_valid_q) == '0));

  a_track_free_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((track_free & ~track_valid_q) == '0));

  a_no_aw_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (job_abort_i && m_axi_awvalid_o) |-> aw_hold_q);
`endif

endmodule
