// ============================================================================
// sbg_ring_ingress.sv : one ring channel's buffer and credit return
// ============================================================================

module sbg_ring_ingress
  import sbg_pkg::*;
#(
    parameter sbg_cfg_t Cfg  = SbgDefaultCfg,
    parameter slot_t    Slot = '0
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      link_up_i,
    input  logic      in_valid_i,
    input  ring_msg_t in_msg_i,
    output logic      credit_o,
    output logic      head_valid_o,
    output ring_msg_t head_msg_o,
    input  logic      head_pop_i,
    output logic      abort_entry_o,
    output job_tag_t  abort_entry_tag_o,
    output logic      abort_held_o
);

  localparam int unsigned Depth = Cfg.RingDepth;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  localparam int unsigned BodyWidth = 55;

  typedef logic [CountWidth-1:0] count_t;

  // Buffered form of a message. The slot is the channel's, and no body
  // field is wider than a REF granule, because a TOKEN count is a sign
  // extension of a count far narrower than that.
  typedef struct packed {
    msg_type_e mtype;
    inst_t     src;
    inst_t     dst;
    logic      flag;
    job_tag_t  tag;
    granule_t  body;
  } kept_msg_t;

  localparam count_t FullDepth = count_t'(Depth);

  /* verilator lint_off UNUSEDSIGNAL */  // the slot and the high body bits are not kept
  ring_msg_fields_t in_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  ring_msg_fields_t head;
  kept_msg_t        in_kept;
  kept_msg_t        head_kept;

  logic             credit_q;
  logic             in_abort;
  logic             head_abort;
  logic             entry_q;
  job_tag_t         entry_tag_q;
  count_t           held_q;
  logic             push;
  count_t           owed_q;
  count_t           owed_d;
  logic             credit_pulse;
  logic             fifo_ready;
  count_t           fifo_count;
  logic             pop;

  // --------------------------------------------------------------------------
  // Credit pulse, reset at an edge (see the link outputs of sbg_ring)
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= credit_pulse;
    end
  end

  assign credit_o = credit_q;

  // --------------------------------------------------------------------------
  // Buffer
  // --------------------------------------------------------------------------

  // The link comes from the sender's output flop, so a message is written
  // into the buffer in the cycle it arrives, with no input register. The
  // valid is already qualified by the message's slot.
  assign push = in_valid_i && link_up_i;
  assign pop = head_valid_o && head_pop_i;

  assign in_kept = '{
          mtype: in_msg.mtype,
          src: in_msg.src,
          dst: in_msg.dst,
          flag: in_msg.flag,
          tag: in_msg.tag,
          body: in_msg.body[GranuleWidth-1:0]
      };

  sbg_fifo #(
      .T    (kept_msg_t),
      .Depth(Depth)
  ) u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (!link_up_i),
      .in_valid_i (push),
      .in_data_i  (in_kept),
      .in_ready_o (fifo_ready),
      .out_valid_o(head_valid_o),
      .out_data_o (head_kept),
      .out_ready_i(head_pop_i),
      .count_o    (fifo_count)
  );

  // TOKEN bodies are sign-extended again, every other body zero-extended
  always_comb begin
    head       = '0;
    head.mtype = head_kept.mtype;
    head.src   = head_kept.src;
    head.dst   = head_kept.dst;
    head.flag  = head_kept.flag;
    head.tag   = head_kept.tag;
    head.slot  = Slot;
    if (head_kept.mtype == MsgToken) begin
      head.body = BodyWidth'(signed'(head_kept.body));
    end else begin
      head.body = BodyWidth'(head_kept.body);
    end
  end

  assign head_msg_o = ring_msg_t'(head);

  // --------------------------------------------------------------------------
  // ABORT at entry
  // --------------------------------------------------------------------------

  // An ABORT is reported as it is written, so the job aborts without waiting
  // for the messages ahead of it. The count of ABORTs still in the buffer
  // keeps the abort open until the last of them has been forwarded.
  assign in_msg     = ring_msg_fields_t'(in_msg_i);
  assign in_abort   = push && (in_msg.mtype == MsgAbort);
  assign head_abort = pop && (head.mtype == MsgAbort);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q     <= 1'b0;
      entry_tag_q <= '0;
      held_q      <= '0;
    end else begin
      entry_q <= in_abort;
      if (in_abort) begin
        entry_tag_q <= in_msg.tag;
      end
      if (!link_up_i) begin
        held_q <= '0;
      end else if (in_abort && !head_abort) begin
        held_q <= held_q + count_t'(1);
      end else if (!in_abort && head_abort) begin
        held_q <= held_q - count_t'(1);
      end
    end
  end

  assign abort_entry_o     = entry_q;
  assign abort_entry_tag_o = entry_tag_q;
  assign abort_held_o      = held_q != '0;

  // --------------------------------------------------------------------------
  // Credit return
  // --------------------------------------------------------------------------

  // While the link is down every slot is owed, so the full depth goes back
  // one pulse per cycle as soon as link-up rises.
  assign credit_pulse      = link_up_i && (owed_q != '0);

  always_comb begin
    owed_d = owed_q;
    if (!link_up_i) begin
      owed_d = FullDepth;
    end else begin
      if (pop && !credit_pulse) begin
        owed_d = owed_q + count_t'(1);
      end else if (!pop && credit_pulse) begin
        owed_d = owed_q - count_t'(1);
      end
    end
  end

  // Nothing is owed in reset. Link-up is low in the first cycle after it, so
  // the full depth is owed before any credit can go back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // a sender that respects credits never overflows the buffer
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> fifo_ready)
  else $error("ring ingress buffer overflow");

  // owed credits and buffered messages fit in the depth
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    link_up_i |-> (32'(owed_q) + 32'(fifo_count)) <= Depth)
  else $error("ring ingress credit loop exceeds its depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_up_i |=> !head_valid_o || link_up_i)
  else $error("ring ingress buffer not emptied while the link is down");

  // an ABORT entering the buffer is reported in the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_abort |=> abort_entry_o && (abort_entry_tag_o == $past(
      in_msg.tag
  )))
  else $error("ABORT entering the buffer not reported");

  // the ABORT count follows the buffer
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q <= fifo_count)
  else $error("ring ingress ABORT count above the buffer fill");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (head_valid_o && (head.mtype == MsgAbort)) |-> abort_held_o)
  else $error("ABORT at the buffer head not counted");
`endif

endmodule
