// ============================================================================
// sbg_ingest_stream.sv : line reads and reference stream
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_ingest_stream
  import sbg_pkg::*;
#(
    parameter int unsigned Lines = 4
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [NumSlots-1:0] clear_i,

    // range to read
    input  logic                  range_valid_i,
    input  slot_t                 range_slot_i,
    input  logic                  range_compressed_i,
    input  logic  [AddrWidth-1:6] range_line_i,
    input  logic  [          5:0] range_start_i,
    input  logic  [         29:0] range_lines_i,
    input  logic                  range_empty_i,
    input  logic  [          6:0] range_end_i,
    input  logic                  range_root_i,
    output logic                  range_ready_o,

    // line reads
    output logic                                     line_valid_o,
    output addr_t                                    line_addr_o,
    output slot_t                                    line_slot_o,
    output logic  [$clog2(Lines)-1:0]                line_id_o,
    output logic                                     line_root_o,
    input  logic                                     line_ready_i,
    input  logic                                     rsp_valid_i,
    input  slot_t                                    rsp_slot_i,
    input  logic  [$clog2(Lines)-1:0]                rsp_id_i,
    input  logic                                     rsp_beat_i,
    input  logic                                     rsp_bad_i,
    input  logic  [    DataWidth-1:0]                rsp_data_i,
    output logic  [        Lines-1:0][AddrWidth-1:6] line_addr_kept_o,

    // references
    output logic  ref_valid_o,
    output slot_t ref_slot_o,
    output ref_t  ref_o,
    input  logic  ref_ready_i,

    output logic [NumSlots-1:0] root_done_o,
    output logic [NumSlots-1:0] satb_done_o,
    output logic [NumSlots-1:0] busy_o
);
  /* verilator lint_on SYNCASYNCNET */

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------

  localparam int unsigned LineIdWidth = $clog2(Lines);
  localparam int unsigned LowMsb = 23;
  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam int unsigned IndexWidth = 3;

  typedef logic [LineIdWidth-1:0] line_id_t;
  typedef logic [IndexWidth-1:0] index_t;

  typedef struct packed {
    slot_t      slot;
    logic       compressed;
    logic [5:0] start;
    logic [6:0] stop;
    logic       last;
    logic       root;
  } line_meta_t;

  // --------------------------------------------------------------------------
  // Issue side
  // --------------------------------------------------------------------------

  logic                            active_q;
  logic                            carry_q;
  logic     [            LowMsb:6] line_low_q;
  logic     [AddrWidth-1:LowMsb+1] line_high_q;
  logic     [                29:0] lines_left_q;
  logic                            first_q;
  logic     [                 5:0] start_q;
  logic     [                 6:0] end_q;
  logic                            root_q;
  slot_t                           slot_q;
  logic                            compressed_q;
  line_id_t                        issue_ptr_q;
  logic     [           Lines-1:0] busy_q;
  logic                            issue;
  logic                            range_take;
  logic                            empty_range;

  assign empty_range   = range_empty_i;
  assign range_ready_o = !active_q && (!empty_range || (busy_q == '0));
  assign range_take    = range_valid_i && range_ready_o && !clear_i[range_slot_i];

  assign line_valid_o  = active_q && !carry_q && !busy_q[issue_ptr_q];
  assign line_addr_o   = {line_high_q, line_low_q, 6'd0};
  assign line_slot_o   = slot_q;
  assign line_id_o     = issue_ptr_q;
  assign line_root_o   = root_q;
  assign issue         = line_valid_o && line_ready_i;

  // A wrap of the low address half holds the next line for one cycle while
  // the high half is incremented. A clear of the range's slot ends it from
  // the next cycle, so a line may still issue in the cycle of the clear, and
  // the issue pointer follows every issue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      carry_q  <= 1'b0;
    end else if (range_take && !empty_range) begin
      active_q <= 1'b1;
      carry_q  <= 1'b0;
    end else if (clear_i[slot_q]) begin
      active_q <= 1'b0;
      carry_q  <= 1'b0;
    end else if (carry_q) begin
      carry_q <= 1'b0;
    end else if (issue) begin
      carry_q <= &line_low_q;
      if (lines_left_q == 30'd1) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_ptr_q <= '0;
    end else if (issue) begin
      issue_ptr_q <= issue_ptr_q + 1'b1;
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
      slot_q       <= range_slot_i;
      compressed_q <= range_compressed_i;
    end else if (carry_q) begin
      line_high_q <= line_high_q + 1'b1;
    end else if (issue) begin
      first_q      <= 1'b0;
      lines_left_q <= lines_left_q - 30'd1;
      line_low_q   <= line_low_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Lines
  // --------------------------------------------------------------------------

  // A line of a clearing slot is marked as fully returned and bad, so the
  // consumer steps over it, and its late beats are dropped by their slot.
  line_meta_t [Lines-1:0]                meta_q;
  logic       [Lines-1:0][AddrWidth-1:6] addr_q;
  logic       [Lines-1:0][          1:0] got_q;
  logic       [Lines-1:0][          1:0] bad_q;
  logic       [Lines-1:0]                line_clear;
  line_id_t                              cons_ptr_q;
  logic                                  cons_beat_q;
  logic                                  rsp_take;
  logic                                  step;
  logic                                  line_free;

  for (genvar l = 0; l < Lines; l++) begin : g_line_clear
    assign line_clear[l] = busy_q[l] && clear_i[meta_q[l].slot];
  end

  assign rsp_take = rsp_valid_i && busy_q[rsp_id_i] && (meta_q[rsp_id_i].slot == rsp_slot_i)
                    && !clear_i[rsp_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      got_q  <= '0;
      bad_q  <= '0;
    end else begin
      if (issue) begin
        busy_q[issue_ptr_q] <= 1'b1;
        got_q[issue_ptr_q]  <= '0;
        bad_q[issue_ptr_q]  <= '0;
      end
      if (rsp_take) begin
        got_q[rsp_id_i][rsp_beat_i] <= 1'b1;
        bad_q[rsp_id_i][rsp_beat_i] <= rsp_bad_i;
      end
      for (int l = 0; l < Lines; l++) begin
        if (line_clear[l]) begin
          got_q[l] <= '1;
          bad_q[l] <= '1;
        end
      end
      if (line_free) begin
        busy_q[cons_ptr_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      meta_q[issue_ptr_q].slot       <= slot_q;
      meta_q[issue_ptr_q].compressed <= compressed_q;
      meta_q[issue_ptr_q].start      <= first_q ? start_q : 6'd0;
      meta_q[issue_ptr_q].stop       <= (lines_left_q == 30'd1) ? end_q : 7'(LineBytes);
      meta_q[issue_ptr_q].last       <= (lines_left_q == 30'd1);
      meta_q[issue_ptr_q].root       <= root_q;
      addr_q[issue_ptr_q]            <= {line_high_q, line_low_q};
    end
  end

  assign line_addr_kept_o = addr_q;

  // --------------------------------------------------------------------------
  // Beat selection
  // --------------------------------------------------------------------------

  line_meta_t       cur_meta;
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
  logic             head_clear;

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

  assign first_index = cur_meta.compressed ? index_t'(beat_start[4:2]) : index_t'(beat_start[4:3]);
  assign final_index = cur_meta.compressed ? index_t'((beat_stop - 7'd4) >> 2)
                                           : index_t'((beat_stop - 7'd8) >> 3);

  // A beat is opened when its data is in and no beat is open. An empty or
  // bad beat is stepped over without opening, and an open beat is stepped
  // once its last reference is taken or its slot clears.
  assign head_clear = head_valid_q && clear_i[cur_meta.slot];
  assign beat_ready = busy_q[cons_ptr_q] && got_q[cons_ptr_q][cons_beat_q] && !head_valid_q;
  assign beat_open = beat_ready && !beat_empty && !clear_i[cur_meta.slot];
  assign step = (beat_ready && (beat_empty || clear_i[cur_meta.slot])) || head_pop || head_clear;
  assign line_free = step && cons_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cons_ptr_q  <= '0;
      cons_beat_q <= 1'b0;
    end else if (step) begin
      cons_beat_q <= !cons_beat_q;
      if (cons_beat_q) begin
        cons_ptr_q <= cons_ptr_q + 1'b1;
      end
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_done
    assign root_done_o[s] = line_free && cur_meta.last && cur_meta.root
                            && (cur_meta.slot == slot_t'(s));
    assign satb_done_o[s] = (line_free && cur_meta.last && !cur_meta.root
                             && (cur_meta.slot == slot_t'(s)))
                            || (range_take && empty_range && !range_root_i
                                && (range_slot_i == slot_t'(s)));
  end

  // --------------------------------------------------------------------------
  // Line buffer
  // --------------------------------------------------------------------------

  // The open beat is read in place, so its line stays busy until its last
  // reference leaves.
  logic [DataWidth-1:0] beat_data;

  sbg_flop_ram #(
      .Words(2 * Lines),
      .Width(DataWidth)
  ) u_lines (
      .clk_i  (clk_i),
      .raddr_i({cons_ptr_q, cons_beat_q}),
      .rdata_o(beat_data),
      .we_i   (rsp_take),
      .waddr_i({rsp_id_i, rsp_beat_i}),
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
    end else if (head_clear || head_pop) begin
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

  assign ref_valid_o = head_valid_q && !clear_i[cur_meta.slot];
  assign ref_slot_o = cur_meta.slot;
  assign ref_o = cur_meta.compressed ? ref_t'(beat_data[index_q*32+:32])
                                     : beat_data[index_q[1:0]*64+:64];

  for (genvar s = 0; s < NumSlots; s++) begin : g_busy
    logic [Lines-1:0] lines_of_slot;
    for (genvar l = 0; l < Lines; l++) begin : g_line
      assign lines_of_slot[l] = busy_q[l] && (meta_q[l].slot == slot_t'(s));
    end
    assign busy_o[s] = (active_q && (slot_q == slot_t'(s))) || (lines_of_slot != '0);
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ref_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (ref_valid_o && !ref_ready_i) |=> ($stable(
      ref_o
  ) || clear_i[$past(
      ref_slot_o
  )]));

  a_open_when_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_open |-> !head_valid_q);

  a_open_line_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_valid_q |-> busy_q[cons_ptr_q] && got_q[cons_ptr_q][cons_beat_q]);

  a_rsp_to_open_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_take |-> !got_q[rsp_id_i][rsp_beat_i]);

  a_issue_to_free_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> !busy_q[issue_ptr_q]);

  a_cons_behind_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (busy_q != '0) |-> busy_q[cons_ptr_q]);

  a_head_in_busy_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_q |-> (busy_q != '0));

  a_index_in_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_valid_q |-> (index_q <= final_q) && (cur_meta.compressed || !final_q[2]));
`endif

endmodule
