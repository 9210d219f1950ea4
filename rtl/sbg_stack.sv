// ============================================================================
// sbg_stack.sv : mark stack with spill and fill
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_stack
  import sbg_pkg::*;
#(
    parameter sbg_cfg_t Cfg      = SbgDefaultCfg,
    parameter type      rd_req_t = mem_rd_req_t,
    parameter type      rd_rsp_t = mem_rd_rsp_t,
    parameter type      wr_req_t = mem_wr_req_t
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // only the spill area fields are used
    input  job_ctx_t     ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         job_load_i,
    input  logic         job_abort_i,
    input  logic         push_valid_i,
    input  stack_entry_t push_entry_i,
    output logic         push_ready_o,
    input  logic         cont_valid_i,
    input  stack_entry_t cont_entry_i,
    output logic         cont_ready_o,
    output logic         pop_valid_o,
    output stack_entry_t pop_entry_o,
    input  logic         pop_ready_i,
    output logic         rd_req_valid_o,
    output rd_req_t      rd_req_o,
    input  logic         rd_req_ready_i,
    input  logic         rd_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // read faults are handled by the memory unit
    input  rd_rsp_t      rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         rd_room_o,
    output logic         wr_req_valid_o,
    output wr_req_t      wr_req_o,
    input  logic         wr_req_ready_i,
    output logic         spill_o,
    output logic         overflow_o
);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Entries = Cfg.StackEntries;
  localparam int unsigned RamWords = Entries / 2;
  localparam int unsigned RamAddrWidth = $clog2(RamWords);
  localparam int unsigned IndexWidth = $clog2(Entries);
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned EntryWidth = $bits(stack_entry_t);
  localparam int unsigned BlockEntries = LineBytes * 8 / EntryWidth;
  localparam int unsigned PairBytes = 2 * EntryWidth / 8;
  localparam int unsigned BeatLsb = $clog2(DataWidth / 8);
  localparam int unsigned BlockWidth = 16;
  localparam int unsigned BlockLsb = $clog2(LineBytes);
  localparam int unsigned GroupLsb = $clog2(BlockEntries);
  localparam int unsigned SumWidth = 22;

  localparam int unsigned TopDepth = 8;
  localparam int unsigned TopCountWidth = $clog2(TopDepth + 1);
  localparam int unsigned DrainMark = 6;
  localparam int unsigned RefillMark = 4;

  // Four fills in flight carry 32 entries per round trip, twice the pop rate
  // of the throughput target.
  localparam int unsigned FillSlots = 4;
  localparam int unsigned FillWidth = $clog2(FillSlots);
  localparam int unsigned QuarterWidth = 3;
  localparam int unsigned AddrSettle = 2;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [RamAddrWidth-1:0] ram_addr_t;
  typedef logic [BlockWidth-1:0] block_t;
  typedef logic [FillWidth-1:0] fill_id_t;
  typedef logic [TopCountWidth-1:0] top_count_t;
  typedef logic [IndexWidth-GroupLsb-1:0] block_index_t;
  typedef logic [CountWidth-2:0] pair_count_t;
  typedef logic [$clog2(BlockEntries/2+1)-1:0] unread_pairs_t;

  localparam count_t BlockCount = count_t'(BlockEntries);
  localparam count_t Capacity = count_t'(Entries);
  localparam count_t HighMark = count_t'(Cfg.StackHighMark);
  localparam count_t LowMark = count_t'(Cfg.StackLowMark);

  logic clear;
  assign clear = job_load_i || job_abort_i;

  // ==========================================================================
  // Top buffer
  // ==========================================================================

  logic               refill_q;
  logic         [1:0] refill_num;
  logic         [1:0] refill_num_d;
  logic         [1:0] drain_num;
  logic         [1:0] land_num;
  stack_entry_t [1:0] drain_entry;
  stack_entry_t [1:0] land_entry;
  top_count_t         top_count;
  count_t             top_level;

  sbg_stack_top #(
      .Depth(TopDepth)
  ) u_top (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .push_valid_i   (push_valid_i),
      .push_entry_i   (push_entry_i),
      .push_ready_o   (push_ready_o),
      .cont_valid_i   (cont_valid_i),
      .cont_entry_i   (cont_entry_i),
      .cont_ready_o   (cont_ready_o),
      .pop_valid_o    (pop_valid_o),
      .pop_entry_o    (pop_entry_o),
      .pop_ready_i    (pop_ready_i),
      .reserved_i     (refill_num),
      .reserved_next_i(refill_num_d),
      .count_o        (top_count),
      .drain_num_i    (drain_num),
      .drain_entry_o  (drain_entry),
      .land_num_i     (land_num),
      .land_entry_i   (land_entry)
  );

  assign top_level = count_t'(top_count) + count_t'(refill_num) + count_t'(pop_valid_o);

  // ==========================================================================
  // Deque state
  // ==========================================================================

  block_index_t                     block_bottom_q;
  pair_count_t                      ram_pairs_q;
  unread_pairs_t                    unread_pairs_q;
  index_t                           bottom;
  count_t                           ram_count;
  count_t                           reserved;
  logic          [             3:0] spill_unread;
  index_t                           spill_index;
  logic          [             1:0] spill_pair_q;
  logic                             spill_write_q;
  block_t                           blocks_q;
  logic                             overflow_sent_q;

  logic                             fill_valid_q;
  fill_id_t                         fill_id_q;
  logic          [     FillWidth:0] fills_q;
  fill_id_t                         fill_head_q;
  fill_id_t                         fill_tail_q;
  logic          [QuarterWidth-1:0] fill_quarters_q [FillSlots];

  count_t                           ram_used;
  pair_count_t                      used_pairs_q;
  count_t                           ram_used_d;
  index_t                           top_index;
  logic                             spill_idle;
  logic                             spill_wanted;
  logic                             spill_commit;
  logic                             fill_issue;
  logic                             fill_retire;
  logic                             fill_write;
  logic                             spill_read;
  logic                             ram_free;
  logic                             refill;
  logic                             spill_accept;
  logic                             spill_done;
  logic                             address_ready;
  logic                             blocks_room_q;
  fill_id_t                         rsp_id;

  // Occupancy of the RAM (entries, fill reservations, spill not yet read)
  // is kept in its own register, so the watermark compares start at a flop.
  // Entries move in pairs and blocks, so the counts are kept in pairs and the
  // bottom in blocks.
  assign refill_num = {refill_q, 1'b0};
  assign bottom = {block_bottom_q, GroupLsb'(0)};
  assign ram_count = {ram_pairs_q, 1'b0};
  assign ram_used = {used_pairs_q, 1'b0};
  assign spill_unread = {unread_pairs_q, 1'b0};
  assign reserved = count_t'({fills_q, GroupLsb'(0)});
  assign top_index = bottom + index_t'(ram_count);
  assign spill_idle = (spill_unread == '0) && !spill_write_q;
  assign spill_index = bottom - index_t'(spill_unread);
  assign rsp_id = fill_id_t'(rd_rsp_i.id);

  // ==========================================================================
  // Fill beats
  // ==========================================================================

  // The RAM pair takes half a beat per cycle. The first half of a beat is
  // written straight from the response bus, and the second half goes down a
  // two-stage delay line that is written out two cycles later. Room is
  // dropped for the cycle after every beat, so the next line's beats arrive
  // only once both held halves are written.
  localparam int unsigned HalfWidth = DataWidth / 2;
  localparam int unsigned HeldStages = 2;

  typedef struct packed {
    fill_id_t             id;
    logic [HalfWidth-1:0] data;
  } fill_half_t;

  fill_half_t [HeldStages-1:0] held_half_q;
  logic       [HeldStages-1:0] held_valid_q;
  fill_half_t                  held_out;
  logic                        beat_write;
  logic                        held_write;
  fill_id_t                    write_id;
  logic                        write_beat;
  logic                        room_q;

  assign beat_write = rd_rsp_valid_i && !job_abort_i;
  assign held_out   = held_half_q[HeldStages-1];
  assign held_write = held_valid_q[HeldStages-1] && !job_abort_i;
  assign write_id   = beat_write ? rsp_id : held_out.id;

  // Lines never overlap, so the older held half is from beat 0 exactly when
  // the newer stage is also full.
  assign write_beat = beat_write ? rd_rsp_i.beat : !held_valid_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
      room_q       <= 1'b0;
    end else if (clear) begin
      held_valid_q <= '0;
      room_q       <= 1'b0;
    end else begin
      held_valid_q <= {held_valid_q[HeldStages-2:0], beat_write};
      room_q       <= !beat_write;
    end
  end

  // The data stages load every cycle and are not reset, because the valid
  // bits mark them.
  always_ff @(posedge clk_i) begin
    held_half_q <= {
      held_half_q[HeldStages-2:0],
      fill_half_t'{id: rsp_id, data: rd_rsp_i.data[DataWidth-1:HalfWidth]}
    };
  end

  // ==========================================================================
  // Scheduling
  // ==========================================================================

  // The RAM pair serves, in order: a fill beat half, a spill read pair, then
  // either a refill or a drain of the top buffer. A spill pair is written
  // straight from the RAM outputs, so no read may touch the banks while it
  // waits for the write port.
  assign fill_write = beat_write || held_write;
  assign spill_read = !fill_write && (spill_unread != '0) && !spill_write_q;
  assign ram_free = !fill_write && !spill_read;

  assign spill_wanted = spill_idle && (ram_used >= HighMark) && (ram_count >= BlockCount) &&
                        (fills_q == '0) && !clear;
  assign spill_commit = spill_wanted && address_ready && blocks_room_q;

  assign refill = ram_free && !spill_commit && !spill_write_q && !clear && (ram_count != '0) &&
                  (top_level <= count_t'(RefillMark));

  // Drains and refills always move a pair, so the deque holds whole RAM
  // words and the top buffer's bottom stays even. Every count in ram_used
  // is even, so a deque that is not full always has room for a pair.
  always_comb begin
    drain_num = 2'd0;
    if (ram_free && !refill && (refill_num == 2'd0) && !clear &&
        (top_count >= top_count_t'(DrainMark)) && (ram_used < Capacity)) begin
      drain_num = 2'd2;
    end
  end

  assign fill_retire = (fills_q != '0) && (fill_quarters_q[fill_head_q] == QuarterWidth'(4)) &&
                       !clear;

  assign fill_issue = !fill_valid_q && (32'(fills_q) < FillSlots) && spill_idle &&
                      !spill_wanted && (blocks_q != '0) && address_ready && !clear &&
                      (ram_count + reserved + top_level <= LowMark) &&
                      (ram_used + BlockCount <= Capacity);

  assign spill_accept = spill_write_q && wr_req_ready_i && !job_abort_i;
  assign spill_done = spill_accept && (spill_pair_q == 2'd3);

  // ==========================================================================
  // Spill area addresses
  // ==========================================================================

  // One address serves both directions. It names block blocks_q, which is
  // the next spill target and, once a fill has taken the count down, the
  // block being filled. The 48-bit sum is split over two registers, so a
  // request waits two cycles after the block count moves.
  logic [ SumWidth-BlockLsb:0] block_low_q;
  logic [AddrWidth-1:BlockLsb] block_addr_q;
  logic [                 1:0] settle_q;

  assign address_ready = (settle_q == '0);

  // The room test is read only once the address has settled, and by then
  // this flop holds the current count.
  always_ff @(posedge clk_i) begin
    blocks_room_q <= blocks_q < ctx_i.spill_blocks;
  end

  always_ff @(posedge clk_i) begin
    block_low_q  <= {1'b0, ctx_i.spill_base[SumWidth-1:BlockLsb]} + (SumWidth - BlockLsb + 1)'(blocks_q);
    block_addr_q <= {
      ctx_i.spill_base[AddrWidth-1:SumWidth] + (AddrWidth - SumWidth)'(
                     block_low_q[SumWidth-BlockLsb]),
      block_low_q[SumWidth-BlockLsb-1:0]
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= 2'(AddrSettle);
    end else if (clear || spill_done || fill_issue) begin
      settle_q <= 2'(AddrSettle);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 2'd1;
    end
  end

  // ==========================================================================
  // RAM banks
  // ==========================================================================

  logic         [        1:0] bank_req;
  logic         [        1:0] bank_we;
  ram_addr_t    [        1:0] bank_addr;
  stack_entry_t [        1:0] bank_wdata;
  stack_entry_t [        1:0] bank_rdata;
  index_t                     fill_index;
  logic         [FillWidth:0] fill_rank;
  ram_addr_t                  top_word;
  stack_entry_t [        1:0] fill_pair;

  // Fills land below the bottom in issue order, so a fill's group follows
  // from its distance to the oldest fill and needs no stored base.
  assign fill_rank = (FillWidth + 1)'(fill_id_t'(write_id - fill_head_q)) + (FillWidth + 1)'(1);
  assign fill_index = (bottom - index_t'({fill_rank, GroupLsb'(0)})) |
                      index_t'({write_beat, !beat_write, 1'b0});
  assign fill_pair = beat_write ? rd_rsp_i.data[HalfWidth-1:0] : held_out.data;

  assign top_word = ram_addr_t'(top_index >> 1);

  always_comb begin
    bank_req   = '0;
    bank_we    = '0;
    bank_addr  = '0;
    bank_wdata = '0;

    if (fill_write) begin
      // fill groups are block aligned, so entry parity is the bank
      bank_req   = 2'b11;
      bank_we    = 2'b11;
      bank_addr  = {2{ram_addr_t'(fill_index >> 1)}};
      bank_wdata = fill_pair;
    end else if (spill_read) begin
      bank_req  = 2'b11;
      bank_addr = {2{ram_addr_t'(spill_index >> 1)}};
    end else if (refill) begin
      bank_req  = 2'b11;
      bank_addr = {2{top_word - ram_addr_t'(1)}};
    end else if (drain_num != 2'd0) begin
      bank_req   = 2'b11;
      bank_we    = 2'b11;
      bank_addr  = {2{top_word}};
      bank_wdata = drain_entry;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    sbg_ram_sp #(
        .Words(RamWords),
        .Width(EntryWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // refill data lands on the buffer top, newest entry first
  assign land_num      = refill_num;
  assign land_entry[0] = bank_rdata[1];
  assign land_entry[1] = bank_rdata[0];

  // ==========================================================================
  // Deque pointers and counts
  // ==========================================================================

  count_t ram_count_d;
  index_t bottom_d;

  assign refill_num_d = refill ? 2'd2 : 2'd0;

  always_comb begin
    ram_used_d = ram_used + count_t'(drain_num);
    if (refill) begin
      ram_used_d = ram_used_d - count_t'(2);
    end
    if (spill_read) begin
      ram_used_d = ram_used_d - count_t'(2);
    end
    if (fill_issue) begin
      ram_used_d = ram_used_d + BlockCount;
    end
  end

  always_comb begin
    ram_count_d = ram_count + count_t'(drain_num);
    bottom_d    = bottom;
    if (refill) begin
      ram_count_d = ram_count_d - count_t'(2);
    end
    if (spill_commit) begin
      ram_count_d = ram_count_d - BlockCount;
      bottom_d    = bottom + index_t'(BlockEntries);
    end
    if (fill_retire) begin
      ram_count_d = ram_count_d + BlockCount;
      bottom_d    = bottom - index_t'(BlockEntries);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_bottom_q <= '0;
      ram_pairs_q    <= '0;
      used_pairs_q   <= '0;
      refill_q       <= 1'b0;
    end else if (clear) begin
      block_bottom_q <= '0;
      ram_pairs_q    <= '0;
      used_pairs_q   <= '0;
      refill_q       <= 1'b0;
    end else begin
      block_bottom_q <= block_index_t'(bottom_d >> GroupLsb);
      ram_pairs_q    <= pair_count_t'(ram_count_d >> 1);
      used_pairs_q   <= pair_count_t'(ram_used_d >> 1);
      refill_q       <= refill;
    end
  end

  // ==========================================================================
  // Spill
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_pairs_q  <= '0;
      spill_pair_q    <= '0;
      spill_write_q   <= 1'b0;
      blocks_q        <= '0;
      overflow_sent_q <= 1'b0;
    end else if (clear) begin
      unread_pairs_q  <= '0;
      spill_pair_q    <= '0;
      spill_write_q   <= 1'b0;
      blocks_q        <= '0;
      overflow_sent_q <= 1'b0;
    end else begin
      if (spill_commit) begin
        unread_pairs_q <= unread_pairs_t'(BlockEntries / 2);
        spill_pair_q   <= '0;
      end else if (spill_read) begin
        unread_pairs_q <= unread_pairs_q - unread_pairs_t'(1);
      end
      if (spill_read) begin
        spill_write_q <= 1'b1;
      end else if (spill_accept) begin
        spill_write_q <= 1'b0;
        spill_pair_q  <= spill_pair_q + 2'd1;
      end
      if (spill_done) begin
        blocks_q <= blocks_q + block_t'(1);
      end else if (fill_issue) begin
        blocks_q <= blocks_q - block_t'(1);
      end
      if (spill_wanted && !spill_commit && address_ready) begin
        overflow_sent_q <= 1'b1;
      end
    end
  end

  assign spill_o    = spill_done;
  assign overflow_o = spill_wanted && !spill_commit && address_ready && !overflow_sent_q;

  // ==========================================================================
  // Fill
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_id_q    <= '0;
      fills_q      <= '0;
      fill_head_q  <= '0;
      fill_tail_q  <= '0;
      for (int i = 0; i < FillSlots; i++) begin
        fill_quarters_q[i] <= '0;
      end
    end else if (clear) begin
      fill_valid_q <= 1'b0;
      fill_id_q    <= '0;
      fills_q      <= '0;
      fill_head_q  <= '0;
      fill_tail_q  <= '0;
      for (int i = 0; i < FillSlots; i++) begin
        fill_quarters_q[i] <= '0;
      end
    end else begin
      if (fill_issue) begin
        fill_valid_q <= 1'b1;
        fill_id_q    <= fill_tail_q;
        fill_tail_q  <= fill_tail_q + fill_id_t'(1);
      end else if (rd_req_ready_i && address_ready) begin
        fill_valid_q <= 1'b0;
      end

      if (fill_write) begin
        fill_quarters_q[write_id] <= fill_quarters_q[write_id] + QuarterWidth'(1);
      end
      if (fill_retire) begin
        fill_head_q                  <= fill_head_q + fill_id_t'(1);
        fill_quarters_q[fill_head_q] <= '0;
      end

      fills_q <= fills_q + (FillWidth + 1)'(fill_issue) - (FillWidth + 1)'(fill_retire);
    end
  end

  // ==========================================================================
  // Memory requests
  // ==========================================================================

  always_comb begin
    rd_req_o      = '0;
    rd_req_o.rng  = RngSpill;
    rd_req_o.addr = {block_addr_q, BlockLsb'(0)};
    rd_req_o.line = 1'b1;
    rd_req_o.id   = client_id_t'(fill_id_q);
  end

  // Each pair goes out as a 16-byte strobed beat, copied to both halves of
  // the beat so the strobe alone picks its lanes.
  always_comb begin
    wr_req_o      = '0;
    wr_req_o.rng  = RngSpill;
    wr_req_o.addr = {block_addr_q, spill_pair_q[1], BeatLsb'(0)};
    wr_req_o.line = 1'b0;
    for (int h = 0; h < DataWidth / (2 * EntryWidth); h++) begin
      wr_req_o.data[h*2*EntryWidth+:2*EntryWidth] = {bank_rdata[1], bank_rdata[0]};
      if (h == int'(spill_pair_q[0])) begin
        wr_req_o.strb[h*PairBytes+:PairBytes] = '1;
      end
    end
  end

  assign rd_req_valid_o = fill_valid_q && address_ready && !job_abort_i;
  assign wr_req_valid_o = spill_write_q && !job_abort_i;
  assign rd_room_o      = room_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [31:0] held_entries;
  logic [ 1:0] entries_in;
  logic        entry_out;

  assign held_entries = 32'(top_count) + 32'(pop_valid_o) + 32'(refill_num) +
                        32'(ram_count) + 32'(reserved) + (spill_idle ? 32'd0 : 32'(BlockEntries)) +
                        32'(blocks_q) * BlockEntries;
  assign entries_in = 2'(push_valid_i && push_ready_o) + 2'(cont_valid_i && cont_ready_o);
  assign entry_out = pop_valid_o && pop_ready_i;

  logic [31:0] held_expected_q;
  logic        held_check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_check_q <= 1'b0;
    end else begin
      held_check_q <= !clear;
    end
  end

  always_ff @(posedge clk_i) begin
    held_expected_q <= held_entries + 32'(entries_in) - 32'(entry_out);
  end

  a_entries_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
                   held_check_q |-> (held_entries == held_expected_q));

  a_capacity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_used <= Capacity);

  a_drain_until_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
                   (ram_free && !refill && (refill_num == 2'd0) &&
                    (top_count >= top_count_t'(DrainMark)) && (drain_num == 2'd0)) |->
                   (ram_used == Capacity));

  a_used_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ram_used == ram_count + reserved + count_t'(spill_unread));

  a_no_spill_during_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spill_commit |-> (fills_q == '0));

  a_spill_pair_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   spill_write_q |-> !(bank_req[0] && !bank_we[0]) && !(bank_req[1] && !bank_we[1]));

  a_no_write_during_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_req_valid_o |-> (fills_q == '0));

  a_fill_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_abort_i)
                   rd_rsp_valid_i |-> ((fills_q != '0) &&
                                       (fill_quarters_q[rsp_id] < QuarterWidth'(4)) &&
                                       ((FillWidth + 1)'(fill_id_t'(rsp_id - fill_head_q)) < fills_q)));

  a_fill_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fills_q) <= FillSlots);

  a_blocks_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear) blocks_q <= ctx_i.spill_blocks);

  a_rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_abort_i)
                   (rd_req_valid_o && !rd_req_ready_i) |=> (rd_req_valid_o && $stable(
      rd_req_o
  )));

  a_wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_abort_i)
                   (wr_req_valid_o && !wr_req_ready_i) |=> (wr_req_valid_o && $stable(
      wr_req_o
  )));

  a_pop_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
                   (pop_valid_o && !pop_ready_i) |=> (pop_valid_o && $stable(
      pop_entry_o
  )));

  a_fill_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
                   !(rd_rsp_valid_i && held_valid_q[HeldStages-1]));

  a_fill_room_after_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_room_o |-> !held_valid_q[0]);

  // delivery rules 1 and 2 at the ports
  logic     rsp_first;
  logic     room_seen_q;
  logic     first_seen_q;
  fill_id_t first_id_q;

  assign rsp_first = rd_rsp_valid_i && !rd_rsp_i.beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_seen_q  <= 1'b0;
      first_seen_q <= 1'b0;
      first_id_q   <= '0;
    end else begin
      room_seen_q  <= rd_room_o;
      first_seen_q <= rsp_first && !clear;
      first_id_q   <= rsp_id;
    end
  end

  a_fill_start_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_first |-> room_seen_q);

  a_fill_first_beat_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_first |-> !first_seen_q);

  // The memory unit suppresses beats during a load or an abort, so a line
  // can lose its second beat there.
  a_fill_second_beat_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
                   first_seen_q |-> (rd_rsp_valid_i && rd_rsp_i.beat && (rsp_id == first_id_q)));

  a_fill_second_beat_after_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rd_rsp_valid_i && rd_rsp_i.beat) |-> first_seen_q);
`endif

endmodule
