// ============================================================================
// fv_rst_sync.sv : reset synchronizer against a free reset and clock
// ============================================================================

module fv_rst_sync (
    input logic clk_i,
    input logic rst_ni
);

  logic rst_no;

  sbg_rst_sync u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no)
  );

  // --------------------------------------------------------------------------
  // Global steps
  // --------------------------------------------------------------------------

  logic past_valid = 1'b0;
  logic clk_q = 1'b0;
  logic held_q = 1'b0;
  logic rst_no_q = 1'b0;
  logic rise;

  always @($global_clock) begin
    past_valid <= 1'b1;
    clk_q      <= clk_i;
    held_q     <= past_valid && (clk_i == clk_q);
    rst_no_q   <= rst_no;
  end

  assign rise = past_valid && !clk_q && clk_i;

  // each clock level lasts one or two steps
  always @* begin
    if (past_valid && held_q) begin
      assume (clk_i != clk_q);
    end
  end

  // --------------------------------------------------------------------------
  // Rising edges since a low step of rst_ni
  // --------------------------------------------------------------------------

  // Bit k is set while some step with rst_ni low has exactly k rising edges
  // after it, counting the current step but not the low step itself.
  logic [2:0] low_q = 3'b000;
  logic [2:0] low;

  assign low[0] = !rst_ni || (!rise && low_q[0]);
  assign low[1] = rise ? low_q[0] : low_q[1];
  assign low[2] = rise ? low_q[1] : low_q[2];

  always @($global_clock) begin
    low_q <= low;
  end

  // --------------------------------------------------------------------------
  // Release history
  // --------------------------------------------------------------------------

  // high: rst_ni high at every step since the last rising edge, that edge
  // included. cycle_ok: at the last rising edge, the whole cycle before it
  // was high in the same way. The synchronizer flops start unknown, so a
  // release is judged only after two edges.
  logic       high_q = 1'b0;
  logic       cycle_ok_q = 1'b0;
  logic [1:0] edges_q = 2'd0;
  logic       high;

  assign high = rise ? rst_ni : (high_q && rst_ni);

  always @($global_clock) begin
    high_q <= high;
    if (rise) begin
      cycle_ok_q <= high_q;
      if (edges_q != 2'd2) begin
        edges_q <= edges_q + 2'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always @* begin
    if (past_valid) begin
      // changes only in the step of a rising edge
      if (rst_no != rst_no_q) begin
        assert (rise);
      end

      // low from the second rising edge after any low step to the third
      if (low[2]) begin
        assert (!rst_no);
      end

      // released at the third edge of a clean high cycle
      if (rst_no && !rst_no_q && (edges_q == 2'd2)) begin
        assert (cycle_ok_q);
      end
    end
  end

endmodule
