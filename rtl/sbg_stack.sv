// ============================================================================
// sbg_stack.sv : two-slot mark stack with spill and fill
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
    input  logic                        clk_i,
    input  logic                        rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // only the spill area fields are used
    input  job_ctx_t     [NumSlots-1:0] ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NumSlots-1:0] job_load_i,
    input  logic         [NumSlots-1:0] job_abort_i,
    input  logic                        split_i,
    input  logic                        push_valid_i,
    input  stack_entry_t                push_entry_i,
    output logic                        push_ready_o,
    input  logic                        cont_valid_i,
    input  stack_entry_t                cont_entry_i,
    output logic                        cont_ready_o,
    output logic                        pop_valid_o,
    output stack_entry_t                pop_entry_o,
    input  logic                        pop_ready_i,
    output logic                        rd_req_valid_o,
    output rd_req_t                     rd_req_o,
    input  logic                        rd_req_ready_i,
    input  logic                        rd_rsp_valid_i,
    input  rd_rsp_t                     rd_rsp_i,
    output logic                        rd_room_o,
    output addr_t                       rd_fault_addr_o,
    output logic                        wr_req_valid_o,
    output wr_req_t                     wr_req_o,
    input  logic                        wr_req_ready_i,
    output logic         [NumSlots-1:0] spill_o,
    output logic         [NumSlots-1:0] overflow_o
);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Entries = Cfg.StackEntries;
  localparam int unsigned Words = Entries / 2;
  localparam int unsigned WordWidth = $clog2(Words);
  localparam int unsigned UsedWidth = $clog2(Words + 1);
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned EntryWidth = $bits(stack_entry_t);
  localparam int unsigned BlockEntries = LineBytes * 8 / EntryWidth;
  localparam int unsigned BlockWords = BlockEntries / 2;
  localparam int unsigned PairBytes = 2 * EntryWidth / 8;
  localparam int unsigned BeatLsb = $clog2(DataWidth / 8);
  localparam int unsigned BlockWidth = 16;
  localparam int unsigned BlockLsb = $clog2(LineBytes);
  localparam int unsigned SumWidth = 22;

  // Each slot has its own top buffer, so each is half the depth of the lone
  // buffer it replaces, which keeps the second slot inside its cells. Pushes
  // come at most two a cycle and a drain or refill moves a pair. A refill
  // goes only to an empty buffer, because the pop register may hold the
  // other slot's entry and then takes nothing from this buffer.
  localparam int unsigned TopDepth = 4;
  localparam int unsigned TopCountWidth = $clog2(TopDepth + 1);
  localparam int unsigned DrainMark = 3;
  localparam int unsigned RefillMark = 0;

  // Four fills in flight carry 32 entries per round trip, twice the pop rate
  // of the throughput target. The two slots share them.
  localparam int unsigned FillSlots = 4;
  localparam int unsigned FillWidth = $clog2(FillSlots);
  localparam int unsigned QuarterWidth = 3;
  localparam int unsigned AddrSettle = 2;

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [UsedWidth-1:0] used_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [BlockWidth-1:0] block_t;
  typedef logic [FillWidth-1:0] fill_id_t;
  typedef logic [TopCountWidth-1:0] top_count_t;
  typedef logic [AddrWidth-1:BlockLsb] block_addr_t;
  typedef logic [SumWidth-1:BlockLsb] low_addr_t;
  typedef logic [AddrWidth-1:SumWidth] high_addr_t;

  localparam used_t BlockUsed = used_t'(BlockWords);
  localparam used_t AllWords = used_t'(Words);
  localparam used_t HighWords = used_t'(Cfg.StackHighMark / 2);
  localparam used_t SplitWords = used_t'(Cfg.StackSplitHighMark / 2);
  localparam count_t LowMark = count_t'(Cfg.StackLowMark);

  // Slot 0's stack grows up from word 0 and slot 1's down from the last
  // word, so a slot's k-th word from its base is k or its complement.
  function automatic word_t word_of(slot_t slot, word_t depth);
    return slot ? ~depth : depth;
  endfunction

  logic [NumSlots-1:0] kill;
  assign kill = job_load_i | job_abort_i;

  // ==========================================================================
  // Top buffers, one per slot
  // ==========================================================================

  logic         [NumSlots-1:0]      push_ready;
  logic         [NumSlots-1:0]      cont_ready;
  logic         [NumSlots-1:0]      top_valid;
  stack_entry_t [NumSlots-1:0]      top_entry;
  logic         [NumSlots-1:0]      take;
  logic         [NumSlots-1:0]      refill_q;
  logic         [NumSlots-1:0]      refill;
  logic         [NumSlots-1:0][1:0] refill_num;
  logic         [NumSlots-1:0][1:0] refill_num_d;
  logic         [NumSlots-1:0][1:0] drain_num;
  logic         [NumSlots-1:0]      drain;
  stack_entry_t [NumSlots-1:0][1:0] drain_entry;
  stack_entry_t [         1:0]      land_entry;
  top_count_t   [NumSlots-1:0]      top_count;
  count_t       [NumSlots-1:0]      top_level;
  logic                             pop_valid_q;
  slot_t                            pop_slot_q;

  for (genvar s = 0; s < NumSlots; s++) begin : g_top
    assign refill_num[s]   = {refill_q[s], 1'b0};
    assign refill_num_d[s] = {refill[s], 1'b0};
    assign drain_num[s]    = {drain[s], 1'b0};

    sbg_stack_top #(
        .Depth(TopDepth)
    ) u_top (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clear_i        (kill[s]),
        .push_valid_i   (push_valid_i && (push_entry_i.slot == slot_t'(s))),
        .push_entry_i   (push_entry_i),
        .push_ready_o   (push_ready[s]),
        .cont_valid_i   (cont_valid_i && (cont_entry_i.slot == slot_t'(s))),
        .cont_entry_i   (cont_entry_i),
        .cont_ready_o   (cont_ready[s]),
        .top_valid_o    (top_valid[s]),
        .top_entry_o    (top_entry[s]),
        .take_i         (take[s]),
        .reserved_i     (refill_num[s]),
        .reserved_next_i(refill_num_d[s]),
        .count_o        (top_count[s]),
        .drain_num_i    (drain_num[s]),
        .drain_entry_o  (drain_entry[s]),
        .land_num_i     (refill_num[s]),
        .land_entry_i   (land_entry)
    );

    assign top_level[s] = count_t'(top_count[s]) + count_t'(refill_num[s]) +
                          count_t'(pop_valid_q && (pop_slot_q == slot_t'(s)));
  end

  assign push_ready_o = push_ready[push_entry_i.slot];
  assign cont_ready_o = cont_ready[cont_entry_i.slot];

  // ==========================================================================
  // Pop register
  // ==========================================================================

  // One pop register serves both buffers, taking their top entries in turn.
  // It leaves out the reserved field, which is popped as zero, and holds an
  // entry on offer until it is taken.
  typedef struct packed {
    entry_kind_e kind;
    logic [23:0] chunk;
    granule_t    granule;
  } pop_entry_t;

  pop_entry_t                pop_q;
  logic                      pop_turn_q;
  logic                      pop_room;
  logic       [NumSlots-1:0] pop_ready_slot;
  slot_t                     pop_pick;

  assign pop_room = !pop_valid_q || pop_ready_i;
  assign pop_ready_slot = top_valid & ~kill;
  assign pop_pick = pop_ready_slot[pop_turn_q] ? pop_turn_q : !pop_turn_q;

  always_comb begin
    take = '0;
    take[pop_pick] = pop_room && pop_ready_slot[pop_pick];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_valid_q <= 1'b0;
      pop_slot_q  <= 1'b0;
      pop_turn_q  <= 1'b0;
    end else if (take != '0) begin
      pop_valid_q <= 1'b1;
      pop_slot_q  <= pop_pick;
      pop_turn_q  <= !pop_pick;
    end else if (pop_ready_i || kill[pop_slot_q]) begin
      pop_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take != '0) begin
      pop_q <= '{
          kind: top_entry[pop_pick].kind,
          chunk: top_entry[pop_pick].chunk,
          granule: top_entry[pop_pick].granule
      };
    end
  end

  always_comb begin
    pop_entry_o         = '0;
    pop_entry_o.kind    = pop_q.kind;
    pop_entry_o.slot    = pop_slot_q;
    pop_entry_o.chunk   = pop_q.chunk;
    pop_entry_o.granule = pop_q.granule;
  end

  assign pop_valid_o = pop_valid_q;

  // ==========================================================================
  // Occupancy per slot
  // ==========================================================================

  // used_q counts a slot's words in the RAM: entries, fill reservations and
  // spill words not yet read. Entries move in pairs, so counts are in words.
  used_t  [NumSlots-1:0] used_q;
  used_t  [NumSlots-1:0] ceiling_q;
  block_t [NumSlots-1:0] blocks_q;
  logic   [NumSlots-1:0] overflow_sent_q;
  logic   [NumSlots-1:0] broken_q;
  used_t                 free_words;
  logic                  array_full;
  used_t                 high_words;

  assign free_words = AllWords - used_q[0] - used_q[1];
  assign array_full = (free_words == '0);

  // A full array also lowers the mark, so a stack over half always spills
  // and the two can never hold each other up.
  assign high_words = (split_i || array_full) ? SplitWords : HighWords;

  // ==========================================================================
  // Fill table
  // ==========================================================================

  logic      [FillSlots-1:0]                   fill_busy_q;
  logic      [FillSlots-1:0]                   fill_drop_q;
  slot_t     [FillSlots-1:0]                   fill_slot_q;
  logic      [FillSlots-1:0][QuarterWidth-1:0] fill_quarters_q;
  word_t     [FillSlots-1:0]                   fill_base_q;
  low_addr_t [FillSlots-1:0]                   fill_low_q;
  logic      [FillSlots-1:0]                   fill_carry_q;
  logic      [ NumSlots-1:0]                   fills_out;
  logic                                        fill_free;
  fill_id_t                                    fill_free_id;

  always_comb begin
    fills_out    = '0;
    fill_free    = 1'b0;
    fill_free_id = '0;
    for (int i = FillSlots - 1; i >= 0; i--) begin
      if (fill_busy_q[i]) begin
        fills_out[fill_slot_q[i]] = 1'b1;
      end else begin
        fill_free    = 1'b1;
        fill_free_id = fill_id_t'(i);
      end
    end
  end

  // ==========================================================================
  // Spill and fill choice
  // ==========================================================================

  // One spill or fill request is prepared at a time, for the slot that holds
  // the address pipeline.
  logic                    addr_slot_q;
  logic                    address_ready;
  logic                    blocks_room_q;
  logic                    fill_valid_q;
  fill_id_t                fill_id_q;
  logic                    spill_write_q;
  logic     [         2:0] unread_q;
  logic     [         1:0] spill_pair_q;
  logic                    spill_active;
  logic     [NumSlots-1:0] spilling;
  logic     [NumSlots-1:0] spill_wanted;
  logic     [NumSlots-1:0] fill_wanted;
  logic                    spill_commit;
  logic                    fill_issue;
  logic                    engine_free;
  logic                    overflow_hit;
  logic                    fill_request;

  assign spill_active = (unread_q != '0) || spill_write_q;
  assign engine_free  = !spill_active && !fill_valid_q;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      spilling[s] = spill_active && (addr_slot_q == slot_t'(s));
      spill_wanted[s] = !spill_active && !kill[s] && !broken_q[s] && !fills_out[s] &&
                        (used_q[s] >= high_words) && (used_q[s] >= BlockUsed);
      fill_wanted[s] = !spilling[s] && !spill_wanted[s] && !kill[s] && !broken_q[s] &&
                       (blocks_q[s] != '0) && fill_free && !fill_valid_q &&
                       (count_t'({used_q[s], 1'b0}) + top_level[s] <= LowMark) &&
                       (free_words >= BlockUsed);
    end
  end

  assign spill_commit = spill_wanted[addr_slot_q] && engine_free && address_ready && blocks_room_q;
  assign fill_issue = fill_wanted[addr_slot_q] && engine_free && address_ready;
  assign overflow_hit = spill_wanted[addr_slot_q] && engine_free && address_ready && !blocks_room_q;

  // The engine moves to the other slot when that one waits and this one is
  // idle or has just been served. An overflow counts as served.
  logic [NumSlots-1:0] engine_wanted;
  logic                served_q;
  logic                engine_switch;

  assign engine_wanted = spill_wanted | fill_wanted;
  assign engine_switch = engine_free && !spill_commit && !fill_issue &&
                         engine_wanted[!addr_slot_q] && (!engine_wanted[addr_slot_q] || served_q);

  // ==========================================================================
  // Spill area addresses
  // ==========================================================================

  // The 48-bit sum is split over two registers, so a request waits two
  // cycles after the engine's slot or that slot's block count moves. The
  // slot is picked in the first stage, where only the low 16 bits are added.
  // The high bits are read from the context again in the second stage,
  // because it does not change during the job.
  logic        [SumWidth-BlockLsb:0] block_low_q;
  block_addr_t                       block_addr_q;
  logic        [                1:0] settle_q;
  logic                              spill_done;
  block_addr_t                       engine_base;
  block_t                            engine_blocks;

  assign address_ready = (settle_q == '0);
  assign engine_base   = ctx_i[addr_slot_q].spill_base[AddrWidth-1:BlockLsb];
  assign engine_blocks = blocks_q[addr_slot_q];

  // The room test is read only once the address has settled, and by then
  // this flop holds the current count.
  always_ff @(posedge clk_i) begin
    blocks_room_q <= engine_blocks < ctx_i[addr_slot_q].spill_blocks;
    block_low_q   <= {1'b0, engine_base[SumWidth-1:BlockLsb]} + (SumWidth - BlockLsb + 1)'(engine_blocks);
    block_addr_q <= {
      engine_base[AddrWidth-1:SumWidth] + (AddrWidth - SumWidth)'(block_low_q[SumWidth-BlockLsb]),
      block_low_q[SumWidth-BlockLsb-1:0]
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q    <= 2'(AddrSettle);
      addr_slot_q <= 1'b0;
      served_q    <= 1'b0;
    end else begin
      if (engine_switch) begin
        addr_slot_q <= !addr_slot_q;
      end
      if (engine_switch || kill[addr_slot_q] || spill_done || fill_issue) begin
        settle_q <= 2'(AddrSettle);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 2'd1;
      end
      if (engine_switch) begin
        served_q <= 1'b0;
      end else if (spill_done || fill_request || overflow_hit) begin
        served_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Fill beats
  // ==========================================================================

  // The RAM pair takes half a beat per cycle. The first half of a beat is
  // written straight from the response bus, and the second half goes down a
  // two-stage delay line that is written out two cycles later. Room is
  // dropped for the cycle after every beat written, so the next line's beats
  // arrive only once both held halves are written. Beats with an error, of a
  // killed slot or of a dropped fill come without room and are thrown away.
  localparam int unsigned HalfWidth = DataWidth / 2;
  localparam int unsigned HeldStages = 2;

  typedef struct packed {
    fill_id_t             id;
    logic                 beat;
    logic [HalfWidth-1:0] data;
  } fill_half_t;

  fill_half_t  [HeldStages-1:0] held_half_q;
  logic        [HeldStages-1:0] held_valid_q;
  fill_half_t                   held_out;
  fill_id_t                     rsp_id;
  logic                         rsp_fault;
  logic                         rsp_drop;
  logic                         beat_write;
  logic                         held_write;
  logic                         fill_write;
  fill_id_t                     write_id;
  logic        [           1:0] write_quarter;
  logic                         room_q;
  block_addr_t                  fault_addr_q;

  assign rsp_id        = fill_id_t'(rd_rsp_i.id);
  assign rsp_fault     = rd_rsp_i.err || rd_rsp_i.poison;
  assign rsp_drop      = rsp_fault || kill[rd_rsp_i.slot] || fill_drop_q[rsp_id];
  assign beat_write    = rd_rsp_valid_i && !rsp_drop;
  assign held_out      = held_half_q[HeldStages-1];
  assign held_write    = held_valid_q[HeldStages-1] && !kill[fill_slot_q[held_out.id]];
  assign fill_write    = beat_write || held_write;
  assign write_id      = beat_write ? rsp_id : held_out.id;

  // quarter of the block: beat, then half
  assign write_quarter = beat_write ? {rd_rsp_i.beat, 1'b0} : {held_out.beat, 1'b1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
      room_q       <= 1'b0;
    end else begin
      held_valid_q[0] <= beat_write;
      held_valid_q[1] <= held_valid_q[0] && !kill[fill_slot_q[held_half_q[0].id]];
      room_q          <= !beat_write;
    end
  end

  // The data stages load every cycle and are not reset, because the valid
  // bits mark them.
  always_ff @(posedge clk_i) begin
    held_half_q <= {
      held_half_q[0],
      fill_half_t'{id: rsp_id, beat: rd_rsp_i.beat, data: rd_rsp_i.data[DataWidth-1:HalfWidth]}
    };
  end

  // The block address of each beat's read is registered for the memory
  // unit's fault report. A faulted id stays allocated until its last beat.
  // Each id keeps the low sum and its carry, and the carry goes into the
  // high bits of its slot's base in the cycle of the beat.
  slot_t      rsp_fill_slot;
  high_addr_t rsp_high;

  assign rsp_fill_slot = fill_slot_q[rsp_id];
  assign rsp_high = ctx_i[rsp_fill_slot].spill_base[AddrWidth-1:SumWidth] +
                    high_addr_t'(fill_carry_q[rsp_id]);

  always_ff @(posedge clk_i) begin
    if (rd_rsp_valid_i) begin
      fault_addr_q <= {rsp_high, fill_low_q[rsp_id]};
    end
  end

  assign rd_room_o = room_q;
  assign rd_fault_addr_o = {fault_addr_q, BlockLsb'(0)};

  // ==========================================================================
  // RAM schedule
  // ==========================================================================

  // The RAM pair serves, in order: a fill beat half, a spill read pair, then
  // a refill or a drain of one slot's top buffer, the slots taking turns. A
  // spill pair is written straight from the RAM outputs, so no read may touch
  // the banks while it waits for the write port.
  logic                spill_read;
  logic                ram_free;
  logic [NumSlots-1:0] refill_wanted;
  logic [NumSlots-1:0] drain_wanted;
  logic                ram_turn_q;
  logic                ram_slot;

  assign spill_read = !fill_write && (unread_q != '0) && !spill_write_q;
  assign ram_free   = !fill_write && !spill_read;

  // A slot's refills wait for its fills to land unless the top word lies
  // above the newest fill's block. A spill takes whichever words are on top
  // as it reads them, so drains of the spilling slot go on, and only its
  // refills wait. A drain leaves room for a fill issued in the same cycle.
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      refill_wanted[s] = !kill[s] && !broken_q[s] && !spilling[s] && !spill_write_q &&
                         !((spill_commit || fill_issue) && (addr_slot_q == slot_t'(s))) &&
                         (used_q[s] != '0) &&
                         (count_t'(top_count[s]) + count_t'(refill_num[s]) <= count_t'(RefillMark)) &&
                         (!fills_out[s] || (used_q[s] > ceiling_q[s]));
      drain_wanted[s] = !kill[s] && !refill_wanted[s] && (refill_num[s] == '0) &&
                        !((spill_commit || fill_issue) && (addr_slot_q == slot_t'(s))) &&
                        (top_count[s] >= top_count_t'(DrainMark)) &&
                        (free_words > (fill_issue ? BlockUsed : used_t'(0)));
    end
  end

  assign ram_slot = (refill_wanted[ram_turn_q] || drain_wanted[ram_turn_q]) ? ram_turn_q
                                                                            : !ram_turn_q;

  always_comb begin
    refill = '0;
    drain  = '0;
    if (ram_free) begin
      refill[ram_slot] = refill_wanted[ram_slot];
      drain[ram_slot]  = drain_wanted[ram_slot];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_turn_q <= 1'b0;
      refill_q   <= '0;
    end else begin
      if (ram_free && (refill[ram_turn_q] || drain[ram_turn_q])) begin
        ram_turn_q <= !ram_turn_q;
      end
      refill_q <= refill & ~kill;
    end
  end

  // ==========================================================================
  // RAM banks
  // ==========================================================================

  logic         [1:0] bank_req;
  logic         [1:0] bank_we;
  word_t              bank_addr;
  stack_entry_t [1:0] bank_wdata;
  stack_entry_t [1:0] bank_rdata;
  stack_entry_t [1:0] fill_pair;

  assign fill_pair = beat_write ? rd_rsp_i.data[HalfWidth-1:0] : held_out.data;

  always_comb begin
    bank_req   = '0;
    bank_we    = '0;
    bank_addr  = '0;
    bank_wdata = '0;

    if (fill_write) begin
      bank_req   = 2'b11;
      bank_we    = 2'b11;
      bank_addr  = fill_base_q[write_id] + word_t'(write_quarter);
      bank_wdata = fill_pair;
    end else if (spill_read) begin
      bank_req  = 2'b11;
      bank_addr = word_of(addr_slot_q, word_t'(used_q[addr_slot_q] - used_t'(1)));
    end else if (refill != '0) begin
      bank_req  = 2'b11;
      bank_addr = word_of(ram_slot, word_t'(used_q[ram_slot] - used_t'(1)));
    end else if (drain != '0) begin
      bank_req   = 2'b11;
      bank_we    = 2'b11;
      bank_addr  = word_of(ram_slot, word_t'(used_q[ram_slot]));
      bank_wdata = drain_entry[ram_slot];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    sbg_ram_sp #(
        .Words(Words),
        .Width(EntryWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // refill data lands on the buffer top, newest entry first
  assign land_entry[0] = bank_rdata[1];
  assign land_entry[1] = bank_rdata[0];

  // ==========================================================================
  // Slot counts
  // ==========================================================================

  logic spill_accept;

  assign spill_accept = spill_write_q && wr_req_ready_i && !job_abort_i[addr_slot_q];
  assign spill_done   = spill_accept && (spill_pair_q == 2'd3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q          <= '0;
      ceiling_q       <= '0;
      blocks_q        <= '0;
      overflow_sent_q <= '0;
      broken_q        <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (kill[s]) begin
          used_q[s]          <= '0;
          ceiling_q[s]       <= '0;
          blocks_q[s]        <= '0;
          overflow_sent_q[s] <= 1'b0;
          broken_q[s]        <= 1'b0;
        end else begin
          used_q[s] <= used_q[s] + used_t'(drain[s]) - used_t'(refill[s]) -
                       used_t'(spill_read && (addr_slot_q == slot_t'(s))) +
                       ((fill_issue && (addr_slot_q == slot_t'(s))) ? BlockUsed : '0);
          if (fill_issue && (addr_slot_q == slot_t'(s))) begin
            ceiling_q[s] <= used_q[s] + BlockUsed;
          end
          if (spill_done && (addr_slot_q == slot_t'(s))) begin
            blocks_q[s] <= blocks_q[s] + block_t'(1);
          end else if (fill_issue && (addr_slot_q == slot_t'(s))) begin
            blocks_q[s] <= blocks_q[s] - block_t'(1);
          end
          if (overflow_hit && (addr_slot_q == slot_t'(s))) begin
            overflow_sent_q[s] <= 1'b1;
          end
          // a faulted fill never lands, and the slot's job ends
          if (rd_rsp_valid_i && rsp_fault && (rd_rsp_i.slot == slot_t'(s))) begin
            broken_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Spill
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_q      <= '0;
      spill_pair_q  <= '0;
      spill_write_q <= 1'b0;
    end else if (kill[addr_slot_q]) begin
      unread_q      <= '0;
      spill_pair_q  <= '0;
      spill_write_q <= 1'b0;
    end else begin
      if (spill_commit) begin
        unread_q     <= 3'(BlockWords);
        spill_pair_q <= '0;
      end else if (spill_read) begin
        unread_q <= unread_q - 3'd1;
      end
      if (spill_read) begin
        spill_write_q <= 1'b1;
      end else if (spill_accept) begin
        spill_write_q <= 1'b0;
        spill_pair_q  <= spill_pair_q + 2'd1;
      end
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_events
    assign spill_o[s]    = spill_done && (addr_slot_q == slot_t'(s));
    assign overflow_o[s] = overflow_hit && (addr_slot_q == slot_t'(s)) && !overflow_sent_q[s];
  end

  // ==========================================================================
  // Fill
  // ==========================================================================

  // A fill's block is reserved on top of its slot's stack when it is issued.
  // An id is freed when its block has landed, when the last beat of a
  // dropped read has come, or when its slot is killed after both beats came.
  assign fill_request = fill_valid_q && rd_req_ready_i && address_ready &&
                        !job_abort_i[addr_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q    <= 1'b0;
      fill_id_q       <= '0;
      fill_busy_q     <= '0;
      fill_drop_q     <= '0;
      fill_quarters_q <= '0;
    end else begin
      if (fill_issue) begin
        fill_valid_q <= 1'b1;
        fill_id_q    <= fill_free_id;
      end else if (fill_request || kill[addr_slot_q]) begin
        fill_valid_q <= 1'b0;
      end

      for (int i = 0; i < FillSlots; i++) begin
        if (fill_write && (write_id == fill_id_t'(i))) begin
          fill_quarters_q[i] <= fill_quarters_q[i] + QuarterWidth'(1);
        end
        if (rd_rsp_valid_i && rsp_drop && (rsp_id == fill_id_t'(i))) begin
          fill_drop_q[i] <= 1'b1;
        end
        if (kill[fill_slot_q[i]] && fill_busy_q[i]) begin
          fill_drop_q[i] <= 1'b1;
        end

        // Freeing. The quarter count is read only while its id is busy and
        // is cleared at the next issue, so it is left as it is here.
        if (fill_busy_q[i] && !fill_drop_q[i] &&
            (fill_quarters_q[i] == QuarterWidth'(BlockWords))) begin
          fill_busy_q[i] <= 1'b0;
        end
        if (rd_rsp_valid_i && rsp_drop && rd_rsp_i.last && (rsp_id == fill_id_t'(i))) begin
          fill_busy_q[i] <= 1'b0;
          fill_drop_q[i] <= 1'b0;
        end
        if (kill[fill_slot_q[i]] && fill_busy_q[i] &&
            ((fill_quarters_q[i] >= QuarterWidth'(2)) ||
             (fill_valid_q && (fill_id_q == fill_id_t'(i))))) begin
          fill_busy_q[i] <= 1'b0;
          fill_drop_q[i] <= 1'b0;
        end

        if (fill_issue && (fill_free_id == fill_id_t'(i))) begin
          fill_busy_q[i]     <= 1'b1;
          fill_drop_q[i]     <= 1'b0;
          fill_quarters_q[i] <= '0;
        end
      end
    end
  end

  // slot and block of each fill, and its address once requested
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < FillSlots; i++) begin
      if (fill_issue && (fill_free_id == fill_id_t'(i))) begin
        fill_slot_q[i] <= addr_slot_q;
        fill_base_q[i] <= addr_slot_q ? ~word_t'(used_q[1] + BlockUsed - used_t'(1))
                                      : word_t'(used_q[0]);
      end
      if (fill_request && (fill_id_q == fill_id_t'(i))) begin
        fill_low_q[i]   <= block_low_q[SumWidth-BlockLsb-1:0];
        fill_carry_q[i] <= block_low_q[SumWidth-BlockLsb];
      end
    end
  end

  // ==========================================================================
  // Memory requests
  // ==========================================================================

  always_comb begin
    rd_req_o      = '0;
    rd_req_o.slot = addr_slot_q;
    rd_req_o.rng  = RngSpill;
    rd_req_o.addr = {block_addr_q, BlockLsb'(0)};
    rd_req_o.line = 1'b1;
    rd_req_o.id   = client_id_t'(fill_id_q);
  end

  // Each pair goes out as a 16-byte strobed beat, copied to both halves of
  // the beat so the strobe alone picks its lanes.
  always_comb begin
    wr_req_o      = '0;
    wr_req_o.slot = addr_slot_q;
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

  assign rd_req_valid_o = fill_valid_q && address_ready && !job_abort_i[addr_slot_q];
  assign wr_req_valid_o = spill_write_q && !job_abort_i[addr_slot_q];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // entries held per slot, from the counts, against the pushes and pops
  logic [NumSlots-1:0][31:0] held_entries;
  logic [NumSlots-1:0][31:0] held_expected_q;
  logic [NumSlots-1:0]       held_check_q;
  logic [NumSlots-1:0][31:0] landing_words;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      landing_words[s] = 0;
      for (int i = 0; i < FillSlots; i++) begin
        if (fill_busy_q[i] && (fill_slot_q[i] == slot_t'(s))) begin
          landing_words[s] += BlockWords;
        end
      end
      held_entries[s] = 32'(top_count[s]) + 32'(pop_valid_q && (pop_slot_q == slot_t'(s))) +
                        32'(refill_num[s]) +
                        2 * (32'(used_q[s]) - landing_words[s]) +
                        ((spill_write_q && (addr_slot_q == slot_t'(s))) ? 32'd2 : 32'd0) +
                        ((spill_active && (addr_slot_q == slot_t'(s))) ?
                         2 * 32'(spill_pair_q) : 32'd0) +
                        (32'(blocks_q[s]) + (landing_words[s] / BlockWords)) * BlockEntries;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_check_q <= '0;
    end else begin
      held_check_q <= ~kill;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSlots; s++) begin
      held_expected_q[s] <= held_entries[s] +
                            32'(push_valid_i && push_ready_o && (push_entry_i.slot == slot_t'(s))) +
                            32'(cont_valid_i && cont_ready_o && (cont_entry_i.slot == slot_t'(s))) -
                            32'(pop_valid_o && pop_ready_i && (pop_slot_q == slot_t'(s)));
    end
  end

  a_entries_kept_0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill[0] || broken_q[0])
                   held_check_q[0] |-> (held_entries[0] == held_expected_q[0]));

  a_entries_kept_1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill[1] || broken_q[1])
                   held_check_q[1] |-> (held_entries[1] == held_expected_q[1]));

  a_no_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(used_q[0]) + 32'(used_q[1]) <= Words);

  a_no_spill_during_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spill_commit |-> !fills_out[addr_slot_q]);

  a_no_write_during_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req_valid_o |-> !fills_out[addr_slot_q]);

  a_spill_pair_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   spill_write_q |-> !(bank_req[0] && !bank_we[0]) && !(bank_req[1] && !bank_we[1]));

  a_fill_slots_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid_q |-> fill_busy_q[fill_id_q]);

  a_blocks_bound_0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill[0])
                   blocks_q[0] <= ctx_i[0].spill_blocks);

  a_blocks_bound_1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill[1])
                   blocks_q[1] <= ctx_i[1].spill_blocks);

  a_rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (job_abort_i != '0))
                   (rd_req_valid_o && !rd_req_ready_i) |=> (rd_req_valid_o && $stable(
      rd_req_o
  )));

  a_wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (job_abort_i != '0))
                   (wr_req_valid_o && !wr_req_ready_i) |=> (wr_req_valid_o && $stable(
      wr_req_o
  )));

  a_pop_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill != '0))
                   (pop_valid_o && !pop_ready_i) |=> (pop_valid_o && $stable(
      pop_entry_o
  )));

  a_one_ram_user :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {beat_write, held_write, spill_read, refill != '0, drain != '0}
  ));

  a_fill_room_after_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_room_o |-> !held_valid_q[0]);

  a_fill_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_rsp_valid_i |-> (fill_busy_q[rsp_id] && (fill_slot_q[rsp_id] == rd_rsp_i.slot) &&
                                       !(fill_valid_q && (fill_id_q == rsp_id))));

  // delivery rules 1 and 2 at the ports, for beats that are written
  logic     rsp_first;
  logic     room_seen_q;
  logic     first_seen_q;
  fill_id_t first_id_q;

  assign rsp_first = beat_write && !rd_rsp_i.beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_seen_q  <= 1'b0;
      first_seen_q <= 1'b0;
      first_id_q   <= '0;
    end else begin
      room_seen_q  <= rd_room_o;
      first_seen_q <= rsp_first;
      first_id_q   <= rsp_id;
    end
  end

  a_fill_start_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_first |-> room_seen_q);

  a_fill_no_write_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(beat_write && held_write));

  a_fill_second_beat_after_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (beat_write && rd_rsp_i.beat) |-> (first_seen_q && (first_id_q == rsp_id)));
`endif

endmodule
