// ============================================================================
// sbg_ring.sv : forward ring port with credited links
// ============================================================================

module sbg_ring
  import sbg_pkg::*;
#(
    parameter sbg_cfg_t Cfg = SbgDefaultCfg
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        rst_link_ni,
    input  inst_t       instance_id_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the job tag is used
    input  job_ctx_t    ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        job_active_i,
    input  logic        job_abort_i,
    input  logic        ref_go_i,
    input  logic        ring_in_valid_i,
    input  ring_msg_t   ring_in_msg_i,
    input  logic        ring_in_up_i,
    output logic        ring_in_credit_o,
    output logic        ring_in_link_up_o,
    output logic        ring_out_valid_o,
    output ring_msg_t   ring_out_msg_o,
    output logic        ring_out_up_o,
    input  logic        ring_out_credit_i,
    input  logic        ring_out_link_up_i,
    input  logic        ref_valid_i,
    input  inst_t       ref_dst_i,
    input  granule_t    ref_granule_i,
    output logic        ref_ready_o,
    output logic        local_valid_o,
    output granule_t    local_granule_o,
    input  logic        local_ready_i,
    input  logic        ctl_out_valid_i,
    input  ring_msg_t   ctl_out_msg_i,
    output logic        ctl_out_ready_o,
    input  logic        abort_out_valid_i,
    input  inst_t       abort_out_origin_i,
    input  job_tag_t    abort_out_tag_i,
    output logic        abort_out_ready_o,
    output logic        abort_entry_o,
    output job_tag_t    abort_entry_tag_o,
    output logic        abort_held_o,
    output logic        links_up_o,
    output logic        ctl_in_valid_o,
    output ring_msg_t   ctl_in_msg_o,
    output logic        ref_sent_o,
    output logic        ref_recv_o,
    output logic        egress_empty_o,
    output logic        egress_quiet_o,
    output work_delta_t work_inc_o
);

  // --------------------------------------------------------------------------
  // Sizes and types
  // --------------------------------------------------------------------------

  localparam int unsigned Depth = Cfg.RingDepth;
  localparam int unsigned CreditWidth = $clog2(Depth + 1);
  localparam int unsigned EgressWidth = $clog2(Cfg.EgressDepth + 1);
  localparam int unsigned BodyWidth = 56;

  // the owner instance of a granule is its bits 17:16
  localparam int unsigned OwnerBit = 16;

  typedef logic [CreditWidth-1:0] credit_t;

  // credits each kind of message needs before it is sent
  localparam credit_t AbortCredit = credit_t'(1);
  localparam credit_t PassCredit = credit_t'(2);
  localparam credit_t OwnCredit = credit_t'(3);
  localparam credit_t FullCredit = credit_t'(Depth);

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  logic                               head_valid;
  ring_msg_t                          head_msg;
  /* verilator lint_off UNUSEDSIGNAL */  // source and flag do not steer a message
  ring_msg_fields_t                   head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               head_pop;
  logic                               head_ref;
  logic                               head_local;
  logic                               head_pass;
  logic                               head_ctl;
  logic                               local_drop;

  logic                               egress_push;
  logic                               egress_fifo_ready;
  logic                               egress_fifo_valid;
  granule_t                           egress_head;
  logic             [EgressWidth-1:0] egress_count;

  credit_t                            credit_q;
  credit_t                            credit_d;
  logic                               out_link_up;
  logic                               abort_send;
  logic                               pass_send;
  logic                               pass_drop;
  logic                               ctl_send;
  logic                               ref_send;
  logic                               send;
  ring_msg_fields_t                   ref_msg;
  ring_msg_t                          send_msg;
  msg_type_e                          send_type;
  msg_type_e                          ctl_type;

  logic                               ctl_taken_q;
  logic                               ctl_pending;
  logic                               ctl_drop;
  logic                               abort_taken_q;
  logic                               abort_pending;
  logic                               abort_drop;
  ring_msg_fields_t                   abort_msg;

  logic                               out_valid_q;
  ring_msg_t                          out_msg_q;
  logic                               out_up_q;

  // ==========================================================================
  // Ingress
  // ==========================================================================

  sbg_ring_ingress #(
      .Cfg(Cfg)
  ) u_ingress (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rst_link_ni      (rst_link_ni),
      .up_i             (out_up_q),
      .ring_in_valid_i  (ring_in_valid_i),
      .ring_in_msg_i    (ring_in_msg_i),
      .ring_in_up_i     (ring_in_up_i),
      .ring_in_credit_o (ring_in_credit_o),
      .ring_in_link_up_o(ring_in_link_up_o),
      .head_valid_o     (head_valid),
      .head_msg_o       (head_msg),
      .head_pop_i       (head_pop),
      .abort_entry_o    (abort_entry_o),
      .abort_entry_tag_o(abort_entry_tag_o),
      .abort_held_o     (abort_held_o)
  );

  assign links_up_o = ring_in_link_up_o && ring_out_link_up_i;

  // --------------------------------------------------------------------------
  // Head dispatch
  // --------------------------------------------------------------------------

  assign head = ring_msg_fields_t'(head_msg);
  assign head_ref = head.mtype == MsgRef;
  assign head_local = head_valid && head_ref && (head.dst == instance_id_i);
  assign head_pass = head_valid && head_ref && (head.dst != instance_id_i);
  assign head_ctl = head_valid && !head_ref;

  // REF of another job, or of a job being aborted, is dropped
  assign local_drop = (head.tag != ctx_i.tag) || !job_active_i || job_abort_i;

  assign out_link_up = ring_out_link_up_i;
  assign pass_send   = head_pass && out_link_up && !job_abort_i && !abort_send
                       && (credit_q >= PassCredit);

  // A REF passing towards a down link, or through a port whose job is
  // aborting, is dropped to keep the ingress moving. The job is lost anyway,
  // and a waiting REF would hold the upstream credits and starve the ABORT
  // behind pass-through traffic.
  assign pass_drop = head_pass && (!out_link_up || job_abort_i);

  always_comb begin
    head_pop = 1'b0;
    if (head_valid) begin
      if (head_ctl) begin
        head_pop = 1'b1;
      end else if (head_local) begin
        head_pop = local_drop || local_ready_i;
      end else begin
        head_pop = pass_send || pass_drop;
      end
    end
  end

  // every control message goes to the detector, which always takes it
  assign ctl_in_valid_o  = head_ctl;
  assign ctl_in_msg_o    = head_msg;

  // --------------------------------------------------------------------------
  // REFs for this instance
  // --------------------------------------------------------------------------

  // The mark-bit unit takes the buffer head through its own input register,
  // whose ready is a flop, so no queue sits between them.
  assign local_valid_o   = head_local && !local_drop;
  assign local_granule_o = head.body[GranuleWidth-1:0];
  assign ref_recv_o      = local_valid_o && local_ready_i;
  assign work_inc_o      = work_delta_t'(ref_recv_o);

  // ==========================================================================
  // Egress
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Own REF queue
  // --------------------------------------------------------------------------

  // During an abort the queue is held clear and the filter is drained. The
  // destination is not stored, because it is a field of the granule.
  assign egress_push     = ref_valid_i && egress_fifo_ready && !job_abort_i;
  assign ref_ready_o     = egress_fifo_ready || job_abort_i;
  assign ref_sent_o      = egress_push;

  sbg_fifo #(
      .T    (granule_t),
      .Depth(Cfg.EgressDepth)
  ) u_egress (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_abort_i),
      .in_valid_i (egress_push),
      .in_data_i  (ref_granule_i),
      .in_ready_o (egress_fifo_ready),
      .out_valid_o(egress_fifo_valid),
      .out_data_o (egress_head),
      .out_ready_i(ref_send),
      .count_o    (egress_count)
  );

  assign egress_empty_o = egress_count == '0;

  // --------------------------------------------------------------------------
  // Arbitration
  // --------------------------------------------------------------------------

  // ABORT on the last credit, a passing REF on two, everything else on three,
  // so the ring always keeps a slot for the traffic already on it and one
  // for ABORT.
  assign abort_send = abort_pending && out_link_up && (credit_q >= AbortCredit);
  assign ctl_send        = ctl_pending && out_link_up && (credit_q >= OwnCredit)
                           && !abort_send && !head_pass;
  assign ref_send        = egress_fifo_valid && out_link_up && (credit_q >= OwnCredit)
                           && !abort_send && !head_pass && !ctl_pending
                           && ref_go_i && !job_abort_i;
  assign send = abort_send || pass_send || ctl_send || ref_send;

  // --------------------------------------------------------------------------
  // Control messages
  // --------------------------------------------------------------------------

  // The detector holds its message in its output register until the ready,
  // and the port sends it from there. The ready is a flop raised in the cycle
  // after the send, so the detector loads its next message one cycle later.
  // Control messages wait for the link to come up, except during an abort.
  // Then they are dropped, so an abort never waits on a neighbour in reset.
  assign ctl_pending = ctl_out_valid_i && !ctl_taken_q;
  assign ctl_drop = ctl_pending && !out_link_up && job_abort_i;
  assign ctl_out_ready_o = ctl_taken_q;

  // An ABORT is taken the same way from its own channel. One that faces a
  // down link is dropped and counts as sent.
  assign abort_pending = abort_out_valid_i && !abort_taken_q;
  assign abort_drop = abort_pending && !out_link_up;
  assign abort_out_ready_o = abort_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_taken_q   <= 1'b0;
      abort_taken_q <= 1'b0;
    end else begin
      ctl_taken_q   <= ctl_send || ctl_drop;
      abort_taken_q <= abort_send || abort_drop;
    end
  end

  always_comb begin
    abort_msg       = '0;
    abort_msg.mtype = MsgAbort;
    abort_msg.src   = instance_id_i;
    abort_msg.dst   = abort_out_origin_i;
    abort_msg.tag   = abort_out_tag_i;
  end

  always_comb begin
    ref_msg       = '0;
    ref_msg.mtype = MsgRef;
    ref_msg.src   = instance_id_i;
    ref_msg.dst   = egress_head[OwnerBit+:InstWidth];
    ref_msg.tag   = ctx_i.tag;
    ref_msg.body  = BodyWidth'(egress_head);
  end

  always_comb begin
    if (abort_send) begin
      send_msg = ring_msg_t'(abort_msg);
    end else if (pass_send) begin
      send_msg = head_msg;
    end else if (ctl_send) begin
      send_msg = ctl_out_msg_i;
    end else if (ref_send) begin
      send_msg = ring_msg_t'(ref_msg);
    end else begin
      send_msg = '0;
    end
  end

  assign send_type = msg_type_e'(send_msg[RingMsgWidth-1-:3]);
  assign ctl_type  = msg_type_e'(ctl_out_msg_i[RingMsgWidth-1-:3]);

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------

  always_comb begin
    credit_d = credit_q;
    if (!out_link_up) begin
      credit_d = '0;
    end else if (ring_out_credit_i && !send) begin
      credit_d = credit_q + credit_t'(1);
    end else if (!ring_out_credit_i && send) begin
      credit_d = credit_q - credit_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_d;
    end
  end

  // a control message or ABORT not yet sent counts as egress traffic
  assign egress_quiet_o = ((credit_q == FullCredit) || !out_link_up) && !ctl_pending
                          && !abort_pending;

  // --------------------------------------------------------------------------
  // Link outputs
  // --------------------------------------------------------------------------

  // Reset by the synchronous link reset. The logic behind them is reset two
  // cycles earlier, so the last message ends cleanly before the link drops.
  // The message flop loads every cycle without an enable. The message is
  // zero when nothing is sent, so the unreset queue storage never reaches the
  // link before it is written.
  always_ff @(posedge clk_i or negedge rst_link_ni) begin
    if (!rst_link_ni) begin
      out_valid_q <= 1'b0;
      out_msg_q   <= '0;
      out_up_q    <= 1'b0;
    end else begin
      out_valid_q <= send;
      out_up_q    <= 1'b1;
      out_msg_q   <= send_msg;
    end
  end

  assign ring_out_valid_o = out_valid_q;
  assign ring_out_msg_o   = out_msg_q;
  assign ring_out_up_o    = out_up_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // credits
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= FullCredit)
  else $error("ring egress credits above the depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(out_link_up && ring_out_credit_i && (credit_q == FullCredit) && !send))
  else $error("ring egress credit returned beyond the depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) send |-> out_link_up && (credit_q != '0))
  else $error("ring message sent without a credit");

  // credit rule of every message kind
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_send |-> credit_q >= AbortCredit)
  else $error("ABORT sent without a credit");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_send |-> credit_q >= PassCredit)
  else $error("passing REF sent with fewer than two credits");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_send |-> credit_q >= OwnCredit)
  else $error("START, TOKEN or DONE sent with fewer than three credits");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_send |-> credit_q >= OwnCredit)
  else $error("own REF sent with fewer than three credits");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (send && (send_type != MsgAbort)) |-> credit_q >= PassCredit)
  else $error("message other than ABORT sent on the last credit");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {abort_send, pass_send, ctl_send, ref_send}
  ))
  else $error("two ring messages in one cycle");

  // only the ABORT channel carries ABORT
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctl_out_valid_i |-> ctl_type inside {MsgStart, MsgToken, MsgDone})
  else $error("ABORT or REF on the control channel");

  // ABORT first
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (abort_pending && out_link_up && (credit_q != '0)) |-> abort_send)
  else $error("ABORT held back while a credit is free");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_out_ready_o |-> abort_out_valid_i && $past(
      abort_send || abort_drop
  ))
  else $error("ABORT taken before it was sent");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (abort_out_valid_i && !abort_out_ready_o) |=>
      abort_out_valid_i && $stable(
      abort_out_tag_i
  ) && $stable(
      abort_out_origin_i
  ))
  else $error("ABORT dropped or changed before it was taken");

  // the detector is told a control message is taken only after it has left
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctl_out_ready_o |-> ctl_out_valid_i && $past(
      ctl_send || ctl_drop
  ))
  else $error("control message taken before it was sent");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_out_ready_o |-> !ctl_send)
  else $error("control message sent twice");

  // only the five message types travel on the ring
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid |-> head.mtype inside {MsgRef, MsgStart, MsgToken, MsgDone, MsgAbort})
  else $error("ring message of unknown type");

  // own REFs only after the second START pass
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_send |-> ref_go_i)
  else $error("own REF sent before go");

  // handshakes, where a waiting local REF goes with the job or with the
  // ingress link
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (local_valid_o && !local_ready_i) |=>
      (local_valid_o && $stable(
      local_granule_o
  )) || job_abort_i || !job_active_i || !ring_in_link_up_o)
  else $error("local REF dropped or changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ctl_out_valid_i && !ctl_out_ready_o) |=>
      ctl_out_valid_i && $stable(
      ctl_out_msg_i
  ))
  else $error("control message dropped or changed before it was taken");

  // an aborting port never holds its upstream credits
  assert property (@(posedge clk_i) disable iff (!rst_ni) (head_valid && job_abort_i) |-> head_pop)
  else $error("ring message held at the ingress during an abort");

  // the filter drops a waiting REF when the abort starts
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ref_valid_i && !ref_ready_o) |=>
      (ref_valid_i && $stable(
      ref_dst_i
  ) && $stable(
      ref_granule_i
  )) || job_abort_i)
  else $error("remote REF dropped or changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_valid_i |-> ref_dst_i != instance_id_i)
  else $error("REF to this instance offered to the egress");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_valid_i |-> ref_dst_i == ref_granule_i[OwnerBit+:InstWidth])
  else $error("REF destination is not the owner of its granule");

  // nothing goes to the mark-bit unit during an abort, and the own REF
  // queue is empty one cycle into it
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_abort_i |-> !local_valid_o)
  else $error("REF delivered during an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (job_abort_i && $past(
      job_abort_i
  )) |-> (egress_count == '0))
  else $error("own REF queue not dropped on abort");
`endif

endmodule
