// ============================================================================
// sbg_rr_arb.sv : round-robin arbiter with one-hot grant
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_rr_arb #(
    parameter int unsigned N = 2
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    input  logic         ack_i,
    output logic [N-1:0] gnt_o
);
  /* verilator lint_on SYNCASYNCNET */

  // A set bit marks a requester at or after the next turn. The last
  // requester is always at or after it, so its bit is a constant and only
  // the others are stored. With one requester no flop is left.
  logic [N-1:0] priority_mask;
  logic [N-1:0] priority_d;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  assign masked_req = req_i & priority_mask;

  // --------------------------------------------------------------------------
  // Lowest set bit, masked and unmasked
  // --------------------------------------------------------------------------

  always_comb begin
    masked_gnt = '0;
    plain_gnt  = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked_req[i]) begin
        masked_gnt    = '0;
        masked_gnt[i] = 1'b1;
      end
      if (req_i[i]) begin
        plain_gnt    = '0;
        plain_gnt[i] = 1'b1;
      end
    end
  end

  assign gnt_o = (masked_req != '0) ? masked_gnt : plain_gnt;

  // --------------------------------------------------------------------------
  // Pointer update
  // --------------------------------------------------------------------------

  always_comb begin
    priority_d = '0;
    for (int i = 1; i < N; i++) begin
      priority_d[i] = priority_d[i-1] | gnt_o[i-1];
    end
    if (priority_d == '0) begin
      priority_d = '1;
    end
  end

  if (N > 1) begin : g_pointer
    logic [N-2:0] priority_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        priority_q <= '1;
      end else if (ack_i && (req_i != '0)) begin
        priority_q <= priority_d[N-2:0];
      end
    end

    assign priority_mask = {1'b1, priority_q};
  end else begin : g_single
    assign priority_mask = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);

  a_grant_when_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (gnt_o != '0));

  a_last_at_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) priority_d[N-1]);
`endif

endmodule
