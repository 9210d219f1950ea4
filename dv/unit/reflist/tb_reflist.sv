// ============================================================================
// tb_reflist.sv : reference list writer unit testbench
// ============================================================================

module tb_reflist;
  import sbg_pkg::*;

  localparam sbg_cfg_t Cfg = SbgDefaultCfg;
  localparam int unsigned Watchdog = 200_000;
  localparam int unsigned FlushLimit = 2_000;
  localparam int unsigned MaxEntries = 4096;

  typedef longint unsigned u64_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                       clk;
  logic                       rst_n;
  job_ctx_t    [NumSlots-1:0] ctx;
  logic        [NumSlots-1:0] job_load;
  logic        [NumSlots-1:0] job_abort;
  logic        [NumSlots-1:0] flush;
  logic        [NumSlots-1:0] flush_done;
  logic                       entry_valid;
  list_entry_t                entry;
  logic                       entry_ready;
  disc_count_t [NumSlots-1:0] count;
  logic                       wr_req_valid;
  mem_wr_req_t                wr_req;
  logic                       wr_req_ready;

  initial clk = 1'b0;
  always #5 clk = !clk;

  sbg_reflist #(
      .Cfg     (Cfg),
      .wr_req_t(mem_wr_req_t)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ctx_i         (ctx),
      .job_load_i    (job_load),
      .job_abort_i   (job_abort),
      .flush_i       (flush),
      .flush_done_o  (flush_done),
      .entry_valid_i (entry_valid),
      .entry_i       (entry),
      .entry_ready_o (entry_ready),
      .count_i       (count),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_o      (wr_req),
      .wr_req_ready_i(wr_req_ready)
  );

  // ==========================================================================
  // Knobs and state
  // ==========================================================================

  int unsigned     entry_pct;
  int unsigned     wr_ready_pct;
  int unsigned     errors;
  u64_t            cycle;
  logic            sending      [NumSlots];
  int unsigned     to_send      [NumSlots][NumLists];
  int unsigned     next_index   [NumSlots][NumLists];
  u64_t            expected_va  [NumSlots][NumLists][MaxEntries];
  int unsigned     writes       [NumSlots];
  int unsigned     headers      [NumSlots];
  logic [7:0]      memory       [u64_t];
  logic            aborted      [NumSlots];
  list_overflow_t  overflows    [NumSlots][NumLists];

  // ==========================================================================
  // Layout from the interface specification, section 5.9
  // ==========================================================================

  function automatic u64_t area_bytes(int unsigned slot);
    return 64 * (1 + 2 * u64_t'(ctx[slot].disc_blocks));
  endfunction

  function automatic u64_t entry_addr(int unsigned slot, int unsigned list, int unsigned index);
    return u64_t'(ctx[slot].disc_base) + 64 + (list == 1 ? 64 * u64_t'(ctx[slot].disc_blocks) : 0)
           + 8 * u64_t'(index);
  endfunction

  function automatic u64_t read_word(u64_t addr);
    u64_t word = 0;
    for (int b = 0; b < 8; b++) begin
      if (!memory.exists(addr + b)) return 64'hDEAD_0000_0000_0000 | u64_t'(b);
      word[8*b+:8] = memory[addr+b];
    end
    return word;
  endfunction

  // ==========================================================================
  // Filter side
  // ==========================================================================

  // An offered entry is held with its payload until taken, like the filter's
  // queue head. Indices of a list are consecutive from zero.
  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
    end else begin
      if (entry_valid && entry_ready) begin
        entry_valid <= 1'b0;
      end
      if (!entry_valid || entry_ready) begin
        int unsigned slot;
        int unsigned list;
        slot = $urandom_range(NumSlots - 1);
        list = $urandom_range(NumLists - 1);
        if (sending[slot] && to_send[slot][list] != 0 && $urandom_range(99) < entry_pct) begin
          granule_t holder;
          holder = {$urandom(), $urandom()};
          entry_valid                                     <= 1'b1;
          entry.slot                                      <= slot_t'(slot);
          entry.list                                      <= ref_list_e'(list);
          entry.index                                     <= list_index_t'(next_index[slot][list]);
          entry.holder                                    <= holder;
          expected_va[slot][list][next_index[slot][list]] = ctx[slot].heap_va_base
                                                            + {24'd0, holder, 4'd0};
          next_index[slot][list]++;
          to_send[slot][list]--;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      count[s].entries[ListSoft] = list_index_t'(next_index[s][0]);
      count[s].entries[ListWeak] = list_index_t'(next_index[s][1]);
      count[s].overflows[ListSoft] = overflows[s][0];
      count[s].overflows[ListWeak] = overflows[s][1];
    end
  end

  // ==========================================================================
  // Memory side
  // ==========================================================================

  mem_wr_req_t held_req;
  logic        held_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_ready <= 1'b0;
      held_valid   <= 1'b0;
    end else begin
      wr_req_ready <= ($urandom_range(99) < wr_ready_pct);

      // a request is held until taken, unless its slot aborts
      if (held_valid && !job_abort[held_req.slot] && !job_load[held_req.slot]) begin
        if (!wr_req_valid || wr_req !== held_req) begin
          $error("write request changed before its handshake");
          errors++;
        end
      end
      held_valid <= wr_req_valid && !wr_req_ready;
      held_req   <= wr_req;

      if (wr_req_valid && wr_req_ready) begin
        int unsigned slot;
        int unsigned bytes;
        slot  = wr_req.slot;
        bytes = wr_req.line ? 64 : 32;
        if (job_abort[slot] || aborted[slot]) begin
          $error("write of aborting slot %0d at %h", slot, wr_req.addr);
          errors++;
        end
        if (wr_req.rng != RngDisc) begin
          $error("write with range class %0d", wr_req.rng);
          errors++;
        end
        if (u64_t'(wr_req.addr) < u64_t'(ctx[slot].disc_base)
            || u64_t'(wr_req.addr) + bytes > u64_t'(ctx[slot].disc_base) + area_bytes(slot)) begin
          $error("write at %h outside the area of slot %0d", wr_req.addr, slot);
          errors++;
        end
        if (wr_req.addr[4:0] != '0 || (wr_req.line && wr_req.addr[5])) begin
          $error("write at %h not aligned to its size", wr_req.addr);
          errors++;
        end
        if (!wr_req.line && wr_req.strb[2*StrbWidth-1:StrbWidth] != '0) begin
          $error("beat write with upper strobes");
          errors++;
        end
        for (int b = 0; b < bytes; b++) begin
          if (wr_req.strb[b]) begin
            if (memory.exists(u64_t'(wr_req.addr) + b)) begin
              $error("byte %h written twice", u64_t'(wr_req.addr) + b);
              errors++;
            end
            memory[u64_t'(wr_req.addr)+b] = wr_req.data[8*b+:8];
          end
        end
        if (wr_req.line) headers[slot]++;
        else writes[slot]++;
      end
    end
  end

  // ==========================================================================
  // Cycle count and watchdog
  // ==========================================================================

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // Job control
  // ==========================================================================

  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic load_job(int unsigned slot, logic discover, addr_t disc_base,
                          logic [15:0] blocks, logic [63:0] va_base, int unsigned soft_entries,
                          int unsigned weak_entries);
    u64_t area_end;
    @(negedge clk);
    ctx[slot]                        = '0;
    ctx[slot].discover               = discover;
    ctx[slot].disc_base              = disc_base;
    ctx[slot].disc_blocks            = blocks;
    ctx[slot].heap_va_base           = va_base;
    ctx[slot].tag                    = job_tag_t'($urandom());
    overflows[slot][0]               = list_overflow_t'($urandom());
    overflows[slot][1]               = list_overflow_t'($urandom());
    job_abort[slot]                  = 1'b0;
    job_load[slot]                   = 1'b1;
    aborted[slot]                    = 1'b0;
    next_index[slot][0]              = 0;
    next_index[slot][1]              = 0;
    to_send[slot][0]                 = soft_entries;
    to_send[slot][1]                 = weak_entries;
    writes[slot]                     = 0;
    headers[slot]                    = 0;
    // clear the slot's area in the memory model
    area_end = u64_t'(disc_base) + area_bytes(slot);
    for (u64_t a = u64_t'(disc_base); a < area_end; a++) begin
      if (memory.exists(a)) memory.delete(a);
    end
    @(negedge clk);
    job_load[slot] = 1'b0;
    sending[slot]  = discover;
  endtask

  // wait until the slot's entries have all been offered and taken
  task automatic wait_sent(int unsigned slot);
    while (to_send[slot][0] != 0 || to_send[slot][1] != 0
           || (entry_valid && entry.slot == slot_t'(slot))) begin
      @(posedge clk);
    end
    @(negedge clk);
    sending[slot] = 1'b0;
  endtask

  task automatic flush_and_check(int unsigned slot);
    int unsigned waited;
    u64_t        header_addr;
    u64_t        area_end;
    int unsigned expected_bytes;
    int unsigned found_bytes;
    wait_sent(slot);
    @(negedge clk);
    flush[slot] = 1'b1;
    @(negedge clk);
    flush[slot] = 1'b0;
    waited      = 0;
    while (!flush_done[slot]) begin
      @(negedge clk);
      waited++;
      if (waited > FlushLimit) begin
        $error("slot %0d: no flush done after %0d cycles", slot, waited);
        errors++;
        return;
      end
    end
    if (!ctx[slot].discover) begin
      if (waited > 1) begin
        $error("slot %0d: flush done %0d cycles after the flush of a job that does not discover",
               slot, waited);
        errors++;
      end
      if (writes[slot] != 0 || headers[slot] != 0) begin
        $error("slot %0d: a job that does not discover wrote %0d beats", slot, writes[slot]);
        errors++;
      end
      return;
    end

    // lists
    for (int l = 0; l < NumLists; l++) begin
      for (int i = 0; i < next_index[slot][l]; i++) begin
        u64_t got;
        got = read_word(entry_addr(slot, l, i));
        if (got != expected_va[slot][l][i]) begin
          $error("slot %0d list %0d entry %0d: %h, expected %h", slot, l, i, got,
                 expected_va[slot][l][i]);
          errors++;
        end
      end
    end

    // header block
    header_addr = u64_t'(ctx[slot].disc_base);
    if (headers[slot] != 1) begin
      $error("slot %0d: %0d header blocks written", slot, headers[slot]);
      errors++;
    end
    if (read_word(header_addr) != u64_t'(next_index[slot][0])
        || read_word(header_addr + 8) != u64_t'(next_index[slot][1])
        || read_word(header_addr + 16) != u64_t'(count[slot].overflows[ListSoft])
        || read_word(header_addr + 24) != u64_t'(count[slot].overflows[ListWeak])
        || read_word(header_addr + 32) != u64_t'(ctx[slot].tag)
        || read_word(header_addr + 40) != 0 || read_word(header_addr + 48) != 0
        || read_word(header_addr + 56) != 0) begin
      $error("slot %0d: header block wrong", slot);
      errors++;
    end

    // no other byte of the area
    expected_bytes = 64 + 8 * (next_index[slot][0] + next_index[slot][1]);
    found_bytes    = 0;
    area_end       = u64_t'(ctx[slot].disc_base) + area_bytes(slot);
    foreach (memory[a]) begin
      if (a >= u64_t'(ctx[slot].disc_base) && a < area_end) found_bytes++;
    end
    if (found_bytes != expected_bytes) begin
      $error("slot %0d: %0d bytes written in the area, expected %0d", slot, found_bytes,
             expected_bytes);
      errors++;
    end
    $display("slot %0d: %0d soft and %0d weak entries in %0d beats, header checked", slot,
             next_index[slot][0], next_index[slot][1], writes[slot]);
  endtask

  task automatic abort_slot(int unsigned slot);
    @(negedge clk);
    job_abort[slot] = 1'b1;
    aborted[slot]   = 1'b1;
    sending[slot]   = 1'b0;
    to_send[slot][0] = 0;
    to_send[slot][1] = 0;
  endtask

  // ==========================================================================
  // Checks at every cycle
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (job_abort[s] && entry_valid && entry.slot == slot_t'(s) && !entry_ready) begin
          $error("entry of aborting slot %0d not taken", s);
          errors++;
        end
      end
    end
  end

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  initial begin
    errors       = 0;
    cycle        = 0;
    rst_n        = 1'b0;
    ctx          = '0;
    job_load     = '0;
    job_abort    = '0;
    flush        = '0;
    entry_pct    = 70;
    wr_ready_pct = 60;
    for (int s = 0; s < NumSlots; s++) begin
      sending[s]    = 1'b0;
      aborted[s]    = 1'b0;
      to_send[s][0] = 0;
      to_send[s][1] = 0;
      overflows[s][0] = '0;
      overflows[s][1] = '0;
      next_index[s][0] = 0;
      next_index[s][1] = 0;
    end
    run(4);
    @(negedge clk);
    rst_n = 1'b1;
    run(2);

    // Both slots discover, partial and exact beats, carries in both adds.
    // Slot 0's area crosses a 2^29 boundary and its heap base carries out of
    // the low 32 bits.
    load_job(0, 1'b1, 48'h0000_1FFF_FFC0, 16'd20, 64'h1234_5678_FFFF_FF00, 50, 37);
    load_job(1, 1'b1, 48'h0000_0400_0000, 16'd9, 64'h0000_7F00_0000_0000, 13, 64);
    run(50);
    flush_and_check(1);
    flush_and_check(0);

    // Zero-size list in slot 0 and a job that does not discover in slot 1.
    load_job(0, 1'b1, 48'h0000_0000_1000, 16'd0, 64'h0, 0, 0);
    load_job(1, 1'b0, 48'h0, 16'd0, 64'h0000_0001_0000_0000, 0, 0);
    flush_and_check(1);
    flush_and_check(0);

    // Heavy write backpressure, area at the top of the address space.
    wr_ready_pct = 8;
    load_job(0, 1'b1, 48'hFFFF_FFFF_F040, 16'd31, 64'hFFFF_FFFF_0000_0000, 240, 201);
    load_job(1, 1'b1, 48'h0000_0200_0040, 16'd32, 64'h0000_0000_0000_0010, 255, 256);
    flush_and_check(0);
    flush_and_check(1);
    wr_ready_pct = 60;

    // Abort with a full beat waiting: writes are held, slot 1 fills a weak
    // beat, then aborts while slot 0 runs on. Slot 1 then loads a new job.
    // Slot 1 goes first, because the filter model offers one entry at a
    // time, and a held entry of slot 0's full beat would keep slot 1's back.
    wr_ready_pct = 0;
    load_job(1, 1'b1, 48'h0000_0300_0000, 16'd4, 64'h0000_0000_2000_0000, 0, 4);
    while (next_index[1][1] != 4) @(posedge clk);
    load_job(0, 1'b1, 48'h0000_0100_0000, 16'd4, 64'h0000_0000_1000_0000, 9, 6);
    run(12);
    if (u_dut.pending_q[3] !== 1'b1) begin
      $error("slot 1's full weak beat is not waiting");
      errors++;
    end
    abort_slot(1);
    run(3);
    wr_ready_pct = 60;
    run(20);
    if (writes[1] != 0 || headers[1] != 0) begin
      $error("slot 1 wrote after its abort");
      errors++;
    end
    flush_and_check(0);
    run(10);
    load_job(1, 1'b1, 48'h0000_0300_0000, 16'd4, 64'h0000_0000_3000_0000, 7, 3);
    flush_and_check(1);

    // Random jobs on both slots, with random aborts.
    for (int round = 0; round < 6; round++) begin
      logic [15:0] blocks0;
      logic [15:0] blocks1;
      blocks0      = 16'($urandom_range(12));
      blocks1      = 16'($urandom_range(12));
      wr_ready_pct = $urandom_range(5, 100);
      entry_pct    = $urandom_range(10, 100);
      load_job(0, 1'b1, {12'h0, 4'($urandom()), 26'($urandom()), 6'h0}, blocks0,
               {$urandom(), $urandom()}, $urandom_range(8 * blocks0), $urandom_range(8 * blocks0));
      load_job(1, 1'b1, {12'h1, 4'($urandom()), 26'($urandom()), 6'h0}, blocks1,
               {$urandom(), $urandom()}, $urandom_range(8 * blocks1), $urandom_range(8 * blocks1));
      if (round % 3 == 2) begin
        run($urandom_range(40));
        abort_slot(1);
        run(30);
        flush_and_check(0);
        run(5);
      end else begin
        flush_and_check(round % 2);
        flush_and_check(1 - round % 2);
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
