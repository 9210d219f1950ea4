// ============================================================================
// sbg_scanner_desc.sv : direct-mapped type descriptor cache
// ============================================================================

module sbg_scanner_desc
  import sbg_pkg::*;
#(
    parameter type         rd_rsp_t = mem_rd_rsp_t,
    parameter int unsigned Entries  = 64,
    parameter int unsigned Fills    = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // lookup, first cycle
    input logic    lookup_i,
    input offset_t lookup_offset_i,

    // lookup, second cycle
    input  offset_t         check_offset_i,
    output logic            hit_o,
    output logic    [127:0] data_o,
    output logic            retry_o,
    output logic            pending_o,

    // fill request, second cycle
    input  logic                     fill_req_i,
    output logic                     fill_grant_o,
    output logic [$clog2(Fills)-1:0] fill_id_o,

    // fill data
    input logic    rsp_valid_i,
    input rd_rsp_t rsp_i,

    // fill written
    output logic                       wake_o,
    output logic [$clog2(Entries)-1:0] wake_index_o
);

  // ==========================================================================
  // Fields of a descriptor offset
  // ==========================================================================

  localparam int unsigned IndexWidth = $clog2(Entries);
  localparam int unsigned IndexLsb = 4;
  localparam int unsigned TagLsb = IndexLsb + IndexWidth;
  localparam int unsigned TagBits = OffsetWidth - TagLsb;
  localparam int unsigned FillWidth = $clog2(Fills);
  localparam int unsigned HalfBit = 4;
  localparam int unsigned DescBits = 128;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [FillWidth-1:0] fill_t;

  index_t lookup_index;
  index_t check_index;
  tag_t   check_tag;
  logic   unused_bits;

  assign lookup_index = lookup_offset_i[IndexLsb+:IndexWidth];
  assign check_index = check_offset_i[IndexLsb+:IndexWidth];
  assign check_tag = check_offset_i[TagLsb+:TagBits];
  assign unused_bits  = ^{lookup_offset_i[TagLsb+:TagBits], lookup_offset_i[IndexLsb-1:0],
                          check_offset_i[HalfBit-1:0], rsp_i.beat, rsp_i.err, rsp_i.poison};

  // ==========================================================================
  // Tags
  // ==========================================================================

  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] pending_q;
  tag_t               tag_q        [Entries];
  logic               read_valid_q;
  tag_t               read_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= lookup_i && valid_q[lookup_index] && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_i) begin
      read_tag_q <= tag_q[lookup_index];
    end
  end

  assign hit_o = read_valid_q && (read_tag_q == check_tag);

  // ==========================================================================
  // Fill table
  // ==========================================================================

  logic   [Fills-1:0] fill_valid_q;
  index_t             fill_index_q [Fills];
  tag_t               fill_tag_q   [Fills];
  logic               fill_half_q  [Fills];
  logic               fill_take;
  fill_t              rsp_fill;
  logic               wake_q;
  index_t             wake_index_q;

  always_comb begin
    fill_id_o = '0;
    for (int f = Fills - 1; f >= 0; f--) begin
      if (!fill_valid_q[f]) begin
        fill_id_o = fill_t'(f);
      end
    end
  end

  assign pending_o = pending_q[check_index];
  assign fill_grant_o = fill_req_i && !pending_q[check_index] && !fill_valid_q[fill_id_o]
                        && !clear_i;
  assign fill_take = rsp_valid_i && !clear_i;
  assign rsp_fill = fill_t'(rsp_i.id);
  assign wake_o = fill_take;
  assign wake_index_o = fill_index_q[rsp_fill];

  // a fill written in this or the last cycle was not seen by the tag read
  assign retry_o = (wake_o && (wake_index_o == check_index))
                || (wake_q && (wake_index_q == check_index));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      pending_q    <= '0;
      fill_valid_q <= '0;
      wake_q       <= 1'b0;
      wake_index_q <= '0;
    end else if (clear_i) begin
      valid_q      <= '0;
      pending_q    <= '0;
      fill_valid_q <= '0;
      wake_q       <= 1'b0;
    end else begin
      wake_q       <= wake_o;
      wake_index_q <= wake_index_o;
      if (fill_grant_o) begin
        fill_valid_q[fill_id_o] <= 1'b1;
        pending_q[check_index]  <= 1'b1;
      end
      if (fill_take) begin
        fill_valid_q[rsp_fill]  <= 1'b0;
        pending_q[wake_index_o] <= 1'b0;
        valid_q[wake_index_o]   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_grant_o) begin
      fill_index_q[fill_id_o] <= check_index;
      fill_tag_q[fill_id_o]   <= check_tag;
      fill_half_q[fill_id_o]  <= check_offset_i[HalfBit];
    end
    if (fill_take) begin
      tag_q[wake_index_o] <= fill_tag_q[rsp_fill];
    end
  end

  // ==========================================================================
  // Data RAM
  // ==========================================================================

  sbg_ram_1r1w #(
      .Words(Entries),
      .Width(DescBits)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (lookup_i),
      .raddr_i(lookup_index),
      .rdata_o(data_o),
      .we_i   (fill_take),
      .waddr_i(wake_index_o),
      .wdata_i(fill_half_q[rsp_fill] ? rsp_i.data[DescBits+:DescBits] : rsp_i.data[0+:DescBits])
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_fill_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   fill_take |-> fill_valid_q[rsp_fill]);

  a_fill_single_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) fill_take |-> rsp_i.last);

  a_one_fill_per_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   fill_grant_o |-> !pending_q[check_index]);
`endif

endmodule
