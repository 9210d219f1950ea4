// ============================================================================
// sbg_filter_list.sv : discovery list decision and counts of the filter
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_filter_list
  import sbg_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // only the discover bit and the list size are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_ctx_t      [NumSlots-1:0] ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [NumSlots-1:0] job_load_i,
    input  logic                         scan_turn_i,
    input  slot_t                        scan_slot_i,
    input  referent_tag_t                scan_tag_i,
    input  logic                         candidate_i,
    input  slot_t                        candidate_slot_i,
    output logic                         tagged_o,
    output logic                         entry_o,
    output ref_list_e                    entry_list_o,
    output list_index_t                  entry_index_o,
    output granule_t                     entry_holder_o,
    output disc_count_t   [NumSlots-1:0] list_count_o
);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Tag through the stages
  // ==========================================================================

  // The tag follows the reference through the four decode stages without
  // reset or enable, and the filter's stage valid and live bits qualify it.
  localparam int unsigned Stages = 4;

  logic      [Stages-1:0] tagged_q;
  ref_list_e              list_q   [Stages];
  granule_t               holder_q [Stages];

  always_ff @(posedge clk_i) begin
    tagged_q[0] <= scan_turn_i && scan_tag_i.valid && ctx_i[scan_slot_i].discover;
    list_q[0]   <= scan_tag_i.list;
    holder_q[0] <= scan_tag_i.holder;
    for (int i = 1; i < Stages; i++) begin
      tagged_q[i] <= tagged_q[i-1];
      list_q[i]   <= list_q[i-1];
      holder_q[i] <= holder_q[i-1];
    end
  end

  // ==========================================================================
  // Decision
  // ==========================================================================

  list_index_t    [NumSlots-1:0][NumLists-1:0] entries_q;
  list_overflow_t [NumSlots-1:0][NumLists-1:0] overflows_q;
  logic           [NumSlots-1:0][NumLists-1:0] full_q;

  ref_list_e                                   stage_list;
  logic                                        listed;
  logic                                        overflow;

  assign stage_list = list_q[Stages-1];
  assign listed = candidate_i && tagged_q[Stages-1] && !full_q[candidate_slot_i][stage_list];
  assign overflow = candidate_i && tagged_q[Stages-1] && full_q[candidate_slot_i][stage_list];

  assign tagged_o = tagged_q[Stages-1];
  assign entry_o = listed;
  assign entry_list_o = stage_list;
  assign entry_index_o = entries_q[candidate_slot_i][stage_list];
  assign entry_holder_o = holder_q[Stages-1];

  // ==========================================================================
  // Counts per slot and list
  // ==========================================================================

  // The full flag is worked out again every cycle from the slot's list size,
  // so a size that settles after the load is still followed. Both compares
  // run on flops beside the decision, which only picks one of them.
  list_index_t [NumSlots-1:0]               room;
  logic        [NumSlots-1:0][NumLists-1:0] pick;
  logic        [NumSlots-1:0][NumLists-1:0] take;
  logic        [NumSlots-1:0][NumLists-1:0] overflowed;
  list_index_t [NumSlots-1:0][NumLists-1:0] entries_next;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      room[s] = list_index_t'({ctx_i[s].disc_blocks, {ListBlockLog2{1'b0}}});
      for (int l = 0; l < NumLists; l++) begin
        pick[s][l]         = (candidate_slot_i == slot_t'(s)) && (stage_list == ref_list_e'(l));
        take[s][l]         = listed && pick[s][l];
        overflowed[s][l]   = overflow && pick[s][l];
        entries_next[s][l] = entries_q[s][l] + list_index_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q   <= '0;
      overflows_q <= '0;
      full_q      <= '1;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        for (int l = 0; l < NumLists; l++) begin
          if (job_load_i[s]) begin
            entries_q[s][l]   <= '0;
            overflows_q[s][l] <= '0;
            full_q[s][l]      <= (room[s] == '0);
          end else begin
            if (take[s][l]) begin
              entries_q[s][l] <= entries_next[s][l];
            end
            if (overflowed[s][l] && (overflows_q[s][l] != '1)) begin
              overflows_q[s][l] <= overflows_q[s][l] + list_overflow_t'(1);
            end
            if (take[s][l]) begin
              full_q[s][l] <= entries_next[s][l] == room[s];
            end else begin
              full_q[s][l] <= entries_q[s][l] == room[s];
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      list_count_o[s].entries   = entries_q[s];
      list_count_o[s].overflows = overflows_q[s];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // entries given since each slot's load
  list_index_t [NumSlots-1:0][NumLists-1:0] given_q;
  logic                                     started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      given_q   <= '0;
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
      for (int s = 0; s < NumSlots; s++) begin
        for (int l = 0; l < NumLists; l++) begin
          if (job_load_i[s]) begin
            given_q[s][l] <= '0;
          end else if (take[s][l]) begin
            given_q[s][l] <= given_q[s][l] + list_index_t'(1);
          end
        end
      end
    end
  end

  logic        stage_below_room;
  list_index_t stage_room;

  assign stage_room       = room[candidate_slot_i];
  assign stage_below_room = 32'(entry_index_o) < 32'(stage_room);

  a_index_in_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) listed |-> stage_below_room);

  a_overflow_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   overflow |-> (32'(entry_index_o) == 32'(stage_room)));

  a_listed_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (candidate_i && tagged_q[Stages-1] && stage_below_room) |-> listed);

  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(listed && overflow));

  a_entries_given :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entries_q == given_q);

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_check
    for (genvar l = 0; l < NumLists; l++) begin : g_list_check
      a_full :
      assert property (@(posedge clk_i) disable iff (!rst_ni) (started_q && $stable(
          ctx_i[s].disc_blocks
      )) |-> (full_q[s][l] == (entries_q[s][l] == room[s])));

      a_overflow_saturates :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       ((overflows_q[s][l] == '1) && !job_load_i[s]) |=> (overflows_q[s][l] == '1));
    end
  end
`endif

endmodule
