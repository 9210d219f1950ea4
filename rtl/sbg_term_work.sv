// ============================================================================
// sbg_term_work.sv : pipelined work counter with registered zero flag
// ============================================================================

module sbg_term_work
  import sbg_pkg::*;
#(
    parameter sbg_cfg_t Cfg = SbgDefaultCfg
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,
    input  work_delta_t filter_inc_i,
    input  work_delta_t filter_dec_i,
    input  work_delta_t ring_inc_i,
    input  work_delta_t mark_dec_i,
    input  work_delta_t scan_inc_i,
    input  work_delta_t scan_dec_i,
    input  work_delta_t live_dec_i,
    output logic        zero_o
);

  localparam int unsigned CountWidth = Cfg.WorkWidth;
  localparam int unsigned NumInc = 3;
  localparam int unsigned NumDec = 4;
  localparam int unsigned SumWidth = 4;
  localparam int unsigned DeltaWidth = SumWidth + 1;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [SumWidth-1:0] sum_t;
  typedef logic signed [DeltaWidth-1:0] delta_t;

  work_delta_t [NumInc-1:0] inc_q;
  work_delta_t [NumDec-1:0] dec_q;
  sum_t                     inc_sum;
  sum_t                     dec_sum;
  delta_t                   delta_q;
  count_t                   count_q;
  logic                     zero_q;

  // --------------------------------------------------------------------------
  // Stage 1: event registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
      dec_q <= '0;
    end else if (clear_i) begin
      inc_q <= '0;
      dec_q <= '0;
    end else begin
      inc_q <= {scan_inc_i, ring_inc_i, filter_inc_i};
      dec_q <= {live_dec_i, scan_dec_i, mark_dec_i, filter_dec_i};
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: net delta
  // --------------------------------------------------------------------------

  always_comb begin
    inc_sum = '0;
    dec_sum = '0;
    for (int unsigned i = 0; i < NumInc; i++) begin
      inc_sum = inc_sum + sum_t'(inc_q[i]);
    end
    for (int unsigned i = 0; i < NumDec; i++) begin
      dec_sum = dec_sum + sum_t'(dec_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_q <= '0;
    end else if (clear_i) begin
      delta_q <= '0;
    end else begin
      delta_q <= delta_t'({1'b0, inc_sum}) - delta_t'({1'b0, dec_sum});
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: count, stage 4: zero flag
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      zero_q  <= 1'b1;
    end else if (clear_i) begin
      count_q <= '0;
      zero_q  <= 1'b1;
    end else begin
      count_q <= count_q + count_t'(signed'(delta_q));
      zero_q  <= count_q == '0;
    end
  end

  assign zero_o = zero_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // children are counted before their parent retires
  assert property (@(posedge clk_i) disable iff (!rst_ni) !count_q[CountWidth-1])
  else $error("work count below zero");
`endif

endmodule
