// ============================================================================
// fv_rst_sync_tap.sv : reset synchronizer with its catch flop brought out
// ============================================================================

module fv_rst_sync_tap (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic port_en_o,
    output logic catch_o
);

  sbg_rst_sync u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rst_no    (rst_no),
      .port_en_o(port_en_o)
  );

  // The harness on the global clock is read by the Verilog front end, which
  // takes no hierarchical names, so the second catch flop leaves here.
  assign catch_o = u_dut.catch_q[1];

endmodule
