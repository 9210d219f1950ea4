// ============================================================================
// fv_ring.sv : one two-channel ring port between abstract neighbours
// ============================================================================

module fv_ring
  import sbg_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       in_send_i,
    input logic       in_slot_i,
    input logic [1:0] in_kind_i,
    input logic       in_up_i,
    input logic [1:0] out_return_i,
    input logic       ref_start_i,
    input logic       ref_slot_i,
    input logic       ref_pick_i,
    input logic [1:0] ctl_start_i,
    input logic [1:0] abort_start_i,
    input logic       local_ready_i,
    input logic       stop_i
);

  // --------------------------------------------------------------------------
  // Small configuration
  // --------------------------------------------------------------------------

  localparam int unsigned S = NumSlots;
  localparam int unsigned Depth = 3;
  localparam int unsigned SeqBits = 5;
  localparam int unsigned Drain = 24;
  localparam int unsigned StopBy = 8;
  localparam int unsigned OwnerBit = 16;

  // job aborting by the third cycle after the ABORT arrived, ABORT handed to
  // the detector within one cycle an entry after the abort starts
  localparam int unsigned AbortBy = 3;
  localparam int unsigned HeadBy = AbortBy + Depth;

  localparam sbg_cfg_t FvCfg = '{
      NumInstances: 4,
      NumSlots: 2,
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
      StackSplitHighMark: 240,
      LiveSplitShare: 8,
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

  job_ctx_t  [S-1:0] ctx;
  logic              in_valid;
  ring_msg_t         in_msg;
  logic      [S-1:0] in_credit;
  logic              in_link_up;
  logic              out_valid;
  ring_msg_t         out_msg;
  logic              out_up;
  logic      [S-1:0] out_credit;
  logic              ref_ready;
  logic              local_valid;
  slot_t             local_slot;
  granule_t          local_granule;
  logic              local_ready;
  logic      [S-1:0] ctl_ready;
  logic      [S-1:0] ctl_in_valid;
  ring_msg_t [S-1:0] ctl_in_msg;
  logic              ref_pending_q;
  slot_t             ref_slot_q;
  logic              ref_far_q;
  logic      [S-1:0] ctl_pending_q;
  ring_msg_t [S-1:0] ctl_msg;
  granule_t          ref_granule;
  logic      [S-1:0] abort_pending_q;
  logic      [S-1:0] abort_ready;
  logic      [S-1:0] abort_entry;
  job_tag_t  [S-1:0] abort_entry_tag;
  logic      [S-1:0] abort_held;
  logic      [S-1:0] remote_abort_q;
  logic      [S-1:0] job_abort_q;
  logic      [S-1:0] own_abort_done_q;
  inst_t     [S-1:0] abort_origin;
  job_tag_t  [S-1:0] abort_tag;

  always_comb begin
    for (int s = 0; s < S; s++) begin
      ctx[s]          = '0;
      ctx[s].tag      = Tag;
      abort_origin[s] = Self;
      abort_tag[s]    = Tag;
    end
  end

  assign local_ready = local_ready_i || stop_q;

  sbg_ring #(
      .Cfg(FvCfg)
  ) u_ring (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .instance_id_i     (Self),
      .ctx_i             (ctx),
      .job_active_i      ('1),
      .job_abort_i       (job_abort_q),
      .ref_go_i          ('1),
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
      .ref_slot_i        (ref_slot_q),
      .ref_dst_i         (ref_far_q ? Far : Up),
      .ref_granule_i     (ref_granule),
      .ref_ready_o       (ref_ready),
      .local_valid_o     (local_valid),
      .local_slot_o      (local_slot),
      .local_granule_o   (local_granule),
      .local_ready_i     (local_ready),
      .ctl_out_valid_i   (ctl_pending_q),
      .ctl_out_msg_i     (ctl_msg),
      .ctl_out_ready_o   (ctl_ready),
      .abort_out_valid_i (abort_pending_q),
      .abort_out_origin_i(abort_origin),
      .abort_out_tag_i   (abort_tag),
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
  // Upstream sender: obeys each channel's credits, numbers each stream
  // ==========================================================================

  credit_t in_credits_q [S];
  seq_t    in_seq_q     [S][3];
  logic    in_fire;
  logic    abort_sent_q [S];
  logic    abort_in     [S];

  for (genvar s = 0; s < S; s++) begin : g_abort_in
    assign abort_in[s] = in_fire && (in_kind_i == KindAbort) && (in_slot_i == s);
  end

`ifdef CHECK_ABORT
  assign in_fire  = in_send_i && !stop_q && in_link_up && (in_credits_q[in_slot_i] != '0)
                    && !((in_kind_i == KindAbort) && abort_sent_q[in_slot_i]);
`else
  assign in_fire  = in_send_i && !stop_q && in_link_up && (in_credits_q[in_slot_i] != '0)
                    && (in_kind_i != KindAbort);
`endif
  assign in_valid = in_fire;

  always_comb begin
    ring_msg_fields_t m;
    m      = '0;
    m.src  = Up;
    m.tag  = Tag;
    m.slot = in_slot_i;
    m.body = 55'(in_seq_q[in_slot_i][in_kind_i]);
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
      for (int s = 0; s < S; s++) begin
        in_credits_q[s] <= '0;
        abort_sent_q[s] <= 1'b0;
        for (int i = 0; i < 3; i++) in_seq_q[s][i] <= '0;
      end
    end else begin
      for (int s = 0; s < S; s++) begin
        if (abort_in[s]) abort_sent_q[s] <= 1'b1;
        if (!in_link_up) begin
          in_credits_q[s] <= '0;
        end else begin
          in_credits_q[s] <= in_credits_q[s] + credit_t'(in_credit[s])
                             - credit_t'(in_fire && (in_slot_i == s));
        end
      end
      if (in_fire && (in_kind_i != KindAbort)) begin
        in_seq_q[in_slot_i][in_kind_i] <= in_seq_q[in_slot_i][in_kind_i] + seq_t'(1);
      end
    end
  end

  // ==========================================================================
  // Own traffic
  // ==========================================================================

  seq_t own_ref_seq_q [S];
  seq_t own_ctl_seq_q [S];

  always_comb begin
    ref_granule = granule_t'(own_ref_seq_q[ref_slot_q]);
    ref_granule[OwnerBit+:InstWidth] = ref_far_q ? Far : Up;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_pending_q   <= 1'b0;
      ref_slot_q      <= '0;
      ref_far_q       <= 1'b0;
      ctl_pending_q   <= '0;
      abort_pending_q <= '0;
      for (int s = 0; s < S; s++) begin
        own_ref_seq_q[s] <= '0;
        own_ctl_seq_q[s] <= '0;
      end
    end else begin
      // the filter drops its REF when that slot aborts
      if (!ref_pending_q || ref_ready) begin
        ref_pending_q <= ref_start_i && !stop_q;
        ref_slot_q    <= ref_slot_i;
        ref_far_q     <= ref_pick_i;
      end
      if (ref_pending_q && ref_ready && !job_abort_q[ref_slot_q]) begin
        own_ref_seq_q[ref_slot_q] <= own_ref_seq_q[ref_slot_q] + seq_t'(1);
      end
      for (int s = 0; s < S; s++) begin
        if (!ctl_pending_q[s] || ctl_ready[s]) begin
          ctl_pending_q[s] <= ctl_start_i[s] && !stop_q;
        end
`ifdef CHECK_ABORT
        if (abort_ready[s]) begin
          abort_pending_q[s] <= 1'b0;
        end else if (abort_start_i[s] && !stop_q && !own_abort_done_q[s]) begin
          abort_pending_q[s] <= 1'b1;
        end
`endif
        if (ctl_pending_q[s] && ctl_ready[s]) begin
          own_ctl_seq_q[s] <= own_ctl_seq_q[s] + seq_t'(1);
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < S; s++) begin
      ring_msg_fields_t m;
      m          = '0;
      m.mtype    = MsgToken;
      m.src      = Self;
      m.tag      = Tag;
      m.slot     = slot_t'(s);
      m.body     = 55'(own_ctl_seq_q[s]);
      ctl_msg[s] = ring_msg_t'(m);
    end
  end

  // ==========================================================================
  // Job stand-in per slot: detector register, then the job unit's register
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remote_abort_q   <= '0;
      job_abort_q      <= '0;
      own_abort_done_q <= '0;
    end else begin
      for (int s = 0; s < S; s++) begin
        remote_abort_q[s] <= abort_entry[s] && (abort_entry_tag[s] == Tag);
        if (remote_abort_q[s] || (abort_pending_q[s] && !own_abort_done_q[s])) begin
          job_abort_q[s] <= 1'b1;
        end
        if (abort_ready[s]) own_abort_done_q[s] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Downstream receiver: a buffer of the same depth per channel
  // ==========================================================================

  credit_t                  out_owed_q[S];
  logic             [S-1:0] out_release;
  ring_msg_fields_t         out_fields;
  assign out_fields = ring_msg_fields_t'(out_msg);

  // link-up is tied high, so the full depth is owed from the first cycle
  for (genvar s = 0; s < S; s++) begin : g_down
    assign out_release[s] = (out_owed_q[s] != '0) && (out_return_i[s] || stop_q);
    assign out_credit[s]  = out_release[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_owed_q[s] <= credit_t'(Depth);
      end else begin
        // a received message is freed at once and its credit becomes owed
        out_owed_q[s] <= out_owed_q[s] + credit_t'(out_valid && (out_fields.slot == s))
                         - credit_t'(out_release[s]);
      end
    end
  end

  // ==========================================================================
  // Scoreboards per channel
  // ==========================================================================

  seq_t got_local_q   [S];
  seq_t got_pass_q    [S];
  seq_t got_ctl_q     [S];
  seq_t got_own_ref_q [S];
  seq_t got_own_ctl_q [S];
  logic [4:0] drain_q;

  logic out_pass;
  logic out_own_ref;
  logic out_own_ctl;
  assign out_pass    = out_valid && (out_fields.mtype == MsgRef) && (out_fields.src == Up);
  assign out_own_ref = out_valid && (out_fields.mtype == MsgRef) && (out_fields.src == Self);
  assign out_own_ctl = out_valid && (out_fields.mtype != MsgRef) && (out_fields.mtype != MsgAbort);

  // The sender's credits of each channel in the cycle of its decision: the
  // depth less the owed credits and the message still in the output flop.
  credit_t credit_prev_q [S];
  logic [3:0] abort_age_q [S];
  logic abort_seen_q [S];
  logic abort_head_q [S];
  logic ctl_in_abort [S];
  ring_msg_fields_t ctl_in_fields [S];

  for (genvar s = 0; s < S; s++) begin : g_score
    assign ctl_in_fields[s] = ring_msg_fields_t'(ctl_in_msg[s]);
    assign ctl_in_abort[s]  = ctl_in_valid[s] && (ctl_in_fields[s].mtype == MsgAbort);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_prev_q[s] <= '0;
        abort_age_q[s]   <= '0;
        abort_seen_q[s]  <= 1'b0;
        abort_head_q[s]  <= 1'b0;
        got_local_q[s]   <= '0;
        got_pass_q[s]    <= '0;
        got_ctl_q[s]     <= '0;
        got_own_ref_q[s] <= '0;
        got_own_ctl_q[s] <= '0;
      end else begin
        credit_prev_q[s] <= credit_t'(Depth) - out_owed_q[s]
                            - credit_t'(out_valid && (out_fields.slot == s));
        if (abort_in[s]) abort_seen_q[s] <= 1'b1;
        if (abort_seen_q[s] && (abort_age_q[s] != 4'hF)) abort_age_q[s] <= abort_age_q[s] + 4'd1;
        if (ctl_in_abort[s]) abort_head_q[s] <= 1'b1;
        if (local_valid && local_ready && (local_slot == s)) got_local_q[s] <= got_local_q[s] + 1'b1;
        if (out_pass && (out_fields.slot == s)) got_pass_q[s] <= got_pass_q[s] + seq_t'(1);
        if (ctl_in_valid[s] && !ctl_in_abort[s]) got_ctl_q[s] <= got_ctl_q[s] + seq_t'(1);
        if (out_own_ref && (out_fields.slot == s)) got_own_ref_q[s] <= got_own_ref_q[s] + 1'b1;
        if (out_own_ctl && (out_fields.slot == s)) got_own_ctl_q[s] <= got_own_ctl_q[s] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drain_q <= '0;
    else if (stop_q && (drain_q != 5'(Drain))) drain_q <= drain_q + 5'd1;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (past_valid && rst_ni) begin
      // credit rule of every kind in its own channel: ABORT one, passing REF
      // two, others three
      if (out_valid) begin
        assert (credit_prev_q[out_fields.slot] >= credit_t'(1));
        if (out_fields.mtype != MsgAbort) assert (credit_prev_q[out_fields.slot] >= credit_t'(2));
        if ((out_fields.mtype != MsgAbort) && !out_pass) begin
          assert (credit_prev_q[out_fields.slot] >= credit_t'(3));
        end
      end
    end
  end

`ifdef CHECK_ABORT
  // An ABORT that arrives starts its slot's abort by the third cycle, and
  // then reaches that slot's detector within one cycle an entry whatever the
  // mark-bit unit or the other channel takes. The age counts from the cycle
  // after the arrival.
  always_ff @(posedge clk_i) begin
    if (past_valid && rst_ni) begin
      for (int s = 0; s < S; s++) begin
        if (abort_seen_q[s] && (abort_age_q[s] >= 4'(AbortBy - 1))) assert (job_abort_q[s]);
        if (abort_seen_q[s] && (abort_age_q[s] >= 4'(HeadBy))) assert (abort_head_q[s]);
        if (job_abort_q[s] && local_valid) assert (local_slot != s);
      end
    end
  end
`else
  always_ff @(posedge clk_i) begin
    if (past_valid && rst_ni) begin
      // per-channel order, nothing doubled
      if (local_valid) assert (local_granule[SeqBits-1:0] == got_local_q[local_slot]);
      if (out_pass) begin
        assert (out_fields.body[SeqBits-1:0] == got_pass_q[out_fields.slot]);
        assert (out_fields.dst == Far);
      end
      for (int s = 0; s < S; s++) begin
        if (ctl_in_valid[s]) begin
          assert (ctl_in_fields[s].slot == s);
          assert (ctl_in_msg[s][SeqBits-1:0] == got_ctl_q[s]);
        end
      end
      if (out_own_ref) begin
        assert (out_fields.body[SeqBits-1:0] == got_own_ref_q[out_fields.slot]);
        assert (out_fields.dst == out_fields.body[OwnerBit+:InstWidth]);
      end
      if (out_own_ctl) assert (out_fields.body[SeqBits-1:0] == got_own_ctl_q[out_fields.slot]);

      // credits: the sender's count and the receiver's buffer stay in range
      // per channel; more owed than the depth means a send without a credit
      for (int s = 0; s < S; s++) begin
        assert (in_credits_q[s] <= credit_t'(Depth));
        assert (out_owed_q[s] <= credit_t'(Depth));
      end

      // once injection stops, every message comes out within the bound
      if (drain_q == 5'(Drain)) begin
        for (int s = 0; s < S; s++) begin
          assert (got_local_q[s] == in_seq_q[s][KindLocal]);
          assert (got_pass_q[s] == in_seq_q[s][KindPass]);
          assert (got_ctl_q[s] == in_seq_q[s][2]);
          assert (got_own_ref_q[s] == own_ref_seq_q[s]);
          assert (got_own_ctl_q[s] == own_ctl_seq_q[s]);
          assert (in_credits_q[s] == credit_t'(Depth));
        end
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
