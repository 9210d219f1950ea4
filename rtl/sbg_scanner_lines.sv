// ============================================================================
// sbg_scanner_lines.sv : scanner line buffer and slot extractor
// ============================================================================

module sbg_scanner_lines
  import sbg_pkg::*;
#(
    parameter type         rd_rsp_t   = mem_rd_rsp_t,
    parameter int unsigned Entries    = 24,
    parameter int unsigned MacroLines = 16,
    parameter int unsigned Reserve    = 2,
    parameter int unsigned SlotWidth  = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic compressed_i,

    // allocation
    output logic                       alloc_line_ok_o,
    output logic                       alloc_header_ok_o,
    output logic [$clog2(Entries)-1:0] alloc_entry_o,
    input  logic                       alloc_i,
    input  logic                       alloc_header_i,
    input  logic [      SlotWidth-1:0] alloc_slot_i,
    input  logic [               15:0] alloc_mask_i,
    input  logic [                1:0] alloc_pos_i,

    // header line release
    input logic                       release_i,
    input logic [$clog2(Entries)-1:0] release_entry_i,
    input logic [               15:0] release_mask_i,

    // read data
    input  logic    rsp_valid_i,
    input  rd_rsp_t rsp_i,
    output logic    rsp_ready_o,

    // header words
    output logic                 capture_valid_o,
    output logic [SlotWidth-1:0] capture_slot_o,
    output logic [         63:0] capture_word_o,
    output logic [         31:0] capture_length_o,
    output logic                 header_done_o,
    output logic [SlotWidth-1:0] header_slot_o,

    // slot references
    output logic ref_valid_o,
    output ref_t ref_o,
    input  logic ref_ready_i,

    // line finished
    output logic                 done_valid_o,
    output logic [SlotWidth-1:0] done_slot_o
);

  // ==========================================================================
  // Types
  // ==========================================================================

  localparam int unsigned EntryWidth = $clog2(Entries);
  localparam int unsigned WordsPerLine = 4;
  localparam int unsigned WordWidth = 128;
  localparam int unsigned RamWords = MacroLines * WordsPerLine;
  localparam int unsigned RamAddrWidth = $clog2(RamWords);
  localparam int unsigned ExtraLines = Entries - MacroLines;
  localparam int unsigned ExtraWords = (ExtraLines > 0) ? ExtraLines * WordsPerLine : WordsPerLine;
  localparam int unsigned ExtraAddrWidth = $clog2(ExtraWords);
  localparam int unsigned LineAddrWidth = $clog2(Entries) + 2;
  localparam int unsigned MaskWidth = 16;
  localparam int unsigned CountWidth = $clog2(Entries + 1);

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [LineAddrWidth-1:0] ram_addr_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [MaskWidth-1:0] mask_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef enum logic [1:0] {
    ExIdle,
    ExFetch,
    ExEmit
  } extract_e;

  // ==========================================================================
  // Entry table
  // ==========================================================================

  logic   [  Entries-1:0] free_q;
  logic                   header_q   [Entries];
  logic   [          1:0] pos_q      [Entries];
  logic   [SlotWidth-1:0] slot_q     [Entries];
  mask_t                  mask_q     [Entries];
  count_t                 free_count;
  logic                   free_now;
  entry_t                 free_entry;

  always_comb begin
    free_count    = '0;
    alloc_entry_o = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      free_count = free_count + count_t'(free_q[i]);
      if (free_q[i]) begin
        alloc_entry_o = entry_t'(i);
      end
    end
  end

  assign alloc_line_ok_o   = (free_count != '0);
  assign alloc_header_ok_o = (free_count > count_t'(Reserve));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else if (clear_i) begin
      free_q <= '1;
    end else begin
      if (alloc_i) begin
        free_q[alloc_entry_o] <= 1'b0;
      end
      if (release_i && (release_mask_i == '0)) begin
        free_q[release_entry_i] <= 1'b1;
      end
      if (free_now) begin
        free_q[free_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      header_q[alloc_entry_o] <= alloc_header_i;
      pos_q[alloc_entry_o]    <= alloc_pos_i;
      slot_q[alloc_entry_o]   <= alloc_slot_i;
      mask_q[alloc_entry_o]   <= alloc_mask_i;
    end
    if (release_i) begin
      mask_q[release_entry_i] <= release_mask_i;
    end
  end

  // ==========================================================================
  // Read data into the buffer
  // ==========================================================================

  // A beat is written as two RAM words, so a second beat waits one cycle
  logic      half_pending_q;
  word_t     half_data_q;
  ram_addr_t half_addr_q;
  logic      half_last_q;
  entry_t    half_entry_q;
  logic      rsp_take;
  entry_t    rsp_entry;
  logic      ram_we;
  ram_addr_t ram_waddr;
  word_t     ram_wdata;
  logic      line_complete;

  assign rsp_ready_o = !half_pending_q;
  assign rsp_take    = rsp_valid_i && rsp_ready_o && !clear_i;
  assign rsp_entry   = entry_t'(rsp_i.id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_pending_q <= 1'b0;
    end else if (clear_i) begin
      half_pending_q <= 1'b0;
    end else begin
      half_pending_q <= rsp_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take) begin
      half_data_q  <= rsp_i.data[WordWidth+:WordWidth];
      half_addr_q  <= {rsp_entry, rsp_i.beat, 1'b1};
      half_last_q  <= rsp_i.last;
      half_entry_q <= rsp_entry;
    end
  end

  always_comb begin
    ram_we    = rsp_take || half_pending_q;
    ram_waddr = half_pending_q ? half_addr_q : {rsp_entry, rsp_i.beat, 1'b0};
    ram_wdata = half_pending_q ? half_data_q : rsp_i.data[WordWidth-1:0];
  end

  assign line_complete = half_pending_q && half_last_q && !clear_i;

  // ==========================================================================
  // Header capture
  // ==========================================================================

  logic                 capture_d;
  logic [         63:0] capture_word_d;
  logic [         31:0] capture_length_d;
  logic [DataWidth-1:0] beat_data;
  logic [          1:0] beat_pos;

  assign beat_data = rsp_i.data;
  assign beat_pos  = pos_q[rsp_entry];

  always_comb begin
    capture_d        = rsp_take && header_q[rsp_entry] && (rsp_i.beat == beat_pos[1]);
    capture_word_d   = beat_pos[0] ? beat_data[128+:64] : beat_data[0+:64];
    capture_length_d = beat_pos[0] ? beat_data[192+:32] : beat_data[64+:32];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_o <= 1'b0;
    end else begin
      capture_valid_o <= capture_d && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_d) begin
      capture_slot_o   <= slot_q[rsp_entry];
      capture_word_o   <= capture_word_d;
      capture_length_o <= capture_length_d;
    end
  end

  assign header_done_o = line_complete && header_q[half_entry_q];

  logic unused_bits;
  assign unused_bits   = ^{rsp_i.err, rsp_i.poison, beat_data[255:224], beat_data[127:96]};
  assign header_slot_o = slot_q[half_entry_q];

  // ==========================================================================
  // Lines ready for extraction
  // ==========================================================================

  logic filled_valid;
  entry_t filled_entry;
  logic filled_ready;
  logic released_valid;
  entry_t released_entry;
  logic released_ready;
  logic take_next;
  logic take_released;
  logic released_q_turn;

  logic unused_filled_ready;
  logic [$clog2(Entries+1)-1:0] unused_filled_count;

  sbg_fifo #(
      .T    (entry_t),
      .Depth(Entries)
  ) u_filled (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (line_complete && !header_q[half_entry_q]),
      .in_data_i  (half_entry_q),
      .in_ready_o (unused_filled_ready),
      .out_valid_o(filled_valid),
      .out_data_o (filled_entry),
      .out_ready_i(filled_ready),
      .count_o    (unused_filled_count)
  );

  logic unused_released_ready;
  logic [$clog2(Entries+1)-1:0] unused_released_count;

  sbg_fifo #(
      .T    (entry_t),
      .Depth(Entries)
  ) u_released (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (release_i && (release_mask_i != '0)),
      .in_data_i  (release_entry_i),
      .in_ready_o (unused_released_ready),
      .out_valid_o(released_valid),
      .out_data_o (released_entry),
      .out_ready_i(released_ready),
      .count_o    (unused_released_count)
  );

  // ==========================================================================
  // Extractor
  // ==========================================================================

  extract_e        state_q;
  entry_t          entry_q;
  mask_t           remain_q;
  logic      [3:0] word_mask_q;
  logic            first_q;
  word_t           word_q;
  word_t           word;
  word_t           ram_rdata;
  logic            ram_re;
  ram_addr_t       ram_raddr;
  logic      [1:0] fetch_word;
  logic      [1:0] pick;
  ref_t            slot_value;
  logic            slot_null;
  logic            slot_taken;
  logic      [3:0] word_left;
  mask_t           slot_filter;

  // only even words hold 64-bit slots
  assign slot_filter    = compressed_i ? '1 : 16'h5555;

  assign take_next      = (state_q == ExIdle) && (filled_valid || released_valid) && !clear_i;
  assign take_released  = released_valid && (!filled_valid || released_q_turn);
  assign filled_ready   = take_next && !take_released;
  assign released_ready = take_next && take_released;

  // alternate between the two queues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q_turn <= 1'b0;
    end else if (take_next) begin
      released_q_turn <= !take_released;
    end
  end

  always_comb begin
    fetch_word = 2'd3;
    for (int w = WordsPerLine - 1; w >= 0; w--) begin
      if (remain_q[4*w+:4] != '0) begin
        fetch_word = 2'(w);
      end
    end
  end

  assign ram_re    = (state_q == ExFetch);
  assign ram_raddr = {entry_q, fetch_word};
  assign word      = first_q ? ram_rdata : word_q;

  always_comb begin
    pick = 2'd3;
    for (int j = 3; j >= 0; j--) begin
      if (word_mask_q[j]) begin
        pick = 2'(j);
      end
    end
    if (compressed_i) begin
      slot_value = {32'd0, word[32*pick+:32]};
    end else begin
      slot_value = pick[1] ? word[64+:64] : word[0+:64];
    end
    slot_null = (slot_value == '0);
  end

  assign ref_valid_o = (state_q == ExEmit) && !slot_null && !clear_i;
  assign ref_o       = slot_value;
  assign slot_taken  = (state_q == ExEmit) && (slot_null || ref_ready_i);

  always_comb begin
    word_left       = word_mask_q;
    word_left[pick] = 1'b0;
  end

  assign free_now     = slot_taken && (word_left == '0) && (remain_q == '0) && !clear_i;
  assign free_entry   = entry_q;
  assign done_valid_o = free_now;
  assign done_slot_o  = slot_q[entry_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ExIdle;
      entry_q     <= '0;
      remain_q    <= '0;
      word_mask_q <= '0;
      first_q     <= 1'b0;
    end else if (clear_i) begin
      state_q     <= ExIdle;
      remain_q    <= '0;
      word_mask_q <= '0;
      first_q     <= 1'b0;
    end else begin
      first_q <= 1'b0;
      case (state_q)
        ExIdle: begin
          if (take_next) begin
            entry_q  <= take_released ? released_entry : filled_entry;
            remain_q <= mask_q[take_released?released_entry : filled_entry] & slot_filter;
            state_q  <= ExFetch;
          end
        end
        ExFetch: begin
          word_mask_q               <= remain_q[4*fetch_word+:4];
          remain_q[4*fetch_word+:4] <= '0;
          first_q                   <= 1'b1;
          state_q                   <= ExEmit;
        end
        default: begin
          if (slot_taken) begin
            word_mask_q <= word_left;
            if (word_left == '0) begin
              state_q <= (remain_q == '0) ? ExIdle : ExFetch;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      word_q <= ram_rdata;
    end
  end

  // ==========================================================================
  // Line RAMs
  // ==========================================================================

  // The first lines sit in a register-file macro and the rest in a flop array
  // of at most 4,096 bits, which keeps the macro budget and gives the window
  // enough lines for two dependent reads per object.
  logic  macro_we;
  logic  macro_re;
  logic  extra_we;
  logic  extra_re;
  word_t macro_rdata;
  word_t extra_rdata;
  logic  read_extra_q;

  // with no extra lines the bound would wrap in entry_t
  assign macro_we = ram_we && ((ExtraLines == 0)
                               || (ram_waddr[LineAddrWidth-1:2] < entry_t'(MacroLines)));
  assign extra_we = ram_we && !macro_we;
  assign macro_re = ram_re && ((ExtraLines == 0) || (entry_q < entry_t'(MacroLines)));
  assign extra_re = ram_re && !macro_re;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_extra_q <= 1'b0;
    end else if (ram_re) begin
      read_extra_q <= extra_re;
    end
  end

  assign ram_rdata = read_extra_q ? extra_rdata : macro_rdata;

  sbg_ram_1r1w #(
      .Words(RamWords),
      .Width(WordWidth)
  ) u_macro_ram (
      .clk_i  (clk_i),
      .re_i   (macro_re),
      .raddr_i(RamAddrWidth'(ram_raddr)),
      .rdata_o(macro_rdata),
      .we_i   (macro_we),
      .waddr_i(RamAddrWidth'(ram_waddr)),
      .wdata_i(ram_wdata)
  );

  if (ExtraLines > 0) begin : g_extra
    sbg_ram_1r1w #(
        .Words(ExtraWords),
        .Width(WordWidth)
    ) u_extra_ram (
        .clk_i  (clk_i),
        .re_i   (extra_re),
        .raddr_i(ExtraAddrWidth'(ram_raddr - ram_addr_t'(RamWords))),
        .rdata_o(extra_rdata),
        .we_i   (extra_we),
        .waddr_i(ExtraAddrWidth'(ram_waddr - ram_addr_t'(RamWords))),
        .wdata_i(ram_wdata)
    );
  end else begin : g_no_extra
    logic unused_extra_we;
    assign unused_extra_we = extra_we;
    assign extra_rdata     = '0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ref_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   (ref_valid_o && !ref_ready_i) |=> (ref_valid_o && $stable(
      ref_o
  )));

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   alloc_i |-> free_q[alloc_entry_o]);

  a_header_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   (alloc_i && alloc_header_i) |-> alloc_header_ok_o);

  a_release_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   release_i |-> !free_q[release_entry_i]);

  a_rsp_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   rsp_take |-> !free_q[rsp_entry]);

  a_extract_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   (state_q != ExIdle) |-> !free_q[entry_q]);
`endif

endmodule
