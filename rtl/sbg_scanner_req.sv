// ============================================================================
// sbg_scanner_req.sv : scanner read requests and heap translation
// ============================================================================

module sbg_scanner_req
  import sbg_pkg::*;
#(
    parameter type rd_req_t = mem_rd_req_t
) (
    input logic  clk_i,
    input logic  rst_ni,
    input logic  clear_i,
    input addr_t heap_pa_base_i,

    // object steps
    input  logic       step_valid_i,
    input  offset_t    step_offset_i,
    input  logic       step_line_i,
    input  client_id_t step_id_i,
    output logic       step_ready_o,

    // offset list walker
    input  logic       list_valid_i,
    input  offset_t    list_offset_i,
    input  client_id_t list_id_i,
    output logic       list_ready_o,

    output logic    rd_req_valid_o,
    output rd_req_t rd_req_o,
    input  logic    rd_req_ready_i
);

  // ==========================================================================
  // Queues
  // ==========================================================================

  localparam int unsigned StepDepth = 4;
  localparam int unsigned ListDepth = 2;
  localparam int unsigned LoWidth = 24;
  localparam int unsigned HiWidth = AddrWidth - LoWidth;

  typedef struct packed {
    offset_t    offset;
    logic       line;
    client_id_t id;
  } request_t;

  request_t       step_item;
  request_t       list_item;
  request_t       step_head;
  request_t       list_head;
  request_t       pick;
  logic           step_head_valid;
  logic           list_head_valid;
  logic     [1:0] gnt;
  logic           advance;

  assign step_item = '{offset: step_offset_i, line: step_line_i, id: step_id_i};
  assign list_item = '{offset: list_offset_i, line: 1'b1, id: list_id_i};

  logic [$clog2(StepDepth+1)-1:0] unused_step_count;

  sbg_fifo #(
      .T    (request_t),
      .Depth(StepDepth)
  ) u_step (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (step_valid_i),
      .in_data_i  (step_item),
      .in_ready_o (step_ready_o),
      .out_valid_o(step_head_valid),
      .out_data_o (step_head),
      .out_ready_i(advance && gnt[0]),
      .count_o    (unused_step_count)
  );

  logic [$clog2(ListDepth+1)-1:0] unused_list_count;

  sbg_fifo #(
      .T    (request_t),
      .Depth(ListDepth)
  ) u_list (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (list_valid_i),
      .in_data_i  (list_item),
      .in_ready_o (list_ready_o),
      .out_valid_o(list_head_valid),
      .out_data_o (list_head),
      .out_ready_i(advance && gnt[1]),
      .count_o    (unused_list_count)
  );

  sbg_rr_arb #(
      .N(2)
  ) u_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i ({list_head_valid, step_head_valid}),
      .ack_i (advance),
      .gnt_o (gnt)
  );

  assign pick = gnt[1] ? list_head : step_head;

  // ==========================================================================
  // Translation, low and high halves
  // ==========================================================================

  logic                     low_valid_q;
  logic       [LoWidth-1:0] low_sum_q;
  logic                     low_carry_q;
  logic       [HiWidth-1:0] low_high_q;
  logic                     low_line_q;
  client_id_t               low_id_q;
  logic                     low_free;
  logic       [  LoWidth:0] low_sum;
  addr_t                    pick_addr;

  assign pick_addr = addr_t'(pick.offset);
  assign low_sum   = {1'b0, pick_addr[LoWidth-1:0]} + {1'b0, heap_pa_base_i[LoWidth-1:0]};
  assign low_free  = !low_valid_q || !rd_req_valid_o || rd_req_ready_i;
  assign advance   = low_free && (step_head_valid || list_head_valid) && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
    end else if (clear_i) begin
      low_valid_q <= 1'b0;
    end else if (low_free) begin
      low_valid_q <= advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      low_sum_q   <= low_sum[LoWidth-1:0];
      low_carry_q <= low_sum[LoWidth];
      low_high_q  <= pick_addr[AddrWidth-1:LoWidth];
      low_line_q  <= pick.line;
      low_id_q    <= pick.id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_o <= 1'b0;
    end else if (clear_i) begin
      rd_req_valid_o <= 1'b0;
    end else if (!rd_req_valid_o || rd_req_ready_i) begin
      rd_req_valid_o <= low_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (low_valid_q && (!rd_req_valid_o || rd_req_ready_i)) begin
      rd_req_o <= '0;
      rd_req_o.rng <= RngHeap;
      rd_req_o.addr <= {
        low_high_q + heap_pa_base_i[AddrWidth-1:LoWidth] + HiWidth'(low_carry_q), low_sum_q
      };
      rd_req_o.line <= low_line_q;
      rd_req_o.id <= low_id_q;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   (rd_req_valid_o && !rd_req_ready_i) |=> (rd_req_valid_o && $stable(
      rd_req_o
  )));

  a_req_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o |-> (rd_req_o.line ? (rd_req_o.addr[5:0] == '0)
                                                     : (rd_req_o.addr[4:0] == '0)));
`endif

endmodule
