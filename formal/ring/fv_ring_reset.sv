// ============================================================================
// fv_ring_reset.sv : two ring ports on a loop with free resets
// ============================================================================

module fv_ring_reset
  import sbg_pkg::*;
(
    input logic            clk_i,
    input logic [1:0]      rst_ni,
    input logic [1:0][1:0] ctl_start_i,
    input logic            stop_i
);

  // --------------------------------------------------------------------------
  // Small configuration
  // --------------------------------------------------------------------------

  localparam int unsigned N = 2;
  localparam int unsigned S = NumSlots;
  localparam int unsigned Depth = 3;
  localparam int unsigned StopBy = 8;
  localparam int unsigned Settle = 12;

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

  // --------------------------------------------------------------------------
  // Both ports in reset in the first cycle, then free
  // --------------------------------------------------------------------------

  logic past_valid = 1'b0;
  logic past_two = 1'b0;
  always_ff @(posedge clk_i) past_valid <= 1'b1;
  always_ff @(posedge clk_i) past_two <= past_valid;
  always_comb if (!past_valid) assume (rst_ni == '0);

  // own traffic stops within the first cycles to keep the bound short
  logic       stop_q;
  logic [3:0] age_q;
  logic [4:0] quiet_q;

  always_ff @(posedge clk_i) begin
    if (!past_valid) begin
      stop_q <= 1'b0;
      age_q  <= '0;
    end else begin
      if (stop_i) stop_q <= 1'b1;
      if (age_q != 4'(StopBy)) age_q <= age_q + 4'd1;
    end
  end
  always_comb if (age_q == 4'(StopBy)) assume (stop_i || stop_q);

  // cycles since the last reset of either port, counted once traffic stops
  always_ff @(posedge clk_i) begin
    if (!past_valid || (rst_ni != '1) || !stop_q) begin
      quiet_q <= '0;
    end else if (quiet_q != 5'(Settle)) begin
      quiet_q <= quiet_q + 5'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Ports: port k drives port k+1
  // --------------------------------------------------------------------------

  logic              valid       [N];
  ring_msg_t         msg         [N];
  logic              up          [N];
  logic      [S-1:0] credit      [N];
  logic              link_up     [N];
  logic      [S-1:0] ctl_pending [N];
  logic      [S-1:0] ctl_ready   [N];
  ring_msg_t [S-1:0] ctl_msg     [N];
  logic      [S-1:0] ctl_in_valid[N];
  job_ctx_t  [S-1:0] ctx;

  always_comb begin
    for (int s = 0; s < S; s++) begin
      ctx[s]     = '0;
      ctx[s].tag = Tag;
    end
  end

  for (genvar k = 0; k < N; k++) begin : g_port
    localparam int unsigned Prev = (k + N - 1) % N;
    localparam int unsigned Next = (k + 1) % N;

    sbg_ring #(
        .Cfg(FvCfg)
    ) u_ring (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni[k]),
        .instance_id_i     (inst_t'(k)),
        .ctx_i             (ctx),
        .job_active_i      ('1),
        .job_abort_i       ('0),
        .ref_go_i          ('1),
        .ring_in_valid_i   (valid[Prev]),
        .ring_in_msg_i     (msg[Prev]),
        .ring_in_up_i      (up[Prev]),
        .ring_in_credit_o  (credit[k]),
        .ring_in_link_up_o (link_up[k]),
        .ring_out_valid_o  (valid[k]),
        .ring_out_msg_o    (msg[k]),
        .ring_out_up_o     (up[k]),
        .ring_out_credit_i (credit[Next]),
        .ring_out_link_up_i(link_up[Next]),
        .ref_valid_i       (1'b0),
        .ref_slot_i        ('0),
        .ref_dst_i         (inst_t'(Next)),
        .ref_granule_i     ('0),
        .ref_ready_o       (),
        .local_valid_o     (),
        .local_slot_o      (),
        .local_granule_o   (),
        .local_ready_i     (1'b1),
        .ctl_out_valid_i   (ctl_pending[k]),
        .ctl_out_msg_i     (ctl_msg[k]),
        .ctl_out_ready_o   (ctl_ready[k]),
        .abort_out_valid_i ('0),
        .abort_out_origin_i('0),
        .abort_out_tag_i   ('0),
        .abort_out_ready_o (),
        .abort_entry_o     (),
        .abort_entry_tag_o (),
        .abort_held_o      (),
        .links_up_o        (),
        .ctl_in_valid_o    (ctl_in_valid[k]),
        .ctl_in_msg_o      (),
        .ref_sent_o        (),
        .ref_recv_o        (),
        .egress_empty_o    (),
        .egress_quiet_o    (),
        .work_inc_o        ()
    );

    // own TOKENs of both slots, held until taken, cleared with the port
    always_ff @(posedge clk_i or negedge rst_ni[k]) begin
      if (!rst_ni[k]) begin
        ctl_pending[k] <= '0;
      end else begin
        for (int s = 0; s < S; s++) begin
          if (!ctl_pending[k][s] || ctl_ready[k][s]) begin
            ctl_pending[k][s] <= ctl_start_i[k][s] && !stop_q;
          end
        end
      end
    end

    always_comb begin
      for (int s = 0; s < S; s++) begin
        ring_msg_fields_t m;
        m             = '0;
        m.mtype       = MsgToken;
        m.src         = inst_t'(k);
        m.tag         = Tag;
        m.slot        = slot_t'(s);
        ctl_msg[k][s] = ring_msg_t'(m);
      end
    end

    // ------------------------------------------------------------------------
    // Properties of the link that port k drives
    // ------------------------------------------------------------------------

    always_ff @(posedge clk_i) begin
      if (past_valid) begin
        // The link flops reset at the edge that samples the reset, so every
        // link output is low in each cycle after a cycle of reset, while in
        // the first cycle of a reset they still hold what the port decided
        // out of reset.
        if (!$past(rst_ni[k])) begin
          assert (!valid[k] && !up[k] && !link_up[k] && (credit[k] == '0));
        end else begin
          assert (up[k]);
          assert (link_up[k] == $past(up[k] && up[Prev]));
        end

        // a message leaves only from a send decided out of reset
        if (valid[k]) assert ($past(rst_ni[k]));

        // both links up again with full credits, and the own traffic sent
        if ((quiet_q == 5'(Settle)) && (rst_ni == '1)) begin
          assert (link_up[k] && up[k]);
          for (int s = 0; s < S; s++) begin
            assert (int'(u_ring.credit_q[s]) == Depth);
          end
          assert (ctl_pending[k] == '0);
        end
      end

      // the neighbours see the reset one cycle later: the next port's
      // link-up is low two cycles after a cycle of reset, and the previous
      // port's credits are cleared then
      if (past_two && !$past(rst_ni[k], 2)) begin
        assert (!link_up[Next]);
        assert (g_port[Prev].u_ring.credit_q == '0);
      end
    end
  end

endmodule
