// ============================================================================
// fv_term.sv : termination detectors of two slots with abstract work
// ============================================================================

module fv_term
  import sbg_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic [3:0] root_i,
    input logic [3:0] retire_i,
    input logic [3:0] child_i,
    input logic [3:0] remote_i,
    input logic [3:0] send_i,
    input logic [3:0] deliver_i,
    input logic [3:0] mem_idle_i,
    input logic [3:0] ingest_idle_i,
    input logic [3:0] link_hold_i,
    input logic [1:0] links_up_i,

    // free detector
    input logic       free_load_i,
    input job_tag_t   free_tag_i,
    input logic       free_active_i,
    input logic       free_abort_i,
    input logic       free_req_i,
    input logic       free_in_valid_i,
    input logic [2:0] free_in_type_i,
    input inst_t      free_in_dst_i,
    input logic       free_in_flag_i,
    input job_tag_t   free_in_tag_i,
    input logic       free_entry_i,
    input job_tag_t   free_entry_tag_i,
    input logic       free_out_ready_i,
    input logic       free_abort_ready_i,
    input logic [3:0] free_work_i
);

  // --------------------------------------------------------------------------
  // Small configuration
  // --------------------------------------------------------------------------

  // Inputs are indexed slot * N + node. The two slots run independent jobs
  // on the same two nodes and share only the nodes' link-up levels.
  localparam int unsigned N = 2;
  localparam int unsigned S = NumSlots;
  localparam int unsigned Budget = 2;
  localparam int unsigned Deadline = 45;

  localparam sbg_cfg_t FvCfg = '{
      NumInstances: N,
      NumSlots: 2,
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
      StackSplitHighMark: 240,
      LiveSplitShare: 8,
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
  // Reset in the first cycle, every node loads both slots in the next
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

  job_ctx_t [S-1:0] ctx;
  always_comb begin
    for (int s = 0; s < S; s++) begin
      ctx[s]     = '0;
      ctx[s].tag = Tag;
    end
  end

  // --------------------------------------------------------------------------
  // Abstract work per slot: items, own REF queue, REFs in flight, one root
  // --------------------------------------------------------------------------

  small_t            items      [S][N];
  small_t            queued     [S][N];
  small_t            flight     [S][N];
  logic              root_left  [S][N];
  small_t            budget_q   [S];
  logic              declared_q [S];
  logic      [N-1:0] done_seen_q[S];
  logic              all_idle   [S];
  logic              all_go     [S];
  logic      [6:0]   waited_q   [S];

  logic      [S-1:0] ev_root    [N];
  logic      [S-1:0] ev_retire  [N];
  logic      [S-1:0] ev_child   [N];
  logic      [S-1:0] ev_remote  [N];
  logic      [S-1:0] ev_send    [N];
  logic      [S-1:0] ev_deliver [N];
  logic      [S-1:0] grant      [N];
  logic      [S-1:0] abort_q    [N];

  // detector ports per node
  logic        [S-1:0] go         [N];
  logic        [S-1:0] declare    [N];
  logic        [S-1:0] done       [N];
  logic        [S-1:0] ctl_valid  [N];
  ring_msg_t   [S-1:0] ctl_msg    [N];
  logic        [S-1:0] ctl_ready  [N];
  logic        [S-1:0] link_q     [N];
  ring_msg_t   [S-1:0] link_msg   [N];
  logic        [S-1:0] ref_sent   [N];
  logic        [S-1:0] ref_recv   [N];
  logic        [S-1:0] egress_empty [N];
  logic        [S-1:0] ingest_idle  [N];
  logic        [S-1:0] mem_rd_idle  [N];
  logic        [S-1:0] work_idle    [N];
  logic        [S-1:0] in_valid   [N];
  ring_msg_t   [S-1:0] in_msg     [N];
  work_delta_t [S-1:0] filter_inc [N];
  work_delta_t [S-1:0] filter_dec [N];
  work_delta_t [S-1:0] ring_inc   [N];
  work_delta_t [S-1:0] mark_dec   [N];
  work_delta_t [S-1:0] scan_inc   [N];

  for (genvar s = 0; s < S; s++) begin : g_slot
    // a REF is sent to the next node; its owner does not matter to the counts
    for (genvar k = 0; k < N; k++) begin : g_events
      localparam int unsigned I = s * N + k;
      assign ev_root[k][s] = root_i[I] && root_left[s][k] && loaded_q;
      assign ev_retire[k][s] = retire_i[I] && (items[s][k] != '0);
      assign ev_child[k][s] = child_i[I] && (items[s][k] != '0) && (budget_q[s] != '0)
                              && !ev_retire[k][s];
      assign ev_remote[k][s]  = remote_i[I] && (items[s][k] != '0) && (budget_q[s] != '0)
                                && !ev_child[k][s] && !ev_retire[k][s] && (queued[s][k] != 3'd3);
      assign ev_send[k][s] = send_i[I] && (queued[s][k] != '0) && go[k][s];
      assign ev_deliver[k][s] = deliver_i[I] && (flight[s][k] != '0);
    end

    // the budget allows one creation per cycle
    always_comb begin
      logic taken;
      taken = 1'b0;
      for (int k = 0; k < N; k++) begin
        grant[k][s] = (ev_child[k][s] || ev_remote[k][s]) && !taken;
        if (grant[k][s]) taken = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        budget_q[s] <= small_t'(Budget);
        for (int k = 0; k < N; k++) begin
          items[s][k]     <= '0;
          queued[s][k]    <= '0;
          flight[s][k]    <= '0;
          root_left[s][k] <= 1'b1;
        end
      end else begin
        automatic logic any_grant = 1'b0;
        for (int k = 0; k < N; k++) begin
          automatic int unsigned prev = (k + N - 1) % N;
          if (grant[k][s]) any_grant = 1'b1;
          items[s][k] <= items[s][k] + small_t'(ev_root[k][s])
                         + small_t'(ev_child[k][s] && grant[k][s])
                         + small_t'(ev_deliver[k][s]) - small_t'(ev_retire[k][s]);
          queued[s][k] <= queued[s][k] + small_t'(ev_remote[k][s] && grant[k][s])
                          - small_t'(ev_send[k][s]);
          flight[s][k] <= flight[s][k] + small_t'(ev_send[prev][s]) - small_t'(ev_deliver[k][s]);
          if (ev_root[k][s]) root_left[s][k] <= 1'b0;
        end
        if (any_grant) budget_q[s] <= budget_q[s] - small_t'(1);
      end
    end

    // ------------------------------------------------------------------------
    // One-entry control links of the slot's channel
    // ------------------------------------------------------------------------

    for (genvar k = 0; k < N; k++) begin : g_link
      localparam int unsigned Prev = (k + N - 1) % N;
      localparam int unsigned I = s * N + k;
      localparam int unsigned IPrev = s * N + Prev;

      assign ref_sent[k][s] = ev_remote[k][s] && grant[k][s];
      assign ref_recv[k][s] = ev_deliver[k][s];
      assign ctl_ready[k][s] = !link_q[k][s];
      assign in_valid[k][s] = link_q[Prev][s] && !link_hold_i[IPrev];
      assign in_msg[k][s] = link_msg[Prev][s];
      assign egress_empty[k][s] = queued[s][k] == '0;
`ifdef FREE_IDLE
      // The ingest may report idle from the cycle its last root enters the
      // filter, so the root's count is still on its way to the zero flag.
      assign ingest_idle[k][s] = ingest_idle_i[I];
      always_comb assume (!ingest_idle_i[I] || !root_left[s][k] || ev_root[k][s]);
`else
      assign ingest_idle[k][s] = !root_left[s][k];
`endif
      assign mem_rd_idle[k][s] = mem_idle_i[I] || (items[s][k] == '0);
      assign filter_inc[k][s] = work_delta_t'(ev_root[k][s]);
      assign filter_dec[k][s] = work_delta_t'(ref_sent[k][s]);
      assign ring_inc[k][s] = work_delta_t'(ref_recv[k][s]);
      assign mark_dec[k][s] = work_delta_t'(ev_retire[k][s]);
      assign scan_inc[k][s] = work_delta_t'(ev_child[k][s] && grant[k][s])
                              + work_delta_t'(ref_sent[k][s]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          link_q[k][s] <= 1'b0;
        end else if (ctl_valid[k][s] && ctl_ready[k][s]) begin
          link_q[k][s] <= 1'b1;
        end else if (!link_hold_i[I]) begin
          link_q[k][s] <= 1'b0;
        end
      end

      always_ff @(posedge clk_i) begin
        if (ctl_valid[k][s] && ctl_ready[k][s]) link_msg[k][s] <= ctl_msg[k][s];
      end

      // the job unit aborts each slot with LINK_DOWN while its job runs
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) abort_q[k][s] <= 1'b0;
        else if (loaded_q && !links_up_i[k] && !declared_q[s] && !done_seen_q[s][k]) begin
          abort_q[k][s] <= 1'b1;
        end
      end
    end

    // ------------------------------------------------------------------------
    // Scoreboard of the slot
    // ------------------------------------------------------------------------

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) done_seen_q[s] <= '0;
      else for (int k = 0; k < N; k++) if (done[k][s]) done_seen_q[s][k] <= 1'b1;
    end

    always_comb begin
      all_idle[s] = 1'b1;
      all_go[s]   = 1'b1;
      for (int k = 0; k < N; k++) begin
        if ((items[s][k] != '0) || (queued[s][k] != '0) || (flight[s][k] != '0)
            || root_left[s][k]) begin
          all_idle[s] = 1'b0;
        end
        if (!go[k][s]) all_go[s] = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        declared_q[s] <= 1'b0;
        waited_q[s]   <= '0;
      end else begin
        if (declare[0][s]) declared_q[s] <= 1'b1;
        if (!(all_idle[s] && all_go[s]) || declared_q[s]) waited_q[s] <= '0;
        else if (waited_q[s] != 7'(Deadline)) waited_q[s] <= waited_q[s] + 7'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Detectors, one per node with both slots
  // --------------------------------------------------------------------------

  for (genvar k = 0; k < N; k++) begin : g_node
    sbg_term #(
        .Cfg(FvCfg)
    ) u_term (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .instance_id_i     (inst_t'(k)),
        .ctx_i             (ctx),
        .job_load_i        ({S{load}}),
        .job_active_i      ({S{loaded_q || load}}),
        .job_abort_i       (abort_q[k]),
        .abort_req_i       ('0),
        .ctl_out_valid_o   (ctl_valid[k]),
        .ctl_out_msg_o     (ctl_msg[k]),
        .ctl_out_ready_i   (ctl_ready[k]),
        .abort_out_valid_o (),
        .abort_out_origin_o(),
        .abort_out_tag_o   (),
        .abort_out_ready_i ('1),
        .ctl_in_valid_i    (in_valid[k]),
        .ctl_in_msg_i      (in_msg[k]),
        .abort_entry_i     ('0),
        .abort_entry_tag_i ('0),
        .abort_held_i      ('0),
        .links_up_i        (links_up_i[k]),
        .ref_sent_i        (ref_sent[k]),
        .ref_recv_i        (ref_recv[k]),
        .egress_empty_i    (egress_empty[k]),
        .egress_quiet_i    ('1),
        .ingest_idle_i     (ingest_idle[k]),
        .mem_rd_idle_i     (mem_rd_idle[k]),
        .filter_inc_i      (filter_inc[k]),
        .filter_dec_i      (filter_dec[k]),
        .ring_inc_i        (ring_inc[k]),
        .mark_dec_i        (mark_dec[k]),
        .scan_inc_i        (scan_inc[k]),
        .scan_dec_i        ('0),
        .live_dec_i        ('0),
        .ref_go_o          (go[k]),
        .done_o            (done[k]),
        .remote_abort_o    (),
        .abort_drained_o   (),
        .work_idle_o       (work_idle[k]),
        .declare_o         (declare[k])
    );
  end

  // ==========================================================================
  // Properties, per slot
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (past_valid && rst_ni) begin
      for (int s = 0; s < S; s++) begin
`ifdef CHECK_SAFE
        // never declared with work, a queued REF or a REF in flight of the
        // slot, whatever the other slot does
        for (int k = 0; k < N; k++) begin
          if (declare[k][s] || done[k][s]) assert (all_idle[s]);
        end
`endif
`ifdef CHECK_LIVE
        // declared within the deadline once every node is idle after go
        assert (waited_q[s] != 7'(Deadline));
`endif
`ifdef CHECK_COVER
        // Slot 0's last root enters the filter at node 1 as a token
        // arrives there, with the ingest already idle and the zero flag set.
        if (s == 0) begin
          cover (ev_root[1][s] && ingest_idle[1][s] && in_valid[1][s] &&
                 (ring_msg_fields_t'(in_msg[1][s]).mtype == MsgToken) && work_idle[1][s] &&
                 !root_left[s][0]);
        end
`endif
      end
    end
  end

`ifdef CHECK_SAFE
  // ==========================================================================
  // Free detector: kept tags and the work count
  // ==========================================================================

  // One non-leader slot detector with free control messages, loads of any
  // tag, local requests, job aborts and work events. The job unit's abort
  // holds from its rise to the next load, and a load comes only with no job
  // active, as in the job unit.
  logic             free_abort_q;
  logic             free_active_q;
  job_tag_t         free_loaded_q;
  logic             free_abort;
  logic             free_active;
  job_ctx_t         free_ctx;
  ring_msg_fields_t free_in_fields;
  logic             free_work_idle;
  logic             free_declare;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_abort_q  <= 1'b0;
      free_active_q <= 1'b0;
      free_loaded_q <= '0;
    end else if (free_load_i) begin
      free_abort_q  <= 1'b0;
      free_active_q <= 1'b1;
      free_loaded_q <= free_tag_i;
    end else begin
      if (free_abort_i && free_active_q) free_abort_q <= 1'b1;
      if (!free_active_i) free_active_q <= 1'b0;
    end
  end

  assign free_abort  = free_abort_q || (free_abort_i && free_active_q && !free_load_i);
  assign free_active = free_active_q || free_load_i;

  // A failed descriptor's request and its queueing come long before the
  // next load.
  always_comb begin
    free_ctx     = '0;
    free_ctx.tag = free_tag_i;
    if (free_load_i) assume (!free_active_q || free_abort_q);
    if (free_load_i) assume (!u_free.req_rise && !u_free.own_req_q);
    if (free_active_q && !free_load_i) assume (free_tag_i == free_loaded_q);
  end

  always_comb begin
    free_in_fields       = '0;
    free_in_fields.mtype = msg_type_e'(free_in_type_i);
    free_in_fields.src   = inst_t'(0);
    free_in_fields.dst   = free_in_dst_i;
    free_in_fields.flag  = free_in_flag_i;
    free_in_fields.tag   = free_in_tag_i;
    assume (free_in_type_i inside {MsgStart, MsgToken, MsgDone, MsgAbort});
  end

  sbg_term_slot #(
      .Cfg (FvCfg),
      .Slot(slot_t'(0))
  ) u_free (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .instance_id_i     (inst_t'(1)),
      .ctx_i             (free_ctx),
      .job_load_i        (free_load_i),
      .job_active_i      (free_active),
      .job_abort_i       (free_abort),
      .abort_req_i       (free_req_i),
      .ctl_out_valid_o   (),
      .ctl_out_msg_o     (),
      .ctl_out_ready_i   (free_out_ready_i),
      .abort_out_valid_o (),
      .abort_out_origin_o(),
      .abort_out_tag_o   (),
      .abort_out_ready_i (free_abort_ready_i),
      .ctl_in_valid_i    (free_in_valid_i),
      .ctl_in_msg_i      (ring_msg_t'(free_in_fields)),
      .abort_entry_i     (free_entry_i),
      .abort_entry_tag_i (free_entry_tag_i),
      .abort_held_i      (1'b0),
      .links_up_i        (1'b1),
      .ref_sent_i        (1'b0),
      .ref_recv_i        (1'b0),
      .egress_empty_i    (1'b1),
      .egress_quiet_i    (1'b1),
      .ingest_idle_i     (1'b1),
      .mem_rd_idle_i     (1'b1),
      .filter_inc_i      (work_delta_t'(free_work_i[0])),
      .filter_dec_i      (work_delta_t'(free_work_i[1])),
      .ring_inc_i        (work_delta_t'(free_work_i[2])),
      .mark_dec_i        ('0),
      .scan_inc_i        (work_delta_t'(free_work_i[3])),
      .scan_dec_i        ('0),
      .live_dec_i        ('0),
      .ref_go_o          (),
      .done_o            (),
      .remote_abort_o    (),
      .abort_drained_o   (),
      .work_idle_o       (free_work_idle),
      .declare_o         (free_declare)
  );

  // checks one cycle after their cause
  logic     chk_load_q;
  logic     chk_keep_q;
  job_tag_t chk_tag_q;
  logic     chk_hit_q;
  logic     chk_pop_q;
  job_tag_t chk_pop_tag_q;
  logic     chk_fail_q;
  logic     chk_hold_q;
  job_tag_t chk_hold_tag_q;
  logic     chk_abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_load_q     <= 1'b0;
      chk_keep_q     <= 1'b0;
      chk_tag_q      <= '0;
      chk_hit_q      <= 1'b0;
      chk_pop_q      <= 1'b0;
      chk_pop_tag_q  <= '0;
      chk_fail_q     <= 1'b0;
      chk_hold_q     <= 1'b0;
      chk_hold_tag_q <= '0;
      chk_abort_q    <= 1'b0;
    end else begin
      chk_load_q     <= free_load_i && !u_free.record_new;
      chk_keep_q     <= free_load_i || u_free.desc_failed;
      chk_tag_q      <= free_load_i ? free_tag_i : u_free.own_req_tag_q;
      chk_hit_q      <= u_free.recorded_q
                        && (u_free.recorded_tag_q == (free_load_i ? free_tag_i
                                                                  : u_free.own_req_tag_q));
      chk_pop_q      <= u_free.abort_pop;
      chk_pop_tag_q  <= u_free.abort_tag_q[0];
      chk_fail_q     <= u_free.desc_failed;
      chk_hold_q     <= u_free.abort_pop && !u_free.sent_live[0] && u_free.sent_live[1];
      chk_hold_tag_q <= u_free.sent_tag_q[1];
      chk_abort_q    <= free_abort;
    end
  end

  always_comb begin
    if (past_valid && rst_ni) begin
      // a recorded tag never outlives the next load
      if (chk_load_q) assert (!u_free.recorded_q);

      // after a load or failure of tag t only t - 1, a recorded t and the
      // tag sent in that cycle are kept as sent
      if (chk_keep_q) begin
        for (int i = 0; i < 2; i++) begin
          assert (!u_free.sent_valid_q[i]
                  || (u_free.sent_tag_q[i] == chk_tag_q - job_tag_t'(1))
                  || (chk_hit_q && (u_free.sent_tag_q[i] == chk_tag_q))
                  || (chk_pop_q && (u_free.sent_tag_q[i] == chk_pop_tag_q)));
        end
      end

      // a failed descriptor becomes the loaded, aborted job
      if (chk_fail_q) begin
        assert (u_free.loaded_q && u_free.aborted_q && (u_free.loaded_tag_q == chk_tag_q));
      end

      // a send into a free entry 0 leaves entry 1 in place
      if (chk_hold_q) begin
        assert (u_free.sent_valid_q[1] && (u_free.sent_tag_q[1] == chk_hold_tag_q));
      end

      // the work count is zero from the cycle after an abort to the next load
      if (chk_abort_q) assert (free_work_idle);

      // a DONE pulse never follows the first cycle of an abort
      if (free_declare) assert (!chk_abort_q);
    end
  end
`endif

`ifdef CHECK_LIVE
  // links move every cycle and memory reads end with the work
  always_comb begin
    assume (link_hold_i == '0);
    assume (mem_idle_i == '1);
    assume (links_up_i == '1);
  end
`endif

endmodule
