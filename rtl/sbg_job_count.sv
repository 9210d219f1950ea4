// ============================================================================
// sbg_job_count.sv : job counters and first fault address
// ============================================================================

module sbg_job_count
  import sbg_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,
    input  logic        enable_i,
    input  logic        filter_bad_valid_i,
    input  ref_t        filter_bad_ref_i,
    input  logic        scan_bad_valid_i,
    input  ref_t        scan_bad_ref_i,
    input  logic        live_stat_valid_i,
    input  logic [35:0] live_stat_bytes_i,
    input  logic        stack_spill_i,
    input  logic        fault_valid_i,
    input  logic [63:0] fault_addr_i,
    output logic [31:0] objects_o,
    output logic [63:0] bytes_o,
    output logic [31:0] spills_o,
    output logic [31:0] bad_refs_o,
    output logic [63:0] fault_addr_o
);

  localparam int unsigned HalfWidth = 32;
  localparam int unsigned StatWidth = 36;
  localparam int unsigned StatHigh = StatWidth - HalfWidth;

  // events outside the job are not counted, so the record stays still
  logic filter_bad;
  logic scan_bad;
  logic live_stat;
  logic spill_q;

  assign filter_bad = enable_i && filter_bad_valid_i;
  assign scan_bad   = enable_i && scan_bad_valid_i;
  assign live_stat  = enable_i && live_stat_valid_i;

  // A spill is reported in the cycle its block write is taken, behind the
  // memory port's ready, so it is registered before the count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_q <= 1'b0;
    end else begin
      spill_q <= enable_i && stack_spill_i;
    end
  end

  // --------------------------------------------------------------------------
  // Event counts
  // --------------------------------------------------------------------------

  logic [31:0] objects_q;
  logic [31:0] spills_q;
  logic [31:0] bad_refs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      objects_q  <= '0;
      spills_q   <= '0;
      bad_refs_q <= '0;
    end else if (clear_i) begin
      objects_q  <= '0;
      spills_q   <= '0;
      bad_refs_q <= '0;
    end else begin
      objects_q  <= objects_q + 32'(live_stat);
      spills_q   <= spills_q + 32'(spill_q);
      bad_refs_q <= bad_refs_q + 32'(filter_bad) + 32'(scan_bad);
    end
  end

  // --------------------------------------------------------------------------
  // Byte count
  // --------------------------------------------------------------------------

  // The 64-bit sum is split in two halves a cycle apart; the low half carries
  // into the high half through carry_q.
  logic [HalfWidth-1:0] bytes_low_q;
  logic [HalfWidth-1:0] bytes_high_q;
  logic                 carry_q;
  logic [ StatHigh-1:0] stat_high_q;
  logic [  HalfWidth:0] low_sum;

  assign low_sum = {1'b0, bytes_low_q}
                   + {1'b0, (live_stat ? live_stat_bytes_i[HalfWidth-1:0] : '0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bytes_low_q  <= '0;
      bytes_high_q <= '0;
      carry_q      <= 1'b0;
      stat_high_q  <= '0;
    end else if (clear_i) begin
      bytes_low_q  <= '0;
      bytes_high_q <= '0;
      carry_q      <= 1'b0;
      stat_high_q  <= '0;
    end else begin
      bytes_low_q  <= low_sum[HalfWidth-1:0];
      carry_q      <= low_sum[HalfWidth];
      stat_high_q  <= live_stat ? live_stat_bytes_i[StatWidth-1:HalfWidth] : '0;
      bytes_high_q <= bytes_high_q + HalfWidth'(stat_high_q) + HalfWidth'(carry_q);
    end
  end

  // --------------------------------------------------------------------------
  // First fault
  // --------------------------------------------------------------------------

  logic        fault_seen_q;
  logic [63:0] fault_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_seen_q <= 1'b0;
      fault_addr_q <= '0;
    end else if (clear_i) begin
      fault_seen_q <= 1'b0;
      fault_addr_q <= '0;
    end else if (fault_valid_i) begin
      fault_seen_q <= 1'b1;
      fault_addr_q <= fault_addr_i;
    end else if (!fault_seen_q && filter_bad) begin
      fault_seen_q <= 1'b1;
      fault_addr_q <= filter_bad_ref_i;
    end else if (!fault_seen_q && scan_bad) begin
      fault_seen_q <= 1'b1;
      fault_addr_q <= scan_bad_ref_i;
    end
  end

  assign objects_o    = objects_q;
  assign bytes_o      = {bytes_high_q, bytes_low_q};
  assign spills_o     = spills_q;
  assign bad_refs_o   = bad_refs_q;
  assign fault_addr_o = fault_addr_q;

endmodule
