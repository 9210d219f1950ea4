// ============================================================================
// fv_ring.sv : one ring port between abstract neighbours
// ============================================================================

module fv_ring
  import sbg_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       in_send_i,
    input logic [1:0] in_kind_i,
    input logic       in_up_i,
    input logic       out_return_i,
    input logic       ref_start_i,
    input logic       ref_pick_i,
    input logic       ctl_start_i,
    input logic       abort_start_i,
    input logic       local_ready_i,
    input logic       stop_i
);

  // --------------------------------------------------------------------------
  // Small configuration
  // --------------------------------------------------------------------------

  localparam int unsigned Depth = 3;
  localparam int unsigned SeqBits = 6;
  localparam int unsigned Drain = 20;
  localparam int unsigned StopBy = 8;
  localparam int unsigned OwnerBit = 16;

  // job aborting by the third cycle after the ABORT arrived, ABORT handed to
  // the detector within one cycle a slot after the abort starts
  localparam int unsigned AbortBy = 3;
  localparam int unsigned HeadBy = AbortBy + Depth;

  localparam sbg_cfg_t FvCfg = '{
      NumInstances: 4,
      ReadTags: 32,
      MaxWrites: 8,
      ScanIngestTagCap: 22,
      RingDepth: Depth,
      EgressDepth: 2,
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
      WorkWidth: 36
  };

  localparam job_tag_t Tag = 8'h5A;
  localparam inst_t Self = 2'd1;
  localparam inst_t Up = 2'd0;
  localparam inst_t Far = 2'd3;

  typedef logic [SeqBits-1:0] seq_t;
  typedef logic [2:0] credit_t;

  // upstream kinds: REF for this port, REF passing through, DONE, ABORT
  localparam logic [1:0] KindLocal = 2'd0;
  localparam logic [1:0] KindPass = 2'd1;
  localparam logic [1:0] KindDone = 2'd2;
  localparam logic [1:0] KindAbort = 2'd3;

  // --------------------------------------------------------------------------
  // Reset in the first cycle, then free
  // --------------------------------------------------------------------------

  logic past_valid = 1'b0;
  always_ff @(posedge clk_i) past_valid <= 1'b1;
  always_comb if (!past_valid) assume (!rst_ni);

  logic stop_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stop_q <= 1'b0;
    else if (stop_i) stop_q <= 1'b1;
  end

  // the upstream sender stays up once it is up, and is up before the stop
  logic in_up_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_up_q <= 1'b0;
    else if (in_up_i) in_up_q <= 1'b1;
  end
  always_comb if (stop_i) assume (in_up_q);

  // injection stops within the first cycles to keep the bound short
  logic [3:0] age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) age_q <= '0;
    else if (age_q != 4'(StopBy)) age_q <= age_q + 4'd1;
  end
  always_comb if (age_q == 4'(StopBy)) assume (stop_i || stop_q);

  // --------------------------------------------------------------------------
  // Port under proof
  // --------------------------------------------------------------------------

  job_ctx_t  ctx;
  logic      in_valid;
  ring_msg_t in_msg;
  logic      in_credit;
  logic      in_link_up;
  logic      out_valid;
  ring_msg_t out_msg;
  logic      out_up;
  logic      out_credit;
  logic      ref_ready;
  logic      local_valid;
  granule_t  local_granule;
  logic      local_ready;
  logic      ctl_ready;
  logic      ctl_in_valid;
  ring_msg_t ctl_in_msg;
  logic      ref_pending_q;
  logic      ref_far_q;
  logic      ctl_pending_q;
  ring_msg_t ctl_msg;
  granule_t  ref_granule;
  logic      abort_pending_q;
  logic      abort_ready;
  logic      abort_entry;
  job_tag_t  abort_entry_tag;
  logic      abort_held;
  logic      remote_abort_q;
  logic      job_abort_q;
  logic      own_abort_done_q;

  always_comb begin
    ctx     = '0;
    ctx.tag = Tag;
  end

  assign local_ready = local_ready_i || stop_q;

  sbg_ring #(
      .Cfg(FvCfg)
  ) u_ring (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rst_link_ni       (rst_ni),
      .instance_id_i     (Self),
      .ctx_i             (ctx),
      .job_active_i      (1'b1),
      .job_abort_i       (job_abort_q),
      .ref_go_i          (1'b1),
      .ring_in_valid_i   (in_valid),
      .ring_in_msg_i     (in_msg),
      .ring_in_up_i      (in_up_q),
      .ring_in_credit_o  (in_credit),
      .ring_in_link_up_o (in_link_up),
      .ring_out_valid_o  (out_valid),
      .ring_out_msg_o    (out_msg),
      .ring_out_up_o     (out_up),
      .ring_out_credit_i (out_credit),
      .ring_out_link_up_i(1'b1),
      .ref_valid_i       (ref_pending_q),
      .ref_dst_i         (ref_far_q ? Far : Up),
      .ref_granule_i     (ref_granule),
      .ref_ready_o       (ref_ready),
      .local_valid_o     (local_valid),
      .local_granule_o   (local_granule),
      .local_ready_i     (local_ready),
      .ctl_out_valid_i   (ctl_pending_q),
      .ctl_out_msg_i     (ctl_msg),
      .ctl_out_ready_o   (ctl_ready),
      .abort_out_valid_i (abort_pending_q),
      .abort_out_origin_i(Self),
      .abort_out_tag_i   (Tag),
      .abort_out_ready_o (abort_ready),
      .abort_entry_o     (abort_entry),
      .abort_entry_tag_o (abort_entry_tag),
      .abort_held_o      (abort_held),
      .links_up_o        (),
      .ctl_in_valid_o    (ctl_in_valid),
      .ctl_in_msg_o      (ctl_in_msg),
      .ref_sent_o        (),
      .ref_recv_o        (),
      .egress_empty_o    (),
      .egress_quiet_o    (),
      .work_inc_o        ()
  );

  // ==========================================================================
  // Upstream sender: obeys credits, numbers each stream
  // ==========================================================================

  credit_t in_credits_q;
  seq_t    in_seq_q [3];
  logic    in_fire;
  logic    abort_sent_q;
  logic    abort_in;

  assign abort_in = in_fire && (in_kind_i == KindAbort);

`ifdef CHECK_ABORT
  assign in_fire  = in_send_i && !stop_q && in_link_up && (in_credits_q != '0)
                    && !((in_kind_i == KindAbort) && abort_sent_q);
`else
  assign in_fire  = in_send_i && !stop_q && in_link_up && (in_credits_q != '0)
                    && (in_kind_i != KindAbort);
`endif
  assign in_valid = in_fire;

  always_comb begin
    ring_msg_fields_t m;
    m      = '0;
    m.src  = Up;
    m.tag  = Tag;
    m.body = 56'(in_seq_q[in_kind_i]);
    unique case (in_kind_i)
      KindLocal: begin
        m.mtype = MsgRef;
        m.dst   = Self;
      end
      KindPass: begin
        m.mtype = MsgRef;
        m.dst   = Far;
      end
      KindDone: begin
        m.mtype = MsgDone;
        m.dst   = Up;
      end
      default: begin
        m.mtype = MsgAbort;
        m.dst   = Up;
        m.body  = '0;
      end
    endcase
    in_msg = ring_msg_t'(m);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_credits_q <= '0;
      abort_sent_q <= 1'b0;
      for (int i = 0; i < 3; i++) in_seq_q[i] <= '0;
    end else begin
      if (abort_in) abort_sent_q <= 1'b1;
      if (!in_link_up) begin
        in_credits_q <= '0;
      end else begin
        in_credits_q <= in_credits_q + credit_t'(in_credit) - credit_t'(in_fire);
      end
      if (in_fire && (in_kind_i != KindAbort)) begin
        in_seq_q[in_kind_i] <= in_seq_q[in_kind_i] + seq_t'(1);
      end
    end
  end

  // ==========================================================================
  // Own traffic
  // ==========================================================================

  seq_t own_ref_seq_q;
  seq_t own_ctl_seq_q;

  always_comb begin
    ref_granule = granule_t'(own_ref_seq_q);
    ref_granule[OwnerBit+:InstWidth] = ref_far_q ? Far : Up;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_pending_q <= 1'b0;
      ref_far_q     <= 1'b0;
      ctl_pending_q <= 1'b0;
      abort_pending_q <= 1'b0;
      own_ref_seq_q <= '0;
      own_ctl_seq_q <= '0;
    end else begin
      if (!ref_pending_q || ref_ready) begin
        ref_pending_q <= ref_start_i && !stop_q;
        ref_far_q     <= ref_pick_i;
      end
      if (ref_pending_q && ref_ready) begin
        own_ref_seq_q <= own_ref_seq_q + seq_t'(1);
      end
      if (!ctl_pending_q || ctl_ready) begin
        ctl_pending_q <= ctl_start_i && !stop_q;
      end
`ifdef CHECK_ABORT
      if (abort_ready) begin
        abort_pending_q <= 1'b0;
      end else if (abort_start_i && !stop_q && !own_abort_done_q) begin
        abort_pending_q <= 1'b1;
      end
`endif
      if (ctl_pending_q && ctl_ready) begin
        own_ctl_seq_q <= own_ctl_seq_q + seq_t'(1);
      end
    end
  end

  always_comb begin
    ring_msg_fields_t m;
    m       = '0;
    m.mtype = MsgToken;
    m.src   = Self;
    m.tag   = Tag;
    m.body  = 56'(own_ctl_seq_q);
    ctl_msg = ring_msg_t'(m);
  end

  // ==========================================================================
  // Job stand-in: detector register, then the job unit's abort register
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remote_abort_q   <= 1'b0;
      job_abort_q      <= 1'b0;
      own_abort_done_q <= 1'b0;
    end else begin
      remote_abort_q <= abort_entry && (abort_entry_tag == Tag);
      if (remote_abort_q || (abort_pending_q && !own_abort_done_q)) job_abort_q <= 1'b1;
      if (abort_ready) own_abort_done_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Downstream receiver: buffer of the same depth, returns credits freely
  // ==========================================================================

  credit_t out_owed_q;
  logic    out_release;

  // link-up is tied high, so the full depth is owed from the first cycle
  assign out_release = (out_owed_q != '0) && (out_return_i || stop_q);
  assign out_credit  = out_release;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_owed_q <= credit_t'(Depth);
    end else begin
      // a received message is freed at once and its credit becomes owed
      out_owed_q <= out_owed_q + credit_t'(out_valid) - credit_t'(out_release);
    end
  end

  // ==========================================================================
  // Scoreboards
  // ==========================================================================

  seq_t got_local_q;
  seq_t got_pass_q;
  seq_t got_ctl_q;
  seq_t got_own_ref_q;
  seq_t got_own_ctl_q;
  logic [4:0] drain_q;

  ring_msg_fields_t out_fields;
  ring_msg_fields_t ctl_in_fields;
  assign out_fields    = ring_msg_fields_t'(out_msg);
  assign ctl_in_fields = ring_msg_fields_t'(ctl_in_msg);

  logic out_pass;
  logic out_own_ref;
  logic out_own_ctl;
  assign out_pass    = out_valid && (out_fields.mtype == MsgRef) && (out_fields.src == Up);
  assign out_own_ref = out_valid && (out_fields.mtype == MsgRef) && (out_fields.src == Self);
  assign out_own_ctl = out_valid && (out_fields.mtype != MsgRef) && (out_fields.mtype != MsgAbort);

  // The sender's credits in the cycle of its decision: the depth less the
  // owed credits and the message still in the output flop.
  credit_t credit_prev_q;
  logic [3:0] abort_age_q;
  logic abort_seen_q;
  logic abort_head_q;
  logic ctl_in_abort;

  assign ctl_in_abort = ctl_in_valid && (ctl_in_fields.mtype == MsgAbort);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_prev_q <= '0;
      abort_age_q   <= '0;
      abort_seen_q  <= 1'b0;
      abort_head_q  <= 1'b0;
    end else begin
      credit_prev_q <= credit_t'(Depth) - out_owed_q - credit_t'(out_valid);
      if (abort_in) abort_seen_q <= 1'b1;
      if (abort_seen_q && (abort_age_q != 4'hF)) abort_age_q <= abort_age_q + 4'd1;
      if (ctl_in_abort) abort_head_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      got_local_q   <= '0;
      got_pass_q    <= '0;
      got_ctl_q     <= '0;
      got_own_ref_q <= '0;
      got_own_ctl_q <= '0;
      drain_q       <= '0;
    end else begin
      if (local_valid && local_ready) got_local_q <= got_local_q + seq_t'(1);
      if (out_pass) got_pass_q <= got_pass_q + seq_t'(1);
      if (ctl_in_valid && !ctl_in_abort) got_ctl_q <= got_ctl_q + seq_t'(1);
      if (out_own_ref) got_own_ref_q <= got_own_ref_q + seq_t'(1);
      if (out_own_ctl) got_own_ctl_q <= got_own_ctl_q + seq_t'(1);
      if (stop_q && (drain_q != 5'(Drain))) drain_q <= drain_q + 5'd1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (past_valid && rst_ni) begin
      // credit rule of every kind: ABORT one, passing REF two, others three
      if (out_valid) begin
        assert (credit_prev_q >= credit_t'(1));
        if (out_fields.mtype != MsgAbort) assert (credit_prev_q >= credit_t'(2));
        if (out_pass && (out_fields.mtype == MsgRef)) assert (credit_prev_q >= credit_t'(2));
        if ((out_fields.mtype != MsgAbort) && !out_pass) assert (credit_prev_q >= credit_t'(3));
      end
    end
  end

`ifdef CHECK_ABORT
  // An ABORT that arrives starts the job's abort by the third cycle, and then
  // reaches the detector within one cycle a slot whatever the mark-bit unit
  // takes. The age counts from the cycle after the arrival.
  always_ff @(posedge clk_i) begin
    if (past_valid && rst_ni) begin
      if (abort_seen_q && (abort_age_q >= 4'(AbortBy - 1))) assert (job_abort_q);
      if (abort_seen_q && (abort_age_q >= 4'(HeadBy))) assert (abort_head_q);
      if (job_abort_q) assert (!local_valid);
    end
  end
`else
  always_ff @(posedge clk_i) begin
    if (past_valid && rst_ni) begin
      // per-source order, nothing doubled
      if (local_valid) assert (local_granule[SeqBits-1:0] == got_local_q);
      if (out_pass) begin
        assert (out_fields.body[SeqBits-1:0] == got_pass_q);
        assert (out_fields.dst == Far);
      end
      if (ctl_in_valid) assert (ctl_in_msg[SeqBits-1:0] == got_ctl_q);
      if (out_own_ref) begin
        assert (out_fields.body[SeqBits-1:0] == got_own_ref_q);
        assert (out_fields.dst == out_fields.body[OwnerBit+:InstWidth]);
      end
      if (out_own_ctl) assert (out_fields.body[SeqBits-1:0] == got_own_ctl_q);

      // credits: the sender's count and the receiver's buffer stay in range
      // more owed than the depth means a message was sent without a credit
      assert (in_credits_q <= credit_t'(Depth));
      assert (out_owed_q <= credit_t'(Depth));

      // once injection stops, every message comes out within the bound
      if (drain_q == 5'(Drain)) begin
        assert (got_local_q == in_seq_q[KindLocal]);
        assert (got_pass_q == in_seq_q[KindPass]);
        assert (got_ctl_q == in_seq_q[2]);
        assert (got_own_ref_q == own_ref_seq_q);
        assert (got_own_ctl_q == own_ctl_seq_q);
        assert (in_credits_q == credit_t'(Depth));
      end
    end
  end

`endif

  // link-up only while the upstream sender is up
  always_ff @(posedge clk_i) begin
    if (past_valid && rst_ni && in_link_up) begin
      assert ($past(in_up_q));
    end
  end

endmodule
