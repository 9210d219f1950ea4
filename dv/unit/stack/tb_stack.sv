// ============================================================================
// tb_stack.sv : mark stack unit testbench
// ============================================================================

module tb_stack;
  import sbg_pkg::*;

  localparam sbg_cfg_t Cfg = SbgDefaultCfg;
  localparam int unsigned Watchdog = 2_000_000;
  localparam addr_t SpillBase0 = 48'h0000_1234_5000;
  localparam addr_t SpillBase1 = 48'h0000_773F_FF00;  // crosses a 4 MiB line after 4 blocks
  localparam int unsigned Capacity = Cfg.StackEntries;
  localparam int unsigned TopDepth = 4;  // the top buffer of each slot

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                        clk;
  logic                        rst_n;
  job_ctx_t     [NumSlots-1:0] ctx;
  logic         [NumSlots-1:0] job_load;
  logic         [NumSlots-1:0] job_abort;
  logic                        split;
  logic                        push_valid;
  stack_entry_t                push_entry;
  logic                        push_ready;
  logic                        cont_valid;
  stack_entry_t                cont_entry;
  logic                        cont_ready;
  logic                        pop_valid;
  stack_entry_t                pop_entry;
  logic                        pop_ready;
  logic                        rd_req_valid;
  mem_rd_req_t                 rd_req;
  logic                        rd_req_ready;
  logic                        rd_rsp_valid;
  mem_rd_rsp_t                 rd_rsp;
  logic                        rd_room;
  addr_t                       rd_fault_addr;
  logic                        wr_req_valid;
  mem_wr_req_t                 wr_req;
  logic                        wr_req_ready;
  logic         [NumSlots-1:0] spill;
  logic         [NumSlots-1:0] overflow;

  initial clk = 1'b0;
  always #5 clk = !clk;

  sbg_stack #(
      .Cfg     (Cfg),
      .rd_req_t(mem_rd_req_t),
      .rd_rsp_t(mem_rd_rsp_t),
      .wr_req_t(mem_wr_req_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctx_i          (ctx),
      .job_load_i     (job_load),
      .job_abort_i    (job_abort),
      .split_i        (split),
      .push_valid_i   (push_valid),
      .push_entry_i   (push_entry),
      .push_ready_o   (push_ready),
      .cont_valid_i   (cont_valid),
      .cont_entry_i   (cont_entry),
      .cont_ready_o   (cont_ready),
      .pop_valid_o    (pop_valid),
      .pop_entry_o    (pop_entry),
      .pop_ready_i    (pop_ready),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_o       (rd_req),
      .rd_req_ready_i (rd_req_ready),
      .rd_rsp_valid_i (rd_rsp_valid),
      .rd_rsp_i       (rd_rsp),
      .rd_room_o      (rd_room),
      .rd_fault_addr_o(rd_fault_addr),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_o       (wr_req),
      .wr_req_ready_i (wr_req_ready),
      .spill_o        (spill),
      .overflow_o     (overflow)
  );

  // ==========================================================================
  // Knobs
  // ==========================================================================

  int unsigned     push_pct;
  int unsigned     cont_pct;
  int unsigned     pop_pct;
  int unsigned     slot1_pct;
  int unsigned     rd_ready_pct;
  int unsigned     wr_ready_pct;
  int unsigned     lat_min;
  int unsigned     lat_max;
  int unsigned     poison_slot1_pct;
  int unsigned     errors;
  longint unsigned cycle;

  // ==========================================================================
  // Scoreboard, one multiset per slot
  // ==========================================================================

  int              present            [NumSlots] [stack_entry_t];
  int unsigned     held               [NumSlots];
  int unsigned     pushes;
  int unsigned     pops;
  int unsigned     pops_slot          [NumSlots];
  int unsigned     spills             [NumSlots];
  int unsigned     overflows          [NumSlots];
  int unsigned     fills_out;
  int unsigned     fills;
  int unsigned     max_fills_out;
  int unsigned     spill_while_fill;
  int unsigned     stalled_spills;
  int unsigned     max_used_sum;
  int unsigned     fill_split_changes;

  function automatic stack_entry_t random_entry(slot_t slot);
    stack_entry_t e;
    e = {$urandom(), $urandom()};
    // a few duplicates check that the multiset, not a set, is kept
    if ($urandom_range(0, 31) == 0) begin
      e = 64'h0123_4567_89ab_cdef;
    end
    e.slot = slot;
    return e;
  endfunction

  function automatic slot_t pick_slot();
    return slot_t'($urandom_range(0, 99) < slot1_pct);
  endfunction

  // the reserved field is popped as zero
  function automatic stack_entry_t as_popped(stack_entry_t e);
    e.reserved = '0;
    return e;
  endfunction

  task automatic clear_scoreboard(int slot);
    present[slot].delete();
    held[slot] = 0;
  endtask

  function automatic int unsigned held_all();
    return held[0] + held[1];
  endfunction

  // RAM words of a slot and the fill blocks reserved in them
  function automatic int unsigned ram_entries(int slot);
    return 2 * int'(u_dut.used_q[slot]);
  endfunction

  function automatic int unsigned fills_of(int slot);
    int unsigned count;
    count = 0;
    for (int i = 0; i < 4; i++) begin
      if (u_dut.fill_busy_q[i] && (u_dut.fill_slot_q[i] == slot_t'(slot))) count++;
    end
    return count;
  endfunction

  // ==========================================================================
  // Push and pop drivers
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // a push waits at the first edge after reset
      push_valid <= 1'b1;
      cont_valid <= 1'b0;
      push_entry <= random_entry(pick_slot());
      cont_entry <= '0;
      pop_ready  <= 1'b0;
    end else begin
      if (push_valid && push_ready) begin
        if (!job_load[push_entry.slot] && !job_abort[push_entry.slot]) begin
          present[push_entry.slot][as_popped(push_entry)]++;
          held[push_entry.slot]++;
          pushes++;
        end
      end
      if (cont_valid && cont_ready) begin
        if (!job_load[cont_entry.slot] && !job_abort[cont_entry.slot]) begin
          present[cont_entry.slot][as_popped(cont_entry)]++;
          held[cont_entry.slot]++;
          pushes++;
        end
      end
      if (pop_valid && pop_ready) begin
        if (!present[pop_entry.slot].exists(
                pop_entry
            ) || present[pop_entry.slot][pop_entry] == 0) begin
          $error("pop of an entry not held in slot %0d: %h", pop_entry.slot, pop_entry);
          errors++;
        end else begin
          present[pop_entry.slot][pop_entry]--;
          if (present[pop_entry.slot][pop_entry] == 0) begin
            present[pop_entry.slot].delete(pop_entry);
          end
          held[pop_entry.slot]--;
        end
        pops++;
        pops_slot[pop_entry.slot]++;
      end

      if (!push_valid || push_ready || job_abort[push_entry.slot]) begin
        push_valid <= ($urandom_range(0, 99) < push_pct);
        push_entry <= random_entry(pick_slot());
      end
      if (!cont_valid || cont_ready || job_abort[cont_entry.slot]) begin
        cont_valid <= ($urandom_range(0, 99) < cont_pct);
        cont_entry <= random_entry(pick_slot());
      end
      pop_ready <= ($urandom_range(0, 99) < pop_pct);
    end
  end

  // ==========================================================================
  // Spill memory
  // ==========================================================================

  // A read of an aborting slot, or one that faults, is delivered without
  // room at any time, as the memory unit does.
  typedef struct {
    client_id_t      id;
    slot_t           slot;
    addr_t           addr;
    logic            poison;
    longint unsigned due;
  } pending_t;

  logic        [2*DataWidth-1:0] memory       [addr_t];
  pending_t                      pending      [     $];
  logic                          rsp_busy;
  logic                          rsp_free;
  logic        [2*DataWidth-1:0] rsp_line;
  logic        [  DataWidth-1:0] rsp_high;
  client_id_t                    rsp_id;
  slot_t                         rsp_slot;
  logic                          rsp_poison;
  addr_t                         rsp_addr;
  addr_t                         fault_expect;
  logic                          fault_check;
  int unsigned                   faults_seen;

  function automatic addr_t spill_base(slot_t slot);
    return ctx[slot].spill_base;
  endfunction

  function automatic logic in_area(slot_t slot, addr_t addr);
    return (addr >= ctx[slot].spill_base) &&
           (addr < ctx[slot].spill_base + 64 * addr_t'(ctx[slot].spill_blocks));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      wr_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      rd_rsp       <= '0;
      rsp_busy     <= 1'b0;
      fault_check  <= 1'b0;
      pending.delete();
      fills_out <= 0;
    end else begin
      rd_req_ready <= ($urandom_range(0, 99) < rd_ready_pct);
      wr_req_ready <= ($urandom_range(0, 99) < wr_ready_pct);

      // the fault address is due in the cycle after a faulted first beat
      fault_check  <= rd_rsp_valid && !rd_rsp.beat && (rd_rsp.err || rd_rsp.poison);
      fault_expect <= rsp_addr;
      if (fault_check) begin
        faults_seen++;
        if (rd_fault_addr != fault_expect) begin
          $error("fault address %h, expected %h", rd_fault_addr, fault_expect);
          errors++;
        end
      end

      // requests
      if (rd_req_valid && rd_req_ready) begin
        pending_t p;
        if (rd_req.rng != RngSpill || !rd_req.line || rd_req.addr[5:0] != 0 || !in_area(
                rd_req.slot, rd_req.addr
            )) begin
          $error("bad fill request %p", rd_req);
          errors++;
        end
        p.id     = rd_req.id;
        p.slot   = rd_req.slot;
        p.addr   = rd_req.addr;
        p.poison = (rd_req.slot == 1'b1) && ($urandom_range(0, 99) < poison_slot1_pct);
        p.due    = cycle + longint'($urandom_range(lat_min, lat_max));
        pending.push_back(p);
      end
      fills_out <= fills_out + ((rd_req_valid && rd_req_ready) ? 1 : 0) -
          ((rd_rsp_valid && rd_rsp.beat) ? 1 : 0);
      if (wr_req_valid && wr_req_ready) begin
        addr_t                   line_addr;
        logic  [2*DataWidth-1:0] line;
        line_addr = {wr_req.addr[AddrWidth-1:6], 6'd0};
        if (wr_req.rng != RngSpill ||
            (wr_req.line ? (wr_req.addr[5:0] != 0) : (wr_req.addr[4:0] != 0)) ||
            (!wr_req.line && (wr_req.strb[2*StrbWidth-1:StrbWidth] != '0)) ||
            !in_area(
                wr_req.slot, line_addr
            )) begin
          $error("bad spill request %p", wr_req);
          errors++;
        end
        line = memory.exists(line_addr) ? memory[line_addr] : '0;
        for (int b = 0; b < 2 * StrbWidth; b++) begin
          if (wr_req.line && wr_req.strb[b]) begin
            line[b*8+:8] = wr_req.data[b*8+:8];
          end
          if (!wr_req.line && (b < StrbWidth) && wr_req.strb[b]) begin
            line[(wr_req.addr[5]*StrbWidth+b)*8+:8] = wr_req.data[b*8+:8];
          end
        end
        memory[line_addr] = line;
      end
      if (wr_req_valid) begin
        foreach (pending[i]) begin
          if (pending[i].slot == wr_req.slot) spill_while_fill++;
        end
      end

      // Responses come out of order across ids. A clean line starts only in
      // a cycle with room, as early as the cycle of the previous line's last
      // beat, and its two beats follow in the next two cycles.
      rsp_free = rsp_poison || job_abort[rsp_slot];
      if (rd_rsp_valid && !rd_rsp.beat) begin
        rd_rsp_valid <= 1'b1;
        rd_rsp.data  <= rsp_high;
        rd_rsp.beat  <= 1'b1;
        rd_rsp.last  <= 1'b1;
      end else begin
        rd_rsp_valid <= 1'b0;
        if (rsp_busy && (rd_room || rsp_free) && $urandom_range(0, 3) != 0) begin
          rd_rsp_valid  <= 1'b1;
          rd_rsp.data   <= rsp_line[DataWidth-1:0];
          rd_rsp.id     <= rsp_id;
          rd_rsp.slot   <= rsp_slot;
          rd_rsp.poison <= rsp_poison;
          rd_rsp.err    <= 1'b0;
          rd_rsp.beat   <= 1'b0;
          rd_rsp.last   <= 1'b0;
          rsp_high      <= rsp_line[DataWidth+:DataWidth];
          rsp_busy      <= 1'b0;
        end else if (!rsp_busy && pending.size() != 0) begin
          int pick;
          pick = $urandom_range(0, pending.size() - 1);
          if (pending[pick].due <= cycle || job_abort[pending[pick].slot]) begin
            rsp_busy   <= 1'b1;
            rsp_id     <= pending[pick].id;
            rsp_slot   <= pending[pick].slot;
            rsp_poison <= pending[pick].poison;
            rsp_addr   <= pending[pick].addr;
            if (memory.exists(pending[pick].addr)) begin
              rsp_line <= memory[pending[pick].addr];
            end else begin
              $error("fill of a block never written: %h", pending[pick].addr);
              errors++;
              rsp_line <= '0;
            end
            pending.delete(pick);
          end
        end
      end
    end
  end

  function automatic logic reads_of(slot_t slot);
    foreach (pending[i]) begin
      if (pending[i].slot == slot) return 1'b1;
    end
    return (rsp_busy && rsp_slot == slot) || (rd_rsp_valid && rd_rsp.slot == slot);
  endfunction

  logic split_q;

  always @(posedge clk) begin
    if (max_fills_out < fills_out) begin
      max_fills_out <= fills_out;
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (spill[s]) spills[s]++;
      if (overflow[s]) overflows[s]++;
    end
    if (rd_req_valid && rd_req_ready) begin
      fills++;
    end
    // high watermark reached while a fill of the slot is outstanding
    if (2 * int'(u_dut.used_q[0]) >= int'(Cfg.StackHighMark) && u_dut.fills_out[0]) begin
      stalled_spills++;
    end
    if (rst_n && (max_used_sum < int'(u_dut.used_q[0]) + int'(u_dut.used_q[1]))) begin
      max_used_sum <= int'(u_dut.used_q[0]) + int'(u_dut.used_q[1]);
    end
    if (rst_n && (int'(u_dut.used_q[0]) + int'(u_dut.used_q[1]) > Capacity / 2)) begin
      $error("stacks overlap: %0d and %0d words", u_dut.used_q[0], u_dut.used_q[1]);
      errors++;
    end
    split_q <= split;
    if ((split != split_q) && (u_dut.fills_out != '0)) begin
      fill_split_changes++;
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================

  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic load_job(int slot, int unsigned blocks);
    @(negedge clk);
    ctx[slot]              = '0;
    ctx[slot].spill_base   = (slot == 0) ? SpillBase0 : SpillBase1;
    ctx[slot].spill_blocks = 16'(blocks);
    job_load[slot]         = 1'b1;
    @(negedge clk);
    job_load[slot] = 1'b0;
    clear_scoreboard(slot);
  endtask

  // an abort holds until the slot's reads have come back
  task automatic abort_job(int slot, int unsigned at_least);
    @(negedge clk);
    job_abort[slot] = 1'b1;
    run(at_least);
    while (reads_of(slot_t'(slot))) @(posedge clk);
    run(4);
    @(negedge clk);
    job_abort[slot] = 1'b0;
    clear_scoreboard(slot);
  endtask

  task automatic drain(int unsigned limit);
    int unsigned waited;
    push_pct = 0;
    cont_pct = 0;
    pop_pct  = 100;
    waited   = 0;
    while (held_all() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    run(50);
    if (held_all() != 0 || pop_valid) begin
      $error("drain left %0d and %0d entries (pop_valid %0b)", held[0], held[1], pop_valid);
      errors++;
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (present[s].size() != 0) begin
        $error("scoreboard of slot %0d holds %0d distinct entries after drain", s,
               present[s].size());
        errors++;
      end
    end
  endtask

  task automatic set_traffic(int unsigned push, int unsigned cont, int unsigned pop);
    push_pct = push;
    cont_pct = cont;
    pop_pct  = pop;
  endtask

  // Pushes must stop only once the slot 0 stack is full, and the top buffer
  // and pop register are full behind it.
  task automatic check_full(string name, int unsigned extra);
    int unsigned pushes_at_full;
    pushes_at_full = pushes;
    run(200);
    if (pushes != pushes_at_full || push_ready || cont_ready) begin
      $error("%s: pushes not held at full (%0d taken)", name, pushes - pushes_at_full);
      errors++;
    end
    if (ram_entries(0) != Capacity) begin
      $error("%s: stack stopped at %0d of %0d entries", name, ram_entries(0), Capacity);
      errors++;
    end
    if (held[0] != Capacity + TopDepth + 1 + extra) begin
      $error("%s: full stack holds %0d entries, expected %0d", name, held[0],
             Capacity + TopDepth + 1 + extra);
      errors++;
    end
    $display("%s: stack %0d of %0d, %0d entries held", name, ram_entries(0), Capacity, held[0]);
  endtask

  // ==========================================================================
  // Array counts set one push at a time
  // ==========================================================================

  task automatic push_one(int slot);
    slot1_pct = (slot == 1) ? 100 : 0;
    @(negedge clk);
    push_pct = 100;
    @(negedge clk);
    push_pct = 0;
    run(6);
  endtask

  // Pushes until the slot's array holds the given words and its top buffer
  // the given entries. Pops and continuations stay off.
  task automatic fill_to(string name, int slot, int unsigned words, int unsigned top);
    int unsigned tries;
    set_traffic(0, 0, 0);
    run(10);
    tries = 0;
    while (!((u_dut.used_q[slot] == words) && (u_dut.top_count[slot] == top)) &&
           (tries < 2 * Capacity)) begin
      push_one(slot);
      tries++;
    end
    if ((u_dut.used_q[slot] != words) || (u_dut.top_count[slot] != top)) begin
      $error("%s: slot %0d reached %0d words and %0d top entries, wanted %0d and %0d", name,
             slot, u_dut.used_q[slot], u_dut.top_count[slot], words, top);
      errors++;
    end
  endtask

  // Pushes of one slot until the array is full, then waits for a spill of a
  // slot in the wanted mask and for pushes to be taken again. A slot in the
  // never mask must not spill.
  task automatic fill_array(string name, int slot, logic [NumSlots-1:0] want,
                            logic [NumSlots-1:0] never);
    int unsigned start_spills[NumSlots];
    int unsigned waited;
    logic        full_seen;
    logic        spilled;
    for (int s = 0; s < NumSlots; s++) start_spills[s] = spills[s];
    full_seen = 1'b0;
    waited = 0;
    while (!full_seen && (waited < Capacity)) begin
      push_one(slot);
      full_seen = (int'(u_dut.used_q[0]) + int'(u_dut.used_q[1]) == Capacity / 2) ||
          (spills[0] != start_spills[0]) || (spills[1] != start_spills[1]);
      waited++;
    end
    if (!full_seen) begin
      $error("%s: the array never filled (%0d and %0d words)", name, u_dut.used_q[0],
             u_dut.used_q[1]);
      errors++;
    end

    spilled = 1'b0;
    waited = 0;
    while (!spilled && (waited < 4000)) begin
      @(posedge clk);
      waited++;
      for (int s = 0; s < NumSlots; s++) begin
        if (want[s] && (spills[s] != start_spills[s])) spilled = 1'b1;
      end
    end
    if (!spilled) begin
      $error("%s: no spill from a full array (%0d and %0d words)", name, u_dut.used_q[0],
             u_dut.used_q[1]);
      errors++;
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (never[s] && (spills[s] != start_spills[s])) begin
        $error("%s: slot %0d spilled below the split mark (%0d words)", name, s, u_dut.used_q[s]);
        errors++;
      end
    end

    slot1_pct = (slot == 1) ? 100 : 0;
    @(negedge clk);
    push_pct = 100;
    waited = 0;
    while (!push_ready && (waited < 4000)) begin
      @(posedge clk);
      waited++;
    end
    if (!push_ready) begin
      $error("%s: pushes held for %0d cycles after the array filled", name, waited);
      errors++;
    end
    $display("%s: spills %0d and %0d, %0d and %0d words", name, spills[0] - start_spills[0],
             spills[1] - start_spills[1], u_dut.used_q[0], u_dut.used_q[1]);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog expired");
    end
  end

  initial begin
    cycle               = 0;
    errors              = 0;
    pushes              = 0;
    pops                = 0;
    spills              = '{0, 0};
    overflows           = '{0, 0};
    pops_slot           = '{0, 0};
    fills               = 0;
    max_fills_out       = 0;
    spill_while_fill    = 0;
    stalled_spills      = 0;
    max_used_sum        = 0;
    fill_split_changes  = 0;
    faults_seen         = 0;
    ctx                 = '0;
    ctx[0].spill_base   = SpillBase0;
    ctx[0].spill_blocks = 16'd64;
    ctx[1].spill_base   = SpillBase1;
    ctx[1].spill_blocks = 16'd64;
    job_load            = '0;
    job_abort           = '0;
    split               = 1'b0;
    slot1_pct           = 0;
    poison_slot1_pct    = 0;
    rd_ready_pct        = 80;
    wr_ready_pct        = 80;
    lat_min             = 130;
    lat_max             = 250;
    set_traffic(0, 0, 0);
    clear_scoreboard(0);
    clear_scoreboard(1);
    rst_n = 1'b0;
    run(5);

    // ---- release 1.0 cases, a lone job in slot 0

    // access in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b1;
    set_traffic(100, 0, 0);
    @(negedge clk);
    set_traffic(0, 0, 0);
    run(10);
    drain(1000);

    // spill and fill before the first load
    set_traffic(100, 100, 0);
    run(600);
    set_traffic(0, 0, 100);
    drain(50_000);
    if (spills[0] == 0 || fills == 0) begin
      $error("no spill and fill before the first load (spills %0d fills %0d)", spills[0], fills);
      errors++;
    end

    // mixed traffic with spills and fills
    load_job(0, 64);
    for (int round = 0; round < 6; round++) begin
      set_traffic(90, 40, 20);
      run(600);
      set_traffic(40, 10, 70);
      run(800);
      set_traffic(60, 30, 60);
      run(600);
    end
    drain(50_000);
    $display("mixed: pushes %0d pops %0d spills %0d max fills %0d", pushes, pops, spills[0],
             max_fills_out);
    if (spills[0] == 0) begin
      $error("no spill exercised");
      errors++;
    end

    // pushes past the high watermark while fills are outstanding
    load_job(0, 64);
    lat_min = 300;
    lat_max = 500;
    for (int round = 0; round < 8; round++) begin
      int unsigned waited;
      set_traffic(100, 100, 0);
      run(400);
      set_traffic(0, 0, 100);
      waited = 0;
      while (!(rd_req_valid && rd_req_ready) && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      set_traffic(100, 100, 0);
      run(600);
    end
    if (stalled_spills == 0) begin
      $error("no spill waited behind a fill");
      errors++;
    end
    drain(50_000);
    lat_min = 130;
    lat_max = 250;
    if (spill_while_fill != 0) begin
      $error("spill write raised while a fill of its slot was outstanding (%0d)", spill_while_fill);
      errors++;
    end

    // spill area full
    load_job(0, 2);
    overflows[0] = 0;
    set_traffic(100, 100, 0);
    run(1500);
    if (overflows[0] != 1) begin
      $error("expected one overflow pulse, saw %0d", overflows[0]);
      errors++;
    end
    if (held[0] != Capacity + TopDepth + 1 + 16) begin
      $error("full stack holds %0d entries", held[0]);
      errors++;
    end
    set_traffic(0, 0, 100);
    run(100);
    set_traffic(100, 100, 50);
    run(100);

    // exactly full with no spill area
    load_job(0, 0);
    overflows[0] = 0;
    set_traffic(100, 100, 0);
    run(1200);
    check_full("full, no spill", 0);
    if (overflows[0] != 1) begin
      $error("full, no spill: %0d overflow pulses", overflows[0]);
      errors++;
    end
    drain(5000);

    // exactly full with a spill waiting for the memory, which holds the
    // pair read from the RAM on top of a full stack
    load_job(0, 64);
    wr_ready_pct = 0;
    set_traffic(100, 100, 0);
    run(1200);
    if (!u_dut.spill_write_q || u_dut.blocks_q[0] != 0) begin
      $error("full, spill waiting: no spill write held (blocks %0d)", u_dut.blocks_q[0]);
      errors++;
    end
    check_full("full, spill waiting", 2);
    wr_ready_pct = 80;
    drain(50_000);

    // exactly full with fills outstanding, which reserve their blocks
    load_job(0, 64);
    set_traffic(100, 100, 0);
    run(800);
    set_traffic(0, 0, 0);
    run(200);
    lat_min = 3000;
    lat_max = 3000;
    set_traffic(0, 0, 100);
    while (!(rd_req_valid && rd_req_ready)) begin
      @(posedge clk);
    end
    set_traffic(100, 100, 0);
    run(600);
    if (fills_of(0) == 0) begin
      $error("full, fills outstanding: no fill outstanding");
      errors++;
    end
    check_full("full, fills outstanding", 8 * (int'(u_dut.blocks_q[0]) + fills_of(0
               )) - 2 * 4 * fills_of(0));
    lat_min = 130;
    lat_max = 250;
    drain(50_000);

    // abort while spill writes are in flight
    abort_job(0, 20);
    if (pop_valid || rd_req_valid || wr_req_valid || !push_ready || !cont_ready) begin
      $error("abort left the stack busy");
      errors++;
    end
    set_traffic(0, 0, 0);
    load_job(0, 64);
    run(20);
    if (pop_valid) begin
      $error("stack not empty after abort and load");
      errors++;
    end
    wr_ready_pct = 5;
    set_traffic(100, 100, 0);
    run(700);
    @(negedge clk);
    while (!wr_req_valid) begin
      @(negedge clk);
    end
    abort_job(0, 30);
    wr_ready_pct = 80;
    load_job(0, 64);
    set_traffic(70, 30, 50);
    run(2000);
    drain(50_000);

    // reset in mid-traffic
    set_traffic(90, 50, 30);
    run(900);
    @(negedge clk);
    rst_n = 1'b0;
    run(3);
    @(negedge clk);
    rst_n = 1'b1;
    clear_scoreboard(0);
    clear_scoreboard(1);
    memory.delete();
    set_traffic(0, 0, 0);
    load_job(0, 64);
    set_traffic(80, 30, 40);
    run(3000);
    drain(50_000);

    // ---- two slots

    // the two stacks meet: both grow with few pops and a slow memory
    load_job(0, 1024);
    load_job(1, 1024);
    overflows = '{0, 0};
    slot1_pct = 50;
    wr_ready_pct = 10;
    set_traffic(100, 100, 0);
    run(3000);
    if (max_used_sum != Capacity / 2) begin
      $error("the stacks never met (%0d words at most)", max_used_sum);
      errors++;
    end
    wr_ready_pct = 80;
    set_traffic(80, 40, 40);
    run(3000);
    drain(100_000);
    $display("meet: spills %0d and %0d, pops %0d and %0d", spills[0], spills[1], pops_slot[0],
             pops_slot[1]);

    // the watermark changes while fills are outstanding, random latency
    lat_min = 1;
    lat_max = 600;
    for (int round = 0; round < 12; round++) begin
      set_traffic(100, 100, 0);
      slot1_pct = $urandom_range(20, 80);
      run(500);
      set_traffic(10, 10, 90);
      repeat (10) begin
        run($urandom_range(20, 120));
        split = !split;
      end
      set_traffic(60, 30, 60);
      run(700);
    end
    split = 1'b1;
    drain(100_000);
    if (fill_split_changes == 0) begin
      $error("the watermark never changed with a fill outstanding");
      errors++;
    end
    $display("split: %0d watermark changes with fills outstanding", fill_split_changes);

    // while split, each stack spills down to its share once pushes pause,
    // since two pushes a cycle outrun the spill writes
    set_traffic(100, 100, 0);
    slot1_pct = 50;
    run(600);
    set_traffic(0, 0, 0);
    run(600);
    for (int s = 0; s < NumSlots; s++) begin
      if (2 * int'(u_dut.used_q[s]) >= int'(Cfg.StackSplitHighMark)) begin
        $error(
            "slot %0d holds %0d entries while split (blocks %0d, fills %b, engine %0d, settle %0d, active %0b, wanted %b %b)",
            s, 2 * int'(u_dut.used_q[s]), u_dut.blocks_q[s], u_dut.fills_out, u_dut.addr_slot_q,
            u_dut.settle_q, u_dut.spill_active, u_dut.spill_wanted, u_dut.fill_wanted);
        errors++;
      end
    end
    drain(100_000);
    split   = 1'b0;

    // abort of one slot while the other spills
    lat_min = 50;
    lat_max = 400;
    for (int round = 0; round < 4; round++) begin
      int victim;
      victim = round % 2;
      wr_ready_pct = 30;
      slot1_pct = 50;
      set_traffic(100, 100, 10);
      run(1500 + $urandom_range(0, 300));
      slot1_pct = (victim == 0) ? 100 : 0;
      abort_job(victim, $urandom_range(1, 40));
      load_job(victim, 1024);
      slot1_pct = 50;
      set_traffic(70, 40, 50);
      run(2000);
      wr_ready_pct = 80;
      drain(100_000);
    end

    // faulted fills of slot 1 while slot 0 runs, then its abort
    poison_slot1_pct = 100;
    slot1_pct = 50;
    set_traffic(100, 100, 0);
    run(1000);
    set_traffic(10, 10, 100);
    run(4000);
    if (faults_seen == 0) begin
      $error("no faulted fill seen");
      errors++;
    end
    if (!u_dut.broken_q[1]) begin
      $error("slot 1 not stopped by its faulted fill");
      errors++;
    end
    slot1_pct = 0;
    abort_job(1, 10);
    poison_slot1_pct = 0;
    load_job(1, 1024);
    slot1_pct = 50;
    set_traffic(70, 30, 50);
    run(3000);
    drain(100_000);

    // ---- both stacks near a full array at and around the split mark

    // Not split, slot 0 at 256 entries and slot 1 at 255, then slot 1
    // pushes. The full array lowers the mark to 240 and both stacks are
    // above it.
    split = 1'b0;
    wr_ready_pct = 80;
    fill_to("half and half", 0, Capacity / 4, 1);
    fill_to("half and half", 1, Capacity / 4 - 1, 1);
    fill_array("half and half", 1, 2'b11, 2'b00);
    drain(100_000);

    // slot 0 exactly at the split mark, slot 1 fills the array
    fill_to("at the mark", 0, Cfg.StackSplitHighMark / 2, 1);
    fill_array("at the mark", 1, 2'b11, 2'b00);
    drain(100_000);

    // slot 0 one word below the mark, so only slot 1 may spill
    fill_to("below the mark", 0, Cfg.StackSplitHighMark / 2 - 1, 1);
    fill_array("below the mark", 1, 2'b10, 2'b01);
    drain(100_000);

    // the same with the roles swapped, slot 0 filling the array
    fill_to("below the mark, slot 0 fills", 1, Cfg.StackSplitHighMark / 2 - 1, 1);
    fill_array("below the mark, slot 0 fills", 0, 2'b01, 2'b10);
    drain(100_000);

    // split, both stacks one word below the mark, then slot 0 reaches it
    split = 1'b1;
    fill_to("split at the mark", 0, Cfg.StackSplitHighMark / 2 - 1, 1);
    fill_to("split at the mark", 1, Cfg.StackSplitHighMark / 2 - 1, 1);
    begin
      int unsigned start_spills;
      int unsigned waited;
      start_spills = spills[0];
      waited = 0;
      while ((spills[0] == start_spills) && (waited < 64)) begin
        push_one(0);
        waited++;
      end
      if (spills[0] == start_spills) begin
        $error("split at the mark: slot 0 never spilled (%0d words)", u_dut.used_q[0]);
        errors++;
      end
      if (2 * int'(u_dut.used_q[1]) >= int'(Cfg.StackSplitHighMark)) begin
        $error("split at the mark: slot 1 at %0d words", u_dut.used_q[1]);
        errors++;
      end
      $display("split at the mark: slot 0 spilled after %0d pushes, %0d and %0d words", waited,
               u_dut.used_q[0], u_dut.used_q[1]);
    end
    drain(100_000);
    split = 1'b0;
    slot1_pct = 50;

    if (overflows[0] != 0 || overflows[1] != 0) begin
      $error("spill area overflow in the two-slot cases (%0d, %0d)", overflows[0], overflows[1]);
      errors++;
    end
    $display("pushes %0d pops %0d spills %0d and %0d, max fills outstanding %0d, faults %0d",
             pushes, pops, spills[0], spills[1], max_fills_out, faults_seen);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
