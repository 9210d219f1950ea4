// ============================================================================
// sbg_markbit_tags.sv : bitmap cache tag, valid, dirty and lock flops
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_markbit_tags
  import sbg_pkg::*;
#(
    parameter  int unsigned Sets         = 32,
    parameter  int unsigned Ways         = 4,
    parameter  int unsigned LineTagWidth = 22,
    localparam int unsigned SetWidth     = $clog2(Sets),
    localparam int unsigned WayWidth     = $clog2(Ways)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [    NumSlots-1:0] kill_i,
    // stage 1 lookup
    input  logic [    SetWidth-1:0] lookup_set_i,
    input  logic [LineTagWidth-1:0] lookup_tag_i,
    output logic [        Ways-1:0] lookup_hit_o,
    output logic [LineTagWidth-1:0] lookup_tag_o    [Ways],
    // stage 2 view and updates
    input  logic [    SetWidth-1:0] s2_set_i,
    output logic [        Ways-1:0] s2_valid_o,
    output logic [        Ways-1:0] s2_locked_o,
    output logic [        Ways-1:0] s2_dirty_o,
    output logic [        Ways-1:0] s2_slot_o,
    input  logic                    lock_i,
    input  logic                    invalidate_i,
    input  logic [    WayWidth-1:0] lock_way_i,
    input  logic                    take_i,
    input  logic [    WayWidth-1:0] take_way_i,
    input  logic                    fill_i,
    input  logic [    WayWidth-1:0] fill_way_i,
    input  logic [LineTagWidth-1:0] fill_tag_i,
    input  logic                    unlock_i,
    input  logic [    SetWidth-1:0] unlock_set_i,
    input  logic [    WayWidth-1:0] unlock_way_i,
    // stage 4 dirty bit
    input  logic [    SetWidth-1:0] s4_set_i,
    input  logic [    WayWidth-1:0] s4_way_i,
    input  logic                    dirty_set_i,
    input  logic                    dirty_clear_i,
    output logic                    s4_dirty_o,
    // admission and flush walk
    input  logic [    SetWidth-1:0] admit_set_i,
    output logic [        Ways-1:0] admit_unlocked_o,
    input  logic                    flush_slot_i,
    input  logic [    SetWidth-1:0] flush_set_i,
    input  logic [    WayWidth-1:0] flush_way_i,
    output logic                    flush_dirty_o
);
  /* verilator lint_on SYNCASYNCNET */

  typedef logic [Ways-1:0] way_vec_t;
  typedef logic [LineTagWidth-1:0] line_tag_t;

  line_tag_t way_tag [Ways];
  way_vec_t  slot_vec[Sets];
  way_vec_t  valid_q [Sets];
  way_vec_t  dirty_q [Sets];
  way_vec_t  locked_q[Sets];
  way_vec_t  cleared [Sets];

  // ==========================================================================
  // Tag flops
  // ==========================================================================

  // Stage 1 reads the flops of its own set and compares at once. Only the
  // fill in stage 2 of this cycle is not in the flops yet, so it is patched.
  // The tags are plain flops rather than sbg_flop_ram, whose inverted
  // storage synthesizes to about 580 more cells here.
  for (genvar w = 0; w < Ways; w++) begin : g_way
    line_tag_t tag_q[Sets];

    always_ff @(posedge clk_i) begin
      if (fill_i && (fill_way_i == WayWidth'(w))) tag_q[s2_set_i] <= fill_tag_i;
    end

    assign way_tag[w] = tag_q[lookup_set_i];

    // the slot is the top bit of every tag
    for (genvar s = 0; s < Sets; s++) begin : g_set
      assign slot_vec[s][w] = tag_q[s][LineTagWidth-1];
    end
  end

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      lookup_tag_o[w] = way_tag[w];
    end
    if (fill_i && (s2_set_i == lookup_set_i)) lookup_tag_o[fill_way_i] = fill_tag_i;
    for (int w = 0; w < Ways; w++) begin
      lookup_hit_o[w] = valid_q[lookup_set_i][w] && (lookup_tag_o[w] == lookup_tag_i);
    end
  end

  // ==========================================================================
  // Reads
  // ==========================================================================

  assign s2_valid_o       = valid_q[s2_set_i];
  assign s2_locked_o      = locked_q[s2_set_i];
  assign s2_dirty_o       = dirty_q[s2_set_i];
  assign s2_slot_o        = slot_vec[s2_set_i];
  assign s4_dirty_o       = dirty_q[s4_set_i][s4_way_i];
  assign admit_unlocked_o = ~locked_q[admit_set_i];
  assign flush_dirty_o    = valid_q[flush_set_i][flush_way_i] && dirty_q[flush_set_i][flush_way_i] &&
      (slot_vec[flush_set_i][flush_way_i] == flush_slot_i);

  // ==========================================================================
  // Load and abort clear
  // ==========================================================================

  // A way of a loading or aborting slot is cleared only while its tag names
  // that slot and it is unlocked, and a victim choice of the same cycle
  // wins. A stale clear would drop the other slot's new allocation.
  always_comb begin
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < Ways; w++) begin
        cleared[s][w] = valid_q[s][w] && !locked_q[s][w] && kill_i[slot_vec[s][w]] &&
            !(lock_i && (s2_set_i == SetWidth'(s)) && (lock_way_i == WayWidth'(w)));
      end
    end
  end

  // ==========================================================================
  // Updates
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Sets; s++) begin
        valid_q[s]  <= '0;
        dirty_q[s]  <= '0;
        locked_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < Sets; s++) begin
        valid_q[s] <= valid_q[s] & ~cleared[s];
        dirty_q[s] <= dirty_q[s] & ~cleared[s];
      end
      if (lock_i) locked_q[s2_set_i][lock_way_i] <= 1'b1;
      if (invalidate_i) valid_q[s2_set_i][lock_way_i] <= 1'b0;
      if (take_i) valid_q[s2_set_i][take_way_i] <= 1'b0;
      if (fill_i) valid_q[s2_set_i][fill_way_i] <= 1'b1;
      if (unlock_i) locked_q[unlock_set_i][unlock_way_i] <= 1'b0;
      if (dirty_set_i) dirty_q[s4_set_i][s4_way_i] <= 1'b1;
      if (dirty_clear_i) dirty_q[s4_set_i][s4_way_i] <= 1'b0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_lock_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lock_i |-> !locked_q[s2_set_i][lock_way_i]);

  a_fill_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_i |-> (locked_q[s2_set_i][fill_way_i] && !valid_q[s2_set_i][fill_way_i]));

  a_unlock_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   unlock_i |-> locked_q[unlock_set_i][unlock_way_i]);

  a_take_own_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take_i |-> (valid_q[s2_set_i][take_way_i] && !locked_q[s2_set_i][take_way_i]));

  a_dirty_one_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(dirty_set_i && dirty_clear_i));

  // a fill never makes a second valid copy of a line in its set
  for (genvar w = 0; w < Ways; w++) begin : g_one_copy
    a_one_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (fill_i && (fill_way_i != WayWidth'(w)) && valid_q[s2_set_i][w]) |->
                     (g_way[w].tag_q[s2_set_i] != fill_tag_i));
  end
`endif

endmodule
