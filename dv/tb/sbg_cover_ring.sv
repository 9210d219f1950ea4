// ============================================================================
// sbg_cover_ring.sv : cover points of termination rounds
// ============================================================================

module sbg_cover_ring
  import sbg_pkg::*;
#(
    parameter int unsigned Slot = 0
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      start_valid_i,
    input ring_msg_t start_msg_i,
    input logic      return_valid_i,
    input ring_msg_t return_msg_i,
    input logic      term_i
);

  localparam int unsigned MaxRounds = 15;

  ring_msg_fields_t       start_msg;
  ring_msg_fields_t       return_msg;
  logic                   job_start;
  logic                   token_back;
  logic             [3:0] rounds_q;

  assign start_msg = ring_msg_fields_t'(start_msg_i);
  assign return_msg = ring_msg_fields_t'(return_msg_i);

  // first START pass leaving instance 0
  assign job_start = start_valid_i && (start_msg.mtype == MsgStart) && !start_msg.flag
                     && (start_msg.src == '0)
                     && (start_msg.slot == slot_t'(Slot));

  // a token on the link into instance 0 ends one round
  assign token_back = return_valid_i && (return_msg.mtype == MsgToken)
                      && (return_msg.slot == slot_t'(Slot));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rounds_q <= '0;
    end else if (job_start) begin
      rounds_q <= '0;
    end else if (token_back && (rounds_q != 4'(MaxRounds))) begin
      rounds_q <= rounds_q + 4'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Rounds at termination
  // --------------------------------------------------------------------------

  c_term_one_round :
  cover property (@(posedge clk_i) disable iff (!rst_ni) term_i && rounds_q == 4'd1);
  c_term_two_rounds :
  cover property (@(posedge clk_i) disable iff (!rst_ni) term_i && rounds_q == 4'd2);
  c_term_three_rounds :
  cover property (@(posedge clk_i) disable iff (!rst_ni) term_i && rounds_q == 4'd3);
  c_term_more_rounds :
  cover property (@(posedge clk_i) disable iff (!rst_ni) term_i && rounds_q > 4'd3);

endmodule
