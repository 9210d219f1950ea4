// ============================================================================
// sbg_job_window.sv : range checks against a slot's memory window
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_job_window
  import sbg_pkg::*;
#(
    parameter int unsigned WinWidth = AddrWidth - WinAlignLog2
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             start_i,
    input  logic                             rings_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only bits above the page are compared
    input  logic       [          7:0][63:0] desc_i,
    input  logic       [  AddrWidth:0]       heap_end_i,
    input  logic       [  AddrWidth:0]       bitmap_end_i,
    input  logic       [  AddrWidth:0]       live_end_i,
    input  logic       [  AddrWidth:0]       spill_end_i,
    input  logic       [  AddrWidth:0]       root_end_i,
    input  addr_t                            disc_base_i,
    input  logic       [  AddrWidth:0]       disc_end_i,
    input  mem_range_t [NumRanges-1:0]       slot_ranges_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             satb_buf_empty_i,
    input  logic       [ WinWidth-1:0]       win_base_i,
    input  logic       [ WinWidth-1:0]       win_limit_i,
    output logic                             busy_o,
    output logic                             done_o,
    output logic       [NumRanges-1:0]       ok_o
);
  /* verilator lint_on SYNCASYNCNET */

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------

  // A range is inside [base, limit) when its first byte is at or above the
  // base page and its end is at or below the limit page. Every range end is
  // 16-byte aligned, so bits 11:4 of the end tell an end inside the limit
  // page from one on it. Both compares are split in two registered halves.
  localparam int unsigned EndWidth = WinWidth + 1;
  localparam int unsigned LowWidth = WinWidth / 2;
  localparam int unsigned IndexWidth = $bits(mem_range_e);
  localparam int unsigned NumIndexes = 2 ** IndexWidth;

  typedef logic [IndexWidth-1:0] index_t;

  // --------------------------------------------------------------------------
  // Ranges
  // --------------------------------------------------------------------------

  // The rings come from the slot, the rest of the job's ranges from its
  // descriptor and the check's ends. The rings are checked alone before the
  // fetch, and with the rest once the descriptor check has passed. A job with
  // no roots or an empty SATB buffer window has nothing to check there, and
  // a job that does not discover has no discovery area.
  // Both arrays are padded to every value of the index with constant empty
  // entries. The index never gets past the discovery area, but an unpadded read
  // is an x to synthesis and the equivalence check.
  mem_range_t [NumIndexes-1:0] ranges;
  logic       [NumIndexes-1:0] empty;
  mem_range_e                  first;
  mem_range_e                  last;

  always_comb begin
    ranges                  = '0;
    ranges[NumRanges-1:0]   = slot_ranges_i;
    ranges[RngHeap].base    = desc_i[DescWordHeapPa][AddrWidth-1:0];
    ranges[RngHeap].limit   = heap_end_i;
    ranges[RngBitmap].base  = desc_i[DescWordBitmap][AddrWidth-1:0];
    ranges[RngBitmap].limit = bitmap_end_i;
    ranges[RngLive].base    = desc_i[DescWordLive][AddrWidth-1:0];
    ranges[RngLive].limit   = live_end_i;
    ranges[RngSpill].base   = desc_i[DescWordSpill][AddrWidth-1:0];
    ranges[RngSpill].limit  = spill_end_i;
    ranges[RngRoot].base    = desc_i[DescWordRoot][AddrWidth-1:0];
    ranges[RngRoot].limit   = root_end_i;
    ranges[RngDisc].base    = disc_base_i;
    ranges[RngDisc].limit   = disc_end_i;

    empty                   = '1;
    empty[NumRanges-1:0]    = '0;
    empty[RngRoot]          = (desc_i[DescWordRoot][63:AddrWidth] == '0);
    empty[RngSatbBuf]       = satb_buf_empty_i;
    empty[RngDisc]          = !desc_i[DescWordHeapPa][DescFlagDiscover];
  end

  assign first = rings_i ? RngJobRing : RngHeap;
  assign last  = rings_i ? RngCplRing : RngDisc;

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  logic   running_q;
  index_t index_q;
  index_t last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      index_q   <= '0;
      last_q    <= '0;
    end else if (start_i) begin
      running_q <= 1'b1;
      index_q   <= index_t'(first);
      last_q    <= index_t'(last);
    end else if (running_q) begin
      running_q <= (index_q != last_q);
      index_q   <= index_q + index_t'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Range select
  // --------------------------------------------------------------------------

  // Only the index is staged. Every range holds still from the start to the
  // end of the check, so the next stage selects the range itself.
  logic                  a_valid_q;
  logic                  a_last_q;
  index_t                a_index_q;
  logic                  a_empty;
  logic   [WinWidth-1:0] a_base;
  logic   [EndWidth-1:0] a_end;
  logic                  a_end_whole;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_last_q  <= 1'b0;
      a_index_q <= '0;
    end else begin
      a_valid_q <= running_q;
      a_last_q  <= running_q && (index_q == last_q);
      if (running_q) begin
        a_index_q <= index_q;
      end
    end
  end

  assign a_empty     = empty[a_index_q];
  assign a_base      = ranges[a_index_q].base[AddrWidth-1:WinAlignLog2];
  assign a_end       = ranges[a_index_q].limit[AddrWidth:WinAlignLog2];
  assign a_end_whole = (ranges[a_index_q].limit[WinAlignLog2-1:4] == '0);

  // --------------------------------------------------------------------------
  // Compare halves
  // --------------------------------------------------------------------------

  logic [EndWidth-1:0] limit_wide;

  assign limit_wide = EndWidth'(win_limit_i);

  logic   b_valid_q;
  logic   b_last_q;
  index_t b_index_q;
  logic   b_empty_q;
  logic   b_end_whole_q;
  logic   base_high_gt_q;
  logic   base_high_eq_q;
  logic   base_low_ge_q;
  logic   end_high_lt_q;
  logic   end_high_eq_q;
  logic   end_low_lt_q;
  logic   end_low_eq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q      <= 1'b0;
      b_last_q       <= 1'b0;
      b_index_q      <= '0;
      b_empty_q      <= 1'b0;
      b_end_whole_q  <= 1'b0;
      base_high_gt_q <= 1'b0;
      base_high_eq_q <= 1'b0;
      base_low_ge_q  <= 1'b0;
      end_high_lt_q  <= 1'b0;
      end_high_eq_q  <= 1'b0;
      end_low_lt_q   <= 1'b0;
      end_low_eq_q   <= 1'b0;
    end else begin
      b_valid_q      <= a_valid_q;
      b_last_q       <= a_last_q;
      b_index_q      <= a_index_q;
      b_empty_q      <= a_empty;
      b_end_whole_q  <= a_end_whole;
      base_high_gt_q <= a_base[WinWidth-1:LowWidth] > win_base_i[WinWidth-1:LowWidth];
      base_high_eq_q <= a_base[WinWidth-1:LowWidth] == win_base_i[WinWidth-1:LowWidth];
      base_low_ge_q  <= a_base[LowWidth-1:0] >= win_base_i[LowWidth-1:0];
      end_high_lt_q  <= a_end[EndWidth-1:LowWidth] < limit_wide[EndWidth-1:LowWidth];
      end_high_eq_q  <= a_end[EndWidth-1:LowWidth] == limit_wide[EndWidth-1:LowWidth];
      end_low_lt_q   <= a_end[LowWidth-1:0] < limit_wide[LowWidth-1:0];
      end_low_eq_q   <= a_end[LowWidth-1:0] == limit_wide[LowWidth-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  logic base_ok;
  logic end_ok;
  logic done_q;
  logic [NumRanges-1:0] ok_q;

  assign base_ok = base_high_gt_q || (base_high_eq_q && base_low_ge_q);
  assign end_ok  = end_high_lt_q
                   || (end_high_eq_q && (end_low_lt_q || (end_low_eq_q && b_end_whole_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      ok_q   <= '0;
    end else begin
      done_q <= b_valid_q && b_last_q;
      if (b_valid_q) begin
        ok_q[b_index_q] <= b_empty_q || (base_ok && end_ok);
      end
    end
  end

  assign busy_o = running_q || a_valid_q || b_valid_q;
  assign done_o = done_q;
  assign ok_o   = ok_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o && !done_q);

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);

  // the range compared is the one the index stage named
  mem_range_t sva_range_q;
  logic       sva_empty_q;

  always_ff @(posedge clk_i) begin
    sva_range_q <= ranges[index_q];
    sva_empty_q <= empty[index_q];
  end

  a_range_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   running_q |=> (ranges[a_index_q] == sva_range_q)
                   && (empty[a_index_q] == sva_empty_q));
`endif

endmodule
