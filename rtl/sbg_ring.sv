// ============================================================================
// sbg_ring.sv : forward ring port with two credited channels
// ============================================================================

module sbg_ring
  import sbg_pkg::*;
#(
    parameter sbg_cfg_t Cfg = SbgDefaultCfg
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  inst_t                      instance_id_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the job tags are used
    input  job_ctx_t    [NumSlots-1:0] ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NumSlots-1:0] job_active_i,
    input  logic        [NumSlots-1:0] job_abort_i,
    input  logic        [NumSlots-1:0] ref_go_i,
    input  logic                       ring_in_valid_i,
    input  ring_msg_t                  ring_in_msg_i,
    input  logic                       ring_in_up_i,
    output logic        [NumSlots-1:0] ring_in_credit_o,
    output logic                       ring_in_link_up_o,
    output logic                       ring_out_valid_o,
    output ring_msg_t                  ring_out_msg_o,
    output logic                       ring_out_up_o,
    input  logic        [NumSlots-1:0] ring_out_credit_i,
    input  logic                       ring_out_link_up_i,
    input  logic                       ref_valid_i,
    input  slot_t                      ref_slot_i,
    input  inst_t                      ref_dst_i,
    input  granule_t                   ref_granule_i,
    output logic                       ref_ready_o,
    output logic                       local_valid_o,
    output slot_t                      local_slot_o,
    output granule_t                   local_granule_o,
    input  logic                       local_ready_i,
    input  logic        [NumSlots-1:0] ctl_out_valid_i,
    input  ring_msg_t   [NumSlots-1:0] ctl_out_msg_i,
    output logic        [NumSlots-1:0] ctl_out_ready_o,
    input  logic        [NumSlots-1:0] abort_out_valid_i,
    input  inst_t       [NumSlots-1:0] abort_out_origin_i,
    input  job_tag_t    [NumSlots-1:0] abort_out_tag_i,
    output logic        [NumSlots-1:0] abort_out_ready_o,
    output logic        [NumSlots-1:0] abort_entry_o,
    output job_tag_t    [NumSlots-1:0] abort_entry_tag_o,
    output logic        [NumSlots-1:0] abort_held_o,
    output logic                       links_up_o,
    output logic        [NumSlots-1:0] ctl_in_valid_o,
    output ring_msg_t   [NumSlots-1:0] ctl_in_msg_o,
    output logic        [NumSlots-1:0] ref_sent_o,
    output logic        [NumSlots-1:0] ref_recv_o,
    output logic        [NumSlots-1:0] egress_empty_o,
    output logic        [NumSlots-1:0] egress_quiet_o,
    output work_delta_t [NumSlots-1:0] work_inc_o
);

  // --------------------------------------------------------------------------
  // Sizes and types
  // --------------------------------------------------------------------------

  localparam int unsigned Depth = Cfg.RingDepth;
  localparam int unsigned CreditWidth = $clog2(Depth + 1);
  localparam int unsigned EgressWidth = $clog2(Cfg.EgressDepth + 1);
  localparam int unsigned BodyWidth = 55;

  // the owner instance of a granule is its bits 17:16
  localparam int unsigned OwnerBit = 16;

  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [EgressWidth-1:0] egress_count_t;

  // credits each kind of message needs before it is sent
  localparam credit_t AbortCredit = credit_t'(1);
  localparam credit_t PassCredit = credit_t'(2);
  localparam credit_t OwnCredit = credit_t'(3);
  localparam credit_t FullCredit = credit_t'(Depth);

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  logic                            link_up_q;
  logic                            out_link_up;
  /* verilator lint_off UNUSEDSIGNAL */  // only the slot is decoded at entry
  ring_msg_fields_t                in_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  logic             [NumSlots-1:0] head_valid;
  ring_msg_t        [NumSlots-1:0] head_msg;
  /* verilator lint_off UNUSEDSIGNAL */  // source and flag do not steer a message
  ring_msg_fields_t [NumSlots-1:0] head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [NumSlots-1:0] head_pop;
  logic             [NumSlots-1:0] head_ref;
  logic             [NumSlots-1:0] head_local;
  logic             [NumSlots-1:0] head_pass;
  logic             [NumSlots-1:0] head_ctl;
  logic             [NumSlots-1:0] local_drop;
  logic             [NumSlots-1:0] local_want;
  logic                            local_turn_q;
  logic                            local_hold_q;
  slot_t                           local_held_q;
  logic                            local_take;

  logic             [NumSlots-1:0] egress_push;
  logic             [NumSlots-1:0] egress_fifo_ready;
  logic             [NumSlots-1:0] egress_fifo_valid;
  granule_t         [NumSlots-1:0] egress_head;
  egress_count_t    [NumSlots-1:0] egress_count;

  credit_t          [NumSlots-1:0] credit_q;
  credit_t          [NumSlots-1:0] credit_d;
  logic             [NumSlots-1:0] abort_cand;
  logic             [NumSlots-1:0] pass_cand;
  logic             [NumSlots-1:0] ctl_cand;
  logic             [NumSlots-1:0] ref_cand;
  logic             [NumSlots-1:0] chan_cand;
  logic             [NumSlots-1:0] chan_grant;
  logic                            any_abort;
  slot_t                           chan_pick;
  logic                            chan_turn_q;
  logic             [NumSlots-1:0] abort_send;
  logic             [NumSlots-1:0] pass_send;
  logic             [NumSlots-1:0] pass_drop;
  logic             [NumSlots-1:0] ctl_send;
  logic             [NumSlots-1:0] ref_send;
  logic             [NumSlots-1:0] slot_send;
  logic                            send;
  ring_msg_fields_t [NumSlots-1:0] ref_msg;
  ring_msg_fields_t [NumSlots-1:0] abort_msg;
  ring_msg_t        [NumSlots-1:0] chan_msg;
  ring_msg_t                       send_msg;
  /* verilator lint_off UNUSEDSIGNAL */  // checked by the assertions only
  ring_msg_fields_t                send_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */  // type and tag steer a drop
  ring_msg_fields_t [NumSlots-1:0] ctl_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [NumSlots-1:0] ctl_taken_q;
  logic             [NumSlots-1:0] ctl_pending;
  logic             [NumSlots-1:0] ctl_drop;
  logic             [NumSlots-1:0] abort_taken_q;
  logic             [NumSlots-1:0] abort_pending;
  logic             [NumSlots-1:0] abort_drop;

  logic                            out_valid_q;
  ring_msg_t                       out_msg_q;
  logic                            out_up_q;

  // ==========================================================================
  // Ingress
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Link-up, shared by both channels, reset at an edge
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= out_up_q && ring_in_up_i;
    end
  end

  assign ring_in_link_up_o = link_up_q;
  assign links_up_o = link_up_q && ring_out_link_up_i;
  assign out_link_up = ring_out_link_up_i;
  assign in_fields = ring_msg_fields_t'(ring_in_msg_i);

  // --------------------------------------------------------------------------
  // One buffer per channel, the message's slot picks it
  // --------------------------------------------------------------------------

  for (genvar s = 0; s < NumSlots; s++) begin : g_channel
    sbg_ring_ingress #(
        .Cfg (Cfg),
        .Slot(slot_t'(s))
    ) u_ingress (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .link_up_i        (link_up_q),
        .in_valid_i       (ring_in_valid_i && (in_fields.slot == slot_t'(s))),
        .in_msg_i         (ring_in_msg_i),
        .credit_o         (ring_in_credit_o[s]),
        .head_valid_o     (head_valid[s]),
        .head_msg_o       (head_msg[s]),
        .head_pop_i       (head_pop[s]),
        .abort_entry_o    (abort_entry_o[s]),
        .abort_entry_tag_o(abort_entry_tag_o[s]),
        .abort_held_o     (abort_held_o[s])
    );

    // ------------------------------------------------------------------------
    // Head dispatch
    // ------------------------------------------------------------------------

    assign head[s] = ring_msg_fields_t'(head_msg[s]);
    assign head_ref[s] = head[s].mtype == MsgRef;
    assign head_local[s] = head_valid[s] && head_ref[s] && (head[s].dst == instance_id_i);
    assign head_pass[s] = head_valid[s] && head_ref[s] && (head[s].dst != instance_id_i);
    assign head_ctl[s] = head_valid[s] && !head_ref[s];

    // REF of another job, or of a job being aborted, is dropped
    assign local_drop[s] = (head[s].tag != ctx_i[s].tag) || !job_active_i[s] || job_abort_i[s];
    assign local_want[s] = head_local[s] && !local_drop[s];

    // A REF passing towards a down link, or through a port whose job of its
    // slot is aborting, is dropped to keep the ingress moving. The job is
    // lost anyway, and a waiting REF would hold the upstream credits and
    // starve the ABORT behind pass-through traffic.
    assign pass_drop[s] = head_pass[s] && (!out_link_up || job_abort_i[s]);

    always_comb begin
      head_pop[s] = 1'b0;
      if (head_valid[s]) begin
        if (head_ctl[s]) begin
          head_pop[s] = 1'b1;
        end else if (head_local[s]) begin
          head_pop[s] = local_drop[s] || (local_take && (local_slot_o == slot_t'(s)));
        end else begin
          head_pop[s] = pass_send[s] || pass_drop[s];
        end
      end
    end

    // every control message goes to its slot's detector, which always takes it
    assign ctl_in_valid_o[s] = head_ctl[s];
    assign ctl_in_msg_o[s] = head_msg[s];

    assign ref_recv_o[s] = local_take && (local_slot_o == slot_t'(s));
    assign work_inc_o[s] = work_delta_t'(ref_recv_o[s]);
  end

  // --------------------------------------------------------------------------
  // REFs for this instance, both channels in turn
  // --------------------------------------------------------------------------

  // The mark-bit unit takes the REF through its own input register, whose
  // ready is a flop, so no queue sits in between. A REF offered and not
  // taken stays offered, so the turn never moves under a waiting REF.
  always_comb begin
    if (local_hold_q && local_want[local_held_q]) begin
      local_slot_o = local_held_q;
    end else if (local_want[local_turn_q]) begin
      local_slot_o = local_turn_q;
    end else begin
      local_slot_o = !local_turn_q;
    end
  end

  assign local_valid_o   = local_want != '0;
  assign local_granule_o = head[local_slot_o].body[GranuleWidth-1:0];
  assign local_take      = local_valid_o && local_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_turn_q <= 1'b0;
      local_hold_q <= 1'b0;
      local_held_q <= '0;
    end else begin
      local_hold_q <= local_valid_o && !local_ready_i;
      local_held_q <= local_slot_o;
      if (local_take) begin
        local_turn_q <= !local_slot_o;
      end
    end
  end

  // ==========================================================================
  // Egress
  // ==========================================================================

  for (genvar s = 0; s < NumSlots; s++) begin : g_egress

    // ------------------------------------------------------------------------
    // Own REF queue of the slot
    // ------------------------------------------------------------------------

    // During an abort the slot's queue is held clear and the filter drains
    // into it. The destination is not stored, because it is a field of the
    // granule.
    assign egress_push[s] = ref_valid_i && (ref_slot_i == slot_t'(s)) && egress_fifo_ready[s]
                            && !job_abort_i[s];
    assign ref_sent_o[s] = egress_push[s];

    sbg_fifo #(
        .T    (granule_t),
        .Depth(Cfg.EgressDepth)
    ) u_egress (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (job_abort_i[s]),
        .in_valid_i (egress_push[s]),
        .in_data_i  (ref_granule_i),
        .in_ready_o (egress_fifo_ready[s]),
        .out_valid_o(egress_fifo_valid[s]),
        .out_data_o (egress_head[s]),
        .out_ready_i(ref_send[s]),
        .count_o    (egress_count[s])
    );

    assign egress_empty_o[s] = egress_count[s] == '0;

    // ------------------------------------------------------------------------
    // Candidates of the channel
    // ------------------------------------------------------------------------

    // ABORT on the last credit, a passing REF on two, everything else on
    // three, so each channel keeps an entry for the traffic already on it
    // and one for ABORT.
    assign abort_cand[s] = abort_pending[s] && out_link_up && (credit_q[s] >= AbortCredit);
    assign pass_cand[s]  = head_pass[s] && out_link_up && !job_abort_i[s]
                           && (credit_q[s] >= PassCredit);
    assign ctl_cand[s]   = ctl_pending[s] && !ctl_drop[s] && out_link_up && !head_pass[s]
                           && (credit_q[s] >= OwnCredit);
    assign ref_cand[s]   = egress_fifo_valid[s] && out_link_up && !head_pass[s] && !ctl_pending[s]
                           && ref_go_i[s] && !job_abort_i[s] && (credit_q[s] >= OwnCredit);
    assign chan_cand[s] = pass_cand[s] || ctl_cand[s] || ref_cand[s];

    assign pass_send[s] = pass_cand[s] && chan_grant[s];
    assign ctl_send[s] = ctl_cand[s] && chan_grant[s];
    assign ref_send[s] = ref_cand[s] && chan_grant[s];
    assign slot_send[s] = abort_send[s] || chan_grant[s];

    // ------------------------------------------------------------------------
    // Control messages and ABORT from the detector
    // ------------------------------------------------------------------------

    // The detector holds its message in its output register until the
    // ready, and the port sends it from there. The ready is a flop raised in
    // the cycle after the send, so the detector loads its next message one
    // cycle later. Control messages wait for the link to come up, except
    // during an abort of their slot. Then they are dropped, so an abort
    // never waits on a neighbour in reset. A START of the aborting job is
    // dropped as well, because the ABORT went ahead of it and the START
    // would otherwise follow the ABORT of its own tag.
    assign ctl_pending[s] = ctl_out_valid_i[s] && !ctl_taken_q[s];
    assign ctl_drop[s] = ctl_pending[s] && job_abort_i[s]
                         && (!out_link_up || ((ctl_out[s].mtype == MsgStart)
                                              && (ctl_out[s].tag == ctx_i[s].tag)));
    assign ctl_out_ready_o[s] = ctl_taken_q[s];
    assign ctl_out[s] = ring_msg_fields_t'(ctl_out_msg_i[s]);

    // An ABORT is taken the same way from its own channel. One that faces a
    // down link is dropped and counts as sent.
    assign abort_pending[s] = abort_out_valid_i[s] && !abort_taken_q[s];
    assign abort_drop[s] = abort_pending[s] && !out_link_up;
    assign abort_out_ready_o[s] = abort_taken_q[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctl_taken_q[s]   <= 1'b0;
        abort_taken_q[s] <= 1'b0;
      end else begin
        ctl_taken_q[s]   <= ctl_send[s] || ctl_drop[s];
        abort_taken_q[s] <= abort_send[s] || abort_drop[s];
      end
    end

    // ------------------------------------------------------------------------
    // Messages of the channel
    // ------------------------------------------------------------------------

    always_comb begin
      abort_msg[s]       = '0;
      abort_msg[s].mtype = MsgAbort;
      abort_msg[s].src   = instance_id_i;
      abort_msg[s].dst   = abort_out_origin_i[s];
      abort_msg[s].tag   = abort_out_tag_i[s];
      abort_msg[s].slot  = slot_t'(s);
    end

    always_comb begin
      ref_msg[s]       = '0;
      ref_msg[s].mtype = MsgRef;
      ref_msg[s].src   = instance_id_i;
      ref_msg[s].dst   = egress_head[s][OwnerBit+:InstWidth];
      ref_msg[s].tag   = ctx_i[s].tag;
      ref_msg[s].slot  = slot_t'(s);
      ref_msg[s].body  = BodyWidth'(egress_head[s]);
    end

    // at most one candidate of a channel is set
    always_comb begin
      if (pass_cand[s]) begin
        chan_msg[s] = head_msg[s];
      end else if (ctl_cand[s]) begin
        chan_msg[s] = ctl_out_msg_i[s];
      end else begin
        chan_msg[s] = ring_msg_t'(ref_msg[s]);
      end
    end

    // ------------------------------------------------------------------------
    // Credits of the channel
    // ------------------------------------------------------------------------

    always_comb begin
      credit_d[s] = credit_q[s];
      if (!out_link_up) begin
        credit_d[s] = '0;
      end else if (ring_out_credit_i[s] && !slot_send[s]) begin
        credit_d[s] = credit_q[s] + credit_t'(1);
      end else if (!ring_out_credit_i[s] && slot_send[s]) begin
        credit_d[s] = credit_q[s] - credit_t'(1);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[s] <= '0;
      end else begin
        credit_q[s] <= credit_d[s];
      end
    end

    // a control message or ABORT not yet sent counts as egress traffic
    assign egress_quiet_o[s] = ((credit_q[s] == FullCredit) || !out_link_up) && !ctl_pending[s]
                               && !abort_pending[s];
  end

  // --------------------------------------------------------------------------
  // Link arbitration
  // --------------------------------------------------------------------------

  // An ABORT of either slot goes first, slot 0 ahead of slot 1. The channels
  // then take the link in turn, and a channel with nothing to send passes
  // its turn to the other.
  assign any_abort = abort_cand != '0;
  assign abort_send[0] = abort_cand[0];
  assign abort_send[1] = abort_cand[1] && !abort_cand[0];

  assign chan_pick = chan_cand[chan_turn_q] ? chan_turn_q : !chan_turn_q;

  always_comb begin
    chan_grant = '0;
    if (!any_abort) begin
      chan_grant[chan_pick] = chan_cand[chan_pick];
    end
  end

  assign send = any_abort || (chan_grant != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_turn_q <= 1'b0;
    end else if (chan_grant != '0) begin
      chan_turn_q <= !chan_pick;
    end
  end

  always_comb begin
    if (abort_send[0]) begin
      send_msg = ring_msg_t'(abort_msg[0]);
    end else if (abort_send[1]) begin
      send_msg = ring_msg_t'(abort_msg[1]);
    end else if (chan_grant != '0) begin
      send_msg = chan_msg[chan_pick];
    end else begin
      send_msg = '0;
    end
  end

  assign send_fields = ring_msg_fields_t'(send_msg);

  // --------------------------------------------------------------------------
  // Link outputs
  // --------------------------------------------------------------------------

  // The neighbours are not reset with this instance, so every flop that
  // drives them (valid, sender-up, link-up and the credit pulses) has a
  // synchronous reset. Its reset is then an ordinary timed path, and the
  // neighbours see the link go down one edge after the core enters reset,
  // whereas a clear pin fed by the reset tree would let the level change
  // late in the cycle. The message flop has no reset and is read only with
  // the valid.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_up_q    <= 1'b0;
    end else begin
      out_valid_q <= send;
      out_up_q    <= 1'b1;
    end
  end

  // The message loads every cycle without an enable. It is zero when
  // nothing is sent, so the unreset queue storage never reaches the link
  // before it is written.
  always_ff @(posedge clk_i) begin
    out_msg_q <= send_msg;
  end

  assign ring_out_valid_o = out_valid_q;
  assign ring_out_msg_o   = out_msg_q;
  assign ring_out_up_o    = out_up_q;

  // the filter's slot output is a flop, so this ready runs through one mux
  assign ref_ready_o      = egress_fifo_ready[ref_slot_i] || job_abort_i[ref_slot_i];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // link outputs low from the first edge of reset on
  assert property (@(posedge clk_i)
    1'b1 ##1 !$past(rst_ni) |-> !ring_out_valid_o && !ring_out_up_o && !ring_in_link_up_o
                         && (ring_in_credit_o == '0))
  else $error("ring link output high in reset");

  // one message a cycle, ABORT of either slot first
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({abort_send, chan_grant}))
  else $error("two ring messages in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) any_abort |-> (abort_send != '0))
  else $error("ABORT held back while its channel has a credit");

  assert property (@(posedge clk_i) disable iff (!rst_ni) send |-> send_fields.slot == (abort_send[1]
      || (!any_abort && chan_pick))
  )
  else $error("message sent with the slot of the other channel");

  // the channels take turns
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!any_abort && (chan_cand == '1)) |-> chan_grant[chan_turn_q])
  else $error("channel passed over in its turn");

  // the mark-bit unit's input in turn
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (local_valid_o && !local_ready_i) |=>
      (local_valid_o && $stable(
      local_slot_o
  ) && $stable(
      local_granule_o
  )) || (job_abort_i != '0) || (job_active_i != '1) || !ring_in_link_up_o)
  else $error("local REF dropped or changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) local_valid_o |-> local_want[local_slot_o])
  else $error("local REF offered from a channel with none");

  // the filter's REF waits while its slot's queue is full, unless it aborts
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ref_valid_i && !ref_ready_o) |=>
      (ref_valid_i && $stable(
      ref_slot_i
  ) && $stable(
      ref_dst_i
  ) && $stable(
      ref_granule_i
  )) || (job_abort_i != '0))
  else $error("remote REF dropped or changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_valid_i |-> ref_dst_i != instance_id_i)
  else $error("REF to this instance offered to the egress");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_valid_i |-> ref_dst_i == ref_granule_i[OwnerBit+:InstWidth])
  else $error("REF destination is not the owner of its granule");

  for (genvar s = 0; s < NumSlots; s++) begin : g_assert
    // credits of the channel
    assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q[s] <= FullCredit)
    else $error("ring egress credits above the depth");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(out_link_up && ring_out_credit_i[s] && (credit_q[s] == FullCredit) && !slot_send[s]))
    else $error("ring egress credit returned beyond the depth");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_send[s] |-> out_link_up && (credit_q[s] != '0))
    else $error("ring message sent without a credit");

    // credit rule of every message kind, counted in its own channel
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_send[s] |-> credit_q[s] >= AbortCredit)
    else $error("ABORT sent without a credit");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_send[s] |-> credit_q[s] >= PassCredit)
    else $error("passing REF sent with fewer than two credits");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_send[s] |-> credit_q[s] >= OwnCredit)
    else $error("START, TOKEN or DONE sent with fewer than three credits");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_send[s] |-> credit_q[s] >= OwnCredit)
    else $error("own REF sent with fewer than three credits");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (chan_grant[s]) |-> credit_q[s] >= PassCredit)
    else $error("message other than ABORT sent on the last credit");

    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {pass_cand[s], ctl_cand[s], ref_cand[s]}
    ))
    else $error("two messages of one channel ready at once");

    // only the ABORT channel carries ABORT, and every message its own slot
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_out_valid_i[s] |-> ctl_out[s].mtype inside {MsgStart, MsgToken,
          MsgDone})
    else $error("ABORT or REF on the control channel");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_out_valid_i[s] |-> ctl_out[s].slot == slot_t'(s))
    else $error("control message of the other slot");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid[s] |-> head[s].slot == slot_t'(s))
    else $error("message buffered in the other slot's channel");

    // ABORT first
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_out_ready_o[s] |-> abort_out_valid_i[s] && $past(
        abort_send[s] || abort_drop[s]
    ))
    else $error("ABORT taken before it was sent");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (abort_out_valid_i[s] && !abort_out_ready_o[s]) |=>
        abort_out_valid_i[s] && $stable(
        abort_out_tag_i[s]
    ) && $stable(
        abort_out_origin_i[s]
    ))
    else $error("ABORT dropped or changed before it was taken");

    // the detector is told a control message is taken only after it has left
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_out_ready_o[s] |-> ctl_out_valid_i[s] && $past(
        ctl_send[s] || ctl_drop[s]
    ))
    else $error("control message taken before it was sent");

    assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_out_ready_o[s] |-> !ctl_send[s])
    else $error("control message sent twice");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctl_out_valid_i[s] && !ctl_out_ready_o[s]) |=>
        ctl_out_valid_i[s] && $stable(
        ctl_out_msg_i[s]
    ))
    else $error("control message dropped or changed before it was taken");

    // only the five message types travel on the ring
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid[s] |-> head[s].mtype inside {MsgRef, MsgStart, MsgToken, MsgDone, MsgAbort})
    else $error("ring message of unknown type");

    // own REFs only after the go START has left
    assert property (@(posedge clk_i) disable iff (!rst_ni) ref_send[s] |-> ref_go_i[s])
    else $error("own REF sent before go");

    // an aborting slot never holds its upstream credits
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (head_valid[s] && job_abort_i[s]) |-> head_pop[s])
    else $error("ring message held at the ingress during an abort");

    // nothing of an aborting slot goes to the mark-bit unit, and its own
    // REF queue is empty one cycle into the abort
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_abort_i[s] |-> !(local_valid_o && (local_slot_o == slot_t'(s))))
    else $error("REF delivered during an abort");

    assert property (@(posedge clk_i) disable iff (!rst_ni) (job_abort_i[s] && $past(
        job_abort_i[s]
    )) |-> (egress_count[s] == '0))
    else $error("own REF queue not dropped on abort");
  end
`endif

endmodule
