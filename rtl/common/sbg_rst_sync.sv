// ============================================================================
// sbg_rst_sync.sv : reset release and link reset synchronizers
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the link reset samples the raw reset by design
module sbg_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic rst_link_no
);

  logic [1:0] core_q;
  logic [1:0] link_q;

  // --------------------------------------------------------------------------
  // Core reset
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_q <= '0;
    end else begin
      core_q <= {core_q[0], 1'b1};
    end
  end

  assign rst_no = core_q[1];

  // --------------------------------------------------------------------------
  // Link reset
  // --------------------------------------------------------------------------

  // Both edges are synchronous so that a neighbour never samples ring output
  // flops while they are being cleared. The clock runs throughout reset.
  always_ff @(posedge clk_i) begin
    link_q <= {link_q[0], rst_ni};
  end

  assign rst_link_no = link_q[1];

endmodule
/* verilator lint_on SYNCASYNCNET */
