// ============================================================================
// sbg_job_check.sv : job descriptor check and range ends
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_job_check
  import sbg_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic  [        7:0][63:0] desc_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the area is 64-byte aligned
    input  addr_t                     disc_base_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [       15:0]       disc_blocks_i,
    input  logic                      reserved_ok_i,
    input  logic                      start_i,
    output logic                      done_o,
    output logic                      ok_o,
    output logic  [AddrWidth:0]       heap_end_o,
    output logic  [AddrWidth:0]       bitmap_end_o,
    output logic  [AddrWidth:0]       live_end_o,
    output logic  [AddrWidth:0]       spill_end_o,
    output logic  [AddrWidth:0]       root_end_o,
    output logic  [AddrWidth:0]       disc_end_o
);
  /* verilator lint_on SYNCASYNCNET */

  // --------------------------------------------------------------------------
  // Widths and positions
  // --------------------------------------------------------------------------

  localparam int unsigned BitmapShift = 13;
  localparam int unsigned LiveShift = 24;
  localparam int unsigned BlockShift = 6;
  localparam int unsigned TamsSplit = 20;
  localparam int unsigned RootSpanWidth = 20;
  localparam int unsigned BlocksWidth = 16;
  localparam int unsigned LimitMsb = OffsetWidth - 1;
  localparam int unsigned LineWidth = AddrWidth - BlockShift;
  localparam int unsigned SettleCycles = 3;

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------

  logic    [             63:0] heap_va;
  addr_t                       heap_pa;
  logic                        compressed;
  offset_t                     limit;
  offset_t                     tams;
  addr_t                       bitmap_base;
  addr_t                       live_base;
  addr_t                       spill_base;
  logic    [  BlocksWidth-1:0] spill_blocks;
  addr_t                       root_base;
  logic    [             15:0] root_count;
  logic                        discover;
  logic    [RootSpanWidth-1:0] root_bytes;
  /* verilator lint_off UNUSEDSIGNAL */  // only whole lines are kept
  logic    [RootSpanWidth-1:0] root_span;
  /* verilator lint_on UNUSEDSIGNAL */

  assign heap_va = desc_i[DescWordHeapVa];
  assign heap_pa = desc_i[DescWordHeapPa][AddrWidth-1:0];
  assign compressed = desc_i[DescWordHeapPa][DescFlagCompressed];
  assign limit = desc_i[DescWordLimit][OffsetWidth-1:0];
  assign tams = desc_i[DescWordTams][OffsetWidth-1:0];
  assign bitmap_base = desc_i[DescWordBitmap][AddrWidth-1:0];
  assign live_base = desc_i[DescWordLive][AddrWidth-1:0];
  assign spill_base = desc_i[DescWordSpill][AddrWidth-1:0];
  assign spill_blocks = desc_i[DescWordSpill][63:AddrWidth];
  assign root_base = desc_i[DescWordRoot][AddrWidth-1:0];
  assign root_count = desc_i[DescWordRoot][63:AddrWidth];
  assign discover = desc_i[DescWordHeapPa][DescFlagDiscover];

  // root array span from its first line, rounded up to whole lines
  assign root_bytes = compressed ? {2'b00, root_count, 2'b00} : {1'b0, root_count, 3'b000};
  assign root_span = root_bytes + RootSpanWidth'(root_base[5:0]) + RootSpanWidth'(LineBytes - 1);

  // --------------------------------------------------------------------------
  // Field rules and compare halves
  // --------------------------------------------------------------------------

  logic                              align_ok_q;
  logic                              limit_ok_q;
  logic                              blocks_ok_q;
  logic                              tams_high_lt_q;
  logic                              tams_high_eq_q;
  logic                              tams_low_le_q;
  logic [RootSpanWidth-1:BlockShift] root_lines_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_ok_q     <= 1'b0;
      limit_ok_q     <= 1'b0;
      blocks_ok_q    <= 1'b0;
      tams_high_lt_q <= 1'b0;
      tams_high_eq_q <= 1'b0;
      tams_low_le_q  <= 1'b0;
      root_lines_q   <= '0;
    end else begin
      align_ok_q     <= (heap_va[3:0] == '0) && (heap_pa[5:0] == '0)
                        && (limit[5:0] == '0) && (tams[3:0] == '0)
                        && (bitmap_base[5:0] == '0) && (live_base[5:0] == '0)
                        && (spill_base[5:0] == '0)
                        && (root_base[1:0] == '0) && (compressed || !root_base[2]);
      limit_ok_q <= (limit != '0) && (!limit[LimitMsb] || (limit[LimitMsb-1:0] == '0));
      blocks_ok_q <= (spill_blocks != '0);
      tams_high_lt_q <= tams[LimitMsb:TamsSplit] < limit[LimitMsb:TamsSplit];
      tams_high_eq_q <= tams[LimitMsb:TamsSplit] == limit[LimitMsb:TamsSplit];
      tams_low_le_q <= tams[TamsSplit-1:0] <= limit[TamsSplit-1:0];
      root_lines_q <= root_span[RootSpanWidth-1:BlockShift];
    end
  end

  // --------------------------------------------------------------------------
  // Range ends
  // --------------------------------------------------------------------------

  // Each end has its own adder, which follows the descriptor register. The
  // table and block ends are added in 64-byte units with the rounding as the
  // carry in. Bits 5:0 of those bases pass through, and they are zero in any
  // descriptor that passes. Where the low half spans the added term, the high
  // half is only an increment of the base.
  logic [AddrWidth:0] heap_sum;
  logic [LineWidth:0] bitmap_sum;
  logic [LineWidth:0] live_sum;
  logic [LineWidth:0] spill_sum;
  logic [LineWidth:0] root_sum;
  logic [LineWidth:0] disc_sum;

  sbg_job_add #(
      .Width(AddrWidth)
  ) u_heap_end (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (heap_pa),
      .b_i    (AddrWidth'(limit)),
      .carry_i(1'b0),
      .sum_o  (heap_sum)
  );

  // The host-virtual end passes 2^64 only when bits 63:41 of the base are
  // all ones, so only the carry and zero test of the low 41 bits are kept.
  localparam int unsigned VaSplit = OffsetWidth / 2;

  logic va_low_carry_q;
  logic va_low_zero_q;
  logic va_carry_q;
  logic va_zero_q;
  logic [VaSplit:0] va_low;
  logic [OffsetWidth-VaSplit:0] va_high;

  assign va_low = {1'b0, heap_va[VaSplit-1:0]} + {1'b0, limit[VaSplit-1:0]};
  assign va_high = {1'b0, heap_va[OffsetWidth-1:VaSplit]} + {1'b0, limit[OffsetWidth-1:VaSplit]}
                   + (OffsetWidth - VaSplit + 1)'(va_low_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      va_low_carry_q <= 1'b0;
      va_low_zero_q  <= 1'b0;
      va_carry_q     <= 1'b0;
      va_zero_q      <= 1'b0;
    end else begin
      va_low_carry_q <= va_low[VaSplit];
      va_low_zero_q  <= (va_low[VaSplit-1:0] == '0);
      va_carry_q     <= va_high[OffsetWidth-VaSplit];
      va_zero_q      <= (va_high[OffsetWidth-VaSplit-1:0] == '0);
    end
  end

  sbg_job_add #(
      .Width(LineWidth)
  ) u_bitmap_end (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (bitmap_base[AddrWidth-1:BlockShift]),
      .b_i    (LineWidth'(limit[LimitMsb:BitmapShift])),
      .carry_i(limit[BitmapShift-1:0] != '0),
      .sum_o  (bitmap_sum)
  );

  sbg_job_add #(
      .Width    (LineWidth),
      .LowWidth (OffsetWidth - LiveShift),
      .HighFlops(1'b0)
  ) u_live_end (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (live_base[AddrWidth-1:BlockShift]),
      .b_i    (LineWidth'(limit[LimitMsb:LiveShift])),
      .carry_i(limit[LiveShift-1:0] != '0),
      .sum_o  (live_sum)
  );

  sbg_job_add #(
      .Width    (LineWidth),
      .LowWidth (BlocksWidth),
      .HighFlops(1'b0)
  ) u_spill_end (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (spill_base[AddrWidth-1:BlockShift]),
      .b_i    (LineWidth'(spill_blocks)),
      .carry_i(1'b0),
      .sum_o  (spill_sum)
  );

  sbg_job_add #(
      .Width    (LineWidth),
      .LowWidth (RootSpanWidth - BlockShift),
      .HighFlops(1'b0)
  ) u_root_end (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (root_base[AddrWidth-1:BlockShift]),
      .b_i    (LineWidth'(root_lines_q)),
      .carry_i(1'b0),
      .sum_o  (root_sum)
  );

  // The discovery area is a header block and two lists of the same length,
  // so its length in blocks is twice the size plus one, the one as the carry.
  // The base register keeps bits 47:6 only.
  sbg_job_add #(
      .Width    (LineWidth),
      .LowWidth (BlocksWidth + 1),
      .HighFlops(1'b0)
  ) u_disc_end (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (disc_base_i[AddrWidth-1:BlockShift]),
      .b_i    (LineWidth'({disc_blocks_i, 1'b0})),
      .carry_i(1'b1),
      .sum_o  (disc_sum)
  );

  assign heap_end_o   = heap_sum;
  assign bitmap_end_o = {bitmap_sum, bitmap_base[BlockShift-1:0]};
  assign live_end_o   = {live_sum, live_base[BlockShift-1:0]};
  assign spill_end_o  = {spill_sum, spill_base[BlockShift-1:0]};
  assign root_end_o   = {root_sum, BlockShift'(0)};
  assign disc_end_o   = {disc_sum, BlockShift'(0)};

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  function automatic logic fits_space(input logic [AddrWidth:0] range_end);
    return !range_end[AddrWidth] || (range_end[AddrWidth-1:0] == '0);
  endfunction

  logic [SettleCycles-1:0] wait_q;
  logic                    ok_q;
  logic                    done_q;
  logic                    va_fits;

  assign va_fits = (heap_va[63:OffsetWidth] != '1) || !va_carry_q || (va_zero_q && va_low_zero_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      done_q <= 1'b0;
      ok_q   <= 1'b0;
    end else begin
      wait_q <= {wait_q[SettleCycles-2:0], start_i};
      done_q <= wait_q[SettleCycles-1];
      if (wait_q[SettleCycles-1]) begin
        ok_q <= reserved_ok_i && align_ok_q && limit_ok_q && blocks_ok_q
                && (tams_high_lt_q || (tams_high_eq_q && tams_low_le_q))
                && fits_space(heap_end_o) && fits_space(bitmap_end_o) && fits_space(live_end_o) &&
            fits_space(spill_end_o) && fits_space(root_end_o) && va_fits &&
            (!discover || fits_space(disc_end_o));
      end
    end
  end

  logic busy;

  assign busy   = (wait_q != '0);
  assign done_o = done_q;
  assign ok_o   = ok_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // the descriptor must hold still while the check runs
  a_desc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy |-> $stable(
      desc_i
  ) && $stable(
      disc_base_i
  ) && $stable(
      disc_blocks_i
  ));

  a_one_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy && !done_q);

  // the rule list in full-width arithmetic
  typedef logic [95:0] wide_t;

  wide_t sva_limit;
  wide_t sva_ref_bytes;
  wide_t sva_bitmap_bytes;
  wide_t sva_live_bytes;
  logic  sva_expect_ok;

  assign sva_limit = wide_t'(desc_i[DescWordLimit]);
  assign sva_ref_bytes = compressed ? wide_t'(4) : wide_t'(8);
  assign sva_bitmap_bytes = ((sva_limit + wide_t'(8191)) >> 13) << 6;
  assign sva_live_bytes = ((((sva_limit + wide_t'(20'hF_FFFF)) >> 20) * wide_t'(4) + wide_t'(63)) >> 6) << 6;
  assign sva_expect_ok =
      (sva_limit != 0) && (sva_limit <= wide_t'(HeapLimitMax)) && (sva_limit[5:0] == 0)
      && (wide_t'(desc_i[DescWordTams]) <= sva_limit) && (desc_i[DescWordTams][3:0] == 0)
      && (heap_va[3:0] == 0) && (heap_pa[5:0] == 0)
      && (wide_t'(heap_pa) + sva_limit <= (wide_t'(1) << 48))
      && (wide_t'(heap_va) + sva_limit <= (wide_t'(1) << 64))
      && (bitmap_base[5:0] == 0) && (live_base[5:0] == 0)
      && (wide_t'(bitmap_base) + sva_bitmap_bytes <= (wide_t'(1) << 48))
      && (wide_t'(live_base) + sva_live_bytes <= (wide_t'(1) << 48))
      && (spill_base[5:0] == 0) && (spill_blocks != 0)
      && (wide_t'(spill_base) + wide_t'(spill_blocks) * 64 <= (wide_t'(1) << 48))
      && (compressed ? (root_base[1:0] == 0) : (root_base[2:0] == 0))
      && (wide_t'(root_base) + wide_t'(root_count) * sva_ref_bytes <= (wide_t'(1) << 48))
      && (!discover || (wide_t'({disc_base_i[AddrWidth-1:BlockShift], BlockShift'(0)})
                        + (wide_t'(1) + wide_t'(2) * wide_t'(disc_blocks_i)) * 64
                        <= (wide_t'(1) << 48)))
      && reserved_ok_i;

  a_rule_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> (ok_o == sva_expect_ok));
`endif

endmodule
