// ============================================================================
// sbg_cover_slots.sv : cover points where the two slots meet
// ============================================================================

module sbg_cover_slots
  import sbg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // split of the caches and the stack
    input logic split_i,

    // mark-bit unit stage 2
    input logic victim_i,
    input logic victim_valid_i,
    input slot_t victim_slot_i,
    input slot_t request_slot_i,
    input logic clear_i,

    // mark stack
    input logic array_full_i,
    input logic both_used_i,

    // ring channels
    input logic [NumSlots-1:0] credit_short_i,
    input logic [NumSlots-1:0] waiting_i
);

  logic split_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_q <= 1'b0;
    end else begin
      split_q <= split_i;
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_split_enter :
  cover property (@(posedge clk_i) disable iff (!rst_ni) split_i && !split_q);

  c_split_leave :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !split_i && split_q);

  c_cross_slot_evict :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  victim_i && victim_valid_i && (victim_slot_i != request_slot_i));

  c_clear_meets_victim :
  cover property (@(posedge clk_i) disable iff (!rst_ni) victim_i && clear_i);

  c_stacks_meet :
  cover property (@(posedge clk_i) disable iff (!rst_ni) array_full_i && both_used_i);

  c_both_channels_short :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (credit_short_i & waiting_i) == '1);

endmodule
