// ============================================================================
// sbg_scanner_gen.sv : slot range to line reads, one a cycle
// ============================================================================

module sbg_scanner_gen
  import sbg_pkg::*;
  import sbg_scanner_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input slot_set_t kill_i,
    input slot_set_t compressed_i,

    // ranges from dispatch
    input  logic         range_push_i,
    input  range_t       range_i,
    output logic   [2:0] range_free_o,

    // one line of slots
    output logic      job_valid_o,
    output slot_job_t job_o,
    input  logic      job_ready_i,

    // continuation of the array, after its chunk has left
    output logic         cont_valid_o,
    output stack_entry_t cont_entry_o,
    input  logic         cont_ready_i,

    // work events
    output logic  range_done_o,
    output slot_t range_slot_o,
    output logic  cont_done_o,
    output slot_t cont_slot_o,
    output logic  busy_o
);

  localparam int unsigned RangeDepth = 2;
  localparam int unsigned ContDepth = 2;

  // ==========================================================================
  // Range queue
  // ==========================================================================

  // A queued range can wait behind the other slot's active range until its
  // own slot has aborted and loaded again, so the queue marks the ranges of
  // an aborted slot dead, and a dead range leaves at once.
  // the queue keeps the slot, the range's top field, on its own
  typedef logic [$bits(range_t)-2:0] range_rest_t;

  range_t                                 range_head;
  range_rest_t                            range_rest;
  slot_t                                  range_slot;
  logic                                   range_dead;
  logic                                   range_valid;
  logic                                   range_load;
  logic                                   unused_range_ready;
  logic                                   range_pop;
  logic        [$clog2(RangeDepth+1)-1:0] range_count;

  sbg_scanner_queue #(
      .T       (range_rest_t),
      .Depth   (RangeDepth),
      .DropDead(1'b0)
  ) u_range_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill_i),
      .in_valid_i (range_push_i),
      .in_slot_i  (range_i.slot),
      .in_live_i  (1'b1),
      .in_data_i  (range_rest_t'(range_i)),
      .in_ready_o (unused_range_ready),
      .out_valid_o(range_valid),
      .out_dead_o (range_dead),
      .out_slot_o (range_slot),
      .out_data_o (range_rest),
      .out_ready_i(range_pop),
      .count_o    (range_count)
  );

  assign range_head   = range_t'({range_slot, range_rest});
  assign range_free_o = 3'(RangeDepth) - 3'(range_count);

  // ==========================================================================
  // Bitmap slots from the header line base
  // ==========================================================================

  // The bitmap is kept one bit a slot, so a line takes 16 bits of it in the
  // compressed mode and 8 in the other.
  logic [BitmapSlots-1:0] placed;
  logic [            1:0] position;
  logic                   compressed;
  logic                   killed;

  assign position   = range_head.position;
  assign compressed = compressed_i[range_head.slot];
  assign killed     = range_dead;

  always_comb begin
    if (compressed) begin
      placed = BitmapSlots'(range_head.payload.bitmap) << {position, 2'b00};
      if (range_head.skip) begin
        placed = placed >> 16;
      end
    end else begin
      placed = BitmapSlots'(range_head.payload.bitmap) << {position, 1'b0};
      if (range_head.skip) begin
        placed = placed >> 8;
      end
    end
  end

  // ==========================================================================
  // Active range
  // ==========================================================================

  logic   active_q;
  range_t active_q_range;

  // the range at the head of the queue is the one being walked
  assign active_q_range = range_head;
  logic           [BitmapSlots-1:0] bits_q;
  line_addr_t                       line_q;
  span_t                            left_q;
  logic                             first_q;
  referent_line_t                   referent_left_q;
  logic                             cont_in_ready;
  word_mask_t                       range_mask;
  word_mask_t                       pattern;
  word_mask_t                       mask;
  logic           [            3:0] word_low;
  logic           [            3:0] word_high;
  logic                             emit;
  logic                             last_line;
  logic                             step;

  always_comb begin
    word_low  = first_q ? {active_q_range.word_first, 2'd0} : 4'd0;
    word_high = (left_q == '0) ? active_q_range.word_last : 4'd15;
    for (int w = 0; w < WordsPerLine; w++) begin
      range_mask[w] = (4'(w) >= word_low) && (4'(w) <= word_high);
    end
    if (!active_q_range.use_bitmap) begin
      pattern = compressed ? 16'hFFFF : 16'h5555;
    end else if (compressed) begin
      pattern = bits_q[WordsPerLine-1:0];
    end else begin
      pattern = '0;
      for (int i = 0; i < WordsPerLine / 2; i++) begin
        pattern[2*i] = bits_q[i];
      end
    end
    mask = range_mask & pattern;
  end

  assign emit = active_q && (mask != '0) && !killed;
  assign last_line = (left_q == '0);

  // the last line waits for room for the continuation, and the range of an
  // aborting slot leaves at once
  assign step = active_q && !killed && (!emit || job_ready_i)
             && (!last_line || !active_q_range.cont_valid || cont_in_ready);

  assign range_load = range_valid && !active_q;
  assign range_pop = (step && last_line) || (active_q && killed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      left_q   <= '0;
      first_q  <= 1'b0;
    end else if (active_q && killed) begin
      active_q <= 1'b0;
      left_q   <= '0;
      first_q  <= 1'b0;
    end else if (range_load) begin
      active_q <= 1'b1;
      left_q   <= range_head.lines;
      first_q  <= 1'b1;
    end else if (step) begin
      active_q <= !last_line;
      left_q   <= left_q - span_t'(1);
      first_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (range_load) begin
      bits_q          <= placed;
      line_q          <= range_head.first;
      referent_left_q <= range_head.referent_line;
    end else if (step) begin
      bits_q          <= compressed ? (bits_q >> 16) : (bits_q >> 8);
      line_q          <= line_q + line_addr_t'(1);
      referent_left_q <= referent_left_q - referent_line_t'(1);
    end
  end

  // The referent's line is counted down from the first line. A range with a
  // referent is an instance of at most nine lines, so the count never wraps
  // back to zero.
  always_comb begin
    job_o                = '0;
    job_o.slot           = active_q_range.slot;
    job_o.line           = line_q;
    job_o.mask           = mask;
    job_o.referent       = active_q_range.referent;
    job_o.referent.valid = active_q_range.referent.valid && (referent_left_q == '0);
  end

  assign job_valid_o  = emit;
  assign range_done_o = step && last_line && !active_q_range.cont_valid;
  assign range_slot_o = active_q_range.slot;

  // ==========================================================================
  // Continuations
  // ==========================================================================

  // the kind of every queued entry is a continuation, so it is not kept
  typedef struct packed {
    chunk_t   chunk;
    granule_t granule;
  } cont_t;

  cont_t                           cont_in;
  cont_t                           cont_head;
  slot_t                           cont_slot;
  logic                            cont_drop;
  logic  [$clog2(ContDepth+1)-1:0] cont_count;

  assign cont_in = '{
          chunk: active_q_range.payload.array.cont.next_chunk,
          granule: {active_q_range.payload.array.cont.granule, active_q_range.position}
      };

  sbg_scanner_queue #(
      .T    (cont_t),
      .Depth(ContDepth)
  ) u_cont_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill_i),
      .in_valid_i (step && last_line && active_q_range.cont_valid),
      .in_slot_i  (active_q_range.slot),
      .in_live_i  (1'b1),
      .in_data_i  (cont_in),
      .in_ready_o (cont_in_ready),
      .out_valid_o(cont_valid_o),
      .out_dead_o (cont_drop),
      .out_slot_o (cont_slot),
      .out_data_o (cont_head),
      .out_ready_i(cont_ready_i),
      .count_o    (cont_count)
  );

  always_comb begin
    cont_entry_o         = '0;
    cont_entry_o.kind    = EntryContinuation;
    cont_entry_o.slot    = cont_slot;
    cont_entry_o.chunk   = cont_head.chunk;
    cont_entry_o.granule = cont_head.granule;
  end

  assign cont_done_o = cont_valid_o && cont_ready_i;
  assign cont_slot_o = cont_slot;
  assign busy_o      = range_valid || cont_valid_o || cont_drop;

  logic unused_bits;
  assign unused_bits = ^{cont_count, bits_q[BitmapSlots-1:WordsPerLine], unused_range_ready,
                         active_q_range.first, active_q_range.lines, active_q_range.payload.array.unused,
                         active_q_range.skip, active_q_range.referent_line};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_range_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill_i != '0))
                   range_push_i |-> (range_count < ($bits(
      range_count
  ))'(RangeDepth)));

  a_job_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill_i != '0))
                   (job_valid_o && !job_ready_i) |=> (job_valid_o && $stable(
      job_o
  )));

  // the referent's line is walked, and its slot is in the line's mask
  a_referent_line_walked :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill_i != '0))
                   (range_load && range_head.referent.valid)
                   |-> (span_t'(range_head.referent_line) <= range_head.lines));

  a_referent_in_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill_i != '0))
                   (active_q && !killed && active_q_range.referent.valid && (referent_left_q == '0))
                   |-> (job_valid_o && mask[{job_o.referent.word, 2'd0}]));

  // a range gives its referent to one line at most
  logic referent_given_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      referent_given_q <= 1'b0;
    end else if (range_load) begin
      referent_given_q <= 1'b0;
    end else if (job_valid_o && job_ready_i && job_o.referent.valid) begin
      referent_given_q <= 1'b1;
    end
  end

  a_referent_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (referent_given_q && job_valid_o) |-> !job_o.referent.valid);

  a_cont_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill_i != '0))
                   (cont_valid_o && !cont_ready_i) |=> (cont_valid_o && $stable(
      cont_entry_o
  )));
`endif

endmodule
