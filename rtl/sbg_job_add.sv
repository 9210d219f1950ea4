// ============================================================================
// sbg_job_add.sv : two-cycle adder for operands that hold still
// ============================================================================

module sbg_job_add #(
    parameter int unsigned Width     = 48,
    parameter int unsigned LowWidth  = Width / 2,
    parameter bit          HighFlops = 1'b1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic             carry_i,
    output logic [  Width:0] sum_o
);

  localparam int unsigned HighWidth = Width - LowWidth;

  // The operands are not staged. The high half is added a cycle after the
  // low half from the same inputs, so the sum is right two cycles after the
  // last change of a_i, b_i or carry_i, and may be torn in between.
  logic [LowWidth-1:0] low_q;
  logic                carry_q;
  logic [ HighWidth:0] high;

  // --------------------------------------------------------------------------
  // Low half
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q   <= '0;
      carry_q <= 1'b0;
    end else begin
      {carry_q, low_q} <= {1'b0, a_i[LowWidth-1:0]} + {1'b0, b_i[LowWidth-1:0]}
                          + (LowWidth + 1)'(carry_i);
    end
  end

  // --------------------------------------------------------------------------
  // High half
  // --------------------------------------------------------------------------

  assign high = {1'b0, a_i[Width-1:LowWidth]} + {1'b0, b_i[Width-1:LowWidth]}
                + (HighWidth + 1)'(carry_q);

  // Without high flops the high half is combinational. That is meant for a
  // b_i whose high half is zero, where it is only an increment of a_i.
  if (HighFlops) begin : g_high_flops

    logic [HighWidth:0] high_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        high_q <= '0;
      end else begin
        high_q <= high;
      end
    end

    assign sum_o = {high_q, low_q};

  end else begin : g_high_open

    assign sum_o = {high, low_q};

  end

endmodule
