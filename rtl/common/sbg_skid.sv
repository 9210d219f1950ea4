// ============================================================================
// sbg_skid.sv : two-entry skid buffer with a registered ready
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_skid #(
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clear_i,
    input  logic in_valid_i,
    input  T     in_data_i,
    output logic in_ready_o,
    output logic out_valid_o,
    output T     out_data_o,
    input  logic out_ready_i,
    output logic spare_valid_o,
    output T     spare_data_o
);
  /* verilator lint_on SYNCASYNCNET */

  // The output entry is the head. The spare entry fills only when the head
  // is stalled, and the input ready is the spare entry being empty.
  logic head_valid_q;
  logic spare_valid_q;
  T     head_q;
  T     spare_q;

  logic push;
  logic pop;

  assign in_ready_o    = !spare_valid_q;
  assign out_valid_o   = head_valid_q;
  assign out_data_o    = head_q;

  // the entry behind the head, for a unit that must see everything queued
  assign spare_valid_o = spare_valid_q;
  assign spare_data_o  = spare_q;

  assign push          = in_valid_i && in_ready_o && !clear_i;
  assign pop           = head_valid_q && out_ready_i;

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (clear_i) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      if (!head_valid_q || pop) begin
        head_valid_q  <= spare_valid_q || push;
        spare_valid_q <= 1'b0;
      end else if (push) begin
        spare_valid_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Data
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (!head_valid_q || pop) begin
      head_q <= spare_valid_q ? spare_q : in_data_i;
    end
    if (push && head_valid_q && !pop) begin
      spare_q <= in_data_i;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_spare_behind_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> head_valid_q);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (out_valid_o && !out_ready_i && !clear_i)
                   |=> (out_valid_o && $stable(
      out_data_o
  )));

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> !push);
`endif

endmodule
