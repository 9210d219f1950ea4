// ============================================================================
// sbg_markbit_flush.sv : bitmap cache flush walk
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_markbit_flush #(
    parameter  int unsigned Sets     = 32,
    parameter  int unsigned Ways     = 4,
    localparam int unsigned SetWidth = $clog2(Sets),
    localparam int unsigned WayWidth = $clog2(Ways)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  logic                flush_i,
    input  logic                drained_i,
    input  logic                idle_i,
    input  logic                step_i,
    output logic                active_o,
    output logic                walk_o,
    output logic [SetWidth-1:0] set_o,
    output logic [WayWidth-1:0] way_o,
    output logic                done_o
);
  /* verilator lint_on SYNCASYNCNET */

  localparam int unsigned Locations = Sets * Ways;
  localparam int unsigned LocWidth = SetWidth + WayWidth;

  typedef logic [LocWidth-1:0] loc_t;

  typedef enum logic [2:0] {
    FlushIdle  = 3'd0,
    FlushDrain = 3'd1,
    FlushWalk  = 3'd2,
    FlushWait  = 3'd3,
    FlushDone  = 3'd4
  } flush_state_e;

  flush_state_e state_q;
  loc_t         ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FlushIdle;
      ptr_q   <= '0;
    end else if (clear_i) begin
      state_q <= FlushIdle;
      ptr_q   <= '0;
    end else begin
      unique case (state_q)
        FlushIdle: begin
          if (flush_i) state_q <= FlushDrain;
        end
        FlushDrain: begin
          if (drained_i) state_q <= FlushWalk;
        end
        FlushWalk: begin
          if (step_i) begin
            ptr_q <= ptr_q + 1'b1;
            if (ptr_q == loc_t'(Locations - 1)) state_q <= FlushWait;
          end
        end
        FlushWait: begin
          if (idle_i) state_q <= FlushDone;
        end
        FlushDone: begin
        end
        default: begin
          state_q <= FlushIdle;
        end
      endcase
    end
  end

  assign active_o = state_q != FlushIdle;
  assign walk_o   = state_q == FlushWalk;
  assign set_o    = ptr_q[LocWidth-1:WayWidth];
  assign way_o    = ptr_q[WayWidth-1:0];
  assign done_o   = state_q == FlushDone;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_step_walking :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) step_i |-> walk_o);
`endif

endmodule
