// ============================================================================
// sbg_job_add.sv : two-stage pipelined wide adder
// ============================================================================

module sbg_job_add #(
    parameter int unsigned Width    = 48,
    parameter int unsigned LowWidth = Width / 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    output logic [  Width:0] sum_o
);

  localparam int unsigned HighWidth = Width - LowWidth;

  logic [   LowWidth:0] low_sum_q;
  logic [HighWidth-1:0] a_high_q;
  logic [HighWidth-1:0] b_high_q;
  logic [      Width:0] sum_q;

  // --------------------------------------------------------------------------
  // Low half and carry
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_sum_q <= '0;
      a_high_q  <= '0;
      b_high_q  <= '0;
    end else begin
      low_sum_q <= {1'b0, a_i[LowWidth-1:0]} + {1'b0, b_i[LowWidth-1:0]};
      a_high_q  <= a_i[Width-1:LowWidth];
      b_high_q  <= b_i[Width-1:LowWidth];
    end
  end

  // --------------------------------------------------------------------------
  // High half
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else begin
      sum_q[LowWidth-1:0] <= low_sum_q[LowWidth-1:0];
      sum_q[Width:LowWidth] <= {1'b0, a_high_q} + {1'b0, b_high_q}
                               + {{HighWidth{1'b0}}, low_sum_q[LowWidth]};
    end
  end

  assign sum_o = sum_q;

endmodule
