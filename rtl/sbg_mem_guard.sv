// ============================================================================
// sbg_mem_guard.sv : two-stage address range check
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_mem_guard
  import sbg_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  mem_range_t [NumRanges-1:0] ranges_i,
    input  logic                       load_i,
    input  mem_range_e                 rng_i,
    input  addr_t                      addr_i,
    input  logic                       line_i,
    output logic                       ok_o
);
  /* verilator lint_on SYNCASYNCNET */

  localparam int unsigned SplitBit = 24;
  localparam int unsigned HighWidth = AddrWidth - SplitBit;
  localparam int unsigned ClassCodes = 2 ** $bits(mem_range_e);

  typedef logic [SplitBit-1:0] low_t;
  typedef logic [HighWidth-1:0] high_t;
  typedef logic [HighWidth:0] limit_high_t;

  mem_range_t [ClassCodes-1:0] range_table;
  mem_range_t                  range;
  addr_t                       last_byte;
  logic                        shape_ok;

  // --------------------------------------------------------------------------
  // Stage 1: halves compared
  // --------------------------------------------------------------------------

  // Every code of the class field has a table entry, so the lookup never
  // leaves the table. The codes past the last range hold an empty range.
  always_comb begin
    range_table = '0;
    for (int r = 0; r < NumRanges; r++) begin
      range_table[r] = ranges_i[r];
    end
  end

  // The last byte is the address with its offset bits set, which avoids an
  // add before the limit compare. A misaligned request fails the check.
  always_comb begin
    range    = '0;
    shape_ok = (rng_i < mem_range_e'(NumRanges)) && (addr_i[4:0] == '0) && !(line_i && addr_i[5]);
    if (shape_ok) begin
      range = range_table[rng_i];
    end
    last_byte      = addr_i;
    last_byte[4:0] = '1;
    if (line_i) begin
      last_byte[5] = 1'b1;
    end
  end

  logic shape_ok_q;
  logic base_high_lt_q;
  logic base_high_eq_q;
  logic base_low_le_q;
  logic limit_high_gt_q;
  logic limit_high_eq_q;
  logic limit_low_gt_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      shape_ok_q <= shape_ok;
      base_high_lt_q <= high_t'(range.base >> SplitBit) < high_t'(addr_i >> SplitBit);
      base_high_eq_q <= high_t'(range.base >> SplitBit) == high_t'(addr_i >> SplitBit);
      base_low_le_q <= low_t'(range.base) <= low_t'(addr_i);
      limit_high_gt_q <= limit_high_t'(range.limit >> SplitBit) >
                         limit_high_t'(last_byte >> SplitBit);
      limit_high_eq_q <= limit_high_t'(range.limit >> SplitBit) ==
                         limit_high_t'(last_byte >> SplitBit);
      limit_low_gt_q <= low_t'(range.limit) > low_t'(last_byte);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: result
  // --------------------------------------------------------------------------

  assign ok_o = shape_ok_q &&
                (base_high_lt_q || (base_high_eq_q && base_low_le_q)) &&
                (limit_high_gt_q || (limit_high_eq_q && limit_low_gt_q));

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic check_valid_q;
  logic check_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_ok_q    <= 1'b0;
    end else if (load_i) begin
      check_valid_q <= 1'b1;
      check_ok_q    <= shape_ok &&
                       ({1'b0, range.base} <= {1'b0, addr_i}) &&
                       ({1'b0, last_byte} < range.limit);
    end
  end

  a_matches_full_compare :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_valid_q |-> (ok_o == check_ok_q));
`endif

endmodule
