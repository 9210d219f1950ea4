// ============================================================================
// sbg_term_slot.sv : barrier, token, done and abort of one slot
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_term_slot
  import sbg_pkg::*;
#(
    parameter sbg_cfg_t Cfg  = SbgDefaultCfg,
    parameter slot_t    Slot = '0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  inst_t       instance_id_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the job tag is used
    input  job_ctx_t    ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        job_load_i,
    input  logic        job_active_i,
    input  logic        job_abort_i,
    input  logic        abort_req_i,
    output logic        ctl_out_valid_o,
    output ring_msg_t   ctl_out_msg_o,
    input  logic        ctl_out_ready_i,
    output logic        abort_out_valid_o,
    output inst_t       abort_out_origin_o,
    output job_tag_t    abort_out_tag_o,
    input  logic        abort_out_ready_i,
    input  logic        ctl_in_valid_i,
    input  ring_msg_t   ctl_in_msg_i,
    input  logic        abort_entry_i,
    input  job_tag_t    abort_entry_tag_i,
    input  logic        abort_held_i,
    input  logic        links_up_i,
    input  logic        ref_sent_i,
    input  logic        ref_recv_i,
    input  logic        egress_empty_i,
    input  logic        egress_quiet_i,
    input  logic        ingest_idle_i,
    input  logic        mem_rd_idle_i,
    input  work_delta_t filter_inc_i,
    input  work_delta_t filter_dec_i,
    input  work_delta_t ring_inc_i,
    input  work_delta_t mark_dec_i,
    input  work_delta_t scan_inc_i,
    input  work_delta_t scan_dec_i,
    input  work_delta_t live_dec_i,
    output logic        ref_go_o,
    output logic        done_o,
    output logic        remote_abort_o,
    output logic        abort_drained_o,
    output logic        work_idle_o,
    output logic        declare_o
);
  /* verilator lint_on SYNCASYNCNET */

  // --------------------------------------------------------------------------
  // Sizes and types
  // --------------------------------------------------------------------------

  // The work counter reports an event four cycles late (event, delta, count,
  // zero flag). Every other passive term must hold one cycle longer than that
  // so an event in the cycle a term rises is already in the zero flag.
  localparam int unsigned WorkLatency = 4;
  localparam int unsigned HoldCycles = WorkLatency + 1;
  localparam int unsigned HoldWidth = $clog2(HoldCycles + 1);

  // REF counts are kept modulo 2^CountWidth. A white token's sum equals the
  // slot's REFs in flight, at most an egress queue, a link register and a
  // channel buffer per instance, so the zero test is exact while that bound
  // stays below half the modulus. The token body is the count sign-extended.
  localparam int unsigned RefsInFlight = Cfg.NumInstances * (Cfg.EgressDepth + 1 + Cfg.RingDepth);
  localparam int unsigned RefCountWidth = $clog2(RefsInFlight + 1) + 1;
  localparam int unsigned CountWidth = (RefCountWidth < Cfg.WorkWidth) ? RefCountWidth
                                                                      : Cfg.WorkWidth;
  localparam int unsigned BodyWidth = 55;
  localparam int unsigned AbortSlots = 2;

  typedef logic [HoldWidth-1:0] hold_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef enum logic [1:0] {
    TokIdle  = 2'd0,
    TokHeld  = 2'd1,
    TokCheck = 2'd2,
    TokReady = 2'd3
  } tok_state_e;

  typedef enum logic [1:0] {
    SelNone  = 2'd0,
    SelDone  = 2'd1,
    SelStart = 2'd2,
    SelToken = 2'd3
  } sel_e;

  // the control output register keeps the token count, the sign extension
  // of the body is added on the way out
  typedef struct packed {
    msg_type_e mtype;
    inst_t     src;
    inst_t     dst;
    logic      flag;
    job_tag_t  tag;
    count_t    count;
  } out_msg_t;

  localparam hold_t HoldFull = hold_t'(HoldCycles);
  localparam inst_t Leader = inst_t'(0);

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  logic                              leader;
  job_tag_t                          job_tag;
  job_tag_t                          loaded_tag_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the sender field does not steer a message
  ring_msg_fields_t                  in_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              in_start;
  logic                              in_token;
  logic                              in_done;
  logic                              in_abort;
  logic                              in_own;
  logic                              in_current;
  logic                              running;
  logic                              aborting;

  logic                              work_zero;
  hold_t                             hold_q;
  logic                              quiet;
  logic                              passive;

  logic                              loaded_q;
  logic                              aborted_q;
  logic                              ended_q;
  logic                              end_seen;
  logic                              go_q;
  logic                              barrier_q;
  logic                              round_q;
  logic                              recorded_q;
  job_tag_t                          recorded_tag_q;
  logic                              record_new;
  logic                              load_recorded;
  logic                              desc_failed;
  logic                              keep_event;
  job_tag_t                          keep_tag;
  logic                              keep_hit;

  count_t                            count_q;
  logic                              black_q;

  tok_state_e                        tok_state_q;
  count_t                            tok_count_q;
  logic                              tok_black_q;
  logic                              tok_snap;

  logic                              start_q;
  job_tag_t                          start_tag_q;
  logic                              start_pass_q;
  logic                              start_ready;

  logic                              done_q;
  job_tag_t                          done_tag_q;
  inst_t                             done_src_q;

  logic             [AbortSlots-1:0] abort_valid_q;
  inst_t            [AbortSlots-1:0] abort_origin_q;
  job_tag_t         [AbortSlots-1:0] abort_tag_q;
  logic             [AbortSlots-1:0] sent_valid_q;
  job_tag_t         [AbortSlots-1:0] sent_tag_q;
  logic             [AbortSlots-1:0] sent_live;
  logic                              abort_pop;
  logic                              abort_known;
  logic                              abort_take;
  logic                              entry_current;
  logic                              abort_push;
  inst_t                             abort_push_src;
  job_tag_t                          abort_push_tag;
  logic                              convert_push;
  logic                              req_q;
  logic                              req_rise;
  logic                              own_req_q;
  job_tag_t                          own_req_tag_q;
  logic                              own_req_record_q;
  logic                              own_req_push;
  logic             [AbortSlots-1:0] abort_valid_d;
  inst_t            [AbortSlots-1:0] abort_origin_d;
  job_tag_t         [AbortSlots-1:0] abort_tag_d;

  logic                              out_valid_q;
  out_msg_t                          out_msg_q;
  ring_msg_fields_t                  out_fields;
  logic                              out_load;
  sel_e                              sel;
  out_msg_t                          sel_msg;

  logic                              declare;
  logic                              remote_abort_d;
  logic                              done_pulse_q;
  logic                              remote_abort_q;
  logic                              own_abort_pending;

  // --------------------------------------------------------------------------
  // Tag order (modulo 256, ahead by 1 to 127)
  // --------------------------------------------------------------------------

  function automatic logic tag_ahead(job_tag_t a, job_tag_t b);
    job_tag_t diff;
    diff = a - b;
    return (diff != '0) && !diff[TagWidth-1];
  endfunction

  function automatic logic tag_behind(job_tag_t a, job_tag_t b);
    job_tag_t diff;
    diff = a - b;
    return diff[TagWidth-1];
  endfunction

  assign leader     = instance_id_i == Leader;

  // ctx_i.tag moves to the next job when its descriptor fetch starts, while
  // the old job's abort is still high. The loaded tag is kept here, and
  // ctx_i.tag is read directly only in the load cycle and for a local abort
  // request (a failed descriptor has no load).
  assign job_tag    = job_load_i ? ctx_i.tag : loaded_tag_q;
  // job_abort_i may still be high in the cycle of the next load
  assign aborting   = job_abort_i && !job_load_i;
  // a job stops running at its termination, so no second round is started
  assign running    = loaded_q && job_active_i && !job_abort_i && !ended_q;

  // --------------------------------------------------------------------------
  // Incoming control message
  // --------------------------------------------------------------------------

  assign in_msg     = ring_msg_fields_t'(ctl_in_msg_i);
  assign in_start   = ctl_in_valid_i && (in_msg.mtype == MsgStart);
  assign in_token   = ctl_in_valid_i && (in_msg.mtype == MsgToken);
  assign in_done    = ctl_in_valid_i && (in_msg.mtype == MsgDone);
  assign in_abort   = ctl_in_valid_i && (in_msg.mtype == MsgAbort);
  assign in_own     = in_msg.dst == instance_id_i;
  assign in_current = (loaded_q || job_load_i) && (in_msg.tag == job_tag);

  // ==========================================================================
  // Work counter and passive
  // ==========================================================================

  // An abort discards the slot's work without counting it down, so the
  // counter is held at zero from the abort to the next load.
  sbg_term_work #(
      .Cfg(Cfg)
  ) u_work (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (job_load_i || job_abort_i),
      .filter_inc_i(filter_inc_i),
      .filter_dec_i(filter_dec_i),
      .ring_inc_i  (ring_inc_i),
      .mark_dec_i  (mark_dec_i),
      .scan_inc_i  (scan_inc_i),
      .scan_dec_i  (scan_dec_i),
      .live_dec_i  (live_dec_i),
      .zero_o      (work_zero)
  );

  assign work_idle_o = work_zero;

  // A link that goes down ends passive at once, ahead of the link-down abort,
  // so no token passes an instance whose neighbour lost work in a reset.
  assign quiet = running && go_q && egress_empty_i && ingest_idle_i && mem_rd_idle_i && links_up_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (!quiet || job_load_i) begin
      hold_q <= '0;
    end else if (hold_q != HoldFull) begin
      hold_q <= hold_q + hold_t'(1);
    end
  end

  assign passive = quiet && (hold_q == HoldFull) && work_zero;

  // ==========================================================================
  // Job state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q     <= 1'b0;
      loaded_tag_q <= '0;
      aborted_q    <= 1'b0;
      ended_q      <= 1'b0;
    end else if (job_load_i) begin
      loaded_q     <= 1'b1;
      loaded_tag_q <= ctx_i.tag;
      aborted_q    <= load_recorded;
      ended_q      <= 1'b0;
    end else if (desc_failed) begin
      loaded_q     <= 1'b1;
      loaded_tag_q <= own_req_tag_q;
      aborted_q    <= 1'b1;
    end else begin
      if (job_abort_i) begin
        aborted_q <= 1'b1;
      end
      if (end_seen) begin
        ended_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // REF count and color
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      black_q <= 1'b0;
    end else if (job_load_i) begin
      count_q <= '0;
      black_q <= 1'b0;
    end else begin
      if (ref_sent_i && !ref_recv_i) begin
        count_q <= count_q + count_t'(1);
      end else if (!ref_sent_i && ref_recv_i) begin
        count_q <= count_q - count_t'(1);
      end
      if (ref_recv_i) begin
        black_q <= 1'b1;
      end else if (tok_snap) begin
        black_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // START barrier
  // ==========================================================================

  // A non-leader forwards a held START once it has loaded the same tag
  assign start_ready = start_q && (leader || (running && (start_tag_q == job_tag)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q      <= 1'b0;
      start_tag_q  <= '0;
      start_pass_q <= 1'b0;
      go_q         <= 1'b0;
      barrier_q    <= 1'b0;
    end else begin
      // Sent. The go is taken as the go START enters the output register,
      // at the leader too, so the START reaches the link ahead of the first
      // own REF of the job.
      if (out_load && (sel == SelStart)) begin
        start_q <= 1'b0;
        if (start_pass_q) begin
          go_q <= 1'b1;
        end
      end

      // received
      if (in_start) begin
        if (leader) begin
          if (running && (in_msg.tag == job_tag)) begin
            if (!in_msg.flag) begin
              start_q      <= 1'b1;
              start_tag_q  <= in_msg.tag;
              start_pass_q <= 1'b1;
            end else begin
              barrier_q <= 1'b1;
            end
          end
        end else if (!((loaded_q && tag_behind(
                in_msg.tag, job_tag
            )) || (recorded_q && tag_behind(
                in_msg.tag, recorded_tag_q
            )) || convert_push)) begin
          start_q      <= 1'b1;
          start_tag_q  <= in_msg.tag;
          start_pass_q <= in_msg.flag;
        end
      end

      // aborted tags hold no START
      if (start_q && aborting && loaded_q && (start_tag_q == job_tag)) begin
        start_q <= 1'b0;
      end
      if (start_q && record_new && !tag_ahead(start_tag_q, abort_push_tag)) begin
        start_q <= 1'b0;
      end

      // job load
      if (job_load_i) begin
        go_q      <= 1'b0;
        barrier_q <= 1'b0;
        if (leader && !load_recorded) begin
          start_q      <= 1'b1;
          start_tag_q  <= job_tag;
          start_pass_q <= 1'b0;
        end else if (start_q && tag_behind(start_tag_q, job_tag)) begin
          start_q <= 1'b0;
        end
      end
    end
  end

  // a START for an aborted tag comes back out as ABORT
  assign convert_push = in_start && !leader
                        && ((recorded_q && (in_msg.tag == recorded_tag_q))
                            || (in_current && ((aborted_q && !job_load_i) || aborting)));

  // ==========================================================================
  // Token
  // ==========================================================================

  // Snapshot of count and color: a passing instance adds and forwards, the
  // leader checks the returned token or starts a new round.
  assign tok_snap = passive && ((tok_state_q == TokHeld)
                                || (leader && barrier_q && !round_q && (tok_state_q == TokIdle)));

  assign declare = leader && (tok_state_q == TokCheck) && running
                   && !tok_black_q && (tok_count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_state_q <= TokIdle;
      tok_count_q <= '0;
      tok_black_q <= 1'b0;
      round_q     <= 1'b0;
    end else if (job_load_i || job_abort_i) begin
      tok_state_q <= TokIdle;
      tok_count_q <= '0;
      tok_black_q <= 1'b0;
      round_q     <= 1'b0;
    end else begin
      unique case (tok_state_q)
        TokIdle: begin
          if (in_token && running && go_q && (in_msg.tag == job_tag) && (!leader || round_q)) begin
            tok_state_q <= TokHeld;
            tok_count_q <= count_t'(in_msg.body);
            tok_black_q <= in_msg.flag;
          end else if (tok_snap) begin
            tok_state_q <= TokReady;
            tok_count_q <= '0;
            tok_black_q <= 1'b0;
            round_q     <= 1'b1;
          end
        end
        TokHeld: begin
          if (tok_snap) begin
            tok_state_q <= leader ? TokCheck : TokReady;
            tok_count_q <= tok_count_q + count_q;
            tok_black_q <= tok_black_q || black_q;
          end
        end
        TokCheck: begin
          tok_count_q <= '0;
          tok_black_q <= 1'b0;
          if (declare || !running) begin
            tok_state_q <= TokIdle;
            round_q     <= 1'b0;
          end else begin
            tok_state_q <= TokReady;
          end
        end
        TokReady: begin
          if (out_load && (sel == SelToken)) begin
            tok_state_q <= TokIdle;
          end
        end
        default: tok_state_q <= TokIdle;
      endcase
    end
  end

  // ==========================================================================
  // DONE
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q     <= 1'b0;
      done_tag_q <= '0;
      done_src_q <= '0;
    end else begin
      if (out_load && (sel == SelDone)) begin
        done_q <= 1'b0;
      end
      if (declare) begin
        done_q     <= 1'b1;
        done_tag_q <= job_tag;
        done_src_q <= instance_id_i;
      end else if (in_done && !in_own) begin
        done_q     <= 1'b1;
        done_tag_q <= in_msg.tag;
        done_src_q <= in_msg.dst;
      end
    end
  end

  // ==========================================================================
  // ABORT
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Local request, taken on its rising edge
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
    end else begin
      req_q <= abort_req_i;
    end
  end

  assign req_rise = abort_req_i && !req_q;

  // A request without an active job is a failed descriptor. Its tag is
  // recorded so that the START for it turns into ABORT here, and it takes
  // the place of the loaded job as an aborted one. Otherwise a run of 128
  // failures would leave the loaded tag behind the next job's.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_req_q        <= 1'b0;
      own_req_tag_q    <= '0;
      own_req_record_q <= 1'b0;
    end else if (req_rise) begin
      own_req_q        <= 1'b1;
      own_req_tag_q    <= ctx_i.tag;
      own_req_record_q <= !job_active_i;
    end else if (own_req_push) begin
      own_req_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // One ABORT queued per cycle, an arriving message first
  // --------------------------------------------------------------------------

  assign own_req_push = own_req_q && !convert_push && !(in_abort && !in_own);
  assign desc_failed  = own_req_push && own_req_record_q;

  always_comb begin
    abort_push     = 1'b0;
    abort_push_src = instance_id_i;
    abort_push_tag = in_msg.tag;
    if (convert_push) begin
      abort_push = 1'b1;
    end else if (in_abort && !in_own) begin
      abort_push     = 1'b1;
      abort_push_src = in_msg.dst;
    end else if (own_req_q) begin
      abort_push     = 1'b1;
      abort_push_tag = own_req_tag_q;
    end
  end

  // remember a tag aborted before this instance loaded it
  assign record_new = (in_abort && !in_own && !in_current && (!loaded_q || tag_ahead(
      in_msg.tag, job_tag
  )) && (!recorded_q || tag_ahead(
      in_msg.tag, recorded_tag_q
  ))) || desc_failed;

  // A record covers one job and ends at the slot's next load. The loaded
  // job then carries it on in aborted_q if the tags match.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recorded_q     <= 1'b0;
      recorded_tag_q <= '0;
    end else if (record_new) begin
      recorded_q     <= 1'b1;
      recorded_tag_q <= abort_push_tag;
    end else if (job_load_i) begin
      recorded_q <= 1'b0;
    end
  end

  // a job loaded with the recorded tag aborts at once
  assign load_recorded = job_load_i && keep_hit;

  // --------------------------------------------------------------------------
  // ABORT queue and the tags already sent
  // --------------------------------------------------------------------------

  // An instance sends at most one ABORT per tag and job. A tag that waits
  // or was sent (or dropped on a down link) is not queued again. At a load
  // or a failed descriptor of tag t only a sent t - 1 is kept, whose ABORT
  // may still be on the ring, and t itself if recorded, since that ABORT
  // was for this job. Entries are freed in the same cycle, so an ABORT that
  // arrives then is checked against the kept tags only.
  assign keep_event = job_load_i || desc_failed;
  assign keep_tag = job_load_i ? ctx_i.tag : own_req_tag_q;
  assign keep_hit = recorded_q && (recorded_tag_q == keep_tag);

  always_comb begin
    for (int i = 0; i < AbortSlots; i++) begin
      sent_live[i] = sent_valid_q[i]
                     && !(keep_event && (sent_tag_q[i] != keep_tag - job_tag_t'(1))
                          && !(keep_hit && (sent_tag_q[i] == keep_tag)));
    end
  end

  always_comb begin
    abort_known = 1'b0;
    for (int i = 0; i < AbortSlots; i++) begin
      if ((abort_valid_q[i] && (abort_tag_q[i] == abort_push_tag))
          || (sent_live[i] && (sent_tag_q[i] == abort_push_tag))) begin
        abort_known = 1'b1;
      end
    end
  end

  assign abort_take = abort_push && !abort_known;
  assign abort_pop  = abort_valid_q[0] && abort_out_ready_i;

  always_comb begin
    abort_valid_d  = abort_valid_q;
    abort_origin_d = abort_origin_q;
    abort_tag_d    = abort_tag_q;

    // sent
    if (abort_pop) begin
      abort_valid_d[0]  = abort_valid_q[1];
      abort_origin_d[0] = abort_origin_q[1];
      abort_tag_d[0]    = abort_tag_q[1];
      abort_valid_d[1]  = 1'b0;
    end

    // queued
    if (abort_take) begin
      if (!abort_valid_d[0]) begin
        abort_valid_d[0]  = 1'b1;
        abort_origin_d[0] = abort_push_src;
        abort_tag_d[0]    = abort_push_tag;
      end else begin
        abort_valid_d[1]  = 1'b1;
        abort_origin_d[1] = abort_push_src;
        abort_tag_d[1]    = abort_push_tag;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_valid_q  <= '0;
      abort_origin_q <= '0;
      abort_tag_q    <= '0;
      sent_valid_q   <= '0;
      sent_tag_q     <= '0;
    end else begin
      abort_valid_q  <= abort_valid_d;
      abort_origin_q <= abort_origin_d;
      abort_tag_q    <= abort_tag_d;
      sent_valid_q <= sent_live;

      // A sent tag goes to entry 0. The older one moves on only from a
      // valid entry 0, so a kept t - 1 in entry 1 is never pushed out by a
      // free entry.
      if (abort_pop) begin
        sent_valid_q[0] <= 1'b1;
        sent_tag_q[0]   <= abort_tag_q[0];
        if (sent_live[0]) begin
          sent_valid_q[1] <= 1'b1;
          sent_tag_q[1]   <= sent_tag_q[0];
        end
      end
    end
  end

  assign abort_out_valid_o = abort_valid_q[0];
  assign abort_out_origin_o = abort_origin_q[0];
  assign abort_out_tag_o = abort_tag_q[0];

  // --------------------------------------------------------------------------
  // Remote abort
  // --------------------------------------------------------------------------

  // An ABORT for the running job counts when it enters the ring port's
  // buffer. One that reaches the head still counts, for a job loaded while
  // the message waited in the buffer.
  assign entry_current  = abort_entry_i && (loaded_q || job_load_i)
                          && (abort_entry_tag_i == job_tag);

  assign remote_abort_d = ((entry_current || (in_abort && !in_own && in_current))
                           && (job_active_i || job_load_i) && !aborting)
                          || load_recorded;

  // ==========================================================================
  // Output register
  // ==========================================================================

  assign out_load = !out_valid_q || ctl_out_ready_i;

  always_comb begin
    sel = SelNone;
    if (done_q) begin
      sel = SelDone;
    end else if (start_ready) begin
      sel = SelStart;
    end else if (tok_state_q == TokReady) begin
      sel = SelToken;
    end
  end

  always_comb begin
    sel_msg     = '0;
    sel_msg.src = instance_id_i;
    unique case (sel)
      SelDone: begin
        sel_msg.mtype = MsgDone;
        sel_msg.dst   = done_src_q;
        sel_msg.tag   = done_tag_q;
      end
      SelStart: begin
        sel_msg.mtype = MsgStart;
        sel_msg.dst   = Leader;
        sel_msg.flag  = start_pass_q;
        sel_msg.tag   = start_tag_q;
      end
      SelToken: begin
        sel_msg.mtype = MsgToken;
        sel_msg.dst   = Leader;
        sel_msg.flag  = tok_black_q;
        sel_msg.tag   = job_tag;
        sel_msg.count = tok_count_q;
      end
      default: sel_msg.mtype = MsgNone;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= sel != SelNone;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load && (sel != SelNone)) begin
      out_msg_q <= sel_msg;
    end
  end

  always_comb begin
    out_fields       = '0;
    out_fields.mtype = out_msg_q.mtype;
    out_fields.src   = out_msg_q.src;
    out_fields.dst   = out_msg_q.dst;
    out_fields.flag  = out_msg_q.flag;
    out_fields.tag   = out_msg_q.tag;
    out_fields.slot  = Slot;
    out_fields.body  = BodyWidth'(signed'(out_msg_q.count));
  end

  assign ctl_out_valid_o = out_valid_q;
  assign ctl_out_msg_o   = ring_msg_t'(out_fields);

  // ==========================================================================
  // Status outputs
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_pulse_q   <= 1'b0;
      remote_abort_q <= 1'b0;
    end else begin
      done_pulse_q   <= end_seen;
      remote_abort_q <= remote_abort_d;
    end
  end

  assign end_seen = declare || (in_done && !in_own && in_current && running);

  assign done_o = done_pulse_q;
  assign declare_o = done_pulse_q;
  assign remote_abort_o = remote_abort_q;
  assign ref_go_o = go_q;

  // The abort also waits for every ABORT still in the ring port's buffer, so
  // the next job's START cannot overtake the ABORT that ended this one. With
  // no job active the level serves a failed descriptor, whose record waits
  // for its ABORT so that the next failure cannot find the queue full.
  assign own_abort_pending = req_rise || own_req_q || (abort_valid_q != '0) || abort_held_i;
  assign abort_drained_o = (job_abort_i || !job_active_i) && !own_abort_pending && egress_quiet_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ctl_out_valid_o && !ctl_out_ready_i) |=> ctl_out_valid_o && $stable(
      ctl_out_msg_o
  ))
  else $error("control message changed before it was taken");

  // one token per ring
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (in_token && running && go_q && (in_msg.tag == job_tag)) |-> (tok_state_q == TokIdle))
  else $error("second token at one instance");

  // a third ABORT tag would overwrite a waiting one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (abort_take && abort_valid_q[1]) |-> abort_pop)
  else $error("ABORT queue overflows");

  // one ABORT per tag
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_out_valid_o |-> !(sent_valid_q[0] && (sent_tag_q[0] == abort_out_tag_o))
                          && !(sent_valid_q[1] && (sent_tag_q[1] == abort_out_tag_o)))
  else $error("second ABORT for one tag");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (abort_valid_q[0] && abort_valid_q[1]) |-> (abort_tag_q[0] != abort_tag_q[1]))
  else $error("one tag queued twice as ABORT");

  // an ABORT entering the buffer for the running job starts its abort in the
  // next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (entry_current && job_active_i && !job_abort_i && !job_load_i) |=> remote_abort_o)
  else $error("ABORT at entry did not abort the running job");

  // an arriving ABORT or converted START never waits
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(convert_push && in_abort))
  else $error("two ABORTs to queue in one cycle");

  // a DONE never waits behind another
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (in_done && !in_own) |-> !done_q || (out_load && (sel == SelDone)))
  else $error("second DONE while one is waiting");

  // the context tag moves only between jobs
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (running && !job_load_i) |-> (ctx_i.tag == loaded_tag_q))
  else $error("context tag changed in a running job");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (tok_state_q == TokReady) |-> go_q)
  else $error("token before the second START pass");

  // An abort that reaches the job unit in the cycle the DONE is taken rises
  // with the pulse. The job unit then takes the abort and ignores the pulse.
  assert property (@(posedge clk_i) disable iff (!rst_ni) declare_o |-> !$past(job_abort_i))
  else $error("termination declared during an abort");

  // records and sent tags
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (job_load_i && !record_new) |=> !recorded_q)
  else $error("recorded tag kept past a load");

  // kept tags of the cycle before
  job_tag_t keep_tag_q;
  logic     keep_hit_q;
  logic     pop_q;
  job_tag_t pop_tag_q;
  job_tag_t entry_tag_q;

  always_ff @(posedge clk_i) begin
    keep_tag_q  <= keep_tag;
    keep_hit_q  <= keep_hit;
    pop_q       <= abort_pop;
    pop_tag_q   <= abort_tag_q[0];
    entry_tag_q <= sent_tag_q[1];
  end

  // a failed descriptor takes the place of the loaded job
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (desc_failed && !job_load_i) |=> loaded_q && aborted_q && (loaded_tag_q == keep_tag_q))
  else $error("failed descriptor did not set the loaded tag");

  // A load or failure of tag t keeps a sent t - 1, a recorded t and the tag
  // sent in that cycle.
  for (genvar i = 0; i < AbortSlots; i++) begin : g_sent_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      keep_event |=> !sent_valid_q[i] || (sent_tag_q[i] == keep_tag_q - job_tag_t'(1))
                     || (keep_hit_q && (sent_tag_q[i] == keep_tag_q))
                     || (pop_q && (sent_tag_q[i] == pop_tag_q)))
    else $error("sent tag kept past a load or failure");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (abort_pop && !sent_live[0] && sent_live[1])
    |=> sent_valid_q[1] && (sent_tag_q[1] == entry_tag_q))
  else $error("sent tag pushed out of entry 1 by a free entry 0");

  // discarded work is not counted
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_abort_i |=> work_idle_o)
  else $error("work count not zero in an abort");
`endif

endmodule
