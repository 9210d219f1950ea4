// ============================================================================
// sbg_mem_guard.sv : three-stage address range check
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_mem_guard
  import sbg_pkg::*;
#(
    parameter logic [NumRanges-1:0] ClassMask = '1
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  mem_range_t [NumSlots-1:0][NumRanges-1:0] ranges_i,
    input  logic                                     select_i,
    input  slot_t                                    slot_i,
    input  mem_range_e                               rng_i,
    input  logic                                     load_i,
    input  addr_t                                    addr_i,
    input  logic                                     line_i,
    output logic                                     ok_o
);
  /* verilator lint_on SYNCASYNCNET */

  localparam int unsigned SplitBit = 24;
  localparam int unsigned BeatLsb = 5;

  typedef logic [AddrWidth-1:BeatLsb] base_beat_t;
  typedef logic [AddrWidth:BeatLsb] limit_beat_t;

  // --------------------------------------------------------------------------
  // Stage 1: range of the slot and class
  // --------------------------------------------------------------------------

  // The range is registered before any compare, so the slot and class
  // multiplexers stay off the compare path. A class outside the mask or past
  // the last range selects an empty range and a clear known flag.
  //
  // A request that passes the shape check starts on a beat and ends on the
  // last byte of a beat. The offset bits of the limit then never decide the
  // compare, and those of the base only as a flag that they are not zero.
  base_beat_t  base_q;
  logic        base_offset_q;
  limit_beat_t limit_q;
  logic        known_q;

  always_ff @(posedge clk_i) begin
    if (select_i) begin
      base_q        <= '0;
      base_offset_q <= 1'b0;
      limit_q       <= '0;
      known_q       <= 1'b0;
      for (int r = 0; r < NumRanges; r++) begin
        if (ClassMask[r] && (rng_i == mem_range_e'(r))) begin
          base_q        <= ranges_i[slot_i][r].base[AddrWidth-1:BeatLsb];
          base_offset_q <= ranges_i[slot_i][r].base[BeatLsb-1:0] != '0;
          limit_q       <= ranges_i[slot_i][r].limit[AddrWidth:BeatLsb];
          known_q       <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: halves compared
  // --------------------------------------------------------------------------

  // The last byte is the address with its offset bits set, which avoids an
  // add before the limit compare. A misaligned request fails the check.
  addr_t last_byte;
  logic  shape_ok;

  always_comb begin
    shape_ok       = known_q && (addr_i[4:0] == '0) && !(line_i && addr_i[5]);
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
      shape_ok_q      <= shape_ok;
      base_high_lt_q  <= base_q[AddrWidth-1:SplitBit] < addr_i[AddrWidth-1:SplitBit];
      base_high_eq_q  <= base_q[AddrWidth-1:SplitBit] == addr_i[AddrWidth-1:SplitBit];
      base_low_le_q   <= {base_q[SplitBit-1:BeatLsb], base_offset_q} <=
                         {addr_i[SplitBit-1:BeatLsb], 1'b0};
      limit_high_gt_q <= limit_q[AddrWidth:SplitBit] > {1'b0, last_byte[AddrWidth-1:SplitBit]};
      limit_high_eq_q <= limit_q[AddrWidth:SplitBit] == {1'b0, last_byte[AddrWidth-1:SplitBit]};
      limit_low_gt_q  <= limit_q[SplitBit-1:BeatLsb] > last_byte[SplitBit-1:BeatLsb];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: result
  // --------------------------------------------------------------------------

  assign ok_o = shape_ok_q &&
                (base_high_lt_q || (base_high_eq_q && base_low_le_q)) &&
                (limit_high_gt_q || (limit_high_eq_q && limit_low_gt_q));

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  slot_t      check_slot_q;
  mem_range_e check_rng_q;
  logic       check_valid_q;
  logic       check_ok_q;
  mem_range_t check_range;

  always_ff @(posedge clk_i) begin
    if (select_i) begin
      check_slot_q <= slot_i;
      check_rng_q  <= rng_i;
    end
  end

  always_comb begin
    check_range = '0;
    for (int r = 0; r < NumRanges; r++) begin
      if (check_rng_q == mem_range_e'(r)) begin
        check_range = ranges_i[check_slot_q][r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_ok_q    <= 1'b0;
    end else if (load_i) begin
      check_valid_q <= 1'b1;
      check_ok_q    <= (check_rng_q < mem_range_e'(NumRanges)) && ClassMask[check_rng_q] &&
                       (addr_i[4:0] == '0) && !(line_i && addr_i[5]) &&
                       ({1'b0, check_range.base} <= {1'b0, addr_i}) &&
                       ({1'b0, last_byte} < check_range.limit);
    end
  end

  // The request's own slot and class select the range it is held to.
  a_matches_full_compare :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_valid_q |-> (ok_o == check_ok_q));
`endif

endmodule
