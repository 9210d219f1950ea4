// ============================================================================
// fv_mem_guard.sv : formal harness of the range check pipeline
// ============================================================================

module fv_mem_guard
  import sbg_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input mem_range_t [NumRanges-1:0] ranges_i,
    input logic                       load_i,
    input mem_range_e                 rng_i,
    input addr_t                      addr_i,
    input logic                       line_i
);

  logic ok;

  sbg_mem_guard u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ranges_i(ranges_i),
      .load_i  (load_i),
      .rng_i   (rng_i),
      .addr_i  (addr_i),
      .line_i  (line_i),
      .ok_o    (ok)
  );

  logic past_valid = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    if (!past_valid) begin
      assume (!rst_ni);
    end
  end

  // ranges hold while a check is in flight
  mem_range_t [NumRanges-1:0] ranges_q;
  mem_range_e                 rng_q;
  addr_t                      addr_q;
  logic                       line_q;
  logic                       loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else if (load_i) begin
      loaded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    ranges_q <= ranges_i;
    if (load_i) begin
      rng_q  <= rng_i;
      addr_q <= addr_i;
      line_q <= line_i;
    end
  end

  always_comb begin
    if (past_valid) begin
      assume (ranges_i == ranges_q);
    end
  end

  // Property 1a: the two-stage check equals base <= addr and
  // addr + size <= limit for an aligned request of a known class.
  logic [AddrWidth:0] end_q;
  logic               expect_ok;

  always_comb begin
    end_q = {1'b0, addr_q} + (line_q ? 49'd64 : 49'd32);
    expect_ok = (rng_q < mem_range_e'(NumRanges)) && (addr_q[4:0] == '0) &&
                !(line_q && addr_q[5]) && (ranges_q[rng_q].base <= addr_q) &&
                (end_q <= ranges_q[rng_q].limit);
    if (past_valid && rst_ni && loaded_q) begin
      assert (ok == expect_ok);
    end
  end

endmodule
