// ============================================================================
// fv_term.sv : termination detectors with abstract work
// ============================================================================

module fv_term
  import sbg_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] root_i,
    input logic [1:0] retire_i,
    input logic [1:0] child_i,
    input logic [1:0] remote_i,
    input logic [1:0] send_i,
    input logic [1:0] deliver_i,
    input logic [1:0] mem_idle_i,
    input logic [1:0] link_hold_i,
    input logic [1:0] links_up_i
);

  // --------------------------------------------------------------------------
  // Small configuration
  // --------------------------------------------------------------------------

  localparam int unsigned N = 2;
  localparam int unsigned Budget = 2;
  localparam int unsigned Deadline = 45;

  localparam sbg_cfg_t FvCfg = '{
      NumInstances: N,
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
      ScanHeaderReads: 13,
      ScanFillReads: 4,
      ScanSlotReads: 8,
      ChunkSlots: 256,
      WorkWidth: 6
  };

  localparam job_tag_t Tag = 8'h21;

  typedef logic [2:0] small_t;

  // --------------------------------------------------------------------------
  // Reset in the first cycle, every node loads in the next
  // --------------------------------------------------------------------------

  logic past_valid = 1'b0;
  always_ff @(posedge clk_i) past_valid <= 1'b1;
  always_comb if (!past_valid) assume (!rst_ni);

  logic loaded_q;
  logic load;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) loaded_q <= 1'b0;
    else loaded_q <= 1'b1;
  end
  assign load = rst_ni && !loaded_q;

  job_ctx_t ctx;
  always_comb begin
    ctx     = '0;
    ctx.tag = Tag;
  end

  // --------------------------------------------------------------------------
  // Abstract work: items, own REF queue, REFs in flight, one root each
  // --------------------------------------------------------------------------

  small_t            items      [N];
  small_t            queued     [N];
  small_t            flight     [N];
  logic              root_left  [N];
  small_t            budget_q;
  logic              go         [N];
  logic              declare    [N];
  logic              done       [N];
  logic              declared_q;
  logic      [N-1:0] done_seen_q;
  logic              ctl_valid  [N];
  ring_msg_t         ctl_msg    [N];
  logic              ctl_ready  [N];
  logic              link_q     [N];
  ring_msg_t         link_msg   [N];

  logic      [N-1:0] ev_root;
  logic      [N-1:0] ev_retire;
  logic      [N-1:0] ev_child;
  logic      [N-1:0] ev_remote;
  logic      [N-1:0] ev_send;
  logic      [N-1:0] ev_deliver;

  // a REF is sent to the next node; its owner does not matter to the counts
  for (genvar k = 0; k < N; k++) begin : g_events
    assign ev_root[k] = root_i[k] && root_left[k] && loaded_q;
    assign ev_retire[k] = retire_i[k] && (items[k] != '0);
    assign ev_child[k] = child_i[k] && (items[k] != '0) && (budget_q != '0) && !ev_retire[k];
    assign ev_remote[k]  = remote_i[k] && (items[k] != '0) && (budget_q != '0)
                           && !ev_child[k] && !ev_retire[k] && (queued[k] != 3'd3);
    assign ev_send[k] = send_i[k] && (queued[k] != '0) && go[k];
    assign ev_deliver[k] = deliver_i[k] && (flight[k] != '0);
  end

  // the budget allows one creation per cycle
  logic [N-1:0] grant;
  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int k = 0; k < N; k++) begin
      grant[k] = (ev_child[k] || ev_remote[k]) && !taken;
      if (grant[k]) taken = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= small_t'(Budget);
      for (int k = 0; k < N; k++) begin
        items[k]     <= '0;
        queued[k]    <= '0;
        flight[k]    <= '0;
        root_left[k] <= 1'b1;
      end
    end else begin
      if (grant != '0) budget_q <= budget_q - small_t'(1);
      for (int k = 0; k < N; k++) begin
        automatic int unsigned prev = (k + N - 1) % N;
        items[k] <= items[k] + small_t'(ev_root[k]) + small_t'(ev_child[k] && grant[k])
                    + small_t'(ev_deliver[k]) - small_t'(ev_retire[k]);
        queued[k] <= queued[k] + small_t'(ev_remote[k] && grant[k]) - small_t'(ev_send[k]);
        flight[k] <= flight[k] + small_t'(ev_send[prev]) - small_t'(ev_deliver[k]);
        if (ev_root[k]) root_left[k] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Detectors joined by one-slot control links
  // --------------------------------------------------------------------------

  for (genvar k = 0; k < N; k++) begin : g_node
    localparam int unsigned Prev = (k + N - 1) % N;

    logic ref_sent;
    logic ref_recv;
    assign ref_sent = ev_remote[k] && grant[k];
    assign ref_recv = ev_deliver[k];

    assign ctl_ready[k] = !link_q[k];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_q[k] <= 1'b0;
      end else if (ctl_valid[k] && ctl_ready[k]) begin
        link_q[k] <= 1'b1;
      end else if (!link_hold_i[k]) begin
        link_q[k] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ctl_valid[k] && ctl_ready[k]) link_msg[k] <= ctl_msg[k];
    end

    // the job unit aborts with LINK_DOWN while its job runs
    logic abort_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) abort_q <= 1'b0;
      else if (loaded_q && !links_up_i[k] && !declared_q && !done_seen_q[k]) abort_q <= 1'b1;
    end

    sbg_term #(
        .Cfg(FvCfg)
    ) u_term (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .instance_id_i  (inst_t'(k)),
        .ctx_i          (ctx),
        .job_load_i     (load),
        .job_active_i   (loaded_q || load),
        .job_abort_i    (abort_q),
        .abort_req_i    (1'b0),
        .ctl_out_valid_o(ctl_valid[k]),
        .ctl_out_msg_o  (ctl_msg[k]),
        .ctl_out_ready_i(ctl_ready[k]),
        .abort_out_valid_o (),
        .abort_out_origin_o(),
        .abort_out_tag_o   (),
        .abort_out_ready_i (1'b1),
        .abort_entry_i     (1'b0),
        .abort_entry_tag_i ('0),
        .abort_held_i      (1'b0),
        .links_up_i        (links_up_i[k]),
        .ctl_in_valid_i (link_q[Prev] && !link_hold_i[Prev]),
        .ctl_in_msg_i   (link_msg[Prev]),
        .ref_sent_i     (ref_sent),
        .ref_recv_i     (ref_recv),
        .egress_empty_i (queued[k] == '0),
        .egress_quiet_i (1'b1),
        .ingest_idle_i  (!root_left[k]),
        .mem_rd_idle_i  (mem_idle_i[k] || (items[k] == '0)),
        .filter_inc_i   (work_delta_t'(ev_root[k])),
        .filter_dec_i   (work_delta_t'(ref_sent)),
        .ring_inc_i     (work_delta_t'(ref_recv)),
        .mark_dec_i     (work_delta_t'(ev_retire[k])),
        .scan_inc_i     (work_delta_t'(ev_child[k] && grant[k]) + work_delta_t'(ref_sent)),
        .scan_dec_i     ('0),
        .live_dec_i     ('0),
        .ref_go_o       (go[k]),
        .done_o         (done[k]),
        .remote_abort_o (),
        .abort_drained_o(),
        .work_idle_o    (),
        .declare_o      (declare[k])
    );
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic       all_idle;
  logic       all_go;
  logic [6:0] waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) done_seen_q <= '0;
    else for (int k = 0; k < N; k++) if (done[k]) done_seen_q[k] <= 1'b1;
  end

  always_comb begin
    all_idle = 1'b1;
    all_go   = 1'b1;
    for (int k = 0; k < N; k++) begin
      if ((items[k] != '0) || (queued[k] != '0) || (flight[k] != '0) || root_left[k]) begin
        all_idle = 1'b0;
      end
      if (!go[k]) all_go = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      declared_q <= 1'b0;
      waited_q   <= '0;
    end else begin
      if (declare[0]) declared_q <= 1'b1;
      if (!(all_idle && all_go) || declared_q) waited_q <= '0;
      else if (waited_q != 7'(Deadline)) waited_q <= waited_q + 7'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (past_valid && rst_ni) begin
`ifdef CHECK_SAFE
      // never declared with work, a queued REF or a REF in flight
      for (int k = 0; k < N; k++) begin
        if (declare[k] || done[k]) assert (all_idle);
      end
`endif
`ifdef CHECK_LIVE
      // declared within the deadline once every node is idle after go
      assert (waited_q != 7'(Deadline));
`endif
    end
  end

`ifdef CHECK_LIVE
  // links move every cycle and memory reads end with the work
  always_comb begin
    assume (link_hold_i == '0);
    assume (mem_idle_i == '1);
    assume (links_up_i == '1);
  end
`endif

endmodule
