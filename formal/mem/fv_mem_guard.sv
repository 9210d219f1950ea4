// ============================================================================
// fv_mem_guard.sv : formal harness of the range check pipeline
// ============================================================================

module fv_mem_guard
  import sbg_pkg::*;
#(
    parameter logic [NumRanges-1:0] ClassMask = '1
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input mem_range_t [NumSlots-1:0][NumRanges-1:0] ranges_i,
    input logic                                     select_i,
    input slot_t                                    slot_i,
    input mem_range_e                               rng_i,
    input logic                                     load_i,
    input addr_t                                    addr_i,
    input logic                                     line_i
);

  logic ok;

  sbg_mem_guard #(
      .ClassMask(ClassMask)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ranges_i(ranges_i),
      .select_i(select_i),
      .slot_i  (slot_i),
      .rng_i   (rng_i),
      .load_i  (load_i),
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
  mem_range_t [NumSlots-1:0][NumRanges-1:0] ranges_q;

  always_ff @(posedge clk_i) begin
    ranges_q <= ranges_i;
  end

  always_comb begin
    if (past_valid) begin
      assume (ranges_i == ranges_q);
    end
  end

  // The compare stage takes the slot and class of the last select before it.
  slot_t      select_slot_q;
  mem_range_e select_rng_q;
  slot_t      slot_q;
  mem_range_e rng_q;
  addr_t      addr_q;
  logic       line_q;
  logic       selected_q;
  logic       loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      selected_q <= 1'b0;
      loaded_q   <= 1'b0;
    end else begin
      if (select_i) begin
        selected_q <= 1'b1;
      end
      if (load_i) begin
        loaded_q <= selected_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_i) begin
      select_slot_q <= slot_i;
      select_rng_q  <= rng_i;
    end
    if (load_i) begin
      slot_q <= select_slot_q;
      rng_q  <= select_rng_q;
      addr_q <= addr_i;
      line_q <= line_i;
    end
  end

  // Property 1a: the three-stage check equals base <= addr and
  // addr + size <= limit of the slot's range for the class, for an aligned
  // request of a class in the mask.
  logic [AddrWidth:0] end_q;
  logic               expect_ok;

  always_comb begin
    end_q = {1'b0, addr_q} + (line_q ? 49'd64 : 49'd32);
    expect_ok = (rng_q < mem_range_e'(NumRanges)) && ClassMask[rng_q] && (addr_q[4:0] == '0) &&
                !(line_q && addr_q[5]) && (ranges_q[slot_q][rng_q].base <= addr_q) &&
                (end_q <= ranges_q[slot_q][rng_q].limit);
  end

  // The selected range is the one of the last select, which makes the check
  // above inductive.
  mem_range_t select_range;

  assign select_range = ranges_q[select_slot_q][select_rng_q];

  a_guard_select :
  assert property (@(posedge clk_i) !(past_valid && rst_ni && selected_q) ||
                   ((u_dut.known_q == ((select_rng_q < mem_range_e'(NumRanges)) &&
                                       ClassMask[select_rng_q])) &&
                    (!u_dut.known_q || ((u_dut.base_q == select_range.base[AddrWidth-1:5]) &&
                                        (u_dut.base_offset_q == (select_range.base[4:0] != '0)) &&
                                        (u_dut.limit_q == select_range.limit[AddrWidth:5])))));

  a_guard_loaded_selected :
  assert property (@(posedge clk_i) !(past_valid && rst_ni && loaded_q) || selected_q);

  a_guard_full_compare :
  assert property (@(posedge clk_i) !(past_valid && rst_ni && loaded_q) || (ok == expect_ok));

endmodule
