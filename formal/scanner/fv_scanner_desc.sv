// ============================================================================
// fv_scanner_desc.sv : descriptor cache slots and index rule harness
// ============================================================================

module fv_scanner_desc
  import sbg_pkg::*;
  import sbg_scanner_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic        [NumSlots-1:0] load_i,
    input logic                       split_i,
    input logic                       lookup_i,
    input slot_t                      lookup_slot_i,
    input offset_t                    lookup_offset_i,
    input logic                       fill_start_i,
    input logic        [         1:0] fill_start_idx_i,
    input slot_t                      fill_start_slot_i,
    input offset_t                    fill_start_offset_i,
    input logic                       fill_cancel_i,
    input logic        [         1:0] fill_cancel_idx_i,
    input slot_t                      query_slot_i,
    input offset_t                    query_offset_i,
    input logic                       fill_valid_i,
    input logic                       fill_ok_i,
    input logic        [         1:0] fill_idx_i,
    input mem_rd_rsp_t                fill_rsp_i,
    input logic        [         1:0] fault_idx_i,
    input slot_t                      watch_slot_i,
    input offset_t                    watch_offset_i,
    input logic        [        38:0] watch_word0_i,
    input logic        [        63:0] watch_word1_i
);

  // ==========================================================================
  // Design, as the scanner sizes it
  // ==========================================================================

  localparam int unsigned Entries = 64;
  localparam int unsigned Fills = 4;
  localparam int unsigned TagLsb = 9;

  logic            lookup_valid;
  logic            lookup_collide;
  logic    [127:0] lookup_data;
  logic            query_pending;
  logic            wake;
  logic    [  5:0] wake_index;
  offset_t         fault_offset;

  sbg_scanner_desc #(
      .rd_rsp_t(mem_rd_rsp_t),
      .Entries (Entries),
      .Fills   (Fills)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .load_i             (load_i),
      .split_i            (split_i),
      .lookup_i           (lookup_i),
      .lookup_slot_i      (lookup_slot_i),
      .lookup_offset_i    (lookup_offset_i),
      .lookup_valid_o     (lookup_valid),
      .lookup_collide_o   (lookup_collide),
      .lookup_data_o      (lookup_data),
      .fill_start_i       (fill_start_i),
      .fill_start_idx_i   (fill_start_idx_i),
      .fill_start_slot_i  (fill_start_slot_i),
      .fill_start_offset_i(fill_start_offset_i),
      .fill_cancel_i      (fill_cancel_i),
      .fill_cancel_idx_i  (fill_cancel_idx_i),
      .query_slot_i       (query_slot_i),
      .query_offset_i     (query_offset_i),
      .query_pending_o    (query_pending),
      .fill_valid_i       (fill_valid_i),
      .fill_ok_i          (fill_ok_i),
      .fill_idx_i         (fill_idx_i),
      .fill_rsp_i         (fill_rsp_i),
      .fault_idx_i        (fault_idx_i),
      .fault_offset_o     (fault_offset),
      .wake_o             (wake),
      .wake_index_o       (wake_index)
  );

  // ==========================================================================
  // Fill ids as the scanner uses them
  // ==========================================================================

  logic    past_valid = 1'b0;
  logic    [Fills-1:0] busy_q;
  slot_t   fill_slot_q  [Fills];
  offset_t fill_offset_q[Fills];

  always_ff @(posedge clk_i) begin
    past_valid <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      if (fill_start_i) begin
        busy_q[fill_start_idx_i] <= 1'b1;
      end
      if (fill_valid_i) begin
        busy_q[fill_idx_i] <= 1'b0;
      end
      if (fill_cancel_i) begin
        busy_q[fill_cancel_idx_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_start_i) begin
      fill_slot_q[fill_start_idx_i]   <= fill_start_slot_i;
      fill_offset_q[fill_start_idx_i] <= fill_start_offset_i;
    end
  end

  // One descriptor of one slot is watched. Every fill of it returns the same
  // words, as a descriptor in memory does not change during a job.
  // The watched descriptor is taken from free inputs in the first cycle and
  // held from then on.
  slot_t          watch_slot;
  offset_t        watch_offset;
  logic    [38:0] watch_word0;
  logic    [63:0] watch_word1;

  always_ff @(posedge clk_i) begin
    if (!past_valid) begin
      watch_slot   <= watch_slot_i;
      watch_offset <= watch_offset_i;
      watch_word0  <= watch_word0_i;
      watch_word1  <= watch_word1_i;
    end
  end

  logic fill_watched;

  assign fill_watched = (fill_slot_q[fill_idx_i] == watch_slot)
                     && (fill_offset_q[fill_idx_i] == watch_offset);

  always_comb begin
    if (!past_valid) begin
      assume (!rst_ni);
    end
    assume (watch_offset[3:0] == '0);
    assume (fill_start_offset_i[3:0] == '0);
    assume (lookup_offset_i[3:0] == '0);
    assume (!fill_start_i || !busy_q[fill_start_idx_i]);
    assume (!fill_valid_i || busy_q[fill_idx_i]);
    assume (!fill_cancel_i || busy_q[fill_cancel_idx_i]);
    assume (!(fill_valid_i && fill_cancel_i && (fill_idx_i == fill_cancel_idx_i)));
    assume (!(fill_start_i && fill_cancel_i && (fill_start_idx_i == fill_cancel_idx_i)));
    assume (!(fill_start_i && fill_valid_i && (fill_start_idx_i == fill_idx_i)));
    if (fill_valid_i) begin
      assume (fill_rsp_i.last);
      assume (fill_rsp_i.slot == fill_slot_q[fill_idx_i]);
      if (fill_ok_i && fill_watched) begin
        if (fill_offset_q[fill_idx_i][4]) begin
          assume (fill_rsp_i.data[128+:39] == watch_word0);
          assume (fill_rsp_i.data[192+:64] == watch_word1);
        end else begin
          assume (fill_rsp_i.data[0+:39] == watch_word0);
          assume (fill_rsp_i.data[64+:64] == watch_word1);
        end
      end
    end
  end

  // ==========================================================================
  // The watched descriptor, cached since its last fill and no load after
  // ==========================================================================

  logic watch_cached_q;
  logic looked_q;
  logic looked_cached_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_cached_q  <= 1'b0;
      looked_q        <= 1'b0;
      looked_cached_q <= 1'b0;
    end else begin
      if (load_i[watch_slot]) begin
        watch_cached_q <= 1'b0;
      end
      if (fill_valid_i && fill_ok_i && fill_watched) begin
        watch_cached_q <= 1'b1;
      end
      looked_q <= lookup_i && (lookup_slot_i == watch_slot) && (lookup_offset_i == watch_offset);
      looked_cached_q <= watch_cached_q && !load_i[watch_slot];
    end
  end

  logic hit;
  assign hit = looked_q && lookup_valid && !lookup_collide
            && (lookup_data[96+:32] == watch_offset[TagLsb+:32]);

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A hit on the watched descriptor, under either index rule and whatever
  // rule the entry was written under, returns the words of that slot's
  // descriptor, and never follows a load of its slot without a new fill.
  always @(posedge clk_i) begin
    if (past_valid && rst_ni) begin
      if (hit) begin
        assert (looked_cached_q);
        // word 0 as kept: granules, element size, list flag and kind in
        // place, and the code's check, reference type and referent below
        assert (lookup_data[64+16+:16] == watch_word0[31:16]);
        assert (lookup_data[64+12+:2] == watch_word0[13:12]);
        assert (lookup_data[64+8+:3] == watch_word0[10:8]);
        assert (lookup_data[64+3+:5] == watch_word0[38:34]);
        assert (lookup_data[64+1+:2] == watch_word0[33:32]);
        assert (lookup_data[64] == (watch_word0[7:0] == 8'hc5));
        assert (lookup_data[0+:64] == watch_word1);
      end
      if (fill_start_i) begin
        assert (!busy_q[fill_start_idx_i] && !u_dut.fill_busy_q[fill_start_idx_i]);
      end
    end
  end

`ifdef FV_COVER
  // a hit after the index rule changed under the entry
  logic filled_split_q;
  logic looked_split_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_split_q <= 1'b0;
      looked_split_q <= 1'b0;
    end else begin
      if (fill_valid_i && fill_ok_i && fill_watched) begin
        filled_split_q <= split_i;
      end
      looked_split_q <= split_i;
    end
  end

  always @(posedge clk_i) begin
    if (past_valid && rst_ni) begin
      cover (hit && (filled_split_q != looked_split_q));
    end
  end
`endif

  logic unused_bits;
  assign unused_bits = ^{query_pending, wake, wake_index, fault_offset};

endmodule
