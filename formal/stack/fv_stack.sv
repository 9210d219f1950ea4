// ============================================================================
// fv_stack.sv : mark stack proof harness
// ============================================================================

module fv_stack
  import sbg_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       push_valid_i,
    input logic       push_watch_i,
    input logic       cont_valid_i,
    input logic       cont_watch_i,
    input logic       pop_ready_i,
    input logic       rd_req_ready_i,
    input logic       wr_req_ready_i,
    input logic       rsp_valid_i,
    input logic       rsp_beat_i,
    input logic [1:0] rsp_pick_i
);

  // --------------------------------------------------------------------------
  // Small configuration
  // --------------------------------------------------------------------------

  localparam int unsigned Entries = 16;
  localparam int unsigned Blocks = 3;
  localparam int unsigned TopDepth = 8;
  localparam int unsigned BlockEntries = 8;
  localparam int unsigned FillSlots = 4;

  localparam sbg_cfg_t FvCfg = '{
      NumInstances: 4,
      ReadTags: 32,
      MaxWrites: 8,
      ScanIngestTagCap: 22,
      RingDepth: 8,
      EgressDepth: 16,
      BitmapSets: 32,
      BitmapWays: 4,
      Mshrs: 8,
      PoolEntries: 32,
      LiveEntries: 16,
      StackEntries: Entries,
      StackHighMark: 8,
      StackLowMark: 12,
      DescEntries: 64,
      ScanLines: 16,
      ScanHeaderReads: 13,
      ScanFillReads: 4,
      ScanSlotReads: 8,
      ChunkSlots: 256,
      WorkWidth: 36
  };

  localparam addr_t SpillBase = 48'h0000_0000_1000;

  // --------------------------------------------------------------------------
  // Reset and entry values
  // --------------------------------------------------------------------------

  // The stack never looks at an entry's bits, so one bit lane is enough. One
  // push, chosen freely, carries a 1 (the watched entry), every other push a
  // 0, and the watched entry must be held in exactly one place until popped.
  logic               past_valid = 1'b0;
  logic               push_bit;
  logic               cont_bit;
  stack_entry_t       push_entry;
  stack_entry_t       cont_entry;
  logic         [1:0] watch_q;

  typedef enum logic [1:0] {
    WatchBefore = 2'd0,
    WatchHeld   = 2'd1,
    WatchAfter  = 2'd2
  } watch_e;

  assign push_bit   = push_watch_i && (watch_q == WatchBefore);
  assign cont_bit   = cont_watch_i && !push_watch_i && (watch_q == WatchBefore);
  assign push_entry = stack_entry_t'(push_bit);
  assign cont_entry = stack_entry_t'(cont_bit);

  always_ff @(posedge clk_i) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    if (!past_valid)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------

  job_ctx_t     ctx;
  logic         push_ready;
  logic         cont_ready;
  logic         pop_valid;
  stack_entry_t pop_entry;
  logic         rd_req_valid;
  mem_rd_req_t  rd_req;
  logic         rd_rsp_valid;
  mem_rd_rsp_t  rd_rsp;
  logic         rd_room;
  logic         wr_req_valid;
  mem_wr_req_t  wr_req;
  logic         spill;
  logic         overflow;

  always_comb begin
    ctx              = '0;
    ctx.spill_base   = SpillBase;
    ctx.spill_blocks = 16'(Blocks);
  end

  sbg_stack #(
      .Cfg     (FvCfg),
      .rd_req_t(mem_rd_req_t),
      .rd_rsp_t(mem_rd_rsp_t),
      .wr_req_t(mem_wr_req_t)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctx_i         (ctx),
      .job_load_i    (1'b0),
      .job_abort_i   (1'b0),
      .push_valid_i  (push_valid_i),
      .push_entry_i  (push_entry),
      .push_ready_o  (push_ready),
      .cont_valid_i  (cont_valid_i),
      .cont_entry_i  (cont_entry),
      .cont_ready_o  (cont_ready),
      .pop_valid_o   (pop_valid),
      .pop_entry_o   (pop_entry),
      .pop_ready_i   (pop_ready_i),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_o      (rd_req),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_rsp_valid_i(rd_rsp_valid),
      .rd_rsp_i      (rd_rsp),
      .rd_room_o     (rd_room),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_o      (wr_req),
      .wr_req_ready_i(wr_req_ready_i),
      .spill_o       (spill),
      .overflow_o    (overflow)
  );

  // --------------------------------------------------------------------------
  // Abstract spill memory
  // --------------------------------------------------------------------------

  // Each word records only the bit lane. The memory takes requests with free
  // backpressure and answers them in any order after any delay.
  logic [BlockEntries-1:0] mem_sym   [   Blocks];
  logic [   FillSlots-1:0] out_valid;
  logic [             1:0] out_block [FillSlots];
  logic [             1:0] wr_block;
  logic [             1:0] rd_block;

  assign wr_block = 2'((wr_req.addr - SpillBase) >> 6);
  assign rd_block = 2'((rd_req.addr - SpillBase) >> 6);

  always_comb begin
    rd_rsp       = '0;
    rd_rsp.id    = client_id_t'(rsp_pick_i);
    rd_rsp.beat  = rsp_beat_i;
    rd_rsp.last  = rsp_beat_i;
    rd_rsp_valid = rsp_valid_i;
    for (int e = 0; e < 4; e++) begin
      rd_rsp.data[e*64+:64] = stack_entry_t'(mem_sym[out_block[rsp_pick_i]][{rsp_beat_i, 2'(e)}]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid <= '0;
      for (int b = 0; b < Blocks; b++) begin
        mem_sym[b] <= '0;
      end
    end else begin
      if (wr_req_valid && wr_req_ready_i) begin
        for (int e = 0; e < BlockEntries; e++) begin
          if (wr_req.line && wr_req.strb[e*8]) begin
            mem_sym[wr_block][e] <= wr_req.data[e*64];
          end
        end
        for (int e = 0; e < 4; e++) begin
          if (!wr_req.line && wr_req.strb[e*8]) begin
            mem_sym[wr_block][{wr_req.addr[5], 2'(e)}] <= wr_req.data[e*64];
          end
        end
      end
      if (rd_req_valid && rd_req_ready_i) begin
        out_valid[rd_req.id[1:0]] <= 1'b1;
        out_block[rd_req.id[1:0]] <= rd_block;
      end
      if (rsp_valid_i && rsp_beat_i) begin
        out_valid[rsp_pick_i] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Delivery contract
  // --------------------------------------------------------------------------

  // The beats are free inputs. The memory unit's delivery rules 1 and 2 are
  // assumed as they are seen at the stack's ports: a line starts in a cycle
  // with room, its first beat is presented in the next cycle and its second
  // beat right after, and a line starts no earlier than the previous line's
  // last beat.
  logic       room_past_q;
  logic       first_past_q;
  logic [1:0] first_id_q;
  logic       rsp_first;

  assign rsp_first = rsp_valid_i && !rsp_beat_i;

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

  always_comb begin
    if (past_valid && rst_ni) begin
      // rule 1: started with room, second beat right after the first
      if (rsp_first) assume (room_past_q);
      if (first_past_q) assume (rsp_valid_i && rsp_beat_i && (rsp_pick_i == first_id_q));
      if (rsp_valid_i && rsp_beat_i) assume (first_past_q);

      // rule 2: no start before the previous line's last beat
      if (rsp_first) assume (!first_past_q);

      // the memory answers only reads it holds
      if (rsp_first) assume (out_valid[rsp_pick_i]);
    end
  end

  // --------------------------------------------------------------------------
  // RAM contents
  // --------------------------------------------------------------------------

  // The RAM wrapper is replaced by fv_ram_sp.sv, which keeps bit 0.
  logic [Entries-1:0] ram_sym;

  always_comb begin
    for (int w = 0; w < Entries / 2; w++) begin
      ram_sym[2*w]   = u_dut.g_bank[0].u_ram.storage_q[w];
      ram_sym[2*w+1] = u_dut.g_bank[1].u_ram.storage_q[w];
    end
  end

  // --------------------------------------------------------------------------
  // Entries held anywhere
  // --------------------------------------------------------------------------

  // held second halves: stage 0 is the newer, stage 1 is written next
  logic [1:0] held_valid;
  logic [1:0] held_id    [2];
  logic       held_beat  [2];
  logic [1:0] held_bits  [2];

  always_comb begin
    held_valid   = u_dut.held_valid_q;
    held_beat[0] = held_valid[1];
    held_beat[1] = !held_valid[0];
    for (int h = 0; h < 2; h++) begin
      held_id[h]   = u_dut.held_half_q[h].id;
      held_bits[h] = {u_dut.held_half_q[h].data[64], u_dut.held_half_q[h].data[0]};
    end
  end

  // Every place an entry can be is listed once as a held bit and a marked
  // bit, and the two vectors are counted.
  localparam int unsigned Places = TopDepth + 3 + Entries + BlockEntries + 2 + BlockEntries +
                                   Blocks * BlockEntries + FillSlots * BlockEntries;
  logic [1:0] fill_block[FillSlots];

  always_ff @(posedge clk_i) begin
    if (u_dut.fill_issue) begin
      fill_block[u_dut.fill_tail_q] <= 2'(u_dut.blocks_q - 16'd1);
    end
  end

  logic        [Places-1:0] held;
  logic        [Places-1:0] marked;
  logic                     spill_active;
  logic        [       1:0] fill_id;
  logic        [       3:0] fill_index;
  logic        [       3:0] offset;
  logic        [       2:0] slot;
  logic        [       2:0] written;
  logic                     entry_written;
  logic                     entry_queued;
  logic                     queue_slot;
  int unsigned              place;

  always_comb begin
    held   = '0;
    marked = '0;
    place  = 0;

    // top buffer, pop register and landing refill
    for (int j = 0; j < TopDepth; j++) begin
      slot          = u_dut.u_top.bottom + 3'(j);
      held[place]   = 4'(j) < u_dut.u_top.count_q;
      marked[place] = u_dut.u_top.slot_q[slot][0];
      place++;
    end
    held[place]   = pop_valid;
    marked[place] = pop_entry[0];
    place++;
    held[place]   = u_dut.refill_num != 2'd0;
    marked[place] = u_dut.land_entry[0][0];
    place++;
    held[place]   = u_dut.refill_num == 2'd2;
    marked[place] = u_dut.land_entry[1][0];
    place++;

    // RAM deque
    for (int i = 0; i < Entries; i++) begin
      offset        = 4'(i) - u_dut.bottom;
      held[place]   = 5'(offset) < 5'(u_dut.ram_count);
      marked[place] = ram_sym[i];
      place++;
    end

    // spill in progress: unread in RAM, on the RAM outputs, written pairs
    spill_active = (u_dut.spill_unread != '0) || u_dut.spill_write_q;
    for (int j = 0; j < BlockEntries; j++) begin
      held[place]   = spill_active && (4'(j) < u_dut.spill_unread);
      marked[place] = ram_sym[4'(u_dut.spill_index+4'(j))];
      place++;
    end
    for (int b = 0; b < 2; b++) begin
      held[place]   = u_dut.spill_write_q;
      marked[place] = u_dut.bank_rdata[b][0];
      place++;
    end
    for (int j = 0; j < BlockEntries; j++) begin
      held[place]   = spill_active && (4'(j) < {1'b0, u_dut.spill_pair_q, 1'b0});
      marked[place] = mem_sym[2'(u_dut.blocks_q)][j];
      place++;
    end

    // spill area
    for (int b = 0; b < Blocks; b++) begin
      for (int e = 0; e < BlockEntries; e++) begin
        held[place]   = 16'(b) < u_dut.blocks_q;
        marked[place] = mem_sym[b][e];
        place++;
      end
    end

    // fills: written part in RAM, high halves in the held stages, the rest
    // still in the spill area
    for (int k = 0; k < FillSlots; k++) begin
      fill_id = u_dut.fill_head_q + 2'(k);
      written = u_dut.fill_quarters_q[fill_id];
      for (int e = 0; e < BlockEntries; e++) begin
        fill_index = u_dut.bottom - 4'(BlockEntries * (k + 1)) + 4'(e);
        entry_written = written >= 3'(2 * ((e >> 1) & 1) + ((e >> 2) & 1) + 1);
        entry_queued = (((e >> 1) & 1) == 1) && (written > 3'((e >> 2) & 1)) && !entry_written;
        queue_slot = !(held_valid[0] && (held_beat[0] == 1'((e >> 2) & 1)));
        held[place] = 3'(k) < 3'(u_dut.fills_q);
        if (entry_written) begin
          marked[place] = ram_sym[fill_index];
        end else if (entry_queued) begin
          marked[place] = held_bits[queue_slot][e&1];
        end else begin
          marked[place] = mem_sym[fill_block[fill_id]][e];
        end
        place++;
      end
    end
  end

  logic [Places-1:0] found;
  logic              push_fire;
  logic              cont_fire;
  logic              pop_fire;
  logic [       1:0] watch_slot;

  assign found     = held & marked;
  assign push_fire = push_valid_i && push_ready;
  assign cont_fire = cont_valid_i && cont_ready;
  assign pop_fire  = pop_valid && pop_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= WatchBefore;
    end else if ((push_fire && push_bit) || (cont_fire && cont_bit)) begin
      watch_q <= WatchHeld;
    end else if (pop_fire && pop_entry[0]) begin
      watch_q <= WatchAfter;
    end
  end

  logic spill_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_seen_q <= 1'b0;
    end else if (spill) begin
      spill_seen_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always_comb begin
    if (past_valid && rst_ni) begin
`ifdef CHECK_MULTISET
      // the watched entry is held exactly once between its push and its pop
      if (watch_q == WatchHeld)
        assert ((found != '0) && ((found & (found - 1'b1)) == '0));
        else assert (found == '0);
      assert (!(pop_fire && pop_entry[0] && (watch_q != WatchHeld)));
`endif

      // ---- invariants that make both proofs inductive
      // top buffer and its readies
      assert (u_dut.u_top.top == u_dut.u_top.bottom + 3'(u_dut.u_top.count_q));
      assert (!u_dut.u_top.bottom[0]);
      assert (32'(u_dut.u_top.count_q) + 32'(u_dut.refill_num) <= TopDepth);
      assert (u_dut.refill_num == 2'd0 || u_dut.refill_num == 2'd2);
      assert (!u_dut.ram_count[0]);
      if (u_dut.u_top.push_ready_q) begin
        assert ((u_dut.refill_num == 2'd0) && (32'(u_dut.u_top.count_q) <= TopDepth - 1));
      end
      if (u_dut.u_top.cont_ready_q) begin
        assert ((u_dut.refill_num == 2'd0) && (32'(u_dut.u_top.count_q) <= TopDepth - 2));
      end

      // spill room, taken from a flop that settles with the address
      if (u_dut.address_ready) assert (u_dut.blocks_room_q == (32'(u_dut.blocks_q) < Blocks));

      // deque occupancy, moved by whole blocks at the bottom
      assert (u_dut.bottom[2:0] == '0);
      assert (32'(u_dut.ram_used) == 32'(u_dut.ram_count) + 32'(u_dut.reserved) +
              32'(u_dut.spill_unread));
      assert (32'(u_dut.ram_used) <= Entries);
      assert (!u_dut.ram_used[0]);
      assert (32'(u_dut.fills_q) <= FillSlots);
      assert (u_dut.fill_tail_q == u_dut.fill_head_q + 2'(u_dut.fills_q));
      assert (32'(u_dut.blocks_q) + 32'(u_dut.fills_q) <= Blocks);

      // spill progress
      if (!spill_active) begin
        assert (u_dut.spill_pair_q == 2'd0);
      end else begin
        assert (u_dut.fills_q == '0 && !u_dut.fill_valid_q);
        assert (32'(u_dut.blocks_q) < Blocks);
        assert (!u_dut.spill_unread[0]);
        assert (32'(u_dut.spill_unread) + 2 * 32'(u_dut.spill_pair_q) +
                2 * 32'(u_dut.spill_write_q) == BlockEntries);
      end

      // fills in flight, oldest first
      if (u_dut.fill_valid_q) begin
        assert (u_dut.fills_q != '0);
        assert (u_dut.fill_id_q == u_dut.fill_tail_q - 2'd1);
        assert (!out_valid[u_dut.fill_id_q]);
        assert (u_dut.fill_quarters_q[u_dut.fill_id_q] == '0);
      end
      for (int k = 0; k < FillSlots; k++) begin
        watch_slot = u_dut.fill_head_q + 2'(k);
        if (3'(k) < 3'(u_dut.fills_q)) begin
          assert (32'(fill_block[watch_slot]) == 32'(u_dut.blocks_q) + 32'(u_dut.fills_q) - 1 - k);
          assert (u_dut.fill_quarters_q[watch_slot] <= 3'd4);
          if (out_valid[watch_slot]) begin
            assert (out_block[watch_slot] == fill_block[watch_slot]);
            if (!(first_past_q && first_id_q == watch_slot))
              assert (u_dut.fill_quarters_q[watch_slot] == '0);
          end else if (!(u_dut.fill_valid_q && u_dut.fill_id_q == watch_slot)) begin
            assert ((u_dut.fill_quarters_q[watch_slot] == 3'd4) ||
                    (held_valid[1] && (held_id[1] == watch_slot)));
          end
        end else begin
          assert (!out_valid[watch_slot]);
          assert (u_dut.fill_quarters_q[watch_slot] == '0);
        end
      end

      // held halves and room: one line at a time, a line's second halves
      // written two cycles after its beats
      if (rd_room) assert (!held_valid[0]);
      if (room_past_q) assert (!held_valid[1]);
      if (first_past_q) begin
        assert (out_valid[first_id_q]);
        assert (3'(2'(first_id_q - u_dut.fill_head_q)) < 3'(u_dut.fills_q));
        assert (held_valid[0] && !held_valid[1]);
        assert (held_id[0] == first_id_q);
        assert (u_dut.fill_quarters_q[first_id_q] == 3'd1);
      end else if (held_valid[1]) begin
        assert (!out_valid[held_id[1]]);
        assert (3'(2'(held_id[1] - u_dut.fill_head_q)) < 3'(u_dut.fills_q));
        if (held_valid[0]) begin
          assert (held_id[0] == held_id[1] && held_beat[0] && !held_beat[1]);
          assert (u_dut.fill_quarters_q[held_id[1]] == 3'd2);
        end else begin
          assert (held_beat[1]);
          assert (u_dut.fill_quarters_q[held_id[1]] == 3'd3);
        end
      end else begin
        assert (!held_valid[0]);
      end

`ifdef CHECK_REACH
      // a fill completes after a spill
      cover (u_dut.fill_retire && spill_seen_q);

      // the last pair drains into the deque, with and without a spill
      cover (u_dut.drain_num != 2'd0 && 32'(u_dut.ram_used) == Entries - 2 && spill_active);
      cover (u_dut.drain_num != 2'd0 && 32'(u_dut.ram_used) == Entries - 2 && !spill_active);
      cover (32'(u_dut.ram_count) == Entries);
`endif

`ifdef CHECK_ORDER
      // room rule: every beat presented meets an empty RAM pair
      assert (!(rd_rsp_valid && held_valid[1]));

      // a drain is held back for capacity only by a full deque
      if (u_dut.ram_free && !u_dut.refill && (u_dut.refill_num == 2'd0) &&
          (32'(u_dut.top_count) >= 6) && (u_dut.drain_num == 2'd0))
        assert (32'(u_dut.ram_used) == Entries);

      // no spill write while any fill is outstanding
      assert (!(wr_req_valid && ((out_valid != '0) || rd_req_valid || rd_rsp_valid)));
      assert (!(u_dut.spill_commit && (u_dut.fills_q != '0)));

      // occupancy within capacity
      assert (32'(u_dut.ram_used) <= Entries);
      assert (32'(u_dut.u_top.count_q) + 32'(u_dut.refill_num) <= TopDepth);

      // requests stay inside the spill area
      assert (!(wr_req_valid && (wr_block >= 2'(Blocks))));
      assert (!(rd_req_valid && (rd_block >= 2'(Blocks))));
      assert (!(rd_req_valid && out_valid[rd_req.id[1:0]]));
`endif
    end
  end

endmodule
