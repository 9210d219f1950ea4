// ============================================================================
// tb_ring.sv : four ring ports and termination detectors on a ring
// ============================================================================

module tb_ring;
  import sbg_pkg::*;

  localparam int unsigned N = 4;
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
  always #1 clk = ~clk;

  logic   [N-1:0] rst_pin;
  logic   [N-1:0] rst_int;
  logic   [N-1:0] rst_link;
  logic   [  1:0] rst_sync  [N] = '{default: 2'b00};
  logic   [  1:0] link_sync [N] = '{default: 2'b00};
  longint         cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog expired");
    end
  end

  // asynchronous assert, release through two flops; link reset fully synchronous
  for (genvar k = 0; k < N; k++) begin : g_rst
    always @(posedge clk or negedge rst_pin[k]) begin
      if (!rst_pin[k]) begin
        rst_sync[k] <= 2'b00;
      end else begin
        rst_sync[k] <= {rst_sync[k][0], 1'b1};
      end
    end
    always @(posedge clk) begin
      link_sync[k] <= {link_sync[k][0], rst_pin[k]};
    end
    assign rst_int[k]  = rst_sync[k][1];
    assign rst_link[k] = link_sync[k][1];
  end

  // --------------------------------------------------------------------------
  // Node signals
  // --------------------------------------------------------------------------

  logic        ring_valid       [N];
  ring_msg_t   ring_msg         [N];
  logic        ring_up          [N];
  logic        ring_credit      [N];
  logic        ring_credit_d    [N];
  logic        ring_link_up     [N];

  logic        load             [N];
  logic        active           [N];
  logic        abort            [N];
  logic        abort_req        [N];
  job_ctx_t    ctx              [N];
  job_tag_t    tag_q            [N];
  job_tag_t    last_loaded      [N] = '{default: '0};

  logic        ref_valid        [N];
  inst_t       ref_dst          [N];
  granule_t    ref_granule      [N];
  logic        ref_ready        [N];
  logic        local_valid      [N];
  granule_t    local_granule    [N];
  logic        local_ready      [N];
  logic        ctl_out_valid    [N];
  ring_msg_t   ctl_out_msg      [N];
  logic        ctl_out_ready    [N];
  logic        ctl_in_valid     [N];
  ring_msg_t   ctl_in_msg       [N];
  logic        abort_out_valid  [N];
  inst_t       abort_out_origin [N];
  job_tag_t    abort_out_tag    [N];
  logic        abort_out_ready  [N];
  logic        abort_entry      [N];
  job_tag_t    abort_entry_tag  [N];
  logic        abort_held       [N];
  logic        links_up         [N];
  logic        link_abort       [N];
  logic        ref_sent         [N];
  logic        ref_recv         [N];
  logic        egress_empty     [N];
  logic        egress_quiet     [N];
  logic        ref_go           [N];
  logic        done             [N];
  logic        remote_abort     [N];
  logic        drained          [N];
  logic        work_idle        [N];
  logic        declare          [N];
  work_delta_t ring_inc         [N];
  work_delta_t filter_inc       [N];
  work_delta_t filter_dec       [N];
  work_delta_t mark_dec         [N];
  work_delta_t scan_inc         [N];
  work_delta_t scan_dec         [N];
  work_delta_t live_dec         [N];
  logic        ingest_idle      [N];
  logic        mem_rd_idle      [N];
  int          live             [N];
  int          roots_left       [N];

  // host commands, driven by the test sequence
  logic        cmd_load         [N] = '{default: 1'b0};
  job_tag_t    cmd_tag          [N] = '{default: '0};
  logic        cmd_abort        [N] = '{default: 1'b0};
  logic        cmd_fail         [N] = '{default: 1'b0};
  logic        cmd_fetch        [N] = '{default: 1'b0};
  int unsigned job_roots        [N] = '{default: 0};
  int unsigned job_children     [N] = '{default: 0};
  int unsigned remote_pct = 30;
  int unsigned credit_pct = 100;
  int unsigned ready_pct = 80;

  // every node keeps its last work item while set, so an abort always meets
  // a job in progress
  logic        hold_work = 1'b0;

  // --------------------------------------------------------------------------
  // Nodes
  // --------------------------------------------------------------------------

  for (genvar k = 0; k < N; k++) begin : g_node
    localparam int unsigned Prev = (k + N - 1) % N;
    localparam int unsigned Next = (k + 1) % N;
    int unsigned credit_hold;

    // job unit stand-in
    int unsigned done_wait;
    int unsigned abort_wait;
    logic        done_seen;

    // a link down while the job runs aborts it, as LINK_DOWN in the job unit
    assign link_abort[k] = active[k] && !abort[k] && !done_seen && !load[k] && !links_up[k];

    assign load[k]    = cmd_load[k];
    assign ctx[k].tag = cmd_load[k] ? cmd_tag[k] : tag_q[k];

    always_ff @(posedge clk or negedge rst_int[k]) begin
      if (!rst_int[k]) begin
        tag_q[k]     <= '0;
        active[k]    <= 1'b0;
        abort[k]     <= 1'b0;
        abort_req[k] <= 1'b0;
        done_wait    <= 0;
        abort_wait   <= 0;
        done_seen    <= 1'b0;
      end else begin
        if (cmd_load[k]) begin
          done_seen    <= 1'b0;
          tag_q[k]     <= cmd_tag[k];
          active[k]    <= 1'b1;
          abort[k]     <= 1'b0;
          abort_req[k] <= 1'b0;
          done_wait    <= 0;
          abort_wait   <= 0;
        end else begin
          // the abort request is a one-cycle pulse, as from the job unit
          abort_req[k] <= 1'b0;

          // the context tag moves when the descriptor fetch starts
          if (cmd_fetch[k]) begin
            tag_q[k] <= cmd_tag[k];
          end
          if (cmd_fail[k]) begin
            tag_q[k]     <= cmd_tag[k];
            abort_req[k] <= 1'b1;
          end
          if (cmd_abort[k] && active[k] && !abort[k]) begin
            abort[k]     <= 1'b1;
            abort_req[k] <= 1'b1;
          end
          if (remote_abort[k] && active[k] && !done_seen) begin
            abort[k] <= 1'b1;
          end
          if (link_abort[k]) begin
            abort[k]     <= 1'b1;
            abort_req[k] <= 1'b1;
          end
          if (done[k] && active[k] && !abort[k]) begin
            done_wait <= $urandom_range(5, 150);
            done_seen <= 1'b1;
          end
          if (done_wait == 1) begin
            active[k] <= 1'b0;
          end
          if (done_wait != 0) begin
            done_wait <= done_wait - 1;
          end
          if (abort[k] && active[k] && drained[k] && (abort_wait == 0)) begin
            abort_wait <= 3;
          end
          if (abort_wait == 1) begin
            active[k] <= 1'b0;
          end
          if (abort_wait != 0) begin
            abort_wait <= abort_wait - 1;
          end
        end
      end
    end

    // credits come back after a random delay
    always_ff @(posedge clk) begin
      if (!ring_link_up[Next]) begin
        credit_hold <= 0;
        ring_credit_d[k] <= 1'b0;
      end else begin
        automatic int unsigned pending = credit_hold + (ring_credit[Next] ? 1 : 0);
        if ((pending != 0) && ($urandom_range(0, 99) < credit_pct)) begin
          ring_credit_d[k] <= 1'b1;
          pending--;
        end else begin
          ring_credit_d[k] <= 1'b0;
        end
        credit_hold <= pending;
      end
    end

    sbg_ring #(
        .Cfg(SbgDefaultCfg)
    ) u_ring (
        .clk_i             (clk),
        .rst_ni            (rst_int[k]),
        .rst_link_ni       (rst_link[k]),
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
        .ref_dst_i         (ref_dst[k]),
        .ref_granule_i     (ref_granule[k]),
        .ref_ready_o       (ref_ready[k]),
        .local_valid_o     (local_valid[k]),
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
        .clk_i          (clk),
        .rst_ni         (rst_int[k]),
        .instance_id_i  (inst_t'(k)),
        .ctx_i          (ctx[k]),
        .job_load_i     (load[k]),
        .job_active_i   (active[k]),
        .job_abort_i    (abort[k]),
        .abort_req_i    (abort_req[k]),
        .ctl_out_valid_o(ctl_out_valid[k]),
        .ctl_out_msg_o  (ctl_out_msg[k]),
        .ctl_out_ready_i(ctl_out_ready[k]),
        .abort_out_valid_o (abort_out_valid[k]),
        .abort_out_origin_o(abort_out_origin[k]),
        .abort_out_tag_o   (abort_out_tag[k]),
        .abort_out_ready_i (abort_out_ready[k]),
        .ctl_in_valid_i (ctl_in_valid[k]),
        .ctl_in_msg_i   (ctl_in_msg[k]),
        .abort_entry_i    (abort_entry[k]),
        .abort_entry_tag_i(abort_entry_tag[k]),
        .abort_held_i     (abort_held[k]),
        .links_up_i       (links_up[k]),
        .ref_sent_i     (ref_sent[k]),
        .ref_recv_i     (ref_recv[k]),
        .egress_empty_i (egress_empty[k]),
        .egress_quiet_i (egress_quiet[k]),
        .ingest_idle_i  (ingest_idle[k]),
        .mem_rd_idle_i  (mem_rd_idle[k]),
        .filter_inc_i   (filter_inc[k]),
        .filter_dec_i   (filter_dec[k]),
        .ring_inc_i     (ring_inc[k]),
        .mark_dec_i     (mark_dec[k]),
        .scan_inc_i     (scan_inc[k]),
        .scan_dec_i     (scan_dec[k]),
        .live_dec_i     (live_dec[k]),
        .ref_go_o       (ref_go[k]),
        .done_o         (done[k]),
        .remote_abort_o (remote_abort[k]),
        .abort_drained_o(drained[k]),
        .work_idle_o    (work_idle[k]),
        .declare_o      (declare[k])
    );

    tb_ring_stub u_stub (
        .clk_i          (clk),
        .rst_ni         (rst_int[k]),
        .instance_id_i  (inst_t'(k)),
        .load_i         (load[k]),
        .active_i       (active[k]),
        .abort_i        (abort[k]),
        .roots_i        (job_roots[k]),
        .children_i     (job_children[k]),
        .remote_pct_i   (remote_pct),
        .ready_pct_i    (ready_pct),
        .hold_i         (hold_work),
        .ref_valid_o    (ref_valid[k]),
        .ref_dst_o      (ref_dst[k]),
        .ref_granule_o  (ref_granule[k]),
        .ref_ready_i    (ref_ready[k]),
        .local_valid_i  (local_valid[k]),
        .local_granule_i(local_granule[k]),
        .local_ready_o  (local_ready[k]),
        .filter_inc_o   (filter_inc[k]),
        .filter_dec_o   (filter_dec[k]),
        .mark_dec_o     (mark_dec[k]),
        .scan_inc_o     (scan_inc[k]),
        .scan_dec_o     (scan_dec[k]),
        .live_dec_o     (live_dec[k]),
        .ingest_idle_o  (ingest_idle[k]),
        .mem_rd_idle_o  (mem_rd_idle[k]),
        .live_o         (live[k]),
        .roots_left_o   (roots_left[k])
    );
  end

  // ==========================================================================
  // Scoreboard: true work and termination
  // ==========================================================================

  int     ring_refs = 0;
  int     unloaded_roots = 0;
  int     work_total;
  longint idle_since = 0;
  longint last_load = 0;
  int     max_latency = 0;
  int     declares = 0;
  int     node_declares      [N] = '{default: 0};
  logic   clean_job = 1'b0;
  logic   was_busy = 1'b0;

  always_comb begin
    work_total = ring_refs + unloaded_roots;
    for (int k = 0; k < N; k++) begin
      work_total += live[k] + roots_left[k];
    end
  end

  always @(posedge clk) begin
    automatic int delta = 0;
    for (int k = 0; k < N; k++) begin
      // outputs are not defined before the first reset takes effect
      if (ref_sent[k] && rst_int[k]) begin
        delta++;
      end
      if (ref_recv[k] && rst_int[k]) begin
        delta--;
      end
      if (load[k] && rst_int[k]) begin
        last_load <= cycle;
      end
    end
    ring_refs <= ring_refs + delta;

    if (work_total != 0) begin
      was_busy <= 1'b1;
    end else if (was_busy) begin
      was_busy   <= 1'b0;
      idle_since <= cycle;
    end

    for (int k = 0; k < N; k++) begin
      if (declare[k] && rst_int[k]) begin
        node_declares[k] <= node_declares[k] + 1;
        if (clean_job && (live[k] != 0 || roots_left[k] != 0)) begin
          $error("node %0d told of termination with work left", k);
        end
      end
    end

    if (declare[0] && rst_int[0]) begin
      automatic longint start = (idle_since > last_load) ? idle_since : last_load;
      declares <= declares + 1;
      if (!clean_job) begin
        $error("termination declared in a job that should abort");
      end else if ((work_total != 0) || was_busy) begin
        $error("termination declared with %0d work items left", work_total);
      end else begin
        if (cycle - start > longint'(LatencyTarget)) begin
          $error("termination took %0d cycles after the last retire", cycle - start);
        end
        if (int'(cycle - start) > max_latency) begin
          max_latency <= int'(cycle - start);
        end
      end
    end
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
          $display("%0d: link %0d->%0d %s src %0d dst %0d flag %0d tag %0d body %0h", cycle, k,
                   (k + 1) % N, m.mtype.name(), m.src, m.dst, m.flag, m.tag, m.body);
        end
        if (load[k] || done[k] || declare[k] || remote_abort[k]) begin
          $display("%0d: node %0d load %0d done %0d declare %0d remote_abort %0d work %0d", cycle,
                   k, load[k], done[k], declare[k], remote_abort[k], work_total);
        end
      end
    end
  end

  // termination never with work left, and never in a job meant to abort
  assert property (@(posedge clk) disable iff (!rst_int[0])
                   declare[0] |-> clean_job && (work_total == 0))
  else $error("termination declared with work left or in an aborting job");

  // --------------------------------------------------------------------------
  // Per-node checks
  // --------------------------------------------------------------------------

  logic     unloaded     [N];
  logic     ended        [N];
  logic     own_abort    [N];
  job_tag_t own_abort_tag[N];

  for (genvar k = 0; k < N; k++) begin : g_check
    always @(posedge clk or negedge rst_int[k]) begin
      if (!rst_int[k]) begin
        unloaded[k]  <= 1'b1;
        ended[k]     <= 1'b0;
        own_abort[k] <= 1'b0;
      end else begin
        automatic ring_msg_fields_t m = ring_msg_fields_t'(ctl_out_msg[k]);

        // the work count is zero from reset to the first load
        if (unloaded[k] && !load[k] && !work_idle[k]) begin
          $error("node %0d: work count not zero after reset", k);
        end

        // one termination per job at each node
        if (done[k] && ended[k]) begin
          $error("node %0d: termination reported twice in one job", k);
        end

        // no START for a tag after this node sent its own ABORT for it
        if (ctl_out_valid[k] && ctl_out_ready[k]) begin
          if ((m.mtype == MsgStart) && own_abort[k] && (m.tag == own_abort_tag[k])) begin
            $error("node %0d: START %0d sent after its own ABORT", k, m.tag);
          end
        end
        if (abort_out_valid[k] && abort_out_ready[k] && (abort_out_origin[k] == inst_t'(k))) begin
          own_abort[k]     <= 1'b1;
          own_abort_tag[k] <= abort_out_tag[k];
        end

        if (load[k]) begin
          unloaded[k]  <= 1'b0;
          ended[k]     <= 1'b0;
          own_abort[k] <= 1'b0;
        end else if (done[k]) begin
          ended[k] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credit rules and abort timing
  // --------------------------------------------------------------------------

  int max_abort_latency = 0;
  int max_forward_latency = 0;
  int max_drain = 0;
  int aborts_timed = 0;

  for (genvar k = 0; k < N; k++) begin : g_timing
    localparam int unsigned Prev = (k + N - 1) % N;
    int unsigned credit_prev;
    int          abort_due;
    int          forward_age [256];
    logic        sent        [256];
    int          abort_age;
    logic        start_seen;
    job_tag_t    start_tag;

    always @(posedge clk) begin
      automatic ring_msg_fields_t in_m = ring_msg_fields_t'(ring_msg[Prev]);
      automatic ring_msg_fields_t out_m = ring_msg_fields_t'(ring_msg[k]);
      credit_prev <= g_node[k].u_ring.credit_q;

      if (!rst_int[k]) begin
        abort_due  <= 0;
        abort_age  <= -1;
        start_seen <= 1'b0;
        for (int t = 0; t < 256; t++) begin
          forward_age[t] <= -1;
          sent[t]        <= 1'b0;
        end
      end else begin
        // credits the sender held when it decided to send
        if (ring_valid[k]) begin
          automatic int need = (out_m.mtype == MsgAbort) ? 1
                             : ((out_m.mtype == MsgRef) && (out_m.src != inst_t'(k))) ? 2 : 3;
          if (credit_prev < need) begin
            $error("node %0d: %s sent on %0d credits", k, out_m.mtype.name(), credit_prev);
          end
        end

        // An ABORT never follows a START of a later job on one link, which
        // would happen if an abort ended before its ABORT left the buffer.
        if (ring_valid[k] && (out_m.mtype == MsgStart)) begin
          start_seen <= 1'b1;
          start_tag  <= out_m.tag;
        end
        if (ring_valid[k] && (out_m.mtype == MsgAbort) && start_seen && (out_m.tag < start_tag)) begin
          $error("node %0d: ABORT %0d sent after START %0d", k, out_m.tag, start_tag);
        end

        // one ABORT per tag from each node
        if (ring_valid[k] && (out_m.mtype == MsgAbort)) begin
          if (sent[out_m.tag]) begin
            $error("node %0d: second ABORT for tag %0d", k, out_m.tag);
          end
          sent[out_m.tag] <= 1'b1;
          if (forward_age[out_m.tag] >= 0) begin
            if (forward_age[out_m.tag] > max_forward_latency) begin
              max_forward_latency <= forward_age[out_m.tag];
            end
            forward_age[out_m.tag] <= -1;
          end
        end

        // ABORT arriving for the running job
        if (ring_valid[Prev] && ring_link_up[k] && (in_m.mtype == MsgAbort)
            && active[k] && !abort[k] && !load[k] && !g_node[k].done_seen
            && (tag_q[k] == in_m.tag)) begin
          abort_due    <= AbortLatency;
          aborts_timed <= aborts_timed + 1;
        end else if (abort_due > 0) begin
          abort_due <= abort_due - 1;
          if ((abort_due == 1) && !abort[k]) begin
            $error("node %0d: job not aborting %0d cycles after the ABORT arrived", k,
                   AbortLatency);
          end
        end
        if (ring_valid[Prev] && ring_link_up[k] && (in_m.mtype == MsgAbort)
            && !sent[in_m.tag] && (forward_age[in_m.tag] < 0)) begin
          forward_age[in_m.tag] <= 0;
        end

        for (int t = 0; t < 256; t++) begin
          if ((forward_age[t] >= 0) && !(ring_valid[k] && (out_m.tag == job_tag_t'(t)))) begin
            if (!ring_link_up[(k + 1) % N]) begin
              forward_age[t] <= -1;
            end else begin
              forward_age[t] <= forward_age[t] + 1;
              if (forward_age[t] == int'(ForwardLatency)) begin
                $error("node %0d: ABORT %0d not forwarded within %0d cycles", k, t, ForwardLatency);
              end
            end
          end
        end

        // abort start to drained
        if (abort[k] && active[k]) begin
          if (abort_age < 0) begin
            abort_age <= 0;
          end else if (!drained[k]) begin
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

  // ==========================================================================
  // Host sequence
  // ==========================================================================

  task automatic step(int unsigned n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic dump_state();
    $display(
        "node 0: active %0d abort %0d start %0d/%0d out %0d credit %0d link_up %0d go %0d tok %0d",
        active[0], abort[0], g_node[0].u_term.start_q, g_node[0].u_term.start_tag_q,
        g_node[0].u_term.out_valid_q, g_node[0].u_ring.credit_q, ring_link_up[1],
        g_node[0].u_term.go_q, g_node[0].u_term.tok_state_q);
    $display(
        "node 1: active %0d abort %0d start %0d/%0d out %0d credit %0d link_up %0d go %0d tok %0d",
        active[1], abort[1], g_node[1].u_term.start_q, g_node[1].u_term.start_tag_q,
        g_node[1].u_term.out_valid_q, g_node[1].u_ring.credit_q, ring_link_up[2],
        g_node[1].u_term.go_q, g_node[1].u_term.tok_state_q);
    $display(
        "node 2: active %0d abort %0d start %0d/%0d out %0d credit %0d link_up %0d go %0d tok %0d",
        active[2], abort[2], g_node[2].u_term.start_q, g_node[2].u_term.start_tag_q,
        g_node[2].u_term.out_valid_q, g_node[2].u_ring.credit_q, ring_link_up[3],
        g_node[2].u_term.go_q, g_node[2].u_term.tok_state_q);
    $display(
        "node 3: active %0d abort %0d start %0d/%0d out %0d credit %0d link_up %0d go %0d tok %0d",
        active[3], abort[3], g_node[3].u_term.start_q, g_node[3].u_term.start_tag_q,
        g_node[3].u_term.out_valid_q, g_node[3].u_ring.credit_q, ring_link_up[0],
        g_node[3].u_term.go_q, g_node[3].u_term.tok_state_q);
  endtask

  task automatic wait_idle(int unsigned timeout);
    int unsigned t = 0;
    while (active[0] || active[1] || active[2] || active[3]) begin
      step();
      t++;
      if (t > timeout) begin
        dump_state();
        $fatal(1, "jobs did not finish within %0d cycles", timeout);
      end
    end
  endtask

  // The job unit moves the context tag to the new job when the descriptor
  // fetch starts, while the previous job's abort is still high.
  task automatic load_node(int k, job_tag_t tag);
    cmd_tag[k]   <= tag;
    cmd_fetch[k] <= 1'b1;
    step();
    cmd_fetch[k] <= 1'b0;
    step($urandom_range(0, 40));
    cmd_load[k] <= 1'b1;
    step();
    cmd_load[k] <= 1'b0;
    last_loaded[k] = tag;
    unloaded_roots <= unloaded_roots - int'(job_roots[k]);
  endtask

  // loads every node in a random order with random gaps
  task automatic load_all(job_tag_t tag, int unsigned max_gap);
    int order[N];
    for (int k = 0; k < N; k++) begin
      order[k] = k;
    end
    order.shuffle();
    foreach (order[i]) begin
      step($urandom_range(0, max_gap));
      load_node(order[i], tag);
    end
  endtask

  task automatic setup_work(int unsigned roots, int unsigned children, int unsigned least = 0);
    automatic int total = 0;
    for (int k = 0; k < N; k++) begin
      job_roots[k]    = $urandom_range(least, roots);
      job_children[k] = $urandom_range(least, children);
      total += job_roots[k];
    end
    ring_refs      = 0;
    unloaded_roots = total;
  endtask

  task automatic check_no_declare(int declared_before);
    if (declares != declared_before) begin
      $error("an aborted job was declared terminated");
    end
  endtask

  task automatic clean(job_tag_t tag, int unsigned roots, int unsigned children, int unsigned gap);
    automatic int declared_before = declares;
    setup_work(roots, children);
    clean_job = 1'b1;
    load_all(tag, gap);
    wait_idle(JobTimeout);
    if (declares != declared_before + 1) begin
      $error("job %0d: %0d terminations declared", tag, declares - declared_before);
    end
    for (int k = 0; k < N; k++) begin
      if (abort[k]) begin
        $error("job %0d: node %0d aborted", tag, k);
      end
    end
    step(10);
  endtask

  // the job must still be running everywhere when the abort is raised
  task automatic check_in_progress(job_tag_t tag, int declared_before);
    if (declares != declared_before) begin
      $error("job %0d: declared before its abort", tag);
    end
    for (int k = 0; k < N; k++) begin
      if (!active[k] || abort[k]) begin
        $error("job %0d: node %0d not in progress at the abort", tag, k);
      end
    end
    if (work_total == 0) begin
      $error("job %0d: no work left at the abort", tag);
    end
  endtask

  task automatic check_aborted(job_tag_t tag);
    for (int k = 0; k < N; k++) begin
      if (!abort[k] && (last_loaded[k] == tag)) begin
        $error("job %0d: node %0d completed without abort", tag, k);
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  job_tag_t tag = 1;

  // A job held busy until its abort. Its work is kept in flight, and the job
  // must still run everywhere when the abort is raised.
  int       held_declared;

  task automatic start_held(int unsigned children, int unsigned least, int unsigned gap,
                            int unsigned run);
    setup_work(10, children, least);
    clean_job     = 1'b0;
    held_declared = declares;
    hold_work     = 1'b1;
    load_all(tag, gap);
    step(run);
    check_in_progress(tag, held_declared);
  endtask

  task automatic abort_nodes(logic [N-1:0] nodes);
    for (int k = 0; k < N; k++) begin
      cmd_abort[k] <= nodes[k];
    end
    step();
    for (int k = 0; k < N; k++) begin
      cmd_abort[k] <= 1'b0;
    end
  endtask

  task automatic end_aborted();
    wait_idle(AbortTimeout);
    hold_work = 1'b0;
    check_aborted(tag);
    check_no_declare(held_declared);
    step(10);
    tag++;
  endtask

  initial begin
    int               declared_before;
    ring_msg_fields_t held_msg;
    rst_pin = '0;
    step(5);
    rst_pin = '1;

    // node 0 loads in the first cycle that every link is up
    wait (links_up[0] && links_up[1] && links_up[2] && links_up[3]);
    setup_work(6, 20);
    clean_job = 1'b1;
    cmd_tag[0] = tag;
    cmd_load[0] = 1'b1;
    last_loaded[0] = tag;
    unloaded_roots = unloaded_roots - int'(job_roots[0]);
    step();
    cmd_load[0] <= 1'b0;
    for (int k = 1; k < N; k++) begin
      step($urandom_range(0, 30));
      load_node(k, tag);
    end
    wait_idle(JobTimeout);
    step(10);
    tag++;

    // clean jobs with random work and credit timing
    for (int i = 0; i < 12; i++) begin
      credit_pct = $urandom_range(30, 100);
      remote_pct = $urandom_range(10, 70);
      clean(tag, 8, 60, 40);
      tag++;
    end

    // a job with no work at all
    for (int k = 0; k < N; k++) begin
      job_roots[k] = 0;
    end
    clean(tag, 0, 0, 5);
    tag++;

    // last object sends a REF to another owner and retires
    credit_pct = 100;
    remote_pct = 100;
    for (int j = 0; j < 4; j++) begin
      automatic int declared_before_job = declares;
      ring_refs = 0;
      for (int k = 0; k < N; k++) begin
        job_roots[k]    = (k == j) ? 1 : 0;
        job_children[k] = (k == j) ? 1 : 0;
      end
      unloaded_roots = 1;
      clean_job = 1'b1;
      load_all(tag, 3);
      wait_idle(JobTimeout);
      if (declares != declared_before_job + 1) begin
        $error("cross-owner job %0d not declared once", tag);
      end
      step(10);
      tag++;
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

    // descriptor failure: node 2 never loads the tag, the others do
    for (int late = 0; late < 2; late++) begin
      setup_work(6, 50, 1);
      clean_job = 1'b0;
      declared_before = declares;
      if (late == 0) begin
        load_node(0, tag);
        step(5);
        load_node(1, tag);
      end
      cmd_tag[2]  <= tag;
      cmd_fail[2] <= 1'b1;
      step();
      cmd_fail[2] <= 1'b0;
      step(late == 0 ? 10 : 200);
      // in the late case the ABORT has passed declared_before these loads
      if (late != 0) begin
        load_node(0, tag);
        load_node(1, tag);
      end
      step(20);
      load_node(3, tag);
      wait_idle(AbortTimeout);
      check_aborted(tag);
      check_no_declare(declared_before);
      step(50);
      tag++;
    end
    clean(tag, 6, 40, 20);
    tag++;

    // node 2 reset in mid-traffic, the host aborts the others
    setup_work(10, 300, 5);
    clean_job = 1'b0;
    declared_before = declares;
    remote_pct = 60;
    hold_work = 1'b1;
    load_all(tag, 10);
    step($urandom_range(20, 60));
    check_in_progress(tag, declared_before);
    rst_pin[2] = 1'b0;
    step(4);
    for (int k = 0; k < N; k++) begin
      if (k != 2) begin
        cmd_abort[k] <= 1'b1;
      end
    end
    step();
    for (int k = 0; k < N; k++) begin
      cmd_abort[k] <= 1'b0;
    end
    wait_idle(AbortTimeout);
    hold_work = 1'b0;
    check_no_declare(declared_before);
    step(30);
    rst_pin[2] = 1'b1;
    wait (ring_link_up[2] && ring_link_up[3]);
    step(20);
    tag++;
    remote_pct = 30;
    clean(tag, 8, 60, 20);
    tag++;

    // Node 1 is held in reset, so node 0's egress link is down. Node 3 fails
    // the descriptor of a later tag, and its ABORT is dropped at node 0. Node 0
    // then loads a job, which aborts at once with the link down, and its START
    // is dropped.
    rst_pin[1] = 1'b0;
    step(10);
    setup_work(0, 0);
    clean_job = 1'b0;
    declared_before = declares;
    cmd_tag[3]  <= tag + 1;
    cmd_fail[3] <= 1'b1;
    step();
    cmd_fail[3] <= 1'b0;
    step(40);
    if (g_node[0].u_term.abort_valid_q != '0) begin
      $error("node 0 kept an ABORT for a down link");
    end
    load_node(0, tag);
    step(3);
    if (!abort[0]) begin
      $error("node 0 loaded a job with its egress link down and did not abort");
    end
    wait_idle(AbortTimeout);
    check_aborted(tag);
    check_no_declare(declared_before);
    step(30);
    rst_pin[1] = 1'b1;
    wait (ring_link_up[1] && ring_link_up[2]);
    step(20);
    tag += 2;
    clean(tag, 8, 60, 20);
    tag++;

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
      wait (!active[0]);
      hold_work = 1'b0;
      ready_pct = 80;
      setup_work(4, 30);
      clean_job = 1'b1;
      cmd_tag[0]  <= tag + 1;
      cmd_load[0] <= 1'b1;
      last_loaded[0] = tag + 1;
      unloaded_roots <= unloaded_roots - int'(job_roots[0]);
      step();
      cmd_load[0] <= 1'b0;
      wait (!active[1] && !active[2] && !active[3]);
      check_aborted(tag);
      check_no_declare(held_declared);
      for (int k = 1; k < N; k++) begin
        load_node(k, tag + 1);
      end
      wait_idle(JobTimeout);
      if (declares != held_declared + 1) begin
        $error("job %0d after a quick reload: %0d terminations declared", tag + 1,
               declares - held_declared);
      end
      step(10);
      tag += 2;
    end
    ready_pct = 5;

    // a link goes down mid-job: node 3 is reset, the others abort by themselves
    start_held(400, 8, 5, 200);
    rst_pin[3] = 1'b0;
    wait_idle(AbortTimeout);
    hold_work = 1'b0;
    for (int k = 0; k < 3; k++) begin
      if (!abort[k]) begin
        $error("job %0d: node %0d completed without abort after the reset of node 3", tag, k);
      end
    end
    check_no_declare(held_declared);
    step(20);
    rst_pin[3] = 1'b1;
    wait (links_up[0] && links_up[1] && links_up[2] && links_up[3]);
    step(20);
    tag++;
    ready_pct  = 80;
    remote_pct = 30;
    clean(tag, 8, 60, 20);
    tag++;

    // a sender reset alone must get its credits back
    rst_pin[1] = 1'b0;
    step(3);
    rst_pin[1] = 1'b1;
    wait (ring_link_up[1] && ring_link_up[2]);
    step(20);
    clean(tag, 8, 60, 20);
    tag++;

    $display("max termination latency %0d cycles, %0d jobs declared", max_latency, declares);
    $display("%0d ABORTs met a running job, max forward %0d cycles, max abort to drained %0d cycles",
             aborts_timed, max_forward_latency, max_drain);
    $display("TEST PASSED");
    $finish;
  end

endmodule
