// ============================================================================
// fv_stack.sv : two-slot mark stack proof harness
// ============================================================================

module fv_stack
  import sbg_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       split_i,
    input logic       watch_slot_i,
    input logic       push_valid_i,
    input logic       push_slot_i,
    input logic       push_watch_i,
    input logic       cont_valid_i,
    input logic       cont_slot_i,
    input logic       cont_watch_i,
    input logic       pop_ready_i,
    input logic       rd_req_ready_i,
    input logic       wr_req_ready_i,
    input logic       rsp_valid_i,
    input logic       rsp_beat_i,
    input logic       rsp_err_i,
    input logic [1:0] rsp_pick_i,
    input logic       other_abort_i
);

  // --------------------------------------------------------------------------
  // Small configuration
  // --------------------------------------------------------------------------

  localparam int unsigned Entries = 16;
  localparam int unsigned Words = Entries / 2;
  localparam int unsigned Blocks = 3;
  localparam int unsigned TopDepth = 4;
  localparam int unsigned BlockEntries = 8;
  localparam int unsigned BlockWords = 4;
  localparam int unsigned FillSlots = 4;

  localparam sbg_cfg_t FvCfg = '{
      NumInstances: 4,
      NumSlots: 2,
      ReadTags: 32,
      MaxWrites: 8,
      ScanIngestTagCap: 22,
      RingDepth: 6,
      EgressDepth: 4,
      BitmapSets: 32,
      BitmapWays: 4,
      Mshrs: 8,
      PoolEntries: 32,
      LiveEntries: 16,
      StackEntries: Entries,
      StackHighMark: 12,
      StackLowMark: 12,
      StackSplitHighMark: 8,
      LiveSplitShare: 8,
      DescEntries: 64,
      ScanLines: 16,
      ScanHeaderReads: 13,
      ScanFillReads: 4,
      ScanSlotReads: 8,
      ChunkSlots: 256,
      WorkWidth: 36
  };

  localparam addr_t SpillBase0 = 48'h0000_0000_1000;
  localparam addr_t SpillBase1 = 48'h0000_003F_FFC0;  // block 1 starts a 4 MiB line

  // --------------------------------------------------------------------------
  // Reset and entry values
  // --------------------------------------------------------------------------

  // The stack never looks at an entry's bits other than its slot, so one bit
  // lane is enough. One push of the watched slot, chosen freely, carries a 1
  // (the watched entry), every other push a 0. The watched entry must be held
  // exactly once, in places of its own slot, until it is popped with its
  // slot. The other slot is free to abort and to see read faults.
  logic past_valid = 1'b0;
  logic split_q;
  logic first_fault_q;
  addr_t fault_addr_q;
  logic watch_slot_q;
  logic push_bit;
  logic cont_bit;
  slot_t other;
  logic [1:0] watch_q;

  typedef enum logic [1:0] {
    WatchBefore = 2'd0,
    WatchHeld   = 2'd1,
    WatchAfter  = 2'd2
  } watch_e;

  assign other = !watch_slot_q;
  assign push_bit = push_watch_i && (watch_q == WatchBefore) && (push_slot_i == watch_slot_q);
  assign cont_bit = cont_watch_i && !(push_valid_i && push_bit) && (watch_q == WatchBefore) &&
                    (cont_slot_i == watch_slot_q);

  stack_entry_t push_entry;
  stack_entry_t cont_entry;

  always_comb begin
    push_entry      = '0;
    push_entry.slot = push_slot_i;
    push_entry[0]   = push_bit;
    cont_entry      = '0;
    cont_entry.slot = cont_slot_i;
    cont_entry[0]   = cont_bit;
  end

  always_ff @(posedge clk_i) begin
    past_valid   <= 1'b1;
    watch_slot_q <= watch_slot_i;
  end

  always_comb begin
    if (!past_valid) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (watch_slot_i == watch_slot_q);
    end
  end

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------

  job_ctx_t     [1:0] ctx;
  logic         [1:0] job_abort;
  logic               push_ready;
  logic               cont_ready;
  logic               pop_valid;
  stack_entry_t       pop_entry;
  logic               rd_req_valid;
  mem_rd_req_t        rd_req;
  logic               rd_rsp_valid;
  mem_rd_rsp_t        rd_rsp;
  logic               rd_room;
  addr_t              rd_fault_addr;
  logic               wr_req_valid;
  mem_wr_req_t        wr_req;
  logic         [1:0] spill;
  logic         [1:0] overflow;

  always_comb begin
    ctx                 = '0;
    ctx[0].spill_base   = SpillBase0;
    ctx[0].spill_blocks = 16'(Blocks);
    ctx[1].spill_base   = SpillBase1;
    ctx[1].spill_blocks = 16'(Blocks);
    job_abort           = '0;
