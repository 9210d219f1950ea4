// ============================================================================
// sbg_markbit_wb.sv : bitmap write-back buffer and line writes
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_markbit_wb
  import sbg_pkg::*;
#(
    parameter type         wr_req_t  = mem_wr_req_t,
    parameter int unsigned LineWidth = 27
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic                    abort_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the base is line aligned
    input  addr_t                   bitmap_base_i,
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
    output logic                    wr_req_valid_o,
    output wr_req_t                 wr_req_o,
    input  logic                    wr_req_ready_i
);
  /* verilator lint_on SYNCASYNCNET */

  localparam int unsigned LineLsb = $clog2(LineBytes);
  localparam int unsigned LowWidth = 21;
  localparam int unsigned HighWidth = AddrWidth - LineLsb - LowWidth;
  localparam int unsigned LineAddrWidth = AddrWidth - LineLsb;
  localparam int unsigned AddrDelay = 2;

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
  logic                          last_beat;
  logic                          write_fire;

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
    end else if (clear_i) begin
      state_q  <= WbFree;
      settle_q <= '0;
    end else begin
      settle_q <= {settle_q[AddrDelay-2:0], 1'b1};
      if (line_load_i) settle_q <= '0;
      if (reserve_i) begin
        state_q <= WbReserved;
      end else if (last_beat) begin
        state_q <= beat_dirty_i ? WbFull : WbFree;
      end else if (write_fire) begin
        state_q <= WbFree;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_load_i) line_q <= line_i;
    if (beat_valid_i) data_q[beat_word_i] <= beat_data_i;
  end

  // ==========================================================================
  // Line address, two halves
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    low_q <= {1'b0, bitmap_base_i[LineLsb+:LowWidth]} + {1'b0, line_q[LowWidth-1:0]};
    line_addr_q <= {
      bitmap_base_i[AddrWidth-1-:HighWidth] +
          HighWidth'(line_q[LineWidth-1:LowWidth]) +
          HighWidth'(low_q[LowWidth]),
      low_q[LowWidth-1:0]
    };
  end

  always_comb begin
    wr_req_o      = '0;
    wr_req_o.rng  = RngBitmap;
    wr_req_o.addr = {line_addr_q, LineLsb'(0)};
    wr_req_o.line = 1'b1;
    wr_req_o.data = {data_q[1], data_q[0]};
    wr_req_o.strb = '1;
  end

  assign wr_req_valid_o = (state_q == WbFull) && settle_q[AddrDelay-1] && !abort_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_reserve_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   reserve_i |-> (state_q == WbFree));

  a_line_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   line_load_i |-> (reserve_i || (state_q == WbReserved)));

  a_beat_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   beat_valid_i |-> (state_q == WbReserved));

  a_address_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   (state_q == WbFull) |-> settle_q[AddrDelay-1]);

  a_wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i || abort_i)
                   (wr_req_valid_o && !wr_req_ready_i) |=> (wr_req_valid_o && $stable(
      wr_req_o
  )));
`endif

endmodule
