// ============================================================================
// sbg_bypass.sv : one-entry input register with a registered ready
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_bypass #(
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clear_i,
    input  logic in_valid_i,
    input  T     in_data_i,
    output logic in_ready_o,
    output logic out_valid_o,
    output T     out_data_o,
    input  logic out_ready_i
);
  /* verilator lint_on SYNCASYNCNET */

  // An empty register passes the input straight through, and an input that
  // is not taken at once is held. The input ready is the register being
  // empty, so it is a flop, and the reader may take the input in the cycle
  // it arrives.
  logic full_q;
  T     data_q;

  logic hold;

  assign in_ready_o  = !full_q;
  assign out_valid_o = full_q || in_valid_i;
  assign out_data_o  = full_q ? data_q : in_data_i;

  assign hold        = !full_q && in_valid_i && !out_ready_i && !clear_i;

  // --------------------------------------------------------------------------
  // Occupancy and data
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= 1'b0;
    end else if (clear_i) begin
      full_q <= 1'b0;
    end else if (full_q) begin
      full_q <= !out_ready_i;
    end else begin
      full_q <= hold;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold) data_q <= in_data_i;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ready_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o == !full_q);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (full_q && !out_ready_i && !clear_i) |=> (full_q && $stable(
      data_q
  )));

  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_ready_i |-> out_valid_o);
`endif

endmodule
