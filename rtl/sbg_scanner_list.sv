// ============================================================================
// sbg_scanner_list.sv : offset list walker for instance objects
// ============================================================================

module sbg_scanner_list
  import sbg_pkg::*;
#(
    parameter type         rd_rsp_t  = mem_rd_rsp_t,
    parameter int unsigned Buffers   = 2,
    parameter int unsigned IdBase    = 20,
    parameter int unsigned SlotWidth = 5
) (
    input logic    clk_i,
    input logic    rst_ni,
    input logic    clear_i,
    input logic    compressed_i,
    input offset_t heap_limit_i,

    // object to walk
    input  logic                    start_i,
    input  logic    [SlotWidth-1:0] start_slot_i,
    input  offset_t                 start_list_i,
    input  offset_t                 start_object_i,
    input  logic    [         35:0] start_size_i,
    output logic                    start_ready_o,

    // list line reads
    output logic       req_valid_o,
    output offset_t    req_offset_o,
    output client_id_t req_id_o,
    input  logic       req_ready_i,
    input  logic       rsp_valid_i,
    input  rd_rsp_t    rsp_i,

    // slot lines found
    output logic                    line_valid_o,
    output offset_t                 line_offset_o,
    output logic    [         15:0] line_mask_o,
    output logic    [SlotWidth-1:0] line_slot_o,
    input  logic                    line_ready_i,

    // walk finished, with the header line's own slots
    output logic                 done_o,
    output logic [SlotWidth-1:0] done_slot_o,
    output logic [         15:0] done_mask_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned WordsPerLine = 16;
  localparam int unsigned CountWidth = 12;
  localparam int unsigned ListLines = (OffsetListMax + WordsPerLine) / WordsPerLine;
  localparam int unsigned LineNoWidth = $clog2(ListLines + 1);
  localparam int unsigned PosWidth = 33;
  localparam int unsigned ObjLineWidth = PosWidth - 6;

  typedef logic [LineNoWidth-1:0] line_no_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [PosWidth-1:0] pos_t;
  typedef logic [ObjLineWidth-1:0] obj_line_t;
  typedef logic [15:0] mask_t;

  localparam offset_t LineSize = offset_t'(LineBytes);

  // ==========================================================================
  // Walk state
  // ==========================================================================

  logic                     active_q;
  logic     [SlotWidth-1:0] slot_q;
  offset_t                  next_offset_q;
  offset_t                  header_q;
  logic     [          1:0] pos_q;
  logic     [         35:0] size_q;
  count_t                   count_q;
  logic                     count_known_q;
  line_no_t                 issued_q;
  line_no_t                 walk_line_q;
  logic     [          3:0] walk_word_q;
  logic                     stop_q;
  line_no_t                 stop_line_q;
  line_no_t                 total_lines;
  logic                     walk_end_q;

  assign start_ready_o = !active_q;
  assign total_lines   = line_no_t'(({1'b0, count_q} + 13'(WordsPerLine)) >> 4);

  // ==========================================================================
  // List line reads
  // ==========================================================================

  logic [2*DataWidth-1:0] buffer_q     [Buffers];
  logic [    Buffers-1:0] busy_q;
  logic [    Buffers-1:0] full_q;
  logic                   issue_buffer;
  logic                   may_issue;
  logic                   beyond_limit;
  logic                   rsp_buffer;

  assign issue_buffer = issued_q[0];
  assign beyond_limit = (next_offset_q >= heap_limit_i);
  assign may_issue    = active_q && !stop_q && !busy_q[issue_buffer]
                        && ((issued_q == '0) || (count_known_q && (issued_q < total_lines)));
  assign req_valid_o = may_issue && !beyond_limit;
  assign req_offset_o = next_offset_q;
  assign req_id_o = client_id_t'(IdBase + 32'(issue_buffer));
  assign rsp_buffer = rsp_i.id[0];

  // ==========================================================================
  // Entry read, first stage
  // ==========================================================================

  logic        walk_full;
  logic [31:0] walk_value;
  logic [11:0] walk_index;
  logic        walk_end;
  logic        walk_last;
  logic        walk_go;
  logic        stop_here;
  logic        push;
  logic        stage_free;
  logic        stage_valid_q;
  logic        stage_end_q;
  logic        stage_hit_q;
  pos_t        stage_pos_q;

  assign walk_full  = active_q && !walk_end_q && full_q[walk_line_q[0]];
  assign walk_value = buffer_q[walk_line_q[0]][32*walk_word_q+:32];
  assign walk_index = {walk_line_q[7:0], walk_word_q};

  // word 0 holds the count; the entry numbered count is the last one
  assign walk_end   = (walk_index == '0) ? (walk_value == '0) : (walk_index >= 12'(count_q));
  assign walk_last  = walk_end || (walk_word_q == 4'(WordsPerLine - 1));
  assign stop_here  = active_q && !walk_end_q && stop_q && (walk_line_q == stop_line_q);
  assign walk_go    = walk_full && stage_free;
  assign push       = stage_free && (walk_go || stop_here);

  // ==========================================================================
  // Coalescing, second stage
  // ==========================================================================

  logic            cur_valid_q;
  obj_line_t       cur_line_q;
  mask_t           cur_mask_q;
  mask_t           header_mask_q;
  obj_line_t       stage_line;
  logic      [3:0] stage_word;
  logic            new_line;
  logic            hit_step;
  logic            end_step;
  logic            stage_take;

  assign stage_line = stage_pos_q[PosWidth-1:6];
  assign stage_word = compressed_i ? stage_pos_q[5:2] : {stage_pos_q[5:3], 1'b0};

  // a pending line leaves when a slot falls in another line or the walk ends
  assign new_line = stage_hit_q && (stage_line != '0) && cur_valid_q && (stage_line != cur_line_q);
  assign line_valid_o = stage_valid_q && (stage_hit_q ? new_line : (stage_end_q && cur_valid_q));
  assign hit_step = stage_valid_q && stage_hit_q && (!new_line || line_ready_i);
  assign end_step = stage_valid_q && !stage_hit_q && stage_end_q && (!cur_valid_q || line_ready_i);
  assign stage_take   = (hit_step && !stage_end_q) || end_step
                        || (stage_valid_q && !stage_hit_q && !stage_end_q);
  assign stage_free = !stage_valid_q || stage_take;

  assign line_offset_o = header_q + offset_t'({cur_line_q, 6'd0});
  assign line_mask_o = cur_mask_q;
  assign line_slot_o = slot_q;
  assign done_o = end_step;
  assign done_slot_o = slot_q;
  assign done_mask_o = header_mask_q;

  logic unused_bits;
  assign unused_bits = ^{rsp_i.err, rsp_i.poison, stage_pos_q[1:0]};

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      busy_q        <= '0;
      full_q        <= '0;
      count_known_q <= 1'b0;
      stop_q        <= 1'b0;
      walk_end_q    <= 1'b0;
      stage_valid_q <= 1'b0;
      stage_hit_q   <= 1'b0;
      cur_valid_q   <= 1'b0;
    end else if (clear_i) begin
      active_q      <= 1'b0;
      busy_q        <= '0;
      full_q        <= '0;
      count_known_q <= 1'b0;
      stop_q        <= 1'b0;
      walk_end_q    <= 1'b0;
      stage_valid_q <= 1'b0;
      stage_hit_q   <= 1'b0;
      cur_valid_q   <= 1'b0;
    end else begin

      // start
      if (start_i && !active_q) begin
        active_q      <= 1'b1;
        count_known_q <= 1'b0;
        stop_q        <= 1'b0;
        walk_end_q    <= 1'b0;
        cur_valid_q   <= 1'b0;
      end

      // issue, or stop at the heap limit
      if (may_issue && beyond_limit) begin
        stop_q <= 1'b1;
      end
      if (req_valid_o && req_ready_i) begin
        busy_q[issue_buffer] <= 1'b1;
      end
      if (rsp_valid_i && rsp_i.last) begin
        full_q[rsp_buffer] <= 1'b1;
      end

      // walk one word
      if (walk_go) begin
        if (walk_index == '0) begin
          count_known_q <= 1'b1;
        end
        if (walk_last) begin
          busy_q[walk_line_q[0]] <= 1'b0;
          full_q[walk_line_q[0]] <= 1'b0;
        end
      end
      if (push && (stop_here || walk_end)) begin
        walk_end_q <= 1'b1;
      end

      // stage
      if (push) begin
        stage_valid_q <= 1'b1;
        stage_hit_q   <= walk_go && (walk_index != '0) && (36'(walk_value) < size_q);
      end else if (stage_take) begin
        stage_valid_q <= 1'b0;
        stage_hit_q   <= 1'b0;
      end else if (hit_step) begin
        stage_hit_q <= 1'b0;
      end

      // coalesce
      if (hit_step && (stage_line != '0)) begin
        cur_valid_q <= 1'b1;
      end
      if (end_step) begin
        cur_valid_q <= 1'b0;
        active_q    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && !active_q) begin
      slot_q        <= start_slot_i;
      next_offset_q <= start_list_i;
      header_q      <= start_object_i & ~(LineSize - offset_t'(1));
      pos_q         <= start_object_i[5:4];
      size_q        <= start_size_i;
      issued_q      <= '0;
      walk_line_q   <= '0;
      walk_word_q   <= '0;
      header_mask_q <= '0;
      count_q       <= '0;
    end
    if (req_valid_o && req_ready_i) begin
      issued_q      <= issued_q + 1'b1;
      next_offset_q <= next_offset_q + LineSize;
    end
    if (may_issue && beyond_limit && !stop_q) begin
      stop_line_q <= issued_q;
    end
    if (rsp_valid_i) begin
      buffer_q[rsp_buffer][DataWidth*rsp_i.beat+:DataWidth] <= rsp_i.data;
    end
    if (walk_go) begin
      if (walk_index == '0) begin
        count_q <= (walk_value > 32'(OffsetListMax)) ? count_t'(OffsetListMax)
                                                     : count_t'(walk_value);
      end
      walk_word_q <= walk_last ? 4'd0 : walk_word_q + 1'b1;
      if (walk_last) begin
        walk_line_q <= walk_line_q + 1'b1;
      end
    end
    if (push) begin
      stage_end_q <= stop_here || walk_end;
      stage_pos_q <= pos_t'({pos_q, 4'd0}) + pos_t'(walk_value);
    end
    if (hit_step) begin
      if (stage_line == '0) begin
        header_mask_q[stage_word] <= 1'b1;
      end else if (!cur_valid_q || new_line) begin
        cur_line_q <= stage_line;
        cur_mask_q <= mask_t'(1) << stage_word;
      end else begin
        cur_mask_q[stage_word] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_line_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   (line_valid_o && !line_ready_i)
                   |=> (line_valid_o && $stable(
      line_offset_o
  ) && $stable(
      line_mask_o
  )));

  a_list_in_heap :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   req_valid_o |-> (req_offset_o < heap_limit_i));

  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   rsp_valid_i |-> busy_q[rsp_buffer]);
`endif

endmodule
