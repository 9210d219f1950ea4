// ============================================================================
// sbg_cover_disc.sv : cover points of discovery list writes
// ============================================================================

module sbg_cover_disc
  import sbg_pkg::*;
  import sbg_tb_pkg::*;
#(
    parameter int unsigned Instance = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // write address and data channels of the instance
    input logic                  awvalid_i,
    input logic                  awready_i,
    input addr_t                 awaddr_i,
    input logic                  wvalid_i,
    input logic                  wready_i,
    input logic [DataWidth-1:0]  wdata_i,
    input logic [DataWidth/8-1:0] wstrb_i,
    input logic                  wlast_i
);

  typedef enum logic [1:0] {
    WriteOther  = 2'd0,
    WriteList   = 2'd1,
    WriteHeader = 2'd2,
    WriteEmpty  = 2'd3
  } write_kind_e;

  write_kind_e kinds[$];
  logic        first_beat;
  logic        list_full;
  logic        list_partial;
  logic        header_write;
  logic        header_overflow;
  logic        empty_header;
  logic        both_slots;

  // kind of a write by the area it hits, an area of one block having no list
  function automatic write_kind_e kind_of(addr_t addr);
    for (int s = 0; s < NumSlots; s++) begin
      foreach (ranges[s][Instance][k]) begin
        if (ranges[s][Instance][k].rng == RngDisc && {1'b0, addr} >= {1'b0, ranges[s][Instance][k].base}
            && {1'b0, addr} < ranges[s][Instance][k].limit) begin
          if (addr - ranges[s][Instance][k].base >= addr_t'(DiscHeaderBytes)) return WriteList;
          if (ranges[s][Instance][k].limit - {1'b0, ranges[s][Instance][k].base} == DiscHeaderBytes)
            return WriteEmpty;
          return WriteHeader;
        end
      end
    end
    return WriteOther;
  endfunction

  function automatic bit slot_discovers(int unsigned slot);
    foreach (ranges[slot][Instance][k]) if (ranges[slot][Instance][k].rng == RngDisc) return 1'b1;
    return 1'b0;
  endfunction

  // W beats follow their AWs in order, because every write has ID 0.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kinds.delete();
      first_beat      <= 1'b1;
      list_full       <= 1'b0;
      list_partial    <= 1'b0;
      header_write    <= 1'b0;
      header_overflow <= 1'b0;
      empty_header    <= 1'b0;
      both_slots      <= 1'b0;
    end else begin
      list_full       <= 1'b0;
      list_partial    <= 1'b0;
      header_write    <= 1'b0;
      header_overflow <= 1'b0;
      empty_header    <= 1'b0;
      both_slots      <= 1'b0;
      if (awvalid_i && awready_i) kinds.push_back(kind_of(awaddr_i));
      if (wvalid_i && wready_i && kinds.size() != 0) begin
        case (kinds[0])
          WriteList: begin
            list_full    <= wstrb_i == '1;
            list_partial <= wstrb_i != '1;
          end
          WriteHeader, WriteEmpty: begin
            header_write <= first_beat;
            empty_header <= first_beat && kinds[0] == WriteEmpty;
            header_overflow <= first_beat && wdata_i[64*DiscWordSoftOverflows+:128] != '0;
          end
          default: ;
        endcase
        both_slots <= kinds[0] != WriteOther && block_active[0] && block_active[1] &&
            slot_discovers(0) && slot_discovers(1);
        first_beat <= wlast_i;
        if (wlast_i) void'(kinds.pop_front());
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_list_beat_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) list_full);

  c_list_beat_partial :
  cover property (@(posedge clk_i) disable iff (!rst_ni) list_partial);

  c_header_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) header_write);

  c_header_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) header_overflow);

  c_header_zero_size :
  cover property (@(posedge clk_i) disable iff (!rst_ni) empty_header);

  c_both_slots_discover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) both_slots);

endmodule
