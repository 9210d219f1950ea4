// ============================================================================
// sbg_scanner_desc.sv : direct-mapped type descriptor cache
// ============================================================================

module sbg_scanner_desc
  import sbg_pkg::*;
  import sbg_scanner_pkg::*;
#(
    parameter type         rd_rsp_t = mem_rd_rsp_t,
    parameter int unsigned Entries  = 64,
    parameter int unsigned Fills    = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // a load drops the entries of its slot, and the split puts the slot in
    // the top index bit
    input logic [NumSlots-1:0] load_i,
    input logic                split_i,

    // lookup, data one cycle later
    input  logic            lookup_i,
    input  slot_t           lookup_slot_i,
    input  offset_t         lookup_offset_i,
    output logic            lookup_valid_o,
    output logic            lookup_collide_o,
    output logic    [127:0] lookup_data_o,

    // fill issued, or dropped before its read was issued
    input logic                        fill_start_i,
    input logic    [$clog2(Fills)-1:0] fill_start_idx_i,
    input slot_t                       fill_start_slot_i,
    input offset_t                     fill_start_offset_i,
    input logic                        fill_cancel_i,
    input logic    [$clog2(Fills)-1:0] fill_cancel_idx_i,

    // fill pending for an index
    input  slot_t   query_slot_i,
    input  offset_t query_offset_i,
    output logic    query_pending_o,

    // fill data, written only when ok
    input logic                        fill_valid_i,
    input logic                        fill_ok_i,
    input logic    [$clog2(Fills)-1:0] fill_idx_i,
    input rd_rsp_t                     fill_rsp_i,

    // address of a fill read, for its fault
    input  logic    [$clog2(Fills)-1:0] fault_idx_i,
    output offset_t                     fault_offset_o,

    // fill written
    output logic                       wake_o,
    output logic [$clog2(Entries)-1:0] wake_index_o
);

  // ==========================================================================
  // Fields
  // ==========================================================================

  localparam int unsigned IndexWidth = $clog2(Entries);
  localparam int unsigned IndexLsb = 4;
  // The tag starts above the index of a split half, so an entry written
  // under either index rule is told apart under the other.
  localparam int unsigned TagLsb = IndexLsb + IndexWidth - 1;
  localparam int unsigned TagBits = OffsetWidth - TagLsb;
  localparam int unsigned HalfBit = 4;
  localparam int unsigned DescBits = 128;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [TagBits-1:0] tag_t;

  // RAM word: tag above the kept fields of descriptor word 0 above word 1
  typedef struct packed {
    tag_t        tag;
    desc_kept_t  word0;
    logic [63:0] word1;
  } entry_t;

  // Word 0 is kept with the code checked already, so that the reference
  // type and referent granule fit in the code's place.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic desc_kept_t keep_word0(logic [63:0] word0);
    type_desc_t desc;
    desc_kept_t kept;
    desc             = type_desc_t'(word0);
    kept             = '0;
    kept.granules    = desc.granules;
    kept.elem_log2   = desc.elem_log2;
    kept.offset_list = desc.offset_list;
    kept.kind        = desc.kind;
    kept.referent    = desc.referent;
    kept.ref_type    = desc.ref_type;
    kept.code_ok     = (desc.code == TypeDescCode);
    return kept;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t index_of(logic split, slot_t slot, offset_t offset);
    if (split) begin
      return {slot, offset[IndexLsb+:IndexWidth-1]};
    end
    return offset[IndexLsb+:IndexWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  index_t lookup_index;
  assign lookup_index = index_of(split_i, lookup_slot_i, lookup_offset_i);

  // ==========================================================================
  // Fill table
  // ==========================================================================

  logic   [Fills-1:0] fill_busy_q;
  index_t             fill_index_q[Fills];
  tag_t               fill_tag_q  [Fills];
  logic               fill_half_q [Fills];
  slot_t              fill_slot_q [Fills];
  logic               fill_take;
  entry_t             fill_entry;
  index_t             query_index;

  assign fill_take   = fill_valid_i && fill_ok_i;
  assign query_index = index_of(split_i, query_slot_i, query_offset_i);

  always_comb begin
    query_pending_o = 1'b0;
    for (int f = 0; f < Fills; f++) begin
      if (fill_busy_q[f] && (fill_index_q[f] == query_index)) begin
        query_pending_o = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_busy_q <= '0;
    end else begin
      if (fill_start_i) begin
        fill_busy_q[fill_start_idx_i] <= 1'b1;
      end
      if (fill_valid_i) begin
        fill_busy_q[fill_idx_i] <= 1'b0;
      end
      if (fill_cancel_i) begin
        fill_busy_q[fill_cancel_idx_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_start_i) begin
      fill_index_q[fill_start_idx_i] <= index_of(split_i, fill_start_slot_i, fill_start_offset_i);
      fill_slot_q[fill_start_idx_i]  <= fill_start_slot_i;
      fill_tag_q[fill_start_idx_i]   <= fill_start_offset_i[TagLsb+:TagBits];
      fill_half_q[fill_start_idx_i]  <= fill_start_offset_i[HalfBit];
    end
  end

  always_comb begin
    fill_entry     = '0;
    fill_entry.tag = fill_tag_q[fill_idx_i];
    if (fill_half_q[fill_idx_i]) begin
      fill_entry.word0 = keep_word0(fill_rsp_i.data[DescBits+:64]);
      fill_entry.word1 = fill_rsp_i.data[DescBits+64+:64];
    end else begin
      fill_entry.word0 = keep_word0(fill_rsp_i.data[0+:64]);
      fill_entry.word1 = fill_rsp_i.data[64+:64];
    end
  end

  // the index below the split bit and the tag keep every offset bit from 4
  assign fault_offset_o = {
    fill_tag_q[fault_idx_i], fill_index_q[fault_idx_i][IndexWidth-2:1], 5'd0
  };

  assign wake_o = fill_take;
  assign wake_index_o = fill_index_q[fill_idx_i];

  // ==========================================================================
  // Valid bits and data
  // ==========================================================================

  logic   [Entries-1:0] valid_q;
  slot_t  [Entries-1:0] owner_q;
  logic   [Entries-1:0] dropped;
  logic                 read_valid_q;
  logic                 collide_q;
  entry_t               read_entry;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      dropped[e] = load_i[owner_q[e]];
    end
  end

  // a hit also needs the entry to be of the slot that looks it up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      owner_q      <= '0;
      read_valid_q <= 1'b0;
      collide_q    <= 1'b0;
    end else begin
      valid_q <= valid_q & ~dropped;
      if (fill_take) begin
        valid_q[wake_index_o] <= 1'b1;
        owner_q[wake_index_o] <= fill_slot_q[fill_idx_i];
      end
      read_valid_q <= lookup_i && valid_q[lookup_index] && !dropped[lookup_index]
                   && (owner_q[lookup_index] == lookup_slot_i);
      collide_q <= lookup_i && fill_take && (wake_index_o == lookup_index);
    end
  end

  sbg_ram_1r1w #(
      .Words(Entries),
      .Width(DescBits)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (lookup_i),
      .raddr_i(lookup_index),
      .rdata_o(read_entry),
      .we_i   (fill_take),
      .waddr_i(wake_index_o),
      .wdata_i(fill_entry)
  );

  // the tag is compared by the lookup stage that takes the registered data
  assign lookup_valid_o   = read_valid_q;
  assign lookup_collide_o = collide_q;
  assign lookup_data_o    = read_entry;

  logic unused_bits;
  assign unused_bits = ^{lookup_offset_i, query_offset_i,
                         fill_rsp_i.beat, fill_rsp_i.last, fill_rsp_i.err, fill_rsp_i.poison,
                         fill_rsp_i.id};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_fill_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid_i |-> fill_busy_q[fill_idx_i]);

  a_fill_single_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_take |-> fill_rsp_i.last);

  a_fill_idle_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_start_i |-> !fill_busy_q[fill_start_idx_i]);

  a_fill_own_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_take |-> (fill_slot_q[fill_idx_i] == fill_rsp_i.slot));
`endif

endmodule
