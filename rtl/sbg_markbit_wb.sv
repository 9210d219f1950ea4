// ============================================================================
// sbg_markbit_wb.sv : bitmap write-back buffer and line writes
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_markbit_wb
  import sbg_pkg::*;
#(
    parameter type         wr_req_t  = mem_wr_req_t,
    parameter int unsigned LineWidth = 28
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic    [ NumSlots-1:0] kill_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the base is line aligned
    input  addr_t   [ NumSlots-1:0] bitmap_base_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    reserve_i,
    input  logic                    line_load_i,
    input  logic    [LineWidth-1:0] line_i,
    input  logic                    beat_valid_i,
    input  logic                    beat_word_i,
    input  logic    [DataWidth-1:0] beat_data_i,
    input  logic                    beat_dirty_i,
    output logic                    busy_o,
    output logic    [LineWidth-1:0] line_o,
    output slot_t                   slot_o,
    output logic                    wr_req_valid_o,
    output wr_req_t                 wr_req_o,
    input  logic                    wr_req_ready_i
);
  /* verilator lint_on SYNCASYNCNET */

  localparam int unsigned LineLsb = $clog2(LineBytes);
  localparam int unsigned LowWidth = 21;
  localparam int unsigned HighWidth = AddrWidth - LineLsb - LowWidth;
  localparam int unsigned LineAddrWidth = AddrWidth - LineLsb;
  localparam int unsigned IndexWidth = LineWidth - 1;
  localparam int unsigned AddrDelay = 3;

  typedef enum logic [1:0] {
    WbFree     = 2'd0,
    WbReserved = 2'd1,
    WbFull     = 2'd2
  } wb_state_e;

  wb_state_e                     state_q;
  logic      [    LineWidth-1:0] line_q;
  logic      [    DataWidth-1:0] data_q      [2];
  logic      [       LowWidth:0] low_q;
  logic      [LineAddrWidth-1:0] line_addr_q;
  logic      [    AddrDelay-1:0] settle_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the base is line aligned
  addr_t                         base_q;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t                         slot;
  logic                          last_beat;
  logic                          write_fire;

  assign slot = line_q[LineWidth-1];

  assign last_beat  = beat_valid_i && beat_word_i;
  assign write_fire = wr_req_valid_o && wr_req_ready_i;
  assign busy_o     = state_q != WbFree;
  assign line_o     = line_q;

  // ==========================================================================
  // Buffer state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= WbFree;
      settle_q <= '0;
    end else begin
      settle_q <= {settle_q[AddrDelay-2:0], 1'b1};
      if (line_load_i) settle_q <= '0;
      // a line of a loading or aborting slot is dropped, not written
      if (reserve_i) begin
        state_q <= WbReserved;
      end else if (last_beat) begin
        state_q <= (beat_dirty_i && !kill_i[slot]) ? WbFull : WbFree;
      end else if (write_fire || ((state_q == WbFull) && kill_i[slot])) begin
        state_q <= WbFree;
      end
    end
  end

  // the slot's base is selected into a register of its own
  always_ff @(posedge clk_i) begin
    if (line_load_i) line_q <= line_i;
    if (line_load_i) base_q <= bitmap_base_i[line_i[LineWidth-1]];
    if (beat_valid_i) data_q[beat_word_i] <= beat_data_i;
  end

  // ==========================================================================
  // Line address, two halves
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    low_q <= {1'b0, base_q[LineLsb+:LowWidth]} + {1'b0, line_q[LowWidth-1:0]};
    line_addr_q <= {
      base_q[AddrWidth-1-:HighWidth] +
          HighWidth'(line_q[IndexWidth-1:LowWidth]) +
          HighWidth'(low_q[LowWidth]),
      low_q[LowWidth-1:0]
    };
  end

  always_comb begin
    wr_req_o      = '0;
    wr_req_o.slot = slot;
    wr_req_o.rng  = RngBitmap;
    wr_req_o.addr = {line_addr_q, LineLsb'(0)};
    wr_req_o.line = 1'b1;
    wr_req_o.data = {data_q[1], data_q[0]};
    wr_req_o.strb = '1;
  end

  assign wr_req_valid_o = (state_q == WbFull) && settle_q[AddrDelay-1] && !kill_i[slot];
  assign slot_o = slot;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_reserve_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reserve_i |-> (state_q == WbFree));

  a_line_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_load_i |-> (reserve_i || (state_q == WbReserved)));

  a_beat_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_i |-> (state_q == WbReserved));

  a_address_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q == WbFull) |-> settle_q[AddrDelay-1]);

  a_wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i[slot])
                   (wr_req_valid_o && !wr_req_ready_i) |=> (wr_req_valid_o && $stable(
      wr_req_o
  )));
`endif

endmodule
