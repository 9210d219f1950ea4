// ============================================================================
// fv_markbit.sv : mark-bit unit proof harness
// ============================================================================

module fv_markbit
  import sbg_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     flush_i,
    input logic     ring_valid_i,
    input granule_t ring_granule_i,
    input logic     local_valid_i,
    input granule_t local_granule_i,
    input logic     clear_valid_i,
    input granule_t clear_granule_i,
    input logic     push_ready_i,
    input logic     rd_req_ready_i,
    input logic     wr_req_ready_i,
    input logic     rsp_pick_i,
    input logic     rsp_id_i,
    // two-slot runs: item slots, the split and the other slot's flush and clear
    input logic     ring_slot_i,
    input logic     clear_slot_i,
    input logic     split_i,
    input logic     other_flush_i,
    input logic     other_kill_i
);

  // --------------------------------------------------------------------------
  // Small configuration
  // --------------------------------------------------------------------------

  localparam int unsigned Lines = 5;
  localparam int unsigned LineBitWidth = 9;
  localparam int unsigned LineWidth = GranuleWidth - LineBitWidth;
  localparam int unsigned Mshrs = 2;
  localparam int unsigned SymBit = 37;
  localparam int unsigned MaxRequests = 4;

  localparam sbg_cfg_t FvCfg = '{
      NumInstances: 4,
      NumSlots: 2,
      ReadTags: 32,
      MaxWrites: 8,
      ScanIngestTagCap: 22,
      RingDepth: 8,
      EgressDepth: 16,
      BitmapSets: 2,
      BitmapWays: 2,
      Mshrs: Mshrs,
      PoolEntries: 4,
      LiveEntries: 16,
      StackEntries: 512,
      StackHighMark: 496,
      StackLowMark: 16,
      StackSplitHighMark: 240,
      LiveSplitShare: 8,
      DescEntries: 64,
      ScanLines: 16,
      ScanHeaderReads: 13,
      ScanFillReads: 4,
      ScanSlotReads: 8,
      ChunkSlots: 256,
      WorkWidth: 36
  };

  typedef logic [LineWidth-1:0] line_t;

  // --------------------------------------------------------------------------
  // Reset and the symbolic granule
  // --------------------------------------------------------------------------

  logic     past_valid = 1'b0;
  granule_t sym;
  line_t    sym_line;
  logic     sym_word;
  logic     sym_slot;
  logic     mem_init;

  // sym_line, sym_word and mem_init have no reset and keep their first value
  always_ff @(posedge clk_i) begin
    past_valid <= 1'b1;
    sym_line   <= sym_line;
    sym_word   <= sym_word;
    sym_slot   <= sym_slot;
    mem_init   <= mem_init;
  end

  // The bit position within the word is a constant, not an assumption, so
  // the other 255 bits of every data register drop out of the proof.
