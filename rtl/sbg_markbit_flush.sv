// ============================================================================
// sbg_markbit_flush.sv : bitmap cache flush walk, one slot at a time
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_markbit_flush
  import sbg_pkg::*;
#(
    parameter  int unsigned Sets     = 32,
    parameter  int unsigned Ways     = 4,
    localparam int unsigned SetWidth = $clog2(Sets),
    localparam int unsigned WayWidth = $clog2(Ways)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [NumSlots-1:0] kill_i,
    input  logic [NumSlots-1:0] flush_i,
    input  logic [NumSlots-1:0] drained_i,
    input  logic [NumSlots-1:0] idle_i,
    input  logic                step_i,
    output logic                walk_o,
    output slot_t               slot_o,
    output logic [SetWidth-1:0] set_o,
    output logic [WayWidth-1:0] way_o,
    output logic [NumSlots-1:0] done_o
);
  /* verilator lint_on SYNCASYNCNET */

  localparam int unsigned Locations = Sets * Ways;
  localparam int unsigned LocWidth = SetWidth + WayWidth;

  typedef logic [LocWidth-1:0] loc_t;

  typedef enum logic [1:0] {
    FlushIdle  = 2'd0,
    FlushDrain = 2'd1,
    FlushWalk  = 2'd2,
    FlushWait  = 2'd3
  } flush_state_e;

  flush_state_e                state_q;
  loc_t                        ptr_q;
  slot_t                       slot_q;
  logic         [NumSlots-1:0] pending_q;
  logic         [NumSlots-1:0] done_q;
  logic                        cut_q;
  logic                        start;
  slot_t                       start_slot;

  // ---- next slot to walk, slot 0 first
  assign start      = (state_q == FlushIdle) && (pending_q != '0);
  assign start_slot = pending_q[0] ? slot_t'(0) : slot_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= FlushIdle;
      ptr_q     <= '0;
      slot_q    <= '0;
      pending_q <= '0;
      done_q    <= '0;
      cut_q     <= 1'b0;
    end else begin
      pending_q <= (pending_q | flush_i) & ~kill_i;
      done_q    <= done_q & ~kill_i;
      if (start) begin
        slot_q                <= start_slot;
        cut_q                 <= 1'b0;
        pending_q[start_slot] <= 1'b0;
      end
      unique case (state_q)
        FlushIdle: begin
          if (start) state_q <= FlushDrain;
        end
        FlushDrain: begin
          if (kill_i[slot_q]) begin
            state_q <= FlushWait;
            cut_q   <= 1'b1;
          end else if (drained_i[slot_q]) begin
            state_q <= FlushWalk;
          end
        end
        FlushWalk: begin
          // an abort ends the walk, and its slot reports no flush
          if (kill_i[slot_q]) begin
            state_q <= FlushWait;
            ptr_q   <= '0;
            cut_q   <= 1'b1;
          end else if (step_i) begin
            ptr_q <= ptr_q + 1'b1;
            if (ptr_q == loc_t'(Locations - 1)) state_q <= FlushWait;
          end
        end
        FlushWait: begin
          if (kill_i[slot_q]) cut_q <= 1'b1;
          if (idle_i[slot_q]) begin
            state_q <= FlushIdle;
            if (!cut_q && !kill_i[slot_q]) done_q[slot_q] <= 1'b1;
          end
        end
        default: begin
          state_q <= FlushIdle;
        end
      endcase
    end
  end

  assign walk_o = state_q == FlushWalk;
  assign slot_o = slot_q;
  assign set_o  = ptr_q[LocWidth-1:WayWidth];
  assign way_o  = ptr_q[WayWidth-1:0];
  assign done_o = done_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_step_walking :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_i |-> walk_o);
`endif

endmodule
