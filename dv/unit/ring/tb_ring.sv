// ============================================================================
// tb_ring.sv : four ring ports and termination detectors on a ring
// ============================================================================

module tb_ring;
  import sbg_pkg::*;

  localparam int unsigned N = 4;
  localparam int unsigned S = NumSlots;
  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned LatencyTarget = 200;
  localparam int unsigned JobTimeout = 20000;
  localparam int unsigned AbortTimeout = 2000;
  localparam int unsigned Watchdog = 600000;

  // An ABORT for the running job has it aborting by the third cycle after
  // it arrives on the link, and leaves the node within the buffer depth and
  // the credit loop after that, whatever the mark-bit unit takes.
  localparam int unsigned AbortLatency = 3;
  localparam int unsigned ForwardLatency = 24;

  // --------------------------------------------------------------------------
  // Clock, resets and watchdog
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  logic   [N-1:0] rst_pin = '1;
  logic   [N-1:0] rst_int;
  longint         cycle = 0;

  // The checks start once every node's first reset has taken effect, and
  // node_on marks a node out of reset from then on.
  logic           checks_on = 1'b0;
  logic   [N-1:0] node_on;

  assign node_on = checks_on ? rst_int : '0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog expired");
    end
  end

  for (genvar k = 0; k < N; k++) begin : g_rst
    sbg_rst_sync u_rst_sync (
        .clk_i (clk),
        .rst_ni(rst_pin[k]),
        .rst_no(rst_int[k])
    );
  end

  // --------------------------------------------------------------------------
  // Node signals
  // --------------------------------------------------------------------------

  logic                      ring_valid       [N];
  ring_msg_t                 ring_msg         [N];
  logic                      ring_up          [N];
  logic        [S-1:0]       ring_credit      [N];
  logic        [S-1:0]       ring_credit_d    [N];
  logic                      ring_link_up     [N];

  logic        [S-1:0]       load             [N];
  logic        [S-1:0]       active           [N];
  logic        [S-1:0]       abort            [N];
  logic        [S-1:0]       abort_req        [N];
  job_ctx_t    [S-1:0]       ctx              [N];
  job_tag_t                  tag_q            [N][S];
  job_tag_t                  last_loaded      [N][S] = '{default: '0};

  logic                      ref_valid        [N];
  slot_t                     ref_slot         [N];
  inst_t                     ref_dst          [N];
  granule_t                  ref_granule      [N];
  logic                      ref_ready        [N];
  logic                      local_valid      [N];
  slot_t                     local_slot       [N];
  granule_t                  local_granule    [N];
  logic                      local_ready      [N];
  logic        [S-1:0]       ctl_out_valid    [N];
  ring_msg_t   [S-1:0]       ctl_out_msg      [N];
  logic        [S-1:0]       ctl_out_ready    [N];
  logic        [S-1:0]       ctl_in_valid     [N];
  ring_msg_t   [S-1:0]       ctl_in_msg       [N];
  logic        [S-1:0]       abort_out_valid  [N];
  inst_t       [S-1:0]       abort_out_origin [N];
  job_tag_t    [S-1:0]       abort_out_tag    [N];
  logic        [S-1:0]       abort_out_ready  [N];
  logic        [S-1:0]       abort_entry      [N];
  job_tag_t    [S-1:0]       abort_entry_tag  [N];
  logic        [S-1:0]       abort_held       [N];
  logic                      links_up         [N];
  logic        [S-1:0]       link_abort       [N];
  logic        [S-1:0]       ref_sent         [N];
  logic        [S-1:0]       ref_recv         [N];
  logic        [S-1:0]       egress_empty     [N];
  logic        [S-1:0]       egress_quiet     [N];
  logic        [S-1:0]       ref_go           [N];
  logic        [S-1:0]       done             [N];
  logic        [S-1:0]       remote_abort     [N];
  logic        [S-1:0]       drained          [N];
  logic        [S-1:0]       work_idle        [N];
  logic        [S-1:0]       declare          [N];
  work_delta_t [S-1:0]       ring_inc         [N];
  work_delta_t [S-1:0]       filter_inc       [N];
  work_delta_t [S-1:0]       filter_dec       [N];
  work_delta_t [S-1:0]       mark_dec         [N];
  work_delta_t [S-1:0]       scan_inc         [N];
  work_delta_t [S-1:0]       scan_dec         [N];
  work_delta_t [S-1:0]       live_dec         [N];
  logic        [S-1:0]       ingest_idle      [N];
  logic        [S-1:0]       mem_rd_idle      [N];
  int                        live             [N][S];
  int                        roots_left       [N][S];

  // each slot's work source, merged into the port's one REF input
  logic                      stub_ref_valid   [N][S];
  inst_t                     stub_ref_dst     [N][S];
  granule_t                  stub_ref_granule [N][S];
  logic                      stub_ref_ready   [N][S];
  logic                      stub_local_ready [N][S];

  // host commands, driven by the test sequence
  logic                      cmd_load         [N][S] = '{default: 1'b0};
  job_tag_t                  cmd_tag          [N][S] = '{default: '0};
  logic                      cmd_abort        [N][S] = '{default: 1'b0};
  logic                      cmd_fail         [N][S] = '{default: 1'b0};
  logic                      cmd_fetch        [N][S] = '{default: 1'b0};
  int unsigned               job_roots        [N][S] = '{default: 0};
  int unsigned               job_children     [N][S] = '{default: 0};
  int unsigned remote_pct = 30;
  int unsigned credit_pct = 100;
  int unsigned ready_pct = 80;

  // every node keeps its last work item of a slot while set, so an abort
  // always meets a job in progress
  logic        [S-1:0]       hold_work = '0;

  // --------------------------------------------------------------------------
  // Nodes
  // --------------------------------------------------------------------------

  for (genvar k = 0; k < N; k++) begin : g_node
    localparam int unsigned Prev = (k + N - 1) % N;
    localparam int unsigned Next = (k + 1) % N;

    for (genvar s = 0; s < S; s++) begin : g_slot
      int unsigned credit_hold;

      // job unit stand-in
      int unsigned done_wait;
      int unsigned abort_wait;
      logic        done_seen;

      // a link down while the job runs aborts it, as LINK_DOWN in the job unit
      assign link_abort[k][s] = active[k][s] && !abort[k][s] && !done_seen && !load[k][s]
                                && !links_up[k];

      assign load[k][s]    = cmd_load[k][s];
      assign ctx[k][s]     = '{tag: cmd_load[k][s] ? cmd_tag[k][s] : tag_q[k][s], default: '0};

      always_ff @(posedge clk or negedge rst_int[k]) begin
        if (!rst_int[k]) begin
          tag_q[k][s]     <= '0;
          active[k][s]    <= 1'b0;
          abort[k][s]     <= 1'b0;
          abort_req[k][s] <= 1'b0;
          done_wait       <= 0;
          abort_wait      <= 0;
          done_seen       <= 1'b0;
        end else begin
          if (cmd_load[k][s]) begin
            done_seen       <= 1'b0;
            tag_q[k][s]     <= cmd_tag[k][s];
            active[k][s]    <= 1'b1;
            abort[k][s]     <= 1'b0;
            abort_req[k][s] <= 1'b0;
            done_wait       <= 0;
            abort_wait      <= 0;
          end else begin
            // the abort request is a one-cycle pulse, as from the job unit
            abort_req[k][s] <= 1'b0;

            // the context tag moves when the descriptor fetch starts
            if (cmd_fetch[k][s]) begin
              tag_q[k][s] <= cmd_tag[k][s];
            end
            if (cmd_fail[k][s]) begin
              tag_q[k][s]     <= cmd_tag[k][s];
              abort_req[k][s] <= 1'b1;
            end
            if (cmd_abort[k][s] && active[k][s] && !abort[k][s]) begin
              abort[k][s]     <= 1'b1;
              abort_req[k][s] <= 1'b1;
            end
            if (remote_abort[k][s] && active[k][s] && !done_seen) begin
              abort[k][s] <= 1'b1;
            end
            if (link_abort[k][s]) begin
              abort[k][s]     <= 1'b1;
              abort_req[k][s] <= 1'b1;
            end
            if (done[k][s] && active[k][s] && !abort[k][s]) begin
              done_wait <= $urandom_range(5, 150);
              done_seen <= 1'b1;
            end
            if (done_wait == 1) begin
              active[k][s] <= 1'b0;
            end
            if (done_wait != 0) begin
              done_wait <= done_wait - 1;
            end
            if (abort[k][s] && active[k][s] && drained[k][s] && (abort_wait == 0)) begin
              abort_wait <= 3;
            end
            if (abort_wait == 1) begin
              active[k][s] <= 1'b0;
            end
            if (abort_wait != 0) begin
              abort_wait <= abort_wait - 1;
            end
          end
        end
      end

      // credits of the channel come back after a random delay
      always_ff @(posedge clk) begin
        if (!ring_link_up[Next]) begin
          credit_hold <= 0;
          ring_credit_d[k][s] <= 1'b0;
        end else begin
          automatic int unsigned pending = credit_hold + (ring_credit[Next][s] ? 1 : 0);
          if ((pending != 0) && ($urandom_range(0, 99) < credit_pct)) begin
            ring_credit_d[k][s] <= 1'b1;
            pending--;
          end else begin
            ring_credit_d[k][s] <= 1'b0;
          end
          credit_hold <= pending;
        end
      end

      tb_ring_stub u_stub (
          .clk_i          (clk),
          .rst_ni         (rst_int[k]),
          .instance_id_i  (inst_t'(k)),
          .load_i         (load[k][s]),
          .active_i       (active[k][s]),
          .abort_i        (abort[k][s]),
          .roots_i        (job_roots[k][s]),
          .children_i     (job_children[k][s]),
          .remote_pct_i   (remote_pct),
          .ready_pct_i    (ready_pct),
          .hold_i         (hold_work[s]),
          .ref_valid_o    (stub_ref_valid[k][s]),
          .ref_dst_o      (stub_ref_dst[k][s]),
          .ref_granule_o  (stub_ref_granule[k][s]),
          .ref_ready_i    (stub_ref_ready[k][s]),
          .local_valid_i  (local_valid[k] && (local_slot[k] == slot_t'(s))),
          .local_granule_i(local_granule[k]),
          .local_ready_o  (stub_local_ready[k][s]),
          .filter_inc_o   (filter_inc[k][s]),
          .filter_dec_o   (filter_dec[k][s]),
          .mark_dec_o     (mark_dec[k][s]),
          .scan_inc_o     (scan_inc[k][s]),
          .scan_dec_o     (scan_dec[k][s]),
          .live_dec_o     (live_dec[k][s]),
          .ingest_idle_o  (ingest_idle[k][s]),
          .mem_rd_idle_o  (mem_rd_idle[k][s]),
          .live_o         (live[k][s]),
          .roots_left_o   (roots_left[k][s])
      );

      assign stub_ref_ready[k][s] = ref_ready[k] && ref_valid[k] && (ref_slot[k] == slot_t'(s));
    end

    // the filter stand-in offers one slot's REF at a time and keeps it
    // offered until taken, unless that slot aborts
    slot_t ref_pick_q;
    always_ff @(posedge clk or negedge rst_int[k]) begin
      if (!rst_int[k]) begin
        ref_pick_q <= '0;
      end else if (!stub_ref_valid[k][ref_pick_q] || ref_ready[k]) begin
        ref_pick_q <= stub_ref_valid[k][!ref_pick_q] ? !ref_pick_q : ref_pick_q;
      end
    end
    assign ref_slot[k]    = ref_pick_q;
    assign ref_valid[k]   = stub_ref_valid[k][ref_pick_q];
    assign ref_dst[k]     = stub_ref_dst[k][ref_pick_q];
    assign ref_granule[k] = stub_ref_granule[k][ref_pick_q];
    assign local_ready[k] = stub_local_ready[k][local_slot[k]];

    sbg_ring #(
        .Cfg(SbgDefaultCfg)
    ) u_ring (
        .clk_i             (clk),
        .rst_ni            (rst_int[k]),
        .instance_id_i     (inst_t'(k)),
        .ctx_i             (ctx[k]),
        .job_active_i      (active[k]),
        .job_abort_i       (abort[k]),
        .ref_go_i          (ref_go[k]),
        .ring_in_valid_i   (ring_valid[Prev]),
        .ring_in_msg_i     (ring_msg[Prev]),
        .ring_in_up_i      (ring_up[Prev]),
        .ring_in_credit_o  (ring_credit[k]),
        .ring_in_link_up_o (ring_link_up[k]),
        .ring_out_valid_o  (ring_valid[k]),
        .ring_out_msg_o    (ring_msg[k]),
        .ring_out_up_o     (ring_up[k]),
        .ring_out_credit_i (ring_credit_d[k]),
        .ring_out_link_up_i(ring_link_up[Next]),
        .ref_valid_i       (ref_valid[k]),
        .ref_slot_i        (ref_slot[k]),
        .ref_dst_i         (ref_dst[k]),
        .ref_granule_i     (ref_granule[k]),
        .ref_ready_o       (ref_ready[k]),
        .local_valid_o     (local_valid[k]),
        .local_slot_o      (local_slot[k]),
        .local_granule_o   (local_granule[k]),
        .local_ready_i     (local_ready[k]),
        .ctl_out_valid_i   (ctl_out_valid[k]),
        .ctl_out_msg_i     (ctl_out_msg[k]),
        .ctl_out_ready_o   (ctl_out_ready[k]),
        .abort_out_valid_i (abort_out_valid[k]),
        .abort_out_origin_i(abort_out_origin[k]),
        .abort_out_tag_i   (abort_out_tag[k]),
        .abort_out_ready_o (abort_out_ready[k]),
        .abort_entry_o     (abort_entry[k]),
        .abort_entry_tag_o (abort_entry_tag[k]),
        .abort_held_o      (abort_held[k]),
        .links_up_o        (links_up[k]),
        .ctl_in_valid_o    (ctl_in_valid[k]),
        .ctl_in_msg_o      (ctl_in_msg[k]),
        .ref_sent_o        (ref_sent[k]),
        .ref_recv_o        (ref_recv[k]),
        .egress_empty_o    (egress_empty[k]),
        .egress_quiet_o    (egress_quiet[k]),
        .work_inc_o        (ring_inc[k])
    );

    sbg_term #(
        .Cfg(SbgDefaultCfg)
    ) u_term (
        .clk_i             (clk),
        .rst_ni            (rst_int[k]),
        .instance_id_i     (inst_t'(k)),
        .ctx_i             (ctx[k]),
        .job_load_i        (load[k]),
        .job_active_i      (active[k]),
        .job_abort_i       (abort[k]),
        .abort_req_i       (abort_req[k]),
        .ctl_out_valid_o   (ctl_out_valid[k]),
        .ctl_out_msg_o     (ctl_out_msg[k]),
        .ctl_out_ready_i   (ctl_out_ready[k]),
        .abort_out_valid_o (abort_out_valid[k]),
        .abort_out_origin_o(abort_out_origin[k]),
        .abort_out_tag_o   (abort_out_tag[k]),
        .abort_out_ready_i (abort_out_ready[k]),
        .ctl_in_valid_i    (ctl_in_valid[k]),
        .ctl_in_msg_i      (ctl_in_msg[k]),
        .abort_entry_i     (abort_entry[k]),
        .abort_entry_tag_i (abort_entry_tag[k]),
        .abort_held_i      (abort_held[k]),
        .links_up_i        (links_up[k]),
        .ref_sent_i        (ref_sent[k]),
        .ref_recv_i        (ref_recv[k]),
        .egress_empty_i    (egress_empty[k]),
        .egress_quiet_i    (egress_quiet[k]),
        .ingest_idle_i     (ingest_idle[k]),
        .mem_rd_idle_i     (mem_rd_idle[k]),
        .filter_inc_i      (filter_inc[k]),
        .filter_dec_i      (filter_dec[k]),
        .ring_inc_i        (ring_inc[k]),
        .mark_dec_i        (mark_dec[k]),
        .scan_inc_i        (scan_inc[k]),
        .scan_dec_i        (scan_dec[k]),
        .live_dec_i        (live_dec[k]),
        .ref_go_o          (ref_go[k]),
        .done_o            (done[k]),
        .remote_abort_o    (remote_abort[k]),
        .abort_drained_o   (drained[k]),
        .work_idle_o       (work_idle[k]),
        .declare_o         (declare[k])
    );
  end

  // ==========================================================================
  // Scoreboard: true work and termination, per slot
  // ==========================================================================

  int     ring_refs          [S] = '{default: 0};
  logic   refs_clear         [S] = '{default: 1'b0};
  int     unloaded_roots     [S] = '{default: 0};
  int     work_total         [S];
  longint idle_since         [S] = '{default: 0};
  longint last_load          [S] = '{default: 0};
  int     max_latency = 0;
  int     declares           [S] = '{default: 0};
  logic   clean_job          [S] = '{default: 1'b0};
  logic   was_busy           [S] = '{default: 1'b0};

  for (genvar s = 0; s < S; s++) begin : g_score
    always_comb begin
      work_total[s] = ring_refs[s] + unloaded_roots[s];
      for (int k = 0; k < N; k++) begin
        work_total[s] += live[k][s] + roots_left[k][s];
      end
    end

    always @(posedge clk) begin
      automatic int delta = 0;
      for (int k = 0; k < N; k++) begin
        // outputs are not defined before the first reset takes effect
        if (ref_sent[k][s] && node_on[k]) begin
          delta++;
        end
        if (ref_recv[k][s] && node_on[k]) begin
          delta--;
        end
        if (load[k][s] && node_on[k]) begin
          last_load[s] <= cycle;
        end
      end
      // a new job's count starts here, so a REF lost in a reset is forgotten
      if (refs_clear[s]) begin
        ring_refs[s]  <= delta;
        refs_clear[s] <= 1'b0;
      end else begin
        ring_refs[s] <= ring_refs[s] + delta;
      end

      if (work_total[s] != 0) begin
        was_busy[s] <= 1'b1;
      end else if (was_busy[s]) begin
        was_busy[s]   <= 1'b0;
        idle_since[s] <= cycle;
      end

      for (int k = 0; k < N; k++) begin
        if (declare[k][s] && node_on[k]) begin
          if (clean_job[s] && (live[k][s] != 0 || roots_left[k][s] != 0)) begin
            $error("node %0d slot %0d told of termination with work left", k, s);
          end
        end
      end

      if (declare[0][s] && node_on[0]) begin
        automatic longint start = (idle_since[s] > last_load[s]) ? idle_since[s] : last_load[s];
        declares[s] <= declares[s] + 1;
        if (!clean_job[s]) begin
          $error("slot %0d: termination declared in a job that should abort", s);
        end else if ((work_total[s] != 0) || was_busy[s]) begin
          $error("slot %0d: termination declared with %0d work items left", s, work_total[s]);
        end else begin
          if (cycle - start > longint'(LatencyTarget)) begin
            $error("slot %0d: termination took %0d cycles after the last retire", s,
                   cycle - start);
          end
          if (int'(cycle - start) > max_latency) begin
            max_latency <= int'(cycle - start);
          end
        end
      end
    end

    // termination never with work left, and never in a job meant to abort
    assert property (@(posedge clk) disable iff (!rst_int[0])
                     declare[0][s] |-> clean_job[s] && (work_total[s] == 0))
    else $error("termination declared with work left or in an aborting job");
  end

  // --------------------------------------------------------------------------
  // Message trace (+trace)
  // --------------------------------------------------------------------------

  logic trace_on = 1'b0;
  initial trace_on = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace_on) begin
      for (int k = 0; k < N; k++) begin
        if (ring_valid[k]) begin
          automatic ring_msg_fields_t m = ring_msg_fields_t'(ring_msg[k]);
          $display("%0d: link %0d->%0d slot %0d %s src %0d dst %0d flag %0d tag %0d body %0h",
                   cycle, k, (k + 1) % N, m.slot, m.mtype.name(), m.src, m.dst, m.flag, m.tag,
                   m.body);
        end
        for (int s = 0; s < S; s++) begin
          if (load[k][s] || done[k][s] || declare[k][s] || remote_abort[k][s]) begin
            $display("%0d: node %0d slot %0d load %0d done %0d declare %0d remote_abort %0d", cycle,
                     k, s, load[k][s], done[k][s], declare[k][s], remote_abort[k][s]);
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Per-node checks
  // --------------------------------------------------------------------------

  for (genvar k = 0; k < N; k++) begin : g_check
    for (genvar s = 0; s < S; s++) begin : g_slot
      logic     unloaded;
      logic     ended;
      logic     own_abort;
      job_tag_t own_abort_tag;
      logic     go_sent;

      always @(posedge clk or negedge node_on[k]) begin
        if (!node_on[k]) begin
          unloaded  <= 1'b1;
          ended     <= 1'b0;
          own_abort <= 1'b0;
          go_sent   <= 1'b0;
        end else begin
          automatic ring_msg_fields_t m = ring_msg_fields_t'(ctl_out_msg[k][s]);
          automatic ring_msg_fields_t out_m = ring_msg_fields_t'(ring_msg[k]);

          // the work count is zero from reset to the first load
          if (unloaded && !load[k][s] && !work_idle[k][s]) begin
            $error("node %0d slot %0d: work count not zero after reset", k, s);
          end

          // one termination per job at each node
          if (done[k][s] && ended) begin
            $error("node %0d slot %0d: termination reported twice in one job", k, s);
          end

          // no START for a tag after this node sent its own ABORT for it
          if (ctl_out_valid[k][s] && ctl_out_ready[k][s]) begin
            if ((m.mtype == MsgStart) && own_abort && (m.tag == own_abort_tag)) begin
              $error("node %0d slot %0d: START %0d sent after its own ABORT", k, s, m.tag);
            end
          end
          if (abort_out_valid[k][s] && abort_out_ready[k][s]
              && (abort_out_origin[k][s] == inst_t'(k))) begin
            own_abort     <= 1'b1;
            own_abort_tag <= abort_out_tag[k][s];
          end

          // the go START leaves before the first own REF of the job
          if (ring_valid[k] && (out_m.slot == slot_t'(s)) && (out_m.mtype == MsgStart)
              && out_m.flag && (out_m.tag == tag_q[k][s])) begin
            go_sent <= 1'b1;
          end
          if (ring_valid[k] && (out_m.slot == slot_t'(s)) && (out_m.mtype == MsgRef)
              && (out_m.src == inst_t'(k)) && !go_sent) begin
            $error("node %0d slot %0d: own REF sent before the go START", k, s);
          end

          if (load[k][s]) begin
            unloaded  <= 1'b0;
            ended     <= 1'b0;
            own_abort <= 1'b0;
            go_sent   <= 1'b0;
          end else if (done[k][s]) begin
            ended <= 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Link levels at clock edges
  // --------------------------------------------------------------------------

  time last_rise = 0;

  always @(posedge clk) begin
    last_rise = $time;
  end

  logic [S-1:0] link_push[N];

  for (genvar k = 0; k < N; k++) begin : g_link
    localparam int unsigned Next = (k + 1) % N;

    logic      valid_mid;
    ring_msg_t msg_mid;

    for (genvar s = 0; s < S; s++) begin : g_slot
      assign link_push[k][s] = g_node[k].u_ring.g_channel[s].u_ingress.push;
    end

    // edge check: the link outputs of a node change only in the time step
    // of a rising edge, also when its rst_ni falls between edges
    always @(ring_valid[k] or ring_msg[k] or ring_up[k] or ring_credit[k] or ring_link_up[k]) begin
      if (checks_on && ($time != last_rise)) begin
        $error("node %0d: link output changed at time %0t, between rising edges", k, $time);
      end
    end

    // At each edge the next node takes exactly the message that was on the
    // link in the middle of the cycle before it, whole, or none if there
    // was none.
    always @(negedge clk) begin
      valid_mid <= ring_valid[k] && ring_link_up[Next];
      msg_mid   <= ring_msg[k];
    end

    always @(posedge clk) begin
      if (checks_on) begin
        automatic ring_msg_fields_t m = ring_msg_fields_t'(msg_mid);
        if (valid_mid && !link_push[Next][m.slot]) begin
          $error("node %0d: message on the link in mid-cycle not taken by node %0d", k, Next);
        end else if (valid_mid && (ring_msg[k] !== msg_mid)) begin
          $error("node %0d: message changed between mid-cycle and the edge", k);
        end else if (!valid_mid && (link_push[Next] != '0)) begin
          $error("node %0d: node %0d took a message not on the link in mid-cycle", k, Next);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credit rules and abort timing, per channel
  // --------------------------------------------------------------------------

  int max_abort_latency = 0;
  int max_forward_latency = 0;
  int max_drain = 0;
  int aborts_timed = 0;
  int both_limited = 0;

  // Both channels of a link credit-limited: neither can take a message that
  // needs three credits, while each has traffic on the link.
  for (genvar k = 0; k < N; k++) begin : g_limited
    logic limited;
    assign limited = ring_link_up[(k + 1) % N]
                     && (g_node[k].u_ring.credit_q[0] < 3) && (g_node[k].u_ring.credit_q[1] < 3)
                     && (g_node[k].u_ring.egress_fifo_valid != '0);

    cover property (@(posedge clk) disable iff (!rst_int[k]) limited);

    always @(posedge clk) begin
      if (limited && node_on[k]) begin
        both_limited <= both_limited + 1;
      end
    end
  end

  for (genvar k = 0; k < N; k++) begin : g_timing
    localparam int unsigned Prev = (k + N - 1) % N;
    int unsigned credit_prev [S];
    logic        start_seen  [S];
    job_tag_t    start_tag   [S];

    always @(posedge clk) begin
      automatic ring_msg_fields_t out_m = ring_msg_fields_t'(ring_msg[k]);
      for (int s = 0; s < S; s++) begin
        credit_prev[s] <= g_node[k].u_ring.credit_q[s];
      end

      if (!node_on[k]) begin
        for (int s = 0; s < S; s++) begin
          start_seen[s] <= 1'b0;
        end
      end else if (ring_valid[k]) begin
        // credits the sender held in the message's channel when it decided
        automatic int need = (out_m.mtype == MsgAbort) ? 1
                           : ((out_m.mtype == MsgRef) && (out_m.src != inst_t'(k))) ? 2 : 3;
        automatic job_tag_t lag = out_m.tag - start_tag[out_m.slot];
        if (credit_prev[out_m.slot] < need) begin
          $error("node %0d: %s of slot %0d sent on %0d credits", k, out_m.mtype.name(), out_m.slot,
                 credit_prev[out_m.slot]);
        end

        // An ABORT never follows a START of a later job of its slot on one
        // link, which would happen if an abort ended before its ABORT left
        // the buffer.
        if (out_m.mtype == MsgStart) begin
          start_seen[out_m.slot] <= 1'b1;
          start_tag[out_m.slot]  <= out_m.tag;
        end
        if ((out_m.mtype == MsgAbort) && start_seen[out_m.slot]
            && lag[TagWidth-1]) begin
          $error("node %0d: ABORT %0d of slot %0d sent after START %0d", k, out_m.tag, out_m.slot,
                 start_tag[out_m.slot]);
        end
      end
    end

    for (genvar s = 0; s < S; s++) begin : g_slot
      int   abort_due;
      int   forward_age [256];
      logic sent        [256];
      int   abort_age;

      // A sent tag covers one job. A load or a failed descriptor of tag t
      // keeps only t - 1, and t itself if its ABORT left since the previous
      // one. loads counts these events, and sent_load the events before each
      // tag's ABORT left.
      int       loads;
      int       sent_load  [256];
      logic     fail_take;

      assign fail_take = abort_req[k][s] && !active[k][s];

      always @(posedge clk) begin
        automatic ring_msg_fields_t in_m = ring_msg_fields_t'(ring_msg[Prev]);
        automatic ring_msg_fields_t out_m = ring_msg_fields_t'(ring_msg[k]);
        automatic logic out_abort = ring_valid[k] && (out_m.mtype == MsgAbort)
                                    && (out_m.slot == slot_t'(s));
        automatic logic in_abort = ring_valid[Prev] && ring_link_up[k] && (in_m.mtype == MsgAbort)
                                   && (in_m.slot == slot_t'(s));
        automatic job_tag_t new_tag = load[k][s] ? ctx[k][s].tag : tag_q[k][s];

        if (!node_on[k]) begin
          abort_due <= 0;
          abort_age <= -1;
          loads     <= 0;
          for (int t = 0; t < 256; t++) begin
            forward_age[t] <= -1;
            sent[t]        <= 1'b0;
          end
        end else begin
          // kept sent tags at a load or a failed descriptor
          if (load[k][s] || fail_take) begin
            loads <= loads + 1;
            for (int t = 0; t < 256; t++) begin
              if (job_tag_t'(t) == new_tag) begin
                if (sent[t] && (sent_load[t] == loads)) begin
                  sent_load[t] <= loads + 1;
                end else begin
                  sent[t] <= 1'b0;
                end
              end else if (job_tag_t'(t) != job_tag_t'(new_tag - 1)) begin
                sent[t] <= 1'b0;
              end
            end
          end

          // an ABORT dropped at a down egress link counts as sent
          if (g_node[k].u_ring.abort_drop[s]) begin
            sent[abort_out_tag[k][s]] <= 1'b1;
          end

          // one ABORT per tag and job of the slot from each node
          if (out_abort) begin
            if (sent[out_m.tag]) begin
              $error("node %0d slot %0d: second ABORT for tag %0d", k, s, out_m.tag);
            end
            sent[out_m.tag]      <= 1'b1;
            sent_load[out_m.tag] <= (load[k][s] || fail_take) ? loads + 1 : loads;
            if (forward_age[out_m.tag] >= 0) begin
              if (forward_age[out_m.tag] > max_forward_latency) begin
                max_forward_latency <= forward_age[out_m.tag];
              end
              forward_age[out_m.tag] <= -1;
            end
          end

          // ABORT arriving for the running job of the slot
          if (in_abort && active[k][s] && !abort[k][s] && !load[k][s]
              && !g_node[k].g_slot[s].done_seen && (tag_q[k][s] == in_m.tag)) begin
            abort_due    <= AbortLatency;
            aborts_timed <= aborts_timed + 1;
          end else if (abort_due > 0) begin
            abort_due <= abort_due - 1;
            // a DONE taken as the ABORT arrived ends the job first
            if ((abort_due == 1) && !abort[k][s] && !g_node[k].g_slot[s].done_seen) begin
              $error("node %0d slot %0d: job not aborting %0d cycles after the ABORT arrived", k, s,
                     AbortLatency);
            end
          end
          // an ABORT that arrives as the node sends its own for the tag is
          // not forwarded, since one per tag leaves a node
          if (in_abort && !sent[in_m.tag] && (forward_age[in_m.tag] < 0)
              && !(out_abort && (out_m.tag == in_m.tag))) begin
            forward_age[in_m.tag] <= 0;
          end

          for (int t = 0; t < 256; t++) begin
            if ((forward_age[t] >= 0) && !(out_abort && (out_m.tag == job_tag_t'(t)))) begin
              if (!ring_link_up[(k + 1) % N]) begin
                forward_age[t] <= -1;
              end else begin
                forward_age[t] <= forward_age[t] + 1;
                if (forward_age[t] == int'(ForwardLatency)) begin
                  $error("node %0d slot %0d: ABORT %0d not forwarded within %0d cycles", k, s, t,
                         ForwardLatency);
                end
              end
            end
          end

          // abort start to drained
          if (abort[k][s] && active[k][s]) begin
            if (abort_age < 0) begin
              abort_age <= 0;
            end else if (!drained[k][s]) begin
              abort_age <= abort_age + 1;
            end else if (abort_age > max_drain) begin
              max_drain <= abort_age;
            end
          end else begin
            abort_age <= -1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Host sequence
  // ==========================================================================

  task automatic step(int unsigned n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic dump_state(int s = 0);
    for (int k = 0; k < N; k++) begin
      $display("node %0d slot %0d: active %0d abort %0d go %0d link_up %0d", k, s, active[k][s],
               abort[k][s], ref_go[k][s], ring_link_up[(k+1)%N]);
    end
  endtask

  function automatic logic slot_busy(int s);
    for (int k = 0; k < N; k++) begin
      if (active[k][s]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic wait_idle(int unsigned timeout, int s = 0);
    int unsigned t = 0;
    while (slot_busy(s)) begin
      step();
      t++;
      if (t > timeout) begin
        dump_state(s);
        $fatal(1, "slot %0d: jobs did not finish within %0d cycles", s, timeout);
      end
    end
  endtask

  // The job unit moves the context tag to the new job when the descriptor
  // fetch starts, while the previous job's abort is still high.
  task automatic load_node(int k, job_tag_t tag, int s = 0);
    cmd_tag[k][s]   <= tag;
    cmd_fetch[k][s] <= 1'b1;
    step();
    cmd_fetch[k][s] <= 1'b0;
    step($urandom_range(0, 40));
    cmd_load[k][s] <= 1'b1;
    step();
    cmd_load[k][s] <= 1'b0;
    last_loaded[k][s] = tag;
    unloaded_roots[s] <= unloaded_roots[s] - int'(job_roots[k][s]);
  endtask

  // loads every node in a random order with random gaps
  task automatic load_all(job_tag_t tag, int unsigned max_gap, int s = 0);
    int order[N];
    for (int k = 0; k < N; k++) begin
      order[k] = k;
    end
    order.shuffle();
    foreach (order[i]) begin
      step($urandom_range(0, max_gap));
      load_node(order[i], tag, s);
    end
  endtask

  task automatic setup_work(int unsigned roots, int unsigned children, int unsigned least = 0,
                            int s = 0);
    automatic int total = 0;
    for (int k = 0; k < N; k++) begin
      job_roots[k][s]    = $urandom_range(least, roots);
      job_children[k][s] = $urandom_range(least, children);
      total += job_roots[k][s];
    end
    refs_clear[s]     = 1'b1;
    unloaded_roots[s] = total;
  endtask

  task automatic check_no_declare(int declared_before, int s = 0);
    if (declares[s] != declared_before) begin
      $error("slot %0d: an aborted job was declared terminated", s);
    end
  endtask

  task automatic check_clean(job_tag_t tag, int declared_before, int s = 0);
    if (declares[s] != declared_before + 1) begin
      $error("slot %0d job %0d: %0d terminations declared", s, tag, declares[s] - declared_before);
    end
    for (int k = 0; k < N; k++) begin
      if (abort[k][s]) begin
        $error("slot %0d job %0d: node %0d aborted", s, tag, k);
      end
    end
  endtask

  task automatic clean(job_tag_t tag, int unsigned roots, int unsigned children, int unsigned gap,
                       int s = 0);
    automatic int declared_before = declares[s];
    setup_work(roots, children, 0, s);
    clean_job[s] = 1'b1;
    load_all(tag, gap, s);
    wait_idle(JobTimeout, s);
    check_clean(tag, declared_before, s);
    step(10);
  endtask

  // the job must still be running everywhere when the abort is raised
  task automatic check_in_progress(job_tag_t tag, int declared_before, int s = 0);
    if (declares[s] != declared_before) begin
      $error("slot %0d job %0d: declared before its abort", s, tag);
    end
    for (int k = 0; k < N; k++) begin
      if (!active[k][s] || abort[k][s]) begin
        $error("slot %0d job %0d: node %0d not in progress at the abort", s, tag, k);
      end
    end
    if (work_total[s] == 0) begin
      $error("slot %0d job %0d: no work left at the abort", s, tag);
    end
  endtask

  task automatic check_aborted(job_tag_t tag, int s = 0);
    for (int k = 0; k < N; k++) begin
      if (!abort[k][s] && (last_loaded[k][s] == tag)) begin
        $error("slot %0d job %0d: node %0d completed without abort", s, tag, k);
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  job_tag_t tags [S] = '{default: 1};

  // A job held busy until its abort. Its work is kept in flight, and the job
  // must still run everywhere when the abort is raised.
  int       held_declared [S];

  task automatic start_held(int unsigned children, int unsigned least, int unsigned gap,
                            int unsigned run, int s = 0);
    setup_work(10, children, least, s);
    clean_job[s]     = 1'b0;
    held_declared[s] = declares[s];
    hold_work[s]     = 1'b1;
    load_all(tags[s], gap, s);
    step(run);
    check_in_progress(tags[s], held_declared[s], s);
  endtask

  task automatic abort_nodes(logic [N-1:0] nodes, int s = 0);
    for (int k = 0; k < N; k++) begin
      cmd_abort[k][s] <= nodes[k];
    end
    step();
    for (int k = 0; k < N; k++) begin
      cmd_abort[k][s] <= 1'b0;
    end
  endtask

  task automatic end_aborted(int s = 0);
    wait_idle(AbortTimeout, s);
    hold_work[s] = 1'b0;
    check_aborted(tags[s], s);
    check_no_declare(held_declared[s], s);
    step(10);
    tags[s]++;
  endtask

  // A held job in slot 0 and a job in slot 1 that runs to its end, both
  // loaded together
  task automatic start_pair(int unsigned children1);
    automatic int declared_before = declares[1];
    setup_work(10, 400, 8, 0);
    clean_job[0]     = 1'b0;
    held_declared[0] = declares[0];
    hold_work[0]     = 1'b1;
    setup_work(8, children1, 2, 1);
    clean_job[1]      = 1'b1;
    held_declared[1] = declared_before;
    fork
      load_all(tags[0], 5, 0);
      load_all(tags[1], 5, 1);
    join
  endtask

  // --------------------------------------------------------------------------
  // Reset pulses
  // --------------------------------------------------------------------------

  // the shortest reset that the interface specification allows, in cycles
  localparam int unsigned MinResetCycles = 1;
  localparam int unsigned CreditSettle = 40;
  localparam int unsigned SendTimeout = 2000;

  // rising edges from a release of rst_ni to both links of the node up
  localparam int unsigned RelinkEdges = 6;

  logic [S-1:0] credits_full [N];
  logic [S-1:0] credits_empty[N];

  for (genvar k = 0; k < N; k++) begin : g_full
    for (genvar s = 0; s < S; s++) begin : g_slot
      assign credits_full[k][s]  = int'(g_node[k].u_ring.credit_q[s]) == SbgDefaultCfg.RingDepth;
      assign credits_empty[k][s] = g_node[k].u_ring.credit_q[s] == '0;
    end
  end

  function automatic logic ring_up_all();
    for (int k = 0; k < N; k++) begin
      if (!ring_link_up[k] || !ring_up[k]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Link levels after each rising edge that follows a fall of rst_ni
  // between edges, read at the falling edge after it. The node runs on at
  // the first two edges and its core is cleared just after the second. Its
  // link flops reset at the third, so the next node takes its egress link
  // down and the previous node drops its credits at the fourth.
  task automatic check_fall(int k);
    automatic int next = (k + 1) % N;
    automatic int prev = (k + N - 1) % N;
    if (!rst_int[k] || !ring_up[k] || !ring_link_up[k] || !ring_link_up[next]) begin
      $error("node %0d: links not up when its reset falls", k);
    end

    @(posedge clk);
    @(negedge clk);
    if (!rst_int[k] || !ring_up[k] || !ring_link_up[k] || !ring_link_up[next]) begin
      $error("node %0d: reset taken at the first edge after rst_ni fell", k);
    end

    @(negedge clk);
    if (rst_int[k] || !ring_up[k] || !ring_link_up[k] || !ring_link_up[next]) begin
      $error("node %0d: links not as expected after the second edge of its reset", k);
    end

    @(negedge clk);
    if (rst_int[k] || ring_up[k] || ring_link_up[k] || !ring_link_up[next] || ring_valid[k]
        || (ring_credit[k] != '0)) begin
      $error("node %0d: links not as expected after the third edge of its reset", k);
    end

    @(negedge clk);
    if (ring_up[k] || ring_link_up[k] || ring_link_up[next] || ring_valid[k]
        || (ring_credit[k] != '0) || (credits_empty[prev] != '1)) begin
      $error("node %0d: links not as expected after the fourth edge of its reset", k);
    end
  endtask

  // Link levels after the rising edges that follow a release between
  // edges. The internal reset rises at the fourth edge, sender-up at the
  // fifth and link-up on both sides at the sixth. A pulse that no edge sees
  // counts as a release before the first edge after its fall.
  task automatic check_rise(int k);
    automatic int next = (k + 1) % N;
    @(posedge clk);
    @(negedge clk);

    @(negedge clk);
    if (rst_int[k]) begin
      $error("node %0d: reset released at the second edge of its release", k);
    end

    @(negedge clk);
    if (rst_int[k] || ring_up[k] || ring_link_up[k] || ring_valid[k] || (ring_credit[k] != '0)) begin
      $error("node %0d: links not as expected after the third edge of its release", k);
    end

    @(negedge clk);
    if (!rst_int[k] || ring_up[k] || ring_link_up[k] || ring_link_up[next] || ring_valid[k]
        || (ring_credit[k] != '0)) begin
      $error("node %0d: links not as expected after the fourth edge of its release", k);
    end

    @(negedge clk);
    if (!ring_up[k] || ring_link_up[k] || ring_link_up[next] || ring_valid[k]
        || (ring_credit[k] != '0)) begin
      $error("node %0d: links not as expected after the fifth edge of its release", k);
    end

    @(negedge clk);
    if (!ring_up[k] || !ring_link_up[k] || !ring_link_up[next] || ring_valid[k]
        || (ring_credit[k] != '0)) begin
      $error("node %0d: links not up after the sixth edge of its release", k);
    end
  endtask

  // sets rst_ni of a node now, which must lie between rising edges
  task automatic set_reset(int k, logic level);
    rst_pin[k] = level;
    fork
      if (level) begin
        check_rise(k);
      end else begin
        check_fall(k);
      end
    join_none
  endtask

  task automatic drop_reset(int k);
    @(negedge clk);
    set_reset(k, 1'b0);
  endtask

  task automatic raise_reset(int k);
    @(negedge clk);
    set_reset(k, 1'b1);
  endtask

  // rst_ni falls a quarter cycle after the next rising edge, or at once with
  // now set, and rises three quarters of a cycle after the rising edge that
  // comes width cycles later. A width of zero is a pulse over a falling edge
  // that no rising edge sees. Returns once every link of the ring is up.
  task automatic pulse_reset(int k, int unsigned width, logic now = 1'b0);
    automatic time up_at;
    if (!now) begin
      @(posedge clk);
      #(ClockPeriod / 4);
    end
    up_at = last_rise + width * ClockPeriod + 3 * ClockPeriod / 4;
    set_reset(k, 1'b0);
    #(up_at - $time);
    set_reset(k, 1'b1);
    repeat (RelinkEdges) @(posedge clk);
    @(negedge clk);
    if (!ring_up_all()) begin
      $error("node %0d, reset of %0d cycles: ring not up again", k, width);
    end
  endtask

  // every channel of every link holds its full credits at the sender
  task automatic check_credits(int k, int unsigned width);
    step(CreditSettle);
    for (int n = 0; n < N; n++) begin
      if (credits_full[n] != '1) begin
        $error("node %0d, reset of %0d cycles: node %0d egress credits not full", k, width, n);
      end
    end
  endtask

  task automatic next_jobs();
    ready_pct  = 80;
    remote_pct = 30;
    fork
      clean(tags[0], 8, 60, 20, 0);
      clean(tags[1], 8, 60, 20, 1);
    join
    tags[0]++;
    tags[1]++;
  endtask

  // reset of an idle node, then a job in each slot
  task automatic reset_idle(int k, int unsigned width);
    credit_pct = 100;
    pulse_reset(k, width);
    check_credits(k, width);
    next_jobs();
  endtask

  // waits for a falling edge in a cycle in which the node both sends a
  // message and returns a credit
  task automatic wait_send_credit(int k);
    for (int t = 0; t < SendTimeout; t++) begin
      @(negedge clk);
      if (ring_valid[k] && (ring_credit[k] != '0)) begin
        return;
      end
    end
    $error("node %0d: no cycle with a message sent and a credit returned", k);
  endtask

  // Reset of a node while both slots run, which the others abort by
  // themselves. With sending set, rst_ni falls in a cycle in which the node
  // sends a message and returns a credit.
  task automatic reset_busy(int k, int unsigned width, logic sending = 1'b0);
    credit_pct = 100;
    ready_pct  = 5;
    remote_pct = 100;
    start_held(400, 8, 5, 150, 0);
    start_held(400, 8, 5, 50, 1);
    if (sending) begin
      wait_send_credit(k);
    end
    pulse_reset(k, width, sending);
    wait_idle(AbortTimeout, 0);
    wait_idle(AbortTimeout, 1);
    hold_work = '0;
    for (int s = 0; s < S; s++) begin
      for (int n = 0; n < N; n++) begin
        if ((n != k) && !abort[n][s]) begin
          $error("slot %0d: node %0d completed without abort after a reset of node %0d", s, n, k);
        end
      end
      check_no_declare(held_declared[s], s);
    end
    check_credits(k, width);
    tags[0]++;
    tags[1]++;
    next_jobs();
  endtask

  // --------------------------------------------------------------------------
  // Kept ABORT tags, abort at DONE, work count after an abort
  // --------------------------------------------------------------------------

  // Node 1 loads a job only after its ABORT has passed, so it records the
  // tag and aborts at the load. The 128 jobs after it, the last of which has
  // the tag 128 ahead, must run.
  task automatic test_recorded_tag(int s = 0);
    automatic job_tag_t tag = tags[s];
    automatic int declared_before = declares[s];
    setup_work(0, 0, 0, s);
    clean_job[s] = 1'b0;
    load_node(0, tag, s);
    load_node(2, tag, s);
    load_node(3, tag, s);
    step(20);
    abort_nodes(N'(4'b0001), s);
    step(300);
    load_node(1, tag, s);
    wait_idle(AbortTimeout, s);
    check_aborted(tag, s);
    check_no_declare(declared_before, s);
    step(10);
    tags[s]++;
    for (int i = 0; i < 128; i++) begin
      clean(tags[s], 2, 4, 5, s);
      tags[s]++;
    end
  endtask

  // One tag aborted at node 2 twice, 256 sequence indexes apart
  task automatic test_sent_tag(int s = 0);
    for (int round = 0; round < 2; round++) begin
      start_held(100, 2, 5, 40, s);
      abort_nodes(N'(4'b0100), s);
      end_aborted(s);
      if (round == 0) begin
        for (int i = 0; i < 255; i++) begin
          clean(tags[s], 2, 4, 5, s);
          tags[s]++;
        end
      end
    end
  endtask

  // Case B with node 1 loading late: the repeated tag is aborted at node 0,
  // and node 1 loads it 300 cycles later, after its ABORT has passed.
  task automatic test_sent_tag_late(int s = 0);
    automatic job_tag_t tag;
    automatic int declared_before;
    start_held(100, 2, 5, 40, s);
    abort_nodes(N'(4'b0100), s);
    end_aborted(s);
    for (int i = 0; i < 255; i++) begin
      clean(tags[s], 2, 4, 5, s);
      tags[s]++;
    end

    tag = tags[s];
    declared_before = declares[s];
    setup_work(0, 0, 0, s);
    clean_job[s] = 1'b0;
    load_node(0, tag, s);
    load_node(2, tag, s);
    load_node(3, tag, s);
    step(20);
    abort_nodes(N'(4'b0001), s);
    step(300);
    load_node(1, tag, s);
    step(2);
    wait_idle(AbortTimeout, s);
    check_aborted(tag, s);
    check_no_declare(declared_before, s);
    step(10);
    tags[s]++;
    clean(tags[s], 2, 4, 5, s);
    tags[s]++;
  endtask

  // Node 3 fails 127 descriptors in a row while the others load each job
  // and abort it. The good job after them lies 128 tags past node 3's last
  // load.
  task automatic test_failed_run(int s = 0);
    automatic int declared_before;
    for (int i = 0; i < 127; i++) begin
      declared_before = declares[s];
      setup_work(0, 0, 0, s);
      clean_job[s] = 1'b0;
      cmd_tag[3][s]  <= tags[s];
      cmd_fail[3][s] <= 1'b1;
      step();
      cmd_fail[3][s] <= 1'b0;
      for (int k = 0; k < 3; k++) begin
        step($urandom_range(0, 20));
        load_node(k, tags[s], s);
      end
      step(2);
      wait_idle(AbortTimeout, s);
      for (int k = 0; k < 3; k++) begin
        if (!abort[k][s]) begin
          $error("slot %0d job %0d: node %0d completed after a failed descriptor", s, tags[s], k);
        end
      end
      check_no_declare(declared_before, s);
      step(10);
      tags[s]++;
    end

    // node 3 loads last, once the START waits there
    declared_before = declares[s];
    setup_work(2, 4, 0, s);
    clean_job[s] = 1'b1;
    for (int k = 0; k < 3; k++) begin
      load_node(k, tags[s], s);
    end
    step(100);
    load_node(3, tags[s], s);
    wait_idle(JobTimeout, s);
    check_clean(tags[s], declared_before, s);
    step(10);
    tags[s]++;
  endtask

  // DONE taken by the job unit stand-in of each node
  logic done_taken [N][S];

  for (genvar k = 0; k < N; k++) begin : g_done_taken
    for (genvar s = 0; s < S; s++) begin : g_slot
      assign done_taken[k][s] = g_node[k].g_slot[s].done_seen;
    end
  end

  // all four nodes loaded in one cycle, so a job without work ends on the
  // same cycle every time
  task automatic load_together(job_tag_t tag, int s = 0);
    for (int k = 0; k < N; k++) begin
      cmd_tag[k][s]   <= tag;
      cmd_fetch[k][s] <= 1'b1;
    end
    step();
    for (int k = 0; k < N; k++) begin
      cmd_fetch[k][s] <= 1'b0;
    end
    step(2);
    for (int k = 0; k < N; k++) begin
      cmd_load[k][s]    <= 1'b1;
      last_loaded[k][s] = tag;
    end
    step();
    for (int k = 0; k < N; k++) begin
      cmd_load[k][s] <= 1'b0;
    end
  endtask

  // A job without work is run once to find the cycle at which node 1 or 2
  // takes DONE, then again with a CTRL abort at that node from 6 cycles
  // before to 10 cycles after it. Every node must end the job.
  task automatic test_abort_at_done(int s = 0);
    credit_pct = 100;
    for (int node = 1; node <= 2; node++) begin
      int taken = -1;
      for (int offset = -7; offset <= 10; offset++) begin
        automatic logic measure = (offset == -7);
        automatic int   c = 0;
        setup_work(0, 0, 0, s);
        clean_job[s] = 1'b1;
        load_together(tags[s], s);
        do begin
          @(negedge clk);
          if (measure && done[node][s] && (taken < 0)) begin
            taken = c - 1;
          end
          // a CTRL abort after DONE is ignored by the job unit
          cmd_abort[node][s] = !measure && (c == taken + offset)
                               && !done_taken[node][s];
          c++;
          if (c > int'(JobTimeout)) begin
            dump_state(s);
            $fatal(1, "slot %0d: abort %0d cycles from DONE at node %0d did not end", s, offset,
                   node);
          end
        end while (slot_busy(s));
        cmd_abort[node][s] = 1'b0;
        if (taken < 0) begin
          $error("slot %0d: node %0d never took DONE", s, node);
        end
        step(10);
        tags[s]++;
      end
    end
  endtask

  // A node is aborted while its work count is not zero. Every node's count
  // must read zero once the aborted job has ended.
  task automatic test_idle_after_abort(int s = 0);
    for (int j = 0; j < N; j++) begin
      automatic int busy_node = -1;
      start_held(300, 5, 10, $urandom_range(40, 80), s);
      for (int i = N - 1; i >= 0; i--) begin
        if (!work_idle[(i + j) % N][s]) begin
          busy_node = (i + j) % N;
        end
      end
      if (busy_node < 0) begin
        $error("slot %0d: no node with work at the abort", s);
        busy_node = j;
      end
      abort_nodes(N'(1) << busy_node, s);
      end_aborted(s);
      step(2000);
      for (int k = 0; k < N; k++) begin
        if (!work_idle[k][s]) begin
          $error("slot %0d: node %0d work count not zero 2000 cycles after its abort", s, k);
        end
      end
    end
  endtask

  initial begin
    int               declared_before;
    ring_msg_fields_t held_msg;

    // every node is unknown until its first reset has passed the synchronizer
    $assertoff;
    rst_pin = '0;
    step(3);
    @(negedge clk);
    $asserton;
    checks_on = 1'b1;
    step(2);
    @(negedge clk);
    for (int k = 0; k < N; k++) begin
      set_reset(k, 1'b1);
    end

    // node 0 loads in the first cycle that every link is up
    wait (links_up[0] && links_up[1] && links_up[2] && links_up[3]);
    setup_work(6, 20);
    clean_job[0] = 1'b1;
    cmd_tag[0][0] = tags[0];
    cmd_load[0][0] = 1'b1;
    last_loaded[0][0] = tags[0];
    unloaded_roots[0] = unloaded_roots[0] - int'(job_roots[0][0]);
    step();
    cmd_load[0][0] <= 1'b0;
    for (int k = 1; k < N; k++) begin
      step($urandom_range(0, 30));
      load_node(k, tags[0]);
    end
    wait_idle(JobTimeout);
    step(10);
    tags[0]++;

    // clean jobs with random work and credit timing
    for (int i = 0; i < 12; i++) begin
      credit_pct = $urandom_range(30, 100);
      remote_pct = $urandom_range(10, 70);
      clean(tags[0], 8, 60, 40);
      tags[0]++;
    end

    // a job with no work at all
    for (int k = 0; k < N; k++) begin
      job_roots[k][0] = 0;
    end
    clean(tags[0], 0, 0, 5);
    tags[0]++;

    // last object sends a REF to another owner and retires
    credit_pct = 100;
    remote_pct = 100;
    for (int j = 0; j < 4; j++) begin
      automatic int declared_before_job = declares[0];
      refs_clear[0] = 1'b1;
      for (int k = 0; k < N; k++) begin
        job_roots[k][0]    = (k == j) ? 1 : 0;
        job_children[k][0] = (k == j) ? 1 : 0;
      end
      unloaded_roots[0] = 1;
      clean_job[0] = 1'b1;
      load_all(tags[0], 3);
      wait_idle(JobTimeout);
      if (declares[0] != declared_before_job + 1) begin
        $error("cross-owner job %0d not declared once", tags[0]);
      end
      step(10);
      tags[0]++;
    end
    remote_pct = 30;

    // abort raised at each instance in turn
    for (int j = 0; j < N; j++) begin
      start_held(300, 5, 20, $urandom_range(5, 60));
      abort_nodes(N'(1) << j);
      end_aborted();
    end

    // two instances abort at once, 100 cycles after the last load
    start_held(300, 5, 10, 100);
    abort_nodes(N'(4'b1010));
    end_aborted();

    // descriptor failure: node 2 never loads the tags[0], the others do
    for (int late = 0; late < 2; late++) begin
      setup_work(6, 50, 1);
      clean_job[0] = 1'b0;
      declared_before = declares[0];
      if (late == 0) begin
        load_node(0, tags[0]);
        step(5);
        load_node(1, tags[0]);
      end
      cmd_tag[2][0]  <= tags[0];
      cmd_fail[2][0] <= 1'b1;
      step();
      cmd_fail[2][0] <= 1'b0;
      step(late == 0 ? 10 : 200);
      // in the late case the ABORT has passed declared_before these loads
      if (late != 0) begin
        load_node(0, tags[0]);
        load_node(1, tags[0]);
      end
      step(20);
      load_node(3, tags[0]);
      wait_idle(AbortTimeout);
      check_aborted(tags[0]);
      check_no_declare(declared_before);
      step(50);
      tags[0]++;
    end
    clean(tags[0], 6, 40, 20);
    tags[0]++;

    // node 2 reset in mid-traffic, the host aborts the others
    setup_work(10, 300, 5);
    clean_job[0] = 1'b0;
    declared_before = declares[0];
    remote_pct = 60;
    hold_work[0] = 1'b1;
    load_all(tags[0], 10);
    step($urandom_range(20, 60));
    check_in_progress(tags[0], declared_before);
    drop_reset(2);
    step(4);
    for (int k = 0; k < N; k++) begin
      if (k != 2) begin
        cmd_abort[k][0] <= 1'b1;
      end
    end
    step();
    for (int k = 0; k < N; k++) begin
      cmd_abort[k][0] <= 1'b0;
    end
    wait_idle(AbortTimeout);
    hold_work[0] = 1'b0;
    check_no_declare(declared_before);
    step(30);
    raise_reset(2);
    wait (ring_link_up[2] && ring_link_up[3]);
    step(20);
    tags[0]++;
    remote_pct = 30;
    clean(tags[0], 8, 60, 20);
    tags[0]++;

    // Node 1 is held in reset, so node 0's egress link is down. Node 3 fails
    // the descriptor of a later tags[0], and its ABORT is dropped at node 0. Node 0
    // then loads a job, which aborts at once with the link down, and its START
    // is dropped.
    drop_reset(1);
    step(10);
    setup_work(0, 0);
    clean_job[0] = 1'b0;
    declared_before = declares[0];
    cmd_tag[3][0]  <= tags[0] + 1;
    cmd_fail[3][0] <= 1'b1;
    step();
    cmd_fail[3][0] <= 1'b0;
    step(40);
    if (g_node[0].u_term.g_slot[0].u_slot.abort_valid_q != '0) begin
      $error("node 0 kept an ABORT for a down link");
    end
    load_node(0, tags[0]);
    step(3);
    if (!abort[0][0]) begin
      $error("node 0 loaded a job with its egress link down and did not abort");
    end
    wait_idle(AbortTimeout);
    check_aborted(tags[0]);
    check_no_declare(declared_before);
    step(30);
    raise_reset(1);
    wait (ring_link_up[1] && ring_link_up[2]);
    step(20);
    tags[0] += 2;
    clean(tags[0], 8, 60, 20);
    tags[0]++;

    // saturated REF traffic into slow mark-bit units, aborts at each node
    ready_pct  = 5;
    remote_pct = 100;
    credit_pct = 100;
    for (int j = 0; j < N; j++) begin
      start_held(400, 8, 5, $urandom_range(150, 300));
      abort_nodes(N'(1) << j);
      end_aborted();
    end

    // two aborts at once under the same load
    start_held(400, 8, 5, 200);
    abort_nodes(N'(4'b0101));
    end_aborted();

    // Node 0 ends an abort and loads the next job at once, while the ABORT
    // that ended it may still wait behind REFs in its buffer (the model's
    // case 13). The ABORT must leave before the next job's START.
    for (int i = 0; i < 4; i++) begin
      ready_pct = 2;
      start_held(400, 8, 5, $urandom_range(150, 250));
      abort_nodes(N'(4'b0010));
      wait (!active[0][0]);
      hold_work[0] = 1'b0;
      ready_pct = 80;
      setup_work(4, 30);
      clean_job[0] = 1'b1;
      cmd_tag[0][0]  <= tags[0] + 1;
      cmd_load[0][0] <= 1'b1;
      last_loaded[0][0] = tags[0] + 1;
      unloaded_roots[0] <= unloaded_roots[0] - int'(job_roots[0][0]);
      step();
      cmd_load[0][0] <= 1'b0;
      wait (!active[1][0] && !active[2][0] && !active[3][0]);
      check_aborted(tags[0]);
      check_no_declare(held_declared[0]);
      for (int k = 1; k < N; k++) begin
        load_node(k, tags[0] + 1);
      end
      wait_idle(JobTimeout);
      if (declares[0] != held_declared[0] + 1) begin
        $error("job %0d after a quick reload: %0d terminations declared", tags[0] + 1,
               declares[0] - held_declared[0]);
      end
      step(10);
      tags[0] += 2;
    end
    ready_pct = 5;

    // a link goes down mid-job: node 3 is reset, the others abort by themselves
    start_held(400, 8, 5, 200);
    drop_reset(3);
    wait_idle(AbortTimeout);
    hold_work[0] = 1'b0;
    for (int k = 0; k < 3; k++) begin
      if (!abort[k][0]) begin
        $error("job %0d: node %0d completed without abort after the reset of node 3", tags[0], k);
      end
    end
    check_no_declare(held_declared[0]);
    step(20);
    raise_reset(3);
    wait (links_up[0] && links_up[1] && links_up[2] && links_up[3]);
    step(20);
    tags[0]++;
    ready_pct  = 80;
    remote_pct = 30;
    clean(tags[0], 8, 60, 20);
    tags[0]++;

    // a sender reset alone must get its credits back
    pulse_reset(1, 3);
    step(20);
    clean(tags[0], 8, 60, 20);
    tags[0]++;


    // ------------------------------------------------------------------------
    // Two slots
    // ------------------------------------------------------------------------

    // both channels saturated: two clean jobs at once, every reference
    // remote, into slow mark-bit units
    ready_pct  = 5;
    remote_pct = 100;
    credit_pct = 100;
    for (int i = 0; i < 3; i++) begin
      automatic int before0 = declares[0];
      automatic int before1 = declares[1];
      setup_work(8, 200, 4, 0);
      setup_work(8, 200, 4, 1);
      clean_job[0] = 1'b1;
      clean_job[1] = 1'b1;
      fork
        load_all(tags[0], 10, 0);
        load_all(tags[1], 10, 1);
      join
      wait_idle(JobTimeout, 0);
      wait_idle(JobTimeout, 1);
      check_clean(tags[0], before0, 0);
      check_clean(tags[1], before1, 1);
      step(10);
      tags[0]++;
      tags[1]++;
    end
    if (both_limited == 0) begin
      $error("both channels of a link were never credit-limited at once");
    end

    // an abort in slot 0 at each node while slot 1's REFs fill its channel;
    // slot 1 must run to its end
    for (int j = 0; j < N; j++) begin
      start_pair(300);
      step($urandom_range(100, 200));
      check_in_progress(tags[0], held_declared[0], 0);
      abort_nodes(N'(1) << j, 0);
      wait_idle(AbortTimeout, 0);
      hold_work[0] = 1'b0;
      check_aborted(tags[0], 0);
      check_no_declare(held_declared[0], 0);
      wait_idle(JobTimeout, 1);
      check_clean(tags[1], held_declared[1], 1);
      step(10);
      tags[0]++;
      tags[1]++;
    end

    // the aborted slot runs its next job while the other slot keeps running
    ready_pct = 30;
    start_pair(400);
    step(150);
    abort_nodes(N'(4'b0100), 0);
    wait_idle(AbortTimeout, 0);
    hold_work[0] = 1'b0;
    check_aborted(tags[0], 0);
    check_no_declare(held_declared[0], 0);
    tags[0]++;
    clean(tags[0], 6, 40, 10, 0);
    tags[0]++;
    wait_idle(JobTimeout, 1);
    check_clean(tags[1], held_declared[1], 1);
    tags[1]++;

    // both slots abort at once, at one node and at two
    ready_pct = 5;
    for (int i = 0; i < 2; i++) begin
      start_held(400, 8, 5, 150, 0);
      start_held(400, 8, 5, 50, 1);
      fork
        abort_nodes((i == 0) ? N'(4'b0010) : N'(4'b1001), 0);
        abort_nodes((i == 0) ? N'(4'b0010) : N'(4'b0110), 1);
      join
      end_aborted(0);
      end_aborted(1);
    end
    ready_pct = 80;
    remote_pct = 30;
    clean(tags[0], 6, 40, 10, 0);
    tags[0]++;
    clean(tags[1], 6, 40, 10, 1);
    tags[1]++;

    // a link goes down: node 2 is reset, both slots abort by themselves
    ready_pct  = 5;
    remote_pct = 100;
    start_held(400, 8, 5, 150, 0);
    start_held(400, 8, 5, 50, 1);
    drop_reset(2);
    wait_idle(AbortTimeout, 0);
    wait_idle(AbortTimeout, 1);
    hold_work = '0;
    for (int s = 0; s < S; s++) begin
      for (int k = 0; k < N; k++) begin
        if ((k != 2) && !abort[k][s]) begin
          $error("slot %0d: node %0d completed without abort after the reset of node 2", s, k);
        end
      end
      check_no_declare(held_declared[s], s);
    end
    step(20);
    raise_reset(2);
    wait (links_up[0] && links_up[1] && links_up[2] && links_up[3]);
    step(20);
    tags[0]++;
    tags[1]++;
    ready_pct  = 80;
    remote_pct = 30;
    fork
      clean(tags[0], 8, 60, 20, 0);
      clean(tags[1], 8, 60, 20, 1);
    join
    tags[0]++;
    tags[1]++;

    // reset pulses that no rising edge sees, and of the shortest width
    reset_idle(1, 0);
    reset_busy(3, 0);
    reset_idle(2, MinResetCycles);
    reset_busy(0, MinResetCycles);

    // reset dropped between edges while sending and returning credits
    for (int k = 0; k < N; k++) begin
      reset_busy(k, k % 2, 1'b1);
    end

    // kept ABORT tags, abort at DONE, work count after an abort
    ready_pct  = 80;
    remote_pct = 30;
    credit_pct = 100;
    test_abort_at_done();
    test_idle_after_abort();
    test_recorded_tag();
    test_sent_tag();
    test_sent_tag_late();
    test_failed_run();

    $display("both channels credit-limited in %0d node cycles", both_limited);
    $display("max termination latency %0d cycles, %0d and %0d jobs declared", max_latency, declares[0], declares[1]);
    $display("%0d ABORTs met a running job, max forward %0d cycles, max abort to drained %0d cycles",
             aborts_timed, max_forward_latency, max_drain);
    $display("TEST PASSED");
    $finish;
  end

endmodule
