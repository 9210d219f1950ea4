// ============================================================================
// sbg_ingest_stream.sv : line reads and reference stream
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_ingest_stream
  import sbg_pkg::*;
#(
    parameter int unsigned Slots = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic compressed_i,

    // range to read
    input  logic                 range_valid_i,
    input  logic [AddrWidth-1:6] range_line_i,
    input  logic [          5:0] range_start_i,
    input  logic [         29:0] range_lines_i,
    input  logic                 range_empty_i,
    input  logic [          6:0] range_end_i,
    input  logic                 range_root_i,
    output logic                 range_ready_o,

    // line reads
    output logic                      line_valid_o,
    output addr_t                     line_addr_o,
    output logic  [$clog2(Slots)-1:0] line_slot_o,
    output logic                      line_root_o,
    input  logic                      line_ready_i,
    input  logic                      rsp_valid_i,
    input  logic  [$clog2(Slots)-1:0] rsp_slot_i,
    input  logic                      rsp_beat_i,
    input  logic                      rsp_bad_i,
    input  logic  [    DataWidth-1:0] rsp_data_i,

    // references
    output logic ref_valid_o,
    output ref_t ref_o,
    input  logic ref_ready_i,

    output logic root_done_o,
    output logic satb_done_o,
    output logic busy_o
);
  /* verilator lint_on SYNCASYNCNET */

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------

  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned LowMsb = 23;
  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam int unsigned IndexWidth = 3;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [IndexWidth-1:0] index_t;

  typedef struct packed {
    logic [5:0] start;
    logic [6:0] stop;
    logic       last;
    logic       root;
  } slot_meta_t;

  // --------------------------------------------------------------------------
  // Issue side
  // --------------------------------------------------------------------------

  logic                         active_q;
  logic                         carry_q;
  logic  [            LowMsb:6] line_low_q;
  logic  [AddrWidth-1:LowMsb+1] line_high_q;
  logic  [                29:0] lines_left_q;
  logic                         first_q;
  logic  [                 5:0] start_q;
  logic  [                 6:0] end_q;
  logic                         root_q;
  slot_t                        issue_ptr_q;
  logic  [           Slots-1:0] busy_q;
  logic                         issue;
  logic                         range_take;
  logic                         empty_range;

  assign empty_range   = range_empty_i;
  assign range_ready_o = !active_q && (!empty_range || (busy_q == '0));
  assign range_take    = range_valid_i && range_ready_o;

  assign line_valid_o  = active_q && !carry_q && !busy_q[issue_ptr_q];
  assign line_addr_o   = {line_high_q, line_low_q, 6'd0};
  assign line_slot_o   = issue_ptr_q;
  assign line_root_o   = root_q;
  assign issue         = line_valid_o && line_ready_i;

  // A wrap of the low address half holds the next line for one cycle while
  // the high half is incremented.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      carry_q     <= 1'b0;
      issue_ptr_q <= '0;
    end else if (clear_i) begin
      active_q    <= 1'b0;
      carry_q     <= 1'b0;
      issue_ptr_q <= '0;
    end else if (range_take && !empty_range) begin
      active_q <= 1'b1;
      carry_q  <= 1'b0;
    end else if (carry_q) begin
      carry_q <= 1'b0;
    end else if (issue) begin
      issue_ptr_q <= issue_ptr_q + 1'b1;
      carry_q     <= &line_low_q;
      if (lines_left_q == 30'd1) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (range_take && !empty_range) begin
      line_low_q   <= range_line_i[LowMsb:6];
      line_high_q  <= range_line_i[AddrWidth-1:LowMsb+1];
      lines_left_q <= range_lines_i;
      first_q      <= 1'b1;
      start_q      <= range_start_i;
      end_q        <= range_end_i;
      root_q       <= range_root_i;
    end else if (carry_q) begin
      line_high_q <= line_high_q + 1'b1;
    end else if (issue) begin
      first_q      <= 1'b0;
      lines_left_q <= lines_left_q - 30'd1;
      line_low_q   <= line_low_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------

  slot_meta_t [Slots-1:0]      meta_q;
  logic       [Slots-1:0][1:0] got_q;
  logic       [Slots-1:0][1:0] bad_q;
  slot_t                       cons_ptr_q;
  logic                        cons_beat_q;
  logic                        step;
  logic                        slot_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      got_q  <= '0;
      bad_q  <= '0;
    end else if (clear_i) begin
      busy_q <= '0;
      got_q  <= '0;
      bad_q  <= '0;
    end else begin
      if (issue) begin
        busy_q[issue_ptr_q] <= 1'b1;
        got_q[issue_ptr_q]  <= '0;
        bad_q[issue_ptr_q]  <= '0;
      end
      if (rsp_valid_i) begin
        got_q[rsp_slot_i][rsp_beat_i] <= 1'b1;
        bad_q[rsp_slot_i][rsp_beat_i] <= rsp_bad_i;
      end
      if (slot_free) begin
        busy_q[cons_ptr_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      meta_q[issue_ptr_q].start <= first_q ? start_q : 6'd0;
      meta_q[issue_ptr_q].stop  <= (lines_left_q == 30'd1) ? end_q : 7'(LineBytes);
      meta_q[issue_ptr_q].last  <= (lines_left_q == 30'd1);
      meta_q[issue_ptr_q].root  <= root_q;
    end
  end

  // --------------------------------------------------------------------------
  // Beat selection
  // --------------------------------------------------------------------------

  slot_meta_t       cur_meta;
  logic       [6:0] beat_base;
  logic       [6:0] beat_start;
  logic       [6:0] beat_stop;
  logic             beat_empty;
  logic             beat_ready;
  logic             beat_open;
  index_t           first_index;
  index_t           final_index;
  logic             head_valid_q;
  logic             head_pop;

  function automatic logic [6:0] clamp_beat(input logic [6:0] byte_offset, input logic [6:0] base);
    logic [6:0] value;
    if (byte_offset <= base) begin
      value = '0;
    end else if (byte_offset >= base + 7'(BeatBytes)) begin
      value = 7'(BeatBytes);
    end else begin
      value = byte_offset - base;
    end
    return value;
  endfunction

  assign cur_meta = meta_q[cons_ptr_q];
  assign beat_base = cons_beat_q ? 7'(BeatBytes) : 7'd0;
  assign beat_start = clamp_beat({1'b0, cur_meta.start}, beat_base);
  assign beat_stop = clamp_beat(cur_meta.stop, beat_base);
  assign beat_empty = (beat_stop <= beat_start) || bad_q[cons_ptr_q][cons_beat_q];

  assign first_index = compressed_i ? index_t'(beat_start[4:2]) : index_t'(beat_start[4:3]);
  assign final_index = compressed_i ? index_t'((beat_stop - 7'd4) >> 2)
                                    : index_t'((beat_stop - 7'd8) >> 3);

  // A beat is opened when its data is in and no beat is open. An empty or
  // bad beat is stepped over without opening, and an open beat is stepped
  // once its last reference is taken.
  assign beat_ready = busy_q[cons_ptr_q] && got_q[cons_ptr_q][cons_beat_q] && !head_valid_q;
  assign beat_open = beat_ready && !beat_empty;
  assign step = (beat_ready && beat_empty) || head_pop;
  assign slot_free = step && cons_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cons_ptr_q  <= '0;
      cons_beat_q <= 1'b0;
    end else if (clear_i) begin
      cons_ptr_q  <= '0;
      cons_beat_q <= 1'b0;
    end else if (step) begin
      cons_beat_q <= !cons_beat_q;
      if (cons_beat_q) begin
        cons_ptr_q <= cons_ptr_q + 1'b1;
      end
    end
  end

  assign root_done_o = slot_free && cur_meta.last && cur_meta.root;
  assign satb_done_o = (slot_free && cur_meta.last && !cur_meta.root)
                       || (range_take && empty_range && !range_root_i);

  // --------------------------------------------------------------------------
  // Line buffer
  // --------------------------------------------------------------------------

  // The open beat is read in place, so its slot stays busy until its last
  // reference leaves.
  logic [DataWidth-1:0] beat_data;

  sbg_flop_ram #(
      .Words(2 * Slots),
      .Width(DataWidth)
  ) u_lines (
      .clk_i  (clk_i),
      .raddr_i({cons_ptr_q, cons_beat_q}),
      .rdata_o(beat_data),
      .we_i   (rsp_valid_i),
      .waddr_i({rsp_slot_i, rsp_beat_i}),
      .wdata_i(rsp_data_i)
  );

  // --------------------------------------------------------------------------
  // Reference output
  // --------------------------------------------------------------------------

  index_t index_q;
  index_t final_q;
  logic   fire;

  assign fire     = ref_valid_o && ref_ready_i;
  assign head_pop = fire && (index_q == final_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (clear_i || head_pop) begin
      head_valid_q <= 1'b0;
    end else if (beat_open) begin
      head_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_open) begin
      index_q <= first_index;
      final_q <= final_index;
    end else if (fire) begin
      index_q <= index_q + 1'b1;
    end
  end

  assign ref_valid_o = head_valid_q && !clear_i;
  assign ref_o = compressed_i ? ref_t'(beat_data[index_q*32+:32]) : beat_data[index_q[1:0]*64+:64];

  assign busy_o = active_q || (busy_q != '0) || head_valid_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ref_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   (ref_valid_o && !ref_ready_i) |=> ($stable(
      ref_o
  ) || clear_i));

  a_open_when_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_open |-> !head_valid_q);

  a_open_slot_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   head_valid_q |-> busy_q[cons_ptr_q] && got_q[cons_ptr_q][cons_beat_q]);

  a_rsp_to_busy_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   rsp_valid_i |-> busy_q[rsp_slot_i] && !got_q[rsp_slot_i][rsp_beat_i]);

  a_index_in_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_valid_q |-> (index_q <= final_q) && (compressed_i || !final_q[2]));
`endif

endmodule
