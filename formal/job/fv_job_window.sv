// ============================================================================
// fv_job_window.sv : descriptor check and window check together
// ============================================================================

module fv_job_window
  import sbg_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           rings_start_i,
    input logic                           check_start_i,
    input logic       [        7:0][63:0] desc_i,
    input addr_t                          disc_base_i,
    input logic       [         15:0]     disc_blocks_i,
    input mem_range_t [NumRanges-1:0]     slot_ranges_i,
    input logic                           satb_buf_empty_i,
    input logic       [         35:0]     win_base_i,
    input logic       [         35:0]     win_limit_i
);

  // ==========================================================================
  // Reset and stimulus
  // ==========================================================================

  logic past_valid = 1'b0;

  always_ff @(posedge clk_i) past_valid <= 1'b1;

  always_comb begin
    if (!past_valid) assume (!rst_ni);
  end

  // The descriptor, the slot's ranges and the window are taken at a start and
  // held until the check ends, as the sequencer holds its slot's values.
  logic [7:0][63:0]           desc_q;
  addr_t                      disc_base_q;
  logic [15:0]                disc_blocks_q;
  mem_range_t [NumRanges-1:0] slot_ranges_q;
  logic                       satb_buf_empty_q;
  logic [35:0]                win_base_q;
  logic [35:0]                win_limit_q;
  logic                       busy_q;
  logic                       rings_q;
  logic                       check_busy_q;
  logic                       window_start;
  logic                       window_busy;
  logic                       window_done;
  logic [NumRanges-1:0]       window_ok;
  logic                       check_done;
  logic                       check_ok;
  logic [48:0]                heap_end;
  logic [48:0]                bitmap_end;
  logic [48:0]                live_end;
  logic [48:0]                spill_end;
  logic [48:0]                root_end;
  logic [48:0]                disc_end;

  always_comb begin
    if (busy_q) assume (!rings_start_i && !check_start_i);
    assume (!(rings_start_i && check_start_i));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      rings_q      <= 1'b0;
      check_busy_q <= 1'b0;
    end else begin
      if (rings_start_i || check_start_i) begin
        busy_q       <= 1'b1;
        rings_q      <= rings_start_i;
        check_busy_q <= check_start_i;
      end else if (window_done || (check_done && !check_ok)) begin
        busy_q <= 1'b0;
      end
      if (check_done) check_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!busy_q) begin
      desc_q           <= desc_i;
      disc_base_q      <= {disc_base_i[47:6], 6'd0};
      disc_blocks_q    <= disc_blocks_i;
      slot_ranges_q    <= slot_ranges_i;
      satb_buf_empty_q <= satb_buf_empty_i;
      win_base_q       <= win_base_i;
      win_limit_q      <= win_limit_i;
    end
  end

  logic [7:0][63:0]           desc_in;
  addr_t                      disc_base_in;
  logic [15:0]                disc_blocks_in;
  mem_range_t [NumRanges-1:0] slot_ranges_in;
  logic                       satb_buf_empty_in;
  logic [35:0]                win_base_in;
  logic [35:0]                win_limit_in;
  logic                       reserved_ok;

  assign desc_in           = busy_q ? desc_q : desc_i;
  assign disc_base_in      = busy_q ? disc_base_q : {disc_base_i[47:6], 6'd0};
  assign disc_blocks_in    = busy_q ? disc_blocks_q : disc_blocks_i;
  assign slot_ranges_in    = busy_q ? slot_ranges_q : slot_ranges_i;
  assign satb_buf_empty_in = busy_q ? satb_buf_empty_q : satb_buf_empty_i;
  assign win_base_in       = busy_q ? win_base_q : win_base_i;
  assign win_limit_in      = busy_q ? win_limit_q : win_limit_i;
  assign reserved_ok = (desc_in[1][63:50] == '0) && (desc_in[2][63:41] == '0)
                       && (desc_in[3][63:41] == '0) && (desc_in[4][63:48] == '0)
                       && (desc_in[5][63:48] == '0);

  // The ring phase starts with the request, the job phase once the check
  // has passed, as in the sequencer.
  assign window_start = rings_start_i || (check_busy_q && check_done && check_ok);

  sbg_job_check u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .desc_i       (desc_in),
      .disc_base_i  (disc_base_in),
      .disc_blocks_i(disc_blocks_in),
      .reserved_ok_i(reserved_ok),
      .start_i      (check_start_i),
      .done_o       (check_done),
      .ok_o         (check_ok),
      .heap_end_o   (heap_end),
      .bitmap_end_o (bitmap_end),
      .live_end_o   (live_end),
      .spill_end_o  (spill_end),
      .root_end_o   (root_end),
      .disc_end_o   (disc_end)
  );

  sbg_job_window u_window (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (window_start),
      .rings_i         (rings_start_i),
      .desc_i          (desc_in),
      .heap_end_i      (heap_end),
      .bitmap_end_i    (bitmap_end),
      .live_end_i      (live_end),
      .spill_end_i     (spill_end),
      .root_end_i      (root_end),
      .disc_base_i     (disc_base_in),
      .disc_end_i      (disc_end),
      .slot_ranges_i   (slot_ranges_in),
      .satb_buf_empty_i(satb_buf_empty_in),
      .win_base_i      (win_base_in),
      .win_limit_i     (win_limit_in),
      .busy_o          (window_busy),
      .done_o          (window_done),
      .ok_o            (window_ok)
  );

  // ==========================================================================
  // Reference, in full width
  // ==========================================================================

  typedef logic [95:0] wide_t;

  function automatic wide_t wide(input logic [63:0] value);
    return {32'd0, value};
  endfunction

  function automatic logic inside_window(input wide_t base, input wide_t bytes);
    return (bytes == 0)
           || ((base >= wide({16'd0, win_base_q, 12'd0}))
               && (base + bytes <= wide({16'd0, win_limit_q, 12'd0})));
  endfunction

  // A ring or SATB range from the slot: bits 3:0 of its limit carry nothing.
  function automatic logic slot_range_inside(input mem_range_t range);
    return (wide(64'(range.base)) >= wide({16'd0, win_base_q, 12'd0}))
           && (wide({15'd0, range.limit[48:4], 4'd0}) <= wide({16'd0, win_limit_q, 12'd0}));
  endfunction

  logic [63:0] limit;
  logic        compressed;
  wide_t       ref_bytes;
  logic        ref_heap;
  logic        ref_bitmap;
  logic        ref_live;
  logic        ref_spill;
  logic        ref_root;
  logic        ref_job_ring;
  logic        ref_cpl_ring;
  logic        ref_satb_ring;
  logic        ref_satb_buf;
  logic        ref_disc;

  assign limit         = desc_q[2];
  assign compressed    = desc_q[1][48];
  assign ref_bytes     = compressed ? 96'd2 : 96'd3;
  assign ref_heap      = inside_window(wide(64'(desc_q[1][47:0])), wide(limit));
  // sizes by shifts: bitmap ceil(limit / 8 KiB) lines, live table ceil(limit /
  // 1 MiB) words rounded up to a line, spill blocks of 64 bytes, roots of
  // 2^ref_bytes bytes
  assign ref_bitmap    = inside_window(wide(64'(desc_q[4][47:0])),
                                       ((wide(limit) + 96'd8191) >> 13) << 6);
  assign ref_live      = inside_window(wide(64'(desc_q[5][47:0])),
                                       ((((wide(limit) + 96'hF_FFFF) >> 20) << 2) + 96'd63) >> 6 << 6);
  assign ref_spill     = inside_window(wide(64'(desc_q[6][47:0])), wide(64'(desc_q[6][63:48])) << 6);
  assign ref_root      = inside_window(wide(64'(desc_q[7][47:0])),
                                       wide(64'(desc_q[7][63:48])) << ref_bytes);
  assign ref_job_ring  = slot_range_inside(slot_ranges_q[RngJobRing]);
  assign ref_cpl_ring  = slot_range_inside(slot_ranges_q[RngCplRing]);
  assign ref_satb_ring = slot_range_inside(slot_ranges_q[RngSatbRing]);
  assign ref_satb_buf  = satb_buf_empty_q || slot_range_inside(slot_ranges_q[RngSatbBuf]);
  // a header block and two lists of disc_blocks blocks, only in a discovering job
  assign ref_disc      = !desc_q[1][49]
                         || inside_window(wide(64'(disc_base_q)),
                                          (96'd1 + 96'd2 * wide(64'(disc_blocks_q))) << 6);

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The rings before the fetch, and at load every range of a descriptor that
  // passed the check: the job loads exactly when all of them lie inside.
  always_comb begin
    if (rst_ni && past_valid && window_done) begin
      assert (busy_q);
      assert (window_ok[RngJobRing] == ref_job_ring);
      assert (window_ok[RngCplRing] == ref_cpl_ring);
      if (!rings_q) begin
        assert (window_ok[RngHeap] == ref_heap);
        assert (window_ok[RngBitmap] == ref_bitmap);
        assert (window_ok[RngLive] == ref_live);
        assert (window_ok[RngSpill] == ref_spill);
        assert (window_ok[RngRoot] == ref_root);
        assert (window_ok[RngSatbRing] == ref_satb_ring);
        assert (window_ok[RngSatbBuf] == ref_satb_buf);
        assert (window_ok[RngDisc] == ref_disc);
        assert ((&window_ok) == (ref_heap && ref_bitmap && ref_live && ref_spill && ref_root
                                 && ref_job_ring && ref_cpl_ring && ref_satb_ring
                                 && ref_satb_buf && ref_disc));
      end
    end
  end

  // each phase ends in a fixed number of cycles
  logic [4:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (rings_start_i || check_start_i) begin
      age_q <= '0;
    end else if (busy_q && age_q != '1) begin
      age_q <= age_q + 5'd1;
    end
  end

  always_comb begin
    if (rst_ni && past_valid && busy_q) begin
      assert (age_q <= (rings_q ? 5'd5 : 5'd19));
    end
  end

endmodule