`ifdef KEEP_SYMBOLIC
  // lines of a set differ only by their tag, and set 0 holds three of the
  // five lines, so the watched one is line 0
  assign sym = {line_t'(0), sym_word, 8'(SymBit)};
`else
  assign sym = {sym_line, sym_word, 8'(SymBit)};
`endif

  always_comb begin
    if (!past_valid)
      assume (!rst_ni);
      else assume (rst_ni);
    assume (sym_line < line_t'(Lines));
  end

  function automatic line_t line_of(granule_t g);
    return g[GranuleWidth-1:LineBitWidth];
  endfunction

  // Two-slot runs give items a free slot, and the watched granule a free
  // slot that never loads or aborts. The other slot may flush, load or
  // abort at any time, and the split may change in any cycle. Release 1.0
  // runs keep everything in slot 0.
  logic  ring_slot;
  logic  clear_slot;
  logic  split;
  logic  other_flush;
  logic  other_kill;
  slot_t watched;

`ifdef TWO_SLOTS
  assign ring_slot   = ring_slot_i;
  assign clear_slot  = clear_slot_i;
  assign split       = split_i;
  assign other_flush = other_flush_i;
  assign other_kill  = other_kill_i;
  assign watched     = sym_slot;
`else
  assign ring_slot   = 1'b0;
  assign clear_slot  = 1'b0;
  assign split       = 1'b0;
  assign other_flush = 1'b0;
  assign other_kill  = 1'b0;
  assign watched     = 1'b0;
`endif

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------

  job_ctx_t     [NumSlots-1:0] ctx;
  logic         [NumSlots-1:0] flush_done_slots;
  logic         [NumSlots-1:0] wb_idle;
  logic         [NumSlots-1:0] flush_vec;
  logic         [NumSlots-1:0] kill_vec;
  work_delta_t  [NumSlots-1:0] work_dec_slots;
  logic         [NumSlots-1:0] obs_mark_slots;
  addr_t                       fault_addr;
  logic         flush_done;
  logic         ring_ready;
  logic         local_ready;
  logic         clear_ready;
  logic         push_valid;
  stack_entry_t push_entry;
  logic         rd_req_valid;
  mem_rd_req_t  rd_req;
  logic         rd_rsp_valid;
  mem_rd_rsp_t  rd_rsp;
  logic         rd_room;
  logic         wr_req_valid;
  mem_wr_req_t  wr_req;
  work_delta_t  work_dec;
  logic         obs_mark;

  // slot 1's bitmap sits at 4 GiB, above every line of slot 0
  localparam int unsigned SlotShift = 32;

  always_comb begin
    ctx = '0;
    ctx[1].bitmap_base = addr_t'(1) << SlotShift;
    flush_vec = '0;
    flush_vec[watched] = flush_i;
    flush_vec[!watched] = other_flush;
    kill_vec = '0;
    kill_vec[!watched] = other_kill;
  end

  assign flush_done = flush_done_slots[watched];
  assign work_dec   = work_dec_slots[0] + work_dec_slots[1];
  assign obs_mark   = obs_mark_slots != '0;

  // ---- requests reach five lines, so the upper granule bits are tied off
  localparam int unsigned UsedWidth = LineBitWidth + 3;

  // Under KEEP_SYMBOLIC a request hits bit 36 or 37 of either word. Bits of
  // a word are treated alike, so bit 36 stands for every other granule of it.
  function automatic granule_t narrow(granule_t raw);
    granule_t granule;
    granule = granule_t'(raw[UsedWidth-1:0]);
`ifdef KEEP_SYMBOLIC
    granule[7:1] = 7'(SymBit >> 1);
`endif
    return granule;
  endfunction

  granule_t ring_granule;
  granule_t local_granule;
  granule_t clear_granule;

  assign ring_granule  = narrow(ring_granule_i);
  assign local_granule = narrow(local_granule_i);
  assign clear_granule = narrow(clear_granule_i);

  sbg_markbit #(
      .Cfg     (FvCfg),
      .rd_req_t(mem_rd_req_t),
      .rd_rsp_t(mem_rd_rsp_t),
      .wr_req_t(mem_wr_req_t)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctx_i          (ctx),
      .job_load_i     ('0),
      .job_abort_i    (kill_vec),
      .flush_i        (flush_vec),
      .flush_done_o   (flush_done_slots),
      .split_i        (split),
      .ring_valid_i   (ring_valid_i),
      .ring_slot_i    (ring_slot),
      .ring_granule_i (ring_granule),
      .ring_ready_o   (ring_ready),
      .local_valid_i  (local_valid_i),
      .local_slot_i   (1'b0),
      .local_granule_i(local_granule),
      .local_ready_o  (local_ready),
      .clear_valid_i  (clear_valid_i),
      .clear_slot_i   (clear_slot),
      .clear_granule_i(clear_granule),
      .clear_ready_o  (clear_ready),
      .push_valid_o   (push_valid),
      .push_entry_o   (push_entry),
      .push_ready_i   (push_ready_i),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_o       (rd_req),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_rsp_valid_i (rd_rsp_valid),
      .rd_rsp_i       (rd_rsp),
      .rd_room_o      (rd_room),
      .rd_fault_addr_o(fault_addr),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_o       (wr_req),
      .wr_req_ready_i (wr_req_ready_i),
      .wb_idle_o      (wb_idle),
      .mshr_idle_o    (),
      .work_dec_o     (work_dec_slots),
      .obs_mark_o     (obs_mark_slots)
  );

  // --------------------------------------------------------------------------
  // Request environment
  // --------------------------------------------------------------------------

  logic           ring_hold_q;
  granule_t       ring_q;
  logic           local_hold_q;
  granule_t       local_q;
  logic           clear_hold_q;
  granule_t       clear_q;
  logic           flushed_q;
  logic     [5:0] open_q;
  logic           ring_fire;
  logic           local_fire;
  logic           clear_fire;
  logic           push_fire;
  logic     [1:0] taken;
  logic     [1:0] done;
  logic     [1:0] offered;
  logic     [3:0] offered_q;

  assign ring_fire = ring_valid_i && ring_ready;
  assign local_fire = local_valid_i && local_ready;
  assign clear_fire = clear_valid_i && clear_ready;
  assign push_fire = push_valid && push_ready_i;
  assign taken = 2'(ring_fire) + 2'(local_fire) + 2'(clear_fire);
  assign done = 2'(obs_mark) + work_dec;
  assign offered    = 2'(ring_valid_i && !ring_hold_q) + 2'(local_valid_i && !local_hold_q) +
      2'(clear_valid_i && !clear_hold_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_hold_q  <= 1'b0;
      local_hold_q <= 1'b0;
      clear_hold_q <= 1'b0;
      flushed_q    <= 1'b0;
      open_q       <= '0;
      offered_q    <= '0;
    end else begin
      offered_q    <= offered_q + 4'(offered);
      ring_hold_q  <= ring_valid_i && !ring_ready;
      local_hold_q <= local_valid_i && !local_ready;
      clear_hold_q <= clear_valid_i && !clear_ready;
      if (flush_i) flushed_q <= 1'b1;
      open_q <= open_q + 6'(taken) - 6'(done);
    end
  end

`ifdef SCRIPTED
  logic  [2:0] script_q;
  logic  [2:0] script_len;
  line_t       script_line;

  // script_len has no reset and keeps its first value
  always_ff @(posedge clk_i) begin
    script_len <= script_len;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      script_q <= '0;
    end else if (ring_fire) begin
      script_q <= script_q + 1'b1;
    end
  end

  always_comb begin
    assume (script_len >= 3'd1 && script_len <= 3'd4);
    script_line = (script_q == 3'd0 || script_q == 3'd3) ? line_t'(0) : line_t'(2 * script_q);
  end
`endif

  always_ff @(posedge clk_i) begin
    ring_q  <= ring_granule;
    local_q <= local_granule;
    clear_q <= clear_granule;
  end

  always_comb begin
    if (past_valid && rst_ni) begin
      assume (line_of(ring_granule) < line_t'(Lines));
      assume (line_of(local_granule) < line_t'(Lines));
      assume (line_of(clear_granule) < line_t'(Lines));
      if (ring_hold_q) assume (ring_valid_i && ring_granule == ring_q);
      if (local_hold_q) assume (local_valid_i && local_granule == local_q);
      if (clear_hold_q) assume (clear_valid_i && clear_granule == clear_q);
`ifdef KEEP_SYMBOLIC
      // the symbolic granule is never cleared, so its final value is known
      assume (!clear_valid_i || clear_granule != sym || clear_slot != watched);
      assume (!local_valid_i);
`endif
      // flush once every request has its result, and nothing after it
      if (flush_i) assume (!flushed_q && open_q == '0 && !push_valid);
      if (flush_i || flushed_q) assume (!ring_valid_i && !local_valid_i && !clear_valid_i);
`ifdef SCRIPTED
      // Marks of lines 0, 2, 4 and 0 again on the ring input, in that order,
      // each offered from the cycle after the one before was taken. A free
      // count ends the script early, so the flush can follow any of them.
      assume (ring_valid_i == (script_q < script_len));
      if (ring_valid_i) assume (line_of(ring_granule) == script_line);
      assume (!clear_valid_i);
`endif
      // a short burst of requests, so the proof reaches its flush
      assume (offered_q + 4'(offered) <= 4'(MaxRequests));

    end
  end

  // --------------------------------------------------------------------------
  // Memory: the symbolic granule's bit, every other bit free
  // --------------------------------------------------------------------------

  // Reads are answered in any order with both beats back to back, a line
  // only after a cycle with room, and a write lands when it is accepted.
  logic  read_open_q[Mshrs];
  line_t read_line_q[Mshrs];
  logic  read_slot_q[Mshrs];
  logic  beat_two_q;
  logic  room_q;
  logic  beat_id_q;
  logic  mem_bit_q;
  logic  rsp_id;
  logic  rsp_beat;
  logic  rd_fire;
  logic  wr_fire;
  line_t rd_line;
  line_t wr_line;
  logic  wr_bit;

  assign rd_fire  = rd_req_valid && rd_req_ready_i;
  assign wr_fire  = wr_req_valid && wr_req_ready_i;
  assign rd_line  = line_t'((rd_req.addr - ctx[rd_req.slot].bitmap_base) >> 6);
  assign wr_line  = line_t'((wr_req.addr - ctx[wr_req.slot].bitmap_base) >> 6);
  assign wr_bit   = sym_word ? wr_req.data[DataWidth+SymBit] : wr_req.data[SymBit];

  assign rsp_id   = beat_two_q ? beat_id_q : rsp_id_i;
  assign rsp_beat = beat_two_q;

  always_comb begin
    rd_rsp_valid = beat_two_q || (rsp_pick_i && read_open_q[rsp_id_i] && room_q);
    rd_rsp = '0;
    if ((rsp_beat == sym_word) && (read_line_q[rsp_id] == line_of(sym)) &&
        (read_slot_q[rsp_id] == watched)) begin
      rd_rsp.data[SymBit] = mem_bit_q;
    end
    rd_rsp.slot = read_slot_q[rsp_id];
    rd_rsp.id   = client_id_t'(rsp_id);
    rd_rsp.beat = rsp_beat;
    rd_rsp.last = rsp_beat;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Mshrs; i++) read_open_q[i] <= 1'b0;
      beat_two_q <= 1'b0;
      beat_id_q  <= 1'b0;
      room_q     <= 1'b0;
    end else begin
      room_q <= rd_room;
      if (rd_rsp_valid) begin
        if (!beat_two_q) begin
          beat_two_q <= 1'b1;
          beat_id_q  <= rsp_id;
        end else begin
          beat_two_q          <= 1'b0;
          read_open_q[rsp_id] <= 1'b0;
        end
      end
      if (rd_fire) begin
        read_open_q[rd_req.id[0]] <= 1'b1;
        read_line_q[rd_req.id[0]] <= rd_line;
        read_slot_q[rd_req.id[0]] <= rd_req.slot;
      end
    end
  end

  // memory starts with a free value for the symbolic bit
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mem_bit_q <= mem_init;
    end else if (wr_fire && wr_line == line_of(sym) && wr_req.slot == watched) begin
      mem_bit_q <= wr_bit;
    end
  end

  // The other slot's abort or load ends only once its reads are answered
  // and the unit's drain signal is up, as the job unit waits for them.
  logic other_kill_q;
  logic other_reads;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_kill_q <= 1'b0;
    end else begin
      other_kill_q <= other_kill;
    end
  end

  always_comb begin
    other_reads = beat_two_q || rd_req_valid;
    for (int i = 0; i < Mshrs; i++) begin
      if (read_open_q[i] && read_slot_q[i] != watched) other_reads = 1'b1;
    end
  end

  always_comb begin
    if (past_valid && rst_ni) begin
      if (other_kill_q && !other_kill) assume (!other_reads && wb_idle[!watched]);
      if (beat_two_q) assume (rsp_id_i == beat_id_q);
`ifdef FAST_MEMORY
      // Memory takes every request at once and starts a line as soon as
      // one is open and room allows. The order among open reads stays free.
      assume (rd_req_ready_i && wr_req_ready_i);
      if (!beat_two_q && room_q && (read_open_q[0] || read_open_q[1])) begin
        assume (rsp_pick_i && read_open_q[rsp_id_i]);
      end
`endif
    end
  end

  // --------------------------------------------------------------------------
  // Reports of the symbolic granule
  // --------------------------------------------------------------------------

  logic [3:0] reports_q;
  logic [3:0] clears_q;
  logic       set_q;

  assign set_q = mem_init || (reports_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reports_q <= '0;
      clears_q  <= '0;
    end else begin
      if (push_fire && push_entry.granule == sym && push_entry.slot == watched) begin
        reports_q <= reports_q + 1'b1;
      end
      if (clear_fire && clear_granule == sym && clear_slot == watched) clears_q <= clears_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Where the symbolic mark is held
  // --------------------------------------------------------------------------

  // The RAM way a fill last wrote tells which line that way's data belongs
  // to, whether its tag is valid or it is a victim still being read out.
  localparam int unsigned Sets = 2;
  localparam int unsigned Ways = 2;

  // encoding of the write-back buffer's full state
  localparam logic [1:0] BufferFull = 2'd2;

  logic  s4_fill_q;
  line_t s4_fill_line_q;
  logic  owner_valid_q[Sets][Ways];
  line_t owner_line_q [Sets][Ways];
  logic  owner_slot_q [Sets][Ways];
  logic  held;
  logic  held_ram;
  logic  held_write;
  logic  held_wb;

  // the unit keeps neither the kind nor the line of a fill beat in stage 4
  always_ff @(posedge clk_i) begin
    s4_fill_q      <= u_dut.beat_valid;
    s4_fill_line_q <= line_t'(u_dut.beat_line);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int st = 0; st < Sets; st++) begin
        for (int w = 0; w < Ways; w++) owner_valid_q[st][w] <= 1'b0;
      end
    end else if (u_dut.u_data.s4_write_q && s4_fill_q) begin
      owner_valid_q[u_dut.s4_set][u_dut.s4_way] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (u_dut.u_data.s4_write_q && s4_fill_q) begin
      owner_line_q[u_dut.s4_set][u_dut.s4_way] <= s4_fill_line_q;
      owner_slot_q[u_dut.s4_set][u_dut.s4_way] <= u_dut.u_data.s4_slot_q;
    end
  end

  always_comb begin
    held_ram = 1'b0;
    for (int st = 0; st < Sets; st++) begin
      for (int w = 0; w < Ways; w++) begin
        if (owner_valid_q[st][w] && owner_line_q[st][w] == line_of(sym) &&
            owner_slot_q[st][w] == watched &&
            u_dut.u_data.u_ram.storage_q[{1'(st), 1'(w), sym_word}]) begin
          held_ram = 1'b1;
        end
      end
    end
    held_write = u_dut.u_data.s4_write_q && u_dut.u_data.s4_mark_q &&
        line_of(u_dut.u_data.s4_granule_q) == line_of(sym) &&
        u_dut.u_data.s4_slot_q == watched &&
        u_dut.u_data.s4_addr_q[0] == sym_word && u_dut.u_data.s4_data_q[SymBit];
    held_wb = 2'(u_dut.u_wb.state_q) == BufferFull && u_dut.u_wb.line_q == {watched, line_of(sym)} &&
        u_dut.u_wb.data_q[sym_word][SymBit];
    held = mem_bit_q || held_ram || held_write || held_wb;
  end

  // --------------------------------------------------------------------------
  // Fill beats
  // --------------------------------------------------------------------------

  // A kept beat goes straight to stage 4, so it must find stage 3 empty.
  logic rsp_kept;

  // a beat of a loading or aborting slot is dropped and stored nowhere
  assign rsp_kept = rd_rsp_valid && !kill_vec[rd_rsp.slot];

  // --------------------------------------------------------------------------
  // Copies of a line
  // --------------------------------------------------------------------------

  // The line a fill gives each way's tag, recorded when the tag is written
  // in stage 2, which is before the fill's data reaches the RAM.
  logic [LineWidth:0] tag_line_q[Sets][Ways];
  logic               two_copies;

  always_ff @(posedge clk_i) begin
    if (u_dut.ev_fill) tag_line_q[u_dut.s2_set][u_dut.s2_op_q.way] <= u_dut.s2_op_q.line;
  end

  always_comb begin
    two_copies = 1'b0;
    for (int st = 0; st < Sets; st++) begin
      if (u_dut.u_tags.valid_q[st] == '1 && tag_line_q[st][0] == tag_line_q[st][1]) begin
        two_copies = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic sym_write;

  assign sym_write = wr_fire && wr_line == line_of(sym) && wr_req.slot == watched;

  // ---- two-slot checks: own lines only, write-backs counted, own bitmap
  logic               s4_request_write;
  logic               foreign_write;
  logic               foreign_hit;
  logic               victim_q;
  logic               victim_slot_q;

  assign s4_request_write = u_dut.u_data.s4_write_q && !s4_fill_q &&
      (u_dut.u_data.s4_mark_q || u_dut.u_data.s4_clear_q);
  assign foreign_write = s4_request_write &&
      (!owner_valid_q[u_dut.s4_set][u_dut.s4_way] ||
       owner_slot_q[u_dut.s4_set][u_dut.s4_way] != u_dut.u_data.s4_slot_q ||
       owner_line_q[u_dut.s4_set][u_dut.s4_way] != line_of(u_dut.u_data.s4_granule_q));
  assign foreign_hit = u_dut.s2_valid_q && u_dut.s2_request && u_dut.s2_hit_q &&
      !u_dut.s2_kill && !u_dut.s2_dead_replay &&
      (u_dut.s2_slot_vec[u_dut.s2_way_q] != u_dut.s2_slot || !u_dut.s2_valid[u_dut.s2_way_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_q <= 1'b0;
    end else begin
      // the clean lines of a slot whose flush is done leave without a write
      victim_q <= u_dut.ev_victim && !flush_done_slots[u_dut.victim_slot];
    end
  end

  always_ff @(posedge clk_i) begin
    victim_slot_q <= u_dut.victim_slot;
  end

  // A reachability run checks its one target alone.
`ifdef REACH_REFILL
  `define REACH_TARGET
`endif
`ifdef REACH_FLUSH
  `define REACH_TARGET
`endif

`ifndef REACH_TARGET
  always_comb begin
    if (past_valid && rst_ni) begin
      // never newly set twice without a clear in between
      assert (reports_q <= 4'(!mem_init) + clears_q);
      // requests are answered once each
      assert (!(open_q == '0 && done != '0));
      // every write is one whole bitmap line
      if (wr_req_valid) assert (wr_req.line && wr_req.strb == '1 && wr_req.rng == RngBitmap);
      if (rd_req_valid) assert (rd_req.line && rd_req.rng == RngBitmap);
      // one line is valid in one way at most
      assert (!two_copies);
      // a request reads and writes only a way holding its own slot's line
      assert (!foreign_hit);
      assert (!foreign_write);
      // a write-back is counted from its victim choice to the hand-over, and
      // goes to its own slot's bitmap
      if (victim_q) assert (!wb_idle[victim_slot_q]);
      if (wr_req_valid) assert (!wb_idle[wr_req.slot]);
      if (wr_req_valid) assert (wr_req.addr[SlotShift+:2] == 2'(wr_req.slot));
      if (rd_req_valid) assert (rd_req.addr[SlotShift+:2] == 2'(rd_req.slot));
      if (flush_done) assert (wb_idle[watched]);
      // a returned beat never meets an operation in stage 3
      if (rsp_kept) assert (u_dut.beat_valid && !u_dut.u_data.s3_valid_q);
`ifdef KEEP_SYMBOLIC
      // A set bit, whether the host left it or a mark reported it, is held
      // in memory, the cache, a write or the buffer, and is in memory after
      // the flush. The host's bit reaches the cache sooner than a mark.
      if (set_q) assert (held);
      if (sym_write && set_q) assert (wr_bit);
      if (flush_done && set_q) assert (mem_bit_q);
`endif
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------

  // A refill is the stage 4 write of a fill of the watched line after that
  // line was written back dirty.
  logic  evicted_q;
  line_t s4_line;
  line_t watched_line;
  logic  refill;
  logic  refilled_q;
  logic  flush_wrote_q;

  assign s4_line = s4_fill_line_q;
  assign watched_line = line_of(sym);
  assign refill = evicted_q && u_dut.u_data.s4_write_q && s4_fill_q && s4_line == watched_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evicted_q     <= 1'b0;
      refilled_q    <= 1'b0;
      flush_wrote_q <= 1'b0;
    end else begin
      if (sym_write && set_q && !flushed_q) evicted_q <= 1'b1;
      if (sym_write && set_q && flushed_q) flush_wrote_q <= 1'b1;
      if (refill) refilled_q <= 1'b1;
    end
  end

  always_comb begin
    if (past_valid && rst_ni) begin
`ifdef KEEP_SYMBOLIC
      cover (mem_init && held_ram);
      cover (mem_init && held_write);
`ifndef TWO_SLOTS
      // past the depth of the two-slot run
      cover (sym_write && set_q && !flushed_q);
`endif
`ifdef REACH_REFILL
      // expected to fail: the refilled line holds the bit in a RAM way
      assert (!(refilled_q && set_q && held_ram));
`endif
`ifdef REACH_FLUSH
      // expected to fail: a flush completes after writing the bit back
      assert (!(flush_done && flush_wrote_q));
`endif
`else
      cover (reports_q != '0);
`endif
`ifdef TWO_SLOTS
      // a victim of the other slot's line, and a clear held off by a lock
      cover (u_dut.ev_victim && u_dut.victim_slot != u_dut.s2_slot);
      cover (other_kill && u_dut.u_tags.valid_q[0] != '0 && u_dut.u_tags.locked_q[0] != '0);
`endif
    end
  end

endmodule
