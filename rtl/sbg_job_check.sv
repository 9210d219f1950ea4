// ============================================================================
// sbg_job_check.sv : job descriptor check and range ends
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_job_check
  import sbg_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [        7:0][63:0] desc_i,
    input  logic                     start_i,
    output logic                     done_o,
    output logic                     ok_o,
    output logic [AddrWidth:0]       heap_end_o,
    output logic [AddrWidth:0]       bitmap_end_o,
    output logic [AddrWidth:0]       live_end_o,
    output logic [AddrWidth:0]       spill_end_o,
    output logic [AddrWidth:0]       root_end_o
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
  localparam int unsigned LimitMsb = OffsetWidth - 1;
  localparam int unsigned VaWidth = 64;

  typedef logic [AddrWidth-1:0] size_t;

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
  logic    [             15:0] spill_blocks;
  addr_t                       root_base;
  logic    [             15:0] root_count;
  logic    [RootSpanWidth-1:0] root_bytes;
  logic    [RootSpanWidth-1:0] root_span;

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

  // root array span from its first line, rounded up to whole lines
  assign root_bytes = compressed ? {2'b00, root_count, 2'b00} : {1'b0, root_count, 3'b000};
  assign root_span  = (root_bytes + {{(RootSpanWidth - BlockShift) {1'b0}}, root_base[5:0]}
                      + RootSpanWidth'(LineBytes - 1)) & ~RootSpanWidth'(LineBytes - 1);

  // --------------------------------------------------------------------------
  // Stage 1: field rules and compare halves
  // --------------------------------------------------------------------------

  logic                          reserved_ok_q;
  logic                          align_ok_q;
  logic                          limit_ok_q;
  logic                          blocks_ok_q;
  logic                          tams_high_lt_q;
  logic                          tams_high_eq_q;
  logic                          tams_low_le_q;
  logic [LimitMsb-BitmapShift:0] bitmap_lines_q;
  logic                          bitmap_round_q;
  logic [  LimitMsb-LiveShift:0] live_blocks_q;
  logic                          live_round_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_ok_q  <= 1'b0;
      align_ok_q     <= 1'b0;
      limit_ok_q     <= 1'b0;
      blocks_ok_q    <= 1'b0;
      tams_high_lt_q <= 1'b0;
      tams_high_eq_q <= 1'b0;
      tams_low_le_q  <= 1'b0;
      bitmap_lines_q <= '0;
      bitmap_round_q <= 1'b0;
      live_blocks_q  <= '0;
      live_round_q   <= 1'b0;
    end else begin
      reserved_ok_q  <= (desc_i[DescWordHeapPa][63:DescFlagCompressed+1] == '0)
                        && (desc_i[DescWordLimit][63:OffsetWidth] == '0)
                        && (desc_i[DescWordTams][63:OffsetWidth] == '0)
                        && (desc_i[DescWordBitmap][63:AddrWidth] == '0)
                        && (desc_i[DescWordLive][63:AddrWidth] == '0);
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
      bitmap_lines_q <= limit[LimitMsb:BitmapShift];
      bitmap_round_q <= (limit[BitmapShift-1:0] != '0);
      live_blocks_q <= limit[LimitMsb:LiveShift];
      live_round_q <= (limit[LiveShift-1:0] != '0);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: table sizes and TAMS
  // --------------------------------------------------------------------------

  logic  rules_ok_q;
  size_t bitmap_size_q;
  size_t live_size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rules_ok_q    <= 1'b0;
      bitmap_size_q <= '0;
      live_size_q   <= '0;
    end else begin
      rules_ok_q    <= reserved_ok_q && align_ok_q && limit_ok_q && blocks_ok_q
                       && (tams_high_lt_q || (tams_high_eq_q && tams_low_le_q));
      bitmap_size_q <= size_t'({
        bitmap_lines_q + (LimitMsb - BitmapShift + 1)'(bitmap_round_q), 6'b000000
      });
      live_size_q <= size_t'({
        live_blocks_q + (LimitMsb - LiveShift + 1)'(live_round_q), 6'b000000
      });
    end
  end

  // --------------------------------------------------------------------------
  // Range ends
  // --------------------------------------------------------------------------

  // The six sums share one 64-bit adder, one sum a cycle. The table sizes of
  // stage 2 are ready before the bitmap and live sums are issued.
  typedef enum logic [2:0] {
    SumHeap,
    SumVa,
    SumSpill,
    SumRoot,
    SumBitmap,
    SumLive
  } sum_e;

  logic               issue_q;
  sum_e               issue_sum_q;
  logic               add_valid_q;
  sum_e               add_sum_q;
  logic               result_valid_q;
  sum_e               result_sum_q;
  logic [VaWidth-1:0] add_a;
  logic [VaWidth-1:0] add_b;
  logic [  VaWidth:0] add_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q        <= 1'b0;
      issue_sum_q    <= SumHeap;
      add_valid_q    <= 1'b0;
      add_sum_q      <= SumHeap;
      result_valid_q <= 1'b0;
      result_sum_q   <= SumHeap;
    end else begin
      if (start_i) begin
        issue_q     <= 1'b1;
        issue_sum_q <= SumHeap;
      end else if (issue_q) begin
        issue_q     <= (issue_sum_q != SumLive);
        issue_sum_q <= sum_e'(issue_sum_q + 3'd1);
      end
      add_valid_q    <= issue_q;
      add_sum_q      <= issue_sum_q;
      result_valid_q <= add_valid_q;
      result_sum_q   <= add_sum_q;
    end
  end

  always_comb begin
    unique case (issue_sum_q)
      SumHeap: begin
        add_a = VaWidth'(heap_pa);
        add_b = VaWidth'(limit);
      end
      SumVa: begin
        add_a = heap_va;
        add_b = VaWidth'(limit);
      end
      SumSpill: begin
        add_a = VaWidth'(spill_base);
        add_b = VaWidth'({spill_blocks, 6'b000000});
      end
      SumRoot: begin
        add_a = VaWidth'({root_base[AddrWidth-1:BlockShift], 6'b000000});
        add_b = VaWidth'(root_span);
      end
      SumBitmap: begin
        add_a = VaWidth'(bitmap_base);
        add_b = VaWidth'(bitmap_size_q);
      end
      default: begin
        add_a = VaWidth'(live_base);
        add_b = VaWidth'(live_size_q);
      end
    endcase
  end

  sbg_job_add #(
      .Width(VaWidth)
  ) u_add (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (add_a),
      .b_i   (add_b),
      .sum_o (add_sum)
  );

  logic [AddrWidth:0] heap_end_q;
  logic [AddrWidth:0] bitmap_end_q;
  logic [AddrWidth:0] live_end_q;
  logic [AddrWidth:0] spill_end_q;
  logic [AddrWidth:0] root_end_q;
  logic               va_fits_q;

  // sums are held until the next check, as the job ranges use them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heap_end_q   <= '0;
      bitmap_end_q <= '0;
      live_end_q   <= '0;
      spill_end_q  <= '0;
      root_end_q   <= '0;
      va_fits_q    <= 1'b0;
    end else if (result_valid_q) begin
      unique case (result_sum_q)
        SumHeap:   heap_end_q <= add_sum[AddrWidth:0];
        SumVa:     va_fits_q <= !add_sum[VaWidth] || (add_sum[VaWidth-1:0] == '0);
        SumSpill:  spill_end_q <= add_sum[AddrWidth:0];
        SumRoot:   root_end_q <= add_sum[AddrWidth:0];
        SumBitmap: bitmap_end_q <= add_sum[AddrWidth:0];
        default:   live_end_q <= add_sum[AddrWidth:0];
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Address space bounds
  // --------------------------------------------------------------------------

  function automatic logic fits_space(input logic [AddrWidth:0] range_end);
    return !range_end[AddrWidth] || (range_end[AddrWidth-1:0] == '0);
  endfunction

  logic ok_q;
  logic done_q;
  logic last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= 1'b0;
      done_q <= 1'b0;
      ok_q   <= 1'b0;
    end else begin
      last_q <= result_valid_q && (result_sum_q == SumLive);
      done_q <= last_q;
      if (last_q) begin
        ok_q <= rules_ok_q && fits_space(heap_end_q) && fits_space(bitmap_end_q) && fits_space(
            live_end_q) && fits_space(spill_end_q) && fits_space(root_end_q) && va_fits_q;
      end
    end
  end

  logic busy;

  assign busy         = issue_q || add_valid_q || result_valid_q || last_q;
  assign done_o       = done_q;
  assign ok_o         = ok_q;
  assign heap_end_o   = heap_end_q;
  assign bitmap_end_o = bitmap_end_q;
  assign live_end_o   = live_end_q;
  assign spill_end_o  = spill_end_q;
  assign root_end_o   = root_end_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // the descriptor must hold still while the check runs
  a_desc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy |-> $stable(desc_i));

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
      && (desc_i[DescWordHeapPa][63:49] == 0) && (desc_i[DescWordLimit][63:41] == 0)
      && (desc_i[DescWordTams][63:41] == 0) && (desc_i[DescWordBitmap][63:48] == 0)
      && (desc_i[DescWordLive][63:48] == 0);

  a_rule_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> (ok_o == sva_expect_ok));
`endif

endmodule
