// ============================================================================
// sbg_markbit_data.sv : bitmap data RAM and test-and-set stages
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_markbit_data
  import sbg_pkg::*;
#(
    parameter  int unsigned RamWords     = 256,
    parameter  int unsigned LineBitWidth = 9,
    localparam int unsigned RamAddrWidth = $clog2(RamWords),
    localparam int unsigned LineWidth    = GranuleWidth - LineBitWidth
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic         [    NumSlots-1:0] kill_i,
    // operation leaving stage 2
    input  logic                            read_i,
    input  logic         [RamAddrWidth-1:0] addr_i,
    input  logic                            op_mark_i,
    input  logic                            op_clear_i,
    input  logic                            op_evict_i,
    input  slot_t                           slot_i,
    input  logic         [   LineWidth-1:0] line_i,
    input  logic         [LineBitWidth-1:0] bit_i,
    // fill beat from the memory, written as it arrives
    input  logic                            beat_valid_i,
    input  logic         [RamAddrWidth-1:0] beat_addr_i,
    input  slot_t                           beat_slot_i,
    input  logic         [   DataWidth-1:0] beat_data_i,
    // RAM port and pipeline state seen by stage 2
    output logic                            ram_busy_o,
    output logic                            credit_ok_o,
    output logic         [    NumSlots-1:0] busy_o,
    // stage 4 results
    output logic         [RamAddrWidth-1:0] s4_addr_o,
    output logic                            dirty_o,
    output logic                            evict_beat_o,
    output logic         [   DataWidth-1:0] evict_data_o,
    output logic                            fresh_o,
    output logic                            unmark_o,
    output slot_t                           slot_o,
    output granule_t                        granule_o,
    output logic                            push_valid_o,
    output stack_entry_t                    push_entry_o,
    input  logic                            push_ready_i,
    output work_delta_t  [    NumSlots-1:0] work_dec_o
);
  /* verilator lint_on SYNCASYNCNET */

  localparam int unsigned WordBitWidth = 8;
  localparam int unsigned PushDepth = 2;
  localparam int unsigned PushCountWidth = $clog2(PushDepth + 1);

  typedef logic [DataWidth-1:0] word_t;
  typedef logic [RamAddrWidth-1:0] ram_addr_t;

  // ---- stage 3
  logic                           s3_valid_q;
  logic                           s3_mark_q;
  logic                           s3_clear_q;
  logic                           s3_evict_q;
  slot_t                          s3_slot_q;
  logic      [     LineWidth-1:0] s3_line_q;
  logic      [  LineBitWidth-1:0] s3_bit_q;
  ram_addr_t                      s3_addr_q;

  // ---- stage 4
  logic                           s4_valid_q;
  logic                           s4_write_q;
  logic                           s4_fresh_q;
  logic                           s4_mark_q;
  logic                           s4_clear_q;
  logic                           s4_evict_q;
  slot_t                          s4_slot_q;
  ram_addr_t                      s4_addr_q;
  word_t                          s4_data_q;
  granule_t                       s4_granule_q;

  word_t                          ram_rdata;
  logic                           ram_busy;
  logic      [PushCountWidth-1:0] push_count;
  logic      [  PushCountWidth:0] credit_used;

  assign ram_busy = s4_valid_q && s4_write_q;

  // ==========================================================================
  // Bitmap data RAM
  // ==========================================================================

  sbg_ram_sp #(
      .Words(RamWords),
      .Width(DataWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (read_i || ram_busy),
      .we_i   (ram_busy),
      .addr_i (ram_busy ? s4_addr_q : addr_i),
      .wdata_i(s4_data_q),
      .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // Stage 3: test and modify
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_mark_q  <= op_mark_i;
    s3_clear_q <= op_clear_i;
    s3_evict_q <= op_evict_i;
    s3_slot_q  <= slot_i;
    s3_line_q  <= line_i;
    s3_bit_q   <= bit_i;
    s3_addr_q  <= addr_i;
  end

  // Writes go ahead of reads on the RAM port, so only the one request in
  // stage 4 can still be writing a word that stage 3 read.
  word_t s3_word;
  word_t s3_mask;
  logic  s3_forward;
  logic  s3_bit;
  logic  s3_fresh;
  logic  s3_write;
  word_t s3_result;

  assign s3_forward = ram_busy && (s4_addr_q == s3_addr_q);
  assign s3_mask = word_t'(1) << s3_bit_q[WordBitWidth-1:0];

  always_comb begin
    s3_word   = s3_forward ? s4_data_q : ram_rdata;
    s3_bit    = s3_word[s3_bit_q[WordBitWidth-1:0]];
    s3_fresh  = s3_mark_q && !s3_bit;
    s3_write  = s3_fresh || (s3_clear_q && s3_bit);
    s3_result = s3_word;
    if (s3_mark_q) s3_result = s3_word | s3_mask;
    if (s3_clear_q) s3_result = s3_word & ~s3_mask;
  end

  // ==========================================================================
  // Stage 4: write, push, count
  // ==========================================================================

  // A fill beat goes straight to stage 4. Stage 2 reads nothing in the cycle
  // before a beat may arrive, so stage 3 is empty whenever one does.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_write_q <= 1'b0;
      s4_fresh_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q || beat_valid_i;
      s4_write_q <= (s3_valid_q && s3_write) || beat_valid_i;
      s4_fresh_q <= s3_valid_q && s3_fresh;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_mark_q    <= s3_mark_q && !beat_valid_i;
    s4_clear_q   <= s3_clear_q && !beat_valid_i;
    s4_evict_q   <= s3_evict_q && !beat_valid_i;
    s4_slot_q    <= beat_valid_i ? beat_slot_i : s3_slot_q;
    s4_addr_q    <= beat_valid_i ? beat_addr_i : s3_addr_q;
    s4_data_q    <= beat_valid_i ? beat_data_i : s3_result;
    s4_granule_q <= {s3_line_q, s3_bit_q};
  end

  // A request of a loading or aborting slot still writes its word, which
  // is harmless, but sets no dirty bit and reports nothing.
  logic s4_live;

  assign s4_live = s4_valid_q && !kill_i[s4_slot_q];

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      busy_o[s] = (s3_valid_q && (s3_slot_q == slot_t'(s))) ||
          (s4_valid_q && (s4_slot_q == slot_t'(s)));
      work_dec_o[s] = work_delta_t'(s4_live && (s4_slot_q == slot_t'(s)) &&
                                    (s4_mark_q || s4_clear_q) && !s4_fresh_q);
    end
  end

  assign ram_busy_o = ram_busy;
  assign s4_addr_o = s4_addr_q;
  assign dirty_o = ram_busy && (s4_mark_q || s4_clear_q) && !kill_i[s4_slot_q];
  assign evict_beat_o = s4_valid_q && s4_evict_q;
  assign evict_data_o = s4_data_q;
  assign fresh_o = s4_live && s4_fresh_q;
  assign unmark_o = ram_busy && s4_clear_q;
  assign slot_o = s4_slot_q;
  assign granule_o = s4_granule_q;

  // ==========================================================================
  // Push queue
  // ==========================================================================

  // A newly set mark must find room in the push queue once it reaches
  // stage 4, so every mark in stages 3 and 4 holds a slot.
  assign credit_used = (PushCountWidth + 1)'(push_count) +
      (PushCountWidth + 1)'(s3_valid_q && s3_mark_q) +
      (PushCountWidth + 1)'(s4_valid_q && s4_mark_q);
  assign credit_ok_o = credit_used < (PushCountWidth + 1)'(PushDepth);

  // Only the slot and granule are queued, the rest of the entry is constant.
  typedef struct packed {
    slot_t    slot;
    granule_t granule;
  } push_item_t;

  push_item_t push_item;

  /* verilator lint_off PINCONNECTEMPTY */  // the queue is sized by credit, never full
  sbg_fifo #(
      .T    (push_item_t),
      .Depth(PushDepth)
  ) u_push_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (fresh_o),
      .in_data_i  ({s4_slot_q, s4_granule_q}),
      .in_ready_o (),
      .out_valid_o(push_valid_o),
      .out_data_o (push_item),
      .out_ready_i(push_ready_i),
      .count_o    (push_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    push_entry_o         = '0;
    push_entry_o.kind    = EntryObject;
    push_entry_o.slot    = push_item.slot;
    push_entry_o.granule = push_item.granule;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fresh_o |-> (push_count < PushCountWidth'(PushDepth)));

  a_no_read_under_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_i && ram_busy));

  a_beat_meets_empty_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> !s3_valid_q);

  a_one_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q |-> $onehot(
      {s3_mark_q, s3_clear_q, s3_evict_q}
  ));

  a_push_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (push_valid_o && !push_ready_i) |=> (push_valid_o && $stable(
      push_entry_o
  )));
`endif

endmodule
