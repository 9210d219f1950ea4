// ============================================================================
// sbg_rst_sync.sv : reset synchronizer and port enable
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions of every unit sample the reset
module sbg_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic port_en_o
);

  logic [1:0] catch_q;
  logic [1:0] sync_q;
  logic       port_en_q;

  // Only the catch flops see rst_ni, so a pulse that no edge sees still
  // clears them. The second catch flop makes every internal reset last at
  // least two cycles, so each unit and each neighbour sees it at two edges.
  // Both edges of the reset then pass the two synchronizer flops, and rst_no
  // changes only just after a rising edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      catch_q <= '0;
    end else begin
      catch_q <= {catch_q[0], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    sync_q <= {sync_q[0], catch_q[1]};
  end

  assign rst_no = sync_q[1];

  // Port enable of the AXI4 and register ports
  //
  // The far side of these ports is reset by rst_ni itself, so their valids
  // and readies fall with rst_ni and stay low until the internal reset is
  // released. The flop equals catch_q[1] && rst_no, without the glitch that
  // an AND would have where a pulse's catch flop rises at the edge at which
  // rst_no falls.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_en_q <= 1'b0;
    end else begin
      port_en_q <= catch_q[1] && sync_q[0];
    end
  end

  assign port_en_o = port_en_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // reset seen at an edge is passed on by the second edge after it
  a_reset_passed :
  assert property (@(posedge clk_i) !rst_ni |-> ##2 !rst_no)
  else $error("reset not passed on");

  // same for a low seen only at a falling edge
  a_pulse_passed :
  assert property (@(negedge clk_i) !rst_ni |-> ##2 !rst_no)
  else $error("reset between edges not passed on");

  a_two_cycles :
  assert property (@(posedge clk_i) $fell(rst_no) |=> !rst_no)
  else $error("internal reset shorter than two cycles");

  a_port_en_low :
  assert property (@(posedge clk_i) !rst_ni |-> !port_en_o)
  else $error("port enable high at an edge with rst_ni low");

  a_port_en :
  assert property (@(posedge clk_i) port_en_o == (catch_q[1] && rst_no))
  else $error("port enable differs from the second catch flop and the reset");

  // Release only after four edges with rst_ni high. A release in the time
  // step of a rising edge may reach the catch flops at that edge and fail
  // this check, so testbenches raise rst_ni between edges.
  a_release :
  assert property (@(posedge clk_i)
    $rose(rst_no) |-> $past(rst_ni, 2) && $past(rst_ni, 3) && $past(rst_ni, 4))
  else $error("reset released early");
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
