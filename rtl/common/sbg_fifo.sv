// ============================================================================
// sbg_fifo.sv : flop-based valid/ready FIFO
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_fifo #(
    parameter type         T     = logic,
    parameter int unsigned Depth = 2
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       in_valid_i,
    input  T                           in_data_i,
    output logic                       in_ready_o,
    output logic                       out_valid_o,
    output T                           out_data_o,
    input  logic                       out_ready_i,
    output logic [$clog2(Depth+1)-1:0] count_o
);
  /* verilator lint_on SYNCASYNCNET */

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  localparam ptr_t LastSlot = ptr_t'(Depth - 1);
  localparam count_t FullCount = count_t'(Depth);

  T       storage_q[Depth];
  ptr_t   head_q;
  ptr_t   tail_q;
  count_t count_q;

  logic   push;
  logic   pop;

  assign in_ready_o  = (count_q != FullCount);
  assign out_valid_o = (count_q != '0);
  assign count_o     = count_q;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // --------------------------------------------------------------------------
  // Pointers and count
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= (tail_q == LastSlot) ? '0 : tail_q + ptr_t'(1);
      end
      if (pop) begin
        head_q <= (head_q == LastSlot) ? '0 : head_q + ptr_t'(1);
      end
      if (push && !pop) begin
        count_q <= count_q + count_t'(1);
      end else if (pop && !push) begin
        count_q <= count_q - count_t'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  // The read is decoded entry by entry, so a head code past the last entry
  // of a depth that is not a power of two reads zero and not an unknown.
  always_comb begin
    out_data_o = '0;
    for (int i = 0; i < Depth; i++) begin
      if (head_q == ptr_t'(i)) begin
        out_data_o = storage_q[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push && !clear_i) begin
      storage_q[tail_q] <= in_data_i;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  if ((2 ** CountWidth) - 1 > Depth) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount);
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q == FullCount) |-> !push);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (out_valid_o && !out_ready_i && !clear_i)
                   |=> (out_valid_o && $stable(
      out_data_o
  )));
`endif

endmodule
