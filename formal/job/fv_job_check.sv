// ============================================================================
// fv_job_check.sv : descriptor check against the rule list
// ============================================================================

module fv_job_check
  import sbg_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [7:0][63:0] desc_i,
    input addr_t            disc_base_i,
    input logic [     15:0] disc_blocks_i,
    input logic             start_i
);

  // ==========================================================================
  // Reset and stimulus
  // ==========================================================================

  logic past_valid = 1'b0;

  always_ff @(posedge clk_i) past_valid <= 1'b1;

  always_comb begin
    if (!past_valid) assume (!rst_ni);
  end

  // The descriptor and the discovery registers are taken when the check
  // starts and held until it ends. The base register reads bits 5:0 as zero.
  logic [ 7:0][63:0] desc_q;
  addr_t             disc_base_q;
  logic [15:0]       disc_blocks_q;
  logic              busy_q;
  logic              done;
  logic              ok;
  logic [48:0]       heap_end;
  logic [48:0]       bitmap_end;
  logic [48:0]       live_end;
  logic [48:0]       spill_end;
  logic [48:0]       root_end;
  logic [48:0]       disc_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      desc_q        <= '0;
      disc_base_q   <= '0;
      disc_blocks_q <= '0;
    end else begin
      if (start_i) begin
        busy_q <= 1'b1;
      end else if (done) begin
        busy_q <= 1'b0;
      end
      if (!busy_q) begin
        desc_q        <= desc_i;
        disc_base_q   <= {disc_base_i[47:6], 6'd0};
        disc_blocks_q <= disc_blocks_i;
      end
    end
  end

  always_comb begin
    if (busy_q) assume (!start_i);
  end

  // The job unit tests the reserved bits as the beats arrive and hands the
  // check one flag, which is formed here from the held descriptor.
  logic [7:0][63:0] desc_in;
  addr_t            disc_base_in;
  logic [15:0]      disc_blocks_in;
  logic             reserved_ok;

  assign desc_in        = start_i ? desc_i : desc_q;
  assign disc_base_in   = start_i ? {disc_base_i[47:6], 6'd0} : disc_base_q;
  assign disc_blocks_in = start_i ? disc_blocks_i : disc_blocks_q;
  assign reserved_ok = (desc_in[1][63:50] == '0) && (desc_in[2][63:41] == '0)
                       && (desc_in[3][63:41] == '0) && (desc_in[4][63:48] == '0)
                       && (desc_in[5][63:48] == '0);

  sbg_job_check u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .desc_i       (desc_in),
      .disc_base_i  (disc_base_in),
      .disc_blocks_i(disc_blocks_in),
      .reserved_ok_i(reserved_ok),
      .start_i      (start_i),
      .done_o       (done),
      .ok_o         (ok),
      .heap_end_o   (heap_end),
      .bitmap_end_o (bitmap_end),
      .live_end_o   (live_end),
      .spill_end_o  (spill_end),
      .root_end_o   (root_end),
      .disc_end_o   (disc_end)
  );

  // ==========================================================================
  // Rule list, written out in full-width arithmetic
  // ==========================================================================

  localparam logic [95:0] Space48 = 96'h1 << 48;
  localparam logic [95:0] Space64 = 96'h1 << 64;

  function automatic logic [95:0] wide(input logic [63:0] value);
    return {32'd0, value};
  endfunction

  function automatic logic [95:0] ceil_div(input logic [95:0] value, input logic [95:0] unit);
    return (value + unit - 1) / unit;
  endfunction

  logic [63:0] limit;
  logic [63:0] tams;
  logic        compressed;
  logic [95:0] ref_bytes;
  logic [95:0] bitmap_bytes;
  logic [95:0] live_bytes;
  logic [95:0] spill_bytes;
  logic [95:0] root_bytes;
  logic [95:0] disc_bytes;
  logic        discover;
  logic        rule_limit;
  logic        rule_tams;
  logic        rule_bases;
  logic        rule_heap_end;
  logic        rule_tables;
  logic        rule_spill;
  logic        rule_root;
  logic        rule_disc;
  logic        rule_reserved;
  logic        expect_ok;

  assign limit = desc_q[2];
  assign tams = desc_q[3];
  assign compressed = desc_q[1][48];
  assign ref_bytes = compressed ? 96'd4 : 96'd8;
  assign bitmap_bytes = ceil_div(wide(limit), 96'd8192) * 96'd64;
  assign live_bytes = ceil_div(ceil_div(wide(limit), 96'h10_0000) * 96'd4, 96'd64) * 96'd64;
  assign spill_bytes = wide(64'(desc_q[6][63:48])) * 96'd64;
  assign root_bytes = wide(64'(desc_q[7][63:48])) * ref_bytes;
  assign discover = desc_q[1][49];
  assign disc_bytes = (96'd1 + 96'd2 * wide(64'(disc_blocks_q))) * 96'd64;

  assign rule_limit = (limit != 0) && (limit <= 64'h100_0000_0000) && (limit % 64 == 0);
  assign rule_tams = (tams <= limit) && (tams % 16 == 0);
  assign rule_bases = (desc_q[0] % 16 == 0) && (desc_q[1][47:0] % 64 == 0);
  assign rule_heap_end = (wide(
      64'(desc_q[1][47:0])
  ) + wide(
      limit
  ) <= Space48) && (wide(
      desc_q[0]
  ) + wide(
      limit
  ) <= Space64);
  assign rule_tables = (desc_q[4][47:0] % 64 == 0) && (desc_q[5][47:0] % 64 == 0) && (wide(
      64'(desc_q[4][47:0])
  ) + bitmap_bytes <= Space48) && (wide(
      64'(desc_q[5][47:0])
  ) + live_bytes <= Space48);
  assign rule_spill = (desc_q[6][47:0] % 64 == 0) && (desc_q[6][63:48] != 0) && (wide(
      64'(desc_q[6][47:0])
  ) + spill_bytes <= Space48);
  assign rule_root = (wide(
      64'(desc_q[7][47:0])
  ) % ref_bytes == 0) && (wide(
      64'(desc_q[7][47:0])
  ) + root_bytes <= Space48);
  assign rule_disc = !discover || (wide(64'(disc_base_q)) + disc_bytes <= Space48);
  assign rule_reserved = (desc_q[1][63:50] == 0) && (desc_q[2][63:41] == 0)
                         && (desc_q[3][63:41] == 0) && (desc_q[4][63:48] == 0)
                         && (desc_q[5][63:48] == 0);
  assign expect_ok     = rule_limit && rule_tams && rule_bases && rule_heap_end && rule_tables
                         && rule_spill && rule_root && rule_disc && rule_reserved;

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_ni && past_valid && done) begin
      assert (busy_q);
      assert (ok == expect_ok);
      if (expect_ok) begin
        assert (wide(64'(heap_end)) == wide(64'(desc_q[1][47:0])) + wide(limit));
        assert (wide(64'(bitmap_end)) == wide(64'(desc_q[4][47:0])) + bitmap_bytes);
        assert (wide(64'(live_end)) == wide(64'(desc_q[5][47:0])) + live_bytes);
        assert (wide(64'(spill_end)) == wide(64'(desc_q[6][47:0])) + spill_bytes);
        assert (wide(
            64'(root_end)
        ) == ceil_div(
            wide(64'(desc_q[7][47:0])) + root_bytes, 96'd64
        ) * 96'd64);
        if (discover) begin
          assert (wide(64'(disc_end)) == wide(64'(disc_base_q)) + disc_bytes);
        end
      end
    end
  end

endmodule