`ifdef CHECK_ISOLATION
    job_abort[other] = other_abort_i;
`endif
  end

  sbg_stack #(
      .Cfg     (FvCfg),
      .rd_req_t(mem_rd_req_t),
      .rd_rsp_t(mem_rd_rsp_t),
      .wr_req_t(mem_wr_req_t)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctx_i          (ctx),
      .job_load_i     ('0),
      .job_abort_i    (job_abort),
      .split_i        (split_i),
      .push_valid_i   (push_valid_i),
      .push_entry_i   (push_entry),
      .push_ready_o   (push_ready),
      .cont_valid_i   (cont_valid_i),
      .cont_entry_i   (cont_entry),
      .cont_ready_o   (cont_ready),
      .pop_valid_o    (pop_valid),
      .pop_entry_o    (pop_entry),
      .pop_ready_i    (pop_ready_i),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_o       (rd_req),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_rsp_valid_i (rd_rsp_valid),
      .rd_rsp_i       (rd_rsp),
      .rd_room_o      (rd_room),
      .rd_fault_addr_o(rd_fault_addr),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_o       (wr_req),
      .wr_req_ready_i (wr_req_ready_i),
      .spill_o        (spill),
      .overflow_o     (overflow)
  );

  // --------------------------------------------------------------------------
  // Abstract spill memory, one area per slot
  // --------------------------------------------------------------------------

  // Each word records only the bit lane. The memory takes requests with free
  // backpressure and answers them in any order after any delay.
  logic  [BlockEntries-1:0] mem_sym   [        2] [Blocks];
  logic  [   FillSlots-1:0] out_valid;
  logic  [   FillSlots-1:0] out_first;
  logic  [             1:0] out_block [FillSlots];
  slot_t                    out_slot  [FillSlots];
  addr_t                    out_addr  [FillSlots];
  logic  [             1:0] wr_block;
  logic  [             1:0] rd_block;

  function automatic addr_t base_of(slot_t slot);
    return slot ? SpillBase1 : SpillBase0;
  endfunction

  assign wr_block = 2'((wr_req.addr - base_of(wr_req.slot)) >> 6);
  assign rd_block = 2'((rd_req.addr - base_of(rd_req.slot)) >> 6);

  always_comb begin
    rd_rsp       = '0;
    rd_rsp.slot  = out_slot[rsp_pick_i];
    rd_rsp.id    = client_id_t'(rsp_pick_i);
    rd_rsp.beat  = rsp_beat_i;
    rd_rsp.last  = rsp_beat_i;
    rd_rsp.err   = rsp_err_i;
    rd_rsp_valid = rsp_valid_i;
    for (int e = 0; e < 4; e++) begin
      rd_rsp.data[e*64+:64] = stack_entry_t'(mem_sym[out_slot[rsp_pick_i]][out_block[rsp_pick_i]][{
        rsp_beat_i, 2'(e)
      }]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid <= '0;
      out_first <= '0;
      for (int s = 0; s < 2; s++) begin
        for (int b = 0; b < Blocks; b++) begin
          mem_sym[s][b] <= '0;
        end
      end
    end else begin
      if (wr_req_valid && wr_req_ready_i) begin
        for (int e = 0; e < 4; e++) begin
          if (wr_req.strb[e*8]) begin
            mem_sym[wr_req.slot][wr_block][{wr_req.addr[5], 2'(e)}] <= wr_req.data[e*64];
          end
        end
      end
      if (rd_req_valid && rd_req_ready_i) begin
        out_valid[rd_req.id[1:0]] <= 1'b1;
        out_first[rd_req.id[1:0]] <= 1'b0;
        out_block[rd_req.id[1:0]] <= rd_block;
        out_slot[rd_req.id[1:0]]  <= rd_req.slot;
        out_addr[rd_req.id[1:0]]  <= rd_req.addr;
      end
      if (rsp_valid_i && !rsp_beat_i) begin
        out_first[rsp_pick_i] <= 1'b1;
      end
      if (rsp_valid_i && rsp_beat_i) begin
        out_valid[rsp_pick_i] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Delivery contract
  // --------------------------------------------------------------------------

  // The beats are free inputs. A line that is delivered to be written follows
  // the memory unit's delivery rules 1 and 2 as seen at the stack's ports: it
  // starts in a cycle after room, its second beat comes right after the first,
  // and it starts no earlier than the previous line's last beat. A line with
  // an error, or of an aborting slot, comes at any time, beat 0 first, and
  // only the other slot's reads may fault.
  logic [FillSlots-1:0] err_seen_q;
  logic                 room_past_q;
  logic                 first_past_q;
  logic [          1:0] first_id_q;
  logic                 rsp_first;
  logic                 rsp_clean;

  assign rsp_clean = !rsp_err_i && !job_abort[out_slot[rsp_pick_i]];
  assign rsp_first = rsp_valid_i && !rsp_beat_i && rsp_clean;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_past_q  <= 1'b0;
      first_past_q <= 1'b0;
      first_id_q   <= '0;
    end else begin
      room_past_q  <= rd_room;
      first_past_q <= rsp_first;
      first_id_q   <= rsp_pick_i;
    end
  end

  // the other slot's abort lasts until its reads are back
  logic other_reads;

  always_comb begin
    other_reads = 1'b0;
    for (int i = 0; i < FillSlots; i++) begin
      if (out_valid[i] && (out_slot[i] == other)) other_reads = 1'b1;
    end
    if (rd_req_valid && (rd_req.slot == other)) other_reads = 1'b1;
  end

  logic other_abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_abort_q <= 1'b0;
    end else begin
      other_abort_q <= other_abort_i;
    end
  end

  always_comb begin
    if (past_valid && rst_ni) begin
      if (rsp_valid_i) assume (out_valid[rsp_pick_i]);
      if (rsp_valid_i && rsp_beat_i) assume (out_first[rsp_pick_i]);
      if (rsp_valid_i && !rsp_beat_i) assume (!out_first[rsp_pick_i]);
      if (rsp_err_i) assume (out_slot[rsp_pick_i] == other);

      // rule 1: started with room, second beat right after the first
      if (rsp_first) assume (room_past_q);
      if (first_past_q) begin
        assume (rsp_valid_i && rsp_beat_i && (rsp_pick_i == first_id_q));
        assume (!rsp_err_i);
      end

      // rule 2: no start before the previous line's last beat
      if (rsp_first) assume (!first_past_q);

      // a line is all clean or all faulted
      if (rsp_valid_i && rsp_beat_i && !job_abort[out_slot[rsp_pick_i]]) begin
        assume (rsp_err_i == err_seen_q[rsp_pick_i]);
      end

      // an abort, once raised, stays while the slot has reads out
      if (other_abort_q && other_reads) assume (other_abort_i);
`ifndef CHECK_ISOLATION
      assume (!rsp_err_i);
`endif
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_seen_q <= '0;
    end else if (rsp_valid_i && !rsp_beat_i) begin
      err_seen_q[rsp_pick_i] <= rsp_err_i || job_abort[out_slot[rsp_pick_i]];
    end
  end

  // --------------------------------------------------------------------------
  // RAM contents
  // --------------------------------------------------------------------------

  // The RAM wrapper is replaced by fv_ram_sp.sv, which keeps bit 0.
  logic [Entries-1:0] ram_sym;

  always_comb begin
    for (int w = 0; w < Words; w++) begin
      ram_sym[2*w]   = u_dut.g_bank[0].u_ram.storage_q[w];
      ram_sym[2*w+1] = u_dut.g_bank[1].u_ram.storage_q[w];
    end
  end

  // --------------------------------------------------------------------------
  // Entries held anywhere
  // --------------------------------------------------------------------------

  // RAM words that a fill still owes: a quarter written lies in the RAM
  logic [1:0] fill_block[FillSlots];
  logic [Words-1:0] word_owed;
  logic [Words-1:0] word_slot;
  logic [Words-1:0] word_used;

  function automatic logic [2:0] rank_of(int unsigned quarter);
    // write order of the quarters: beat 0 low, beat 1 low, beat 0 high, beat 1 high
    case (quarter)
      0: return 3'd1;
      2: return 3'd2;
      1: return 3'd3;
      default: return 3'd4;
    endcase
  endfunction

  always_comb begin
    for (int w = 0; w < Words; w++) begin
      word_used[w] = (32'(w) < 32'(u_dut.used_q[0])) || (32'(w) >= Words - 32'(u_dut.used_q[1]));
      word_slot[w] = !(32'(w) < 32'(u_dut.used_q[0]));
    end

    // a dropped fill never writes, and its words are owed while they lie
    // in its own slot's stack
    word_owed = '0;
    for (int i = 0; i < FillSlots; i++) begin
      if (u_dut.fill_busy_q[i]) begin
        for (int q = 0; q < BlockWords; q++) begin
          if ((u_dut.fill_quarters_q[i] < rank_of(
                  q
              )) && (!u_dut.fill_drop_q[i] ||
                     (word_slot[3'(u_dut.fill_base_q[i]+3'(q))] == u_dut.fill_slot_q[i]))) begin
            word_owed[3'(u_dut.fill_base_q[i]+3'(q))] = 1'b1;
          end
        end
      end
    end
  end

  localparam int unsigned SlotPlaces = TopDepth + 3 + 2 + BlockEntries + Blocks * BlockEntries +
                                       FillSlots * BlockEntries;
  localparam int unsigned RamPlaces = Entries;

  logic        [          1:0][SlotPlaces-1:0] held;
  logic        [          1:0][SlotPlaces-1:0] marked;
  logic        [RamPlaces-1:0]                 ram_held;
  logic        [          1:0]                 ram_found_slot;
  int unsigned                                 place;
  logic        [          1:0]                 top_slot;
  logic                                        in_held;
  logic                                        held_bit;

  always_comb begin
    held   = '0;
    marked = '0;
    for (int s = 0; s < 2; s++) begin
      place = 0;

      // top buffer, pop register and landing refill
      for (int j = 0; j < TopDepth; j++) begin
        top_slot         = (s == 0) ? u_dut.g_top[0].u_top.bottom + 2'(j)
                                    : u_dut.g_top[1].u_top.bottom + 2'(j);
        held[s][place]   = (s == 0) ? (3'(j) < u_dut.g_top[0].u_top.count_q)
                                    : (3'(j) < u_dut.g_top[1].u_top.count_q);
        marked[s][place] = (s == 0) ? u_dut.g_top[0].u_top.slot_q[top_slot][0]
                                    : u_dut.g_top[1].u_top.slot_q[top_slot][0];
        place++;
      end
      held[s][place]   = u_dut.pop_valid_q && (u_dut.pop_slot_q == slot_t'(s));
      marked[s][place] = u_dut.pop_q[0];
      place++;
      held[s][place]   = u_dut.refill_num[s] != 2'd0;
      marked[s][place] = u_dut.land_entry[0][0];
      place++;
      held[s][place]   = u_dut.refill_num[s] == 2'd2;
      marked[s][place] = u_dut.land_entry[1][0];
      place++;

      // spill in progress: the pair on the RAM outputs and the pairs written
      for (int b = 0; b < 2; b++) begin
        held[s][place]   = u_dut.spill_write_q && (u_dut.addr_slot_q == slot_t'(s));
        marked[s][place] = u_dut.bank_rdata[b][0];
        place++;
      end
      for (int j = 0; j < BlockEntries; j++) begin
        held[s][place]   = u_dut.spill_active && (u_dut.addr_slot_q == slot_t'(s)) &&
                           (4'(j) < {1'b0, u_dut.spill_pair_q, 1'b0});
        marked[s][place] = mem_sym[s][2'(u_dut.blocks_q[s])][j];
        place++;
      end

      // spill area
      for (int b = 0; b < Blocks; b++) begin
        for (int e = 0; e < BlockEntries; e++) begin
          held[s][place]   = 16'(b) < u_dut.blocks_q[s];
          marked[s][place] = mem_sym[s][b][e];
          place++;
        end
      end

      // fills: owed quarters in the held stages or still in the spill area
      for (int i = 0; i < FillSlots; i++) begin
        for (int e = 0; e < BlockEntries; e++) begin
          in_held  = 1'b0;
          held_bit = 1'b0;
          for (int k = 0; k < 2; k++) begin
            if (u_dut.held_valid_q[k] && (u_dut.held_half_q[k].id == 2'(i)) &&
                (u_dut.held_half_q[k].beat == 1'((e >> 2) & 1)) && (((e >> 1) & 1) == 1)) begin
              in_held  = 1'b1;
              held_bit = u_dut.held_half_q[k].data[64*(e&1)];
            end
          end
          held[s][place] = u_dut.fill_busy_q[i] && !u_dut.fill_drop_q[i] &&
                           (u_dut.fill_slot_q[i] == slot_t'(s)) &&
                           (u_dut.fill_quarters_q[i] < rank_of((e >> 1)));
          marked[s][place] = in_held ? held_bit : mem_sym[s][fill_block[i]][e];
          place++;
        end
      end
    end

    // RAM words in use and not owed to a fill, by owner
    ram_found_slot = '0;
    // the RAM words of a stopped slot are never read again
    for (int i = 0; i < Entries; i++) begin
      ram_held[i] = word_used[i/2] && !word_owed[i/2] && !u_dut.broken_q[word_slot[i/2]];
      if (ram_held[i] && ram_sym[i]) begin
        if (word_slot[i/2]) ram_found_slot[1] = 1'b1;
        else ram_found_slot[0] = 1'b1;
      end
    end
  end

  // block of each fill
  always_ff @(posedge clk_i) begin
    if (u_dut.fill_issue) begin
      fill_block[u_dut.fill_free_id] <= 2'(u_dut.blocks_q[u_dut.addr_slot_q] - 16'd1);
    end
  end

  logic [SlotPlaces-1:0] found_own;
  logic [SlotPlaces-1:0] found_other;
  logic [ RamPlaces-1:0] ram_found;
  logic                  push_fire;
  logic                  cont_fire;
  logic                  pop_fire;

  assign found_own   = held[watch_slot_q] & marked[watch_slot_q];
  assign found_other = held[other] & marked[other];
  assign ram_found   = ram_held & ram_sym;
  assign push_fire   = push_valid_i && push_ready;
  assign cont_fire   = cont_valid_i && cont_ready;
  assign pop_fire    = pop_valid && pop_ready_i;

  logic [SlotPlaces+RamPlaces-1:0] found_all;
  logic                            found_one;
  logic                            found_none;

  assign found_all  = {found_own, ram_found};
  assign found_none = (found_all == '0);
  assign found_one  = !found_none && ((found_all & (found_all - 1'b1)) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= WatchBefore;
    end else if ((push_fire && push_bit) || (cont_fire && cont_bit)) begin
      watch_q <= WatchHeld;
    end else if (pop_fire && pop_entry[0]) begin
      watch_q <= WatchAfter;
    end
  end

  logic [1:0] spill_seen_q;
  logic [1:0] fill_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_seen_q <= '0;
      fill_seen_q  <= '0;
    end else begin
      spill_seen_q <= spill_seen_q | spill;
      for (int i = 0; i < FillSlots; i++) begin
        if (u_dut.fill_busy_q[i] && (u_dut.fill_quarters_q[i] == 3'd4)) begin
          fill_seen_q[u_dut.fill_slot_q[i]] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Views of the design for the invariants
  // --------------------------------------------------------------------------

  logic        [1:0] top_bottom    [        2];
  logic        [1:0] top_top       [        2];
  logic        [2:0] top_count     [        2];
  logic              top_push_ready[        2];
  logic              top_cont_ready[        2];
  logic        [1:0] held_id       [        2];
  logic              held_beat     [        2];
  int unsigned       fills_slot    [        2];
  int unsigned       fill_top      [FillSlots];

  assign top_bottom[0]     = u_dut.g_top[0].u_top.bottom;
  assign top_bottom[1]     = u_dut.g_top[1].u_top.bottom;
  assign top_top[0]        = u_dut.g_top[0].u_top.top;
  assign top_top[1]        = u_dut.g_top[1].u_top.top;
  assign top_count[0]      = u_dut.g_top[0].u_top.count_q;
  assign top_count[1]      = u_dut.g_top[1].u_top.count_q;
  assign top_push_ready[0] = u_dut.g_top[0].u_top.push_ready_q;
  assign top_push_ready[1] = u_dut.g_top[1].u_top.push_ready_q;
  assign top_cont_ready[0] = u_dut.g_top[0].u_top.cont_ready_q;
  assign top_cont_ready[1] = u_dut.g_top[1].u_top.cont_ready_q;
  assign held_id[0]        = u_dut.held_half_q[0].id;
  assign held_id[1]        = u_dut.held_half_q[1].id;
  assign held_beat[0]      = u_dut.held_half_q[0].beat;
  assign held_beat[1]      = u_dut.held_half_q[1].beat;

  // a fill's block as a depth in its slot's stack, and its lowest word
  always_comb begin
    fills_slot = '{0, 0};
    for (int i = 0; i < FillSlots; i++) begin
      if (u_dut.fill_slot_q[i]) begin
        fill_top[i] = Words - 32'(u_dut.fill_base_q[i]);
      end else begin
        fill_top[i] = 32'(u_dut.fill_base_q[i]) + BlockWords;
      end
      if (u_dut.fill_busy_q[i] && !u_dut.fill_drop_q[i]) begin
        fills_slot[u_dut.fill_slot_q[i]] += 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always_comb begin
    if (past_valid && rst_ni) begin
      // ---- invariants that make the proofs inductive
      // top buffers and their readies
      for (int t = 0; t < 2; t++) begin
        assert (!top_bottom[t][0]);
        assert (top_top[t] == top_bottom[t] + 2'(top_count[t]));
        assert (32'(top_count[t]) + 32'(u_dut.refill_num[t]) <= TopDepth);
        assert (u_dut.refill_num[t] == 2'd0 || u_dut.refill_num[t] == 2'd2);
        if (top_push_ready[t]) begin
          assert ((u_dut.refill_num[t] == 2'd0) && (32'(top_count[t]) <= TopDepth - 1));
        end
        if (top_cont_ready[t]) begin
          assert ((u_dut.refill_num[t] == 2'd0) && (32'(top_count[t]) <= TopDepth - 2));
        end
      end
      assert (u_dut.refill_q != 2'b11);

      // occupancy and the spill in progress
      assert (32'(u_dut.used_q[0]) + 32'(u_dut.used_q[1]) <= Words);
      assert (32'(u_dut.unread_q) <= BlockWords);
      if (!u_dut.spill_active) begin
        assert (u_dut.spill_pair_q == 2'd0);
      end else begin
        assert (32'(u_dut.unread_q) + 32'(u_dut.spill_pair_q) + 32'(u_dut.spill_write_q) ==
                BlockWords);
        assert (u_dut.used_q[u_dut.addr_slot_q] >= 9'(u_dut.unread_q));
        assert (!u_dut.fills_out[u_dut.addr_slot_q]);
        assert (!u_dut.broken_q[u_dut.addr_slot_q]);
        assert (!u_dut.fill_valid_q);
        assert (32'(u_dut.blocks_q[u_dut.addr_slot_q]) < Blocks);
      end
      if (u_dut.spill_write_q) assert (u_dut.refill_q == 2'b00);

      // spill area counts
      for (int t = 0; t < 2; t++) begin
        assert (32'(u_dut.blocks_q[t]) + fills_slot[t] <= Blocks);
      end

      // address pipeline: the slot and count that a settled address names
      if (u_dut.settle_q <= 2'd1) begin
        assert (u_dut.blocks_room_q == (32'(u_dut.blocks_q[u_dut.addr_slot_q]) < Blocks));
        assert (u_dut.block_low_q == {1'b0, base_of(
            u_dut.addr_slot_q
        ) [21:6]} + 17'(u_dut.blocks_q[u_dut.addr_slot_q]));
      end
      if (u_dut.address_ready) begin
        assert ({u_dut.block_addr_q, 6'd0} ==
                base_of(u_dut.addr_slot_q) + 48'(64 * 32'(u_dut.blocks_q[u_dut.addr_slot_q])));
      end

      // only the other slot's reads are dropped, and only in the isolation run
      for (int i = 0; i < FillSlots; i++) begin
`ifdef CHECK_ISOLATION
        if (u_dut.fill_drop_q[i]) begin
          assert (u_dut.fill_slot_q[i] == other);
          assert (other_abort_q || (err_seen_q[i] && u_dut.broken_q[other] && out_first[i]));
        end
`else
        assert (!u_dut.fill_drop_q[i]);
`endif
      end
`ifdef CHECK_ISOLATION
      assert (!u_dut.broken_q[watch_slot_q]);
`else
      assert (u_dut.broken_q == '0);
`endif

      // the fill being requested
      if (u_dut.fill_valid_q) begin
        assert (u_dut.fill_busy_q[u_dut.fill_id_q]);
        assert (u_dut.fill_slot_q[u_dut.fill_id_q] == u_dut.addr_slot_q);
        assert (!u_dut.fill_drop_q[u_dut.fill_id_q]);
        assert (u_dut.fill_quarters_q[u_dut.fill_id_q] == '0);
        assert (!out_valid[u_dut.fill_id_q]);
        assert (32'(fill_block[u_dut.fill_id_q]) == 32'(u_dut.blocks_q[u_dut.addr_slot_q]));
      end

      // fills: blocks, regions and beats
      for (int i = 0; i < FillSlots; i++) begin
        if (!u_dut.fill_busy_q[i]) begin
          assert (!out_valid[i]);
          assert (!u_dut.fill_drop_q[i]);
        end else begin
          assert (u_dut.fill_quarters_q[i] <= 3'd4);
          if (!u_dut.fill_drop_q[i]) begin
            assert (32'(fill_block[i]) >= 32'(u_dut.blocks_q[u_dut.fill_slot_q[i]]));
            assert (32'(fill_block[i]) < Blocks);
            assert (fill_top[i] <= 32'(u_dut.ceiling_q[u_dut.fill_slot_q[i]]));
            assert (32'(u_dut.ceiling_q[u_dut.fill_slot_q[i]]) <=
                    32'(u_dut.used_q[u_dut.fill_slot_q[i]]));
            assert (fill_top[i] >= BlockWords);
          end
          if (out_valid[i]) begin
            assert (out_slot[i] == u_dut.fill_slot_q[i]);
            assert (out_block[i] == fill_block[i]);
            assert (out_addr[i] == base_of(out_slot[i]) + 48'(64 * 32'(fill_block[i])));
            assert (out_addr[i][21:6] == u_dut.fill_low_q[i]);
            assert (out_addr[i][47:22] == base_of(
                out_slot[i]
            ) [47:22] + 26'(u_dut.fill_carry_q[i]));
            assert (!(u_dut.fill_valid_q && u_dut.fill_id_q == 2'(i)));
            assert (u_dut.fill_quarters_q[i] <= 3'd1);
            if (u_dut.fill_quarters_q[i] == 3'd1) assert (out_first[i]);
            if (!u_dut.fill_drop_q[i]) begin
              if (out_first[i]) begin
                assert (first_past_q && (first_id_q == 2'(i)));
                assert (u_dut.fill_quarters_q[i] == 3'd1);
              end else begin
                assert (u_dut.fill_quarters_q[i] == '0);
              end
            end
          end else if (!(u_dut.fill_valid_q && u_dut.fill_id_q == 2'(i))) begin
            assert (!u_dut.fill_drop_q[i]);
            assert (u_dut.fill_quarters_q[i] >= 3'd2);
          end
          for (int j = 0; j < FillSlots; j++) begin
            if (j != i && u_dut.fill_busy_q[j] && !u_dut.fill_drop_q[i] &&
                !u_dut.fill_drop_q[j] && (u_dut.fill_slot_q[i] == u_dut.fill_slot_q[j])) begin
              assert (fill_block[i] != fill_block[j]);
              assert ((fill_top[i] <= fill_top[j] - BlockWords) ||
                      (fill_top[j] <= fill_top[i] - BlockWords));
            end
          end
        end
      end

      // held halves and room: one line at a time, a line's second halves
      // written two cycles after its beats
      if (rd_room) assert (!u_dut.held_valid_q[0]);
      if (room_past_q) assert (!u_dut.held_valid_q[1]);
      if (u_dut.held_valid_q[0]) begin
        assert (u_dut.fill_busy_q[held_id[0]] && !u_dut.fill_drop_q[held_id[0]]);
      end
      if (u_dut.held_valid_q[1]) begin
        assert (u_dut.fill_busy_q[held_id[1]] && !u_dut.fill_drop_q[held_id[1]]);
        assert (!out_valid[held_id[1]]);
      end
      if (first_past_q) begin
        assert (out_valid[first_id_q] && out_first[first_id_q]);
        assert (u_dut.held_valid_q[0] && !u_dut.held_valid_q[1]);
        assert (held_id[0] == first_id_q && !held_beat[0]);
      end else if (u_dut.held_valid_q[1]) begin
        if (u_dut.held_valid_q[0]) begin
          assert (held_id[0] == held_id[1] && held_beat[0] && !held_beat[1]);
          assert (u_dut.fill_quarters_q[held_id[1]] == 3'd2);
        end else begin
          assert (held_beat[1]);
          assert (u_dut.fill_quarters_q[held_id[1]] == 3'd3);
        end
      end else begin
        assert (!u_dut.held_valid_q[0]);
      end

`ifdef CHECK_MULTISET
      // the watched entry is held exactly once between its push and its pop,
      // in its own slot's places, and leaves with its slot
      if (watch_q == WatchHeld) begin
        assert (found_one);
      end else begin
        assert (found_none);
      end
      assert (found_other == '0);
      assert (!ram_found_slot[other]);
      assert (!(pop_fire && pop_entry[0] && (watch_q != WatchHeld)));
      assert (!(pop_fire && pop_entry[0] && (pop_entry.slot != watch_slot_q)));
`endif

`ifdef CHECK_ISOLATION
      // the watched slot keeps its entry while the other slot aborts and faults
      if (watch_q == WatchHeld) begin
        assert (found_one);
      end else begin
        assert (found_none);
      end
      assert (found_other == '0);
      assert (!ram_found_slot[other]);
      assert (!(pop_fire && pop_entry[0] && (pop_entry.slot != watch_slot_q)));
      assert (!u_dut.broken_q[watch_slot_q]);
`endif

`ifdef CHECK_ORDER
      // the stacks never overlap and stay within the array
      assert (32'(u_dut.used_q[0]) + 32'(u_dut.used_q[1]) <= Words);

      // no spill write of a slot while a fill of that slot is outstanding
      for (int i = 0; i < FillSlots; i++) begin
        if (out_valid[i] && wr_req_valid) assert (out_slot[i] != wr_req.slot);
      end
      if (wr_req_valid && rd_req_valid) assert (wr_req.slot != rd_req.slot);
      if (u_dut.spill_commit) assert (!u_dut.fills_out[u_dut.addr_slot_q]);

      // a fill's block is reserved inside its own slot's stack
      for (int i = 0; i < FillSlots; i++) begin
        if (u_dut.fill_busy_q[i] && !u_dut.fill_drop_q[i]) begin
          for (int q = 0; q < BlockWords; q++) begin
            assert (word_used[3'(u_dut.fill_base_q[i]+3'(q))]);
            assert (word_slot[3'(u_dut.fill_base_q[i]+3'(q))] == u_dut.fill_slot_q[i]);
          end
        end
      end

      // requests stay inside their slot's spill area
      assert (!(wr_req_valid && (wr_block >= 2'(Blocks))));
      assert (!(rd_req_valid && (rd_block >= 2'(Blocks))));
      assert (!(rd_req_valid && out_valid[rd_req.id[1:0]]));
      if (wr_req_valid) assert (((wr_req.addr - base_of(wr_req.slot)) >> 6) < Blocks);
      if (rd_req_valid) assert (((rd_req.addr - base_of(rd_req.slot)) >> 6) < Blocks);

      // room rule: a written beat never meets a held half on the RAM port
      assert (!(u_dut.beat_write && u_dut.held_write));
      assert (!(u_dut.beat_write && !rsp_clean));

      // the fault address names the read of the faulted beat
      if (past_valid && first_fault_q) assert (rd_fault_addr == fault_addr_q);
`endif

`ifdef CHECK_REACH
      // each slot spills and fills, with the other slot holding entries
      cover (fill_seen_q[0] && spill_seen_q[1]);
      cover (fill_seen_q[1] && spill_seen_q[0]);
      // the two stacks meet
      cover (32'(u_dut.used_q[0]) + 32'(u_dut.used_q[1]) == Words &&
             u_dut.used_q[0] != '0 && u_dut.used_q[1] != '0);
      // a fill outstanding while the watermark changes
      cover (u_dut.fills_out != '0 && split_i != split_q);
`endif
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_q       <= 1'b0;
      first_fault_q <= 1'b0;
    end else begin
      split_q       <= split_i;
      first_fault_q <= rsp_valid_i && !rsp_beat_i && rsp_err_i;
      fault_addr_q  <= out_addr[rsp_pick_i];
    end
  end

endmodule
