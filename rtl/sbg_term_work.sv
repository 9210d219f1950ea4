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
  localparam int unsigned IncWidth = 3;
  localparam int unsigned DecWidth = 4;
  localparam int unsigned DeltaWidth = DecWidth + 1;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [IncWidth-1:0] inc_t;
  typedef logic [DecWidth-1:0] dec_t;
  typedef logic signed [DeltaWidth-1:0] delta_t;

  inc_t   inc_sum;
  dec_t   dec_sum;
  inc_t   inc_q;
  dec_t   dec_q;
  delta_t delta_q;
  count_t count_q;
  logic   zero_q;

  // --------------------------------------------------------------------------
  // Stage 1: sums of the events
  // --------------------------------------------------------------------------

  // The filter and ring increments are single events, so the increment sum
  // fits in three bits (0 to 5) and the decrement sum in four (0 to 10).
  // Registering the sums rather than the events keeps no register that
  // only copies a unit's own valid flop.
  assign inc_sum = inc_t'(filter_inc_i[0]) + inc_t'(ring_inc_i[0]) + inc_t'(scan_inc_i);
  assign dec_sum = dec_t'(filter_dec_i) + dec_t'(mark_dec_i[0]) + dec_t'(scan_dec_i)
                   + dec_t'(live_dec_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
      dec_q <= '0;
    end else if (clear_i) begin
      inc_q <= '0;
      dec_q <= '0;
    end else begin
      inc_q <= inc_sum;
      dec_q <= dec_sum;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: net delta
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_q <= '0;
    end else if (clear_i) begin
      delta_q <= '0;
    end else begin
      delta_q <= delta_t'({2'b0, inc_q}) - delta_t'({1'b0, dec_q});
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

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (filter_inc_i[1] || ring_inc_i[1] || mark_dec_i[1]) == 1'b0)
  else $error("more than one filter, ring or mark-bit event in a cycle");
`endif

endmodule
