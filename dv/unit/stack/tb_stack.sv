// ============================================================================
// tb_stack.sv : mark stack unit testbench
// ============================================================================

module tb_stack;
  import sbg_pkg::*;

  localparam sbg_cfg_t Cfg = SbgDefaultCfg;
  localparam int unsigned Watchdog = 400_000;
  localparam addr_t SpillBase = 48'h0000_1234_5000;
  localparam int unsigned Capacity = Cfg.StackEntries;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic         clk;
  logic         rst_n;
  job_ctx_t     ctx;
  logic         job_load;
  logic         job_abort;
  logic         push_valid;
  stack_entry_t push_entry;
  logic         push_ready;
  logic         cont_valid;
  stack_entry_t cont_entry;
  logic         cont_ready;
  logic         pop_valid;
  stack_entry_t pop_entry;
  logic         pop_ready;
  logic         rd_req_valid;
  mem_rd_req_t  rd_req;
  logic         rd_req_ready;
  logic         rd_rsp_valid;
  mem_rd_rsp_t  rd_rsp;
  logic         rd_room;
  logic         wr_req_valid;
  mem_wr_req_t  wr_req;
  logic         wr_req_ready;
  logic         spill;
  logic         overflow;

  initial clk = 1'b0;
  always #5 clk = !clk;

  sbg_stack #(
      .Cfg     (Cfg),
      .rd_req_t(mem_rd_req_t),
      .rd_rsp_t(mem_rd_rsp_t),
      .wr_req_t(mem_wr_req_t)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ctx_i         (ctx),
      .job_load_i    (job_load),
      .job_abort_i   (job_abort),
      .push_valid_i  (push_valid),
      .push_entry_i  (push_entry),
      .push_ready_o  (push_ready),
      .cont_valid_i  (cont_valid),
      .cont_entry_i  (cont_entry),
      .cont_ready_o  (cont_ready),
      .pop_valid_o   (pop_valid),
      .pop_entry_o   (pop_entry),
      .pop_ready_i   (pop_ready),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_o      (rd_req),
      .rd_req_ready_i(rd_req_ready),
      .rd_rsp_valid_i(rd_rsp_valid),
      .rd_rsp_i      (rd_rsp),
      .rd_room_o     (rd_room),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_o      (wr_req),
      .wr_req_ready_i(wr_req_ready),
      .spill_o       (spill),
      .overflow_o    (overflow)
  );

  // ==========================================================================
  // Knobs
  // ==========================================================================

  int unsigned     push_pct;
  int unsigned     cont_pct;
  int unsigned     pop_pct;
  int unsigned     rd_ready_pct;
  int unsigned     wr_ready_pct;
  int unsigned     lat_min;
  int unsigned     lat_max;
  int unsigned     errors;
  longint unsigned cycle;

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  int              present          [stack_entry_t];
  int unsigned     held;
  int unsigned     pushes;
  int unsigned     pops;
  int unsigned     spills;
  int unsigned     overflows;
  int unsigned     fills_out;
  int unsigned     fills;
  int unsigned     max_fills_out;
  int unsigned     spill_while_fill;
  int unsigned     stalled_spills;

  function automatic stack_entry_t random_entry();
    stack_entry_t e;
    e = {$urandom(), $urandom()};
    // a few duplicates check that the multiset, not a set, is kept
    if ($urandom_range(0, 31) == 0) begin
      e = 64'h0123_4567_89ab_cdef;
    end
    return e;
  endfunction

  // the reserved field is popped as zero
  function automatic stack_entry_t as_popped(stack_entry_t e);
    e.reserved = '0;
    return e;
  endfunction

  task automatic clear_scoreboard();
    present.delete();
    held = 0;
  endtask

  // ==========================================================================
  // Push and pop drivers
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // a push waits at the first edge after reset
      push_valid <= 1'b1;
      cont_valid <= 1'b0;
      push_entry <= random_entry();
      cont_entry <= '0;
      pop_ready  <= 1'b0;
    end else begin
      if (push_valid && push_ready) begin
        if (!job_load && !job_abort) begin
          present[as_popped(push_entry)]++;
          held++;
          pushes++;
        end
      end
      if (cont_valid && cont_ready) begin
        if (!job_load && !job_abort) begin
          present[as_popped(cont_entry)]++;
          held++;
          pushes++;
        end
      end
      if (pop_valid && pop_ready) begin
        if (!present.exists(pop_entry) || present[pop_entry] == 0) begin
          $error("pop of an entry not held: %h", pop_entry);
          errors++;
        end else begin
          present[pop_entry]--;
          if (present[pop_entry] == 0) begin
            present.delete(pop_entry);
          end
          held--;
        end
        pops++;
      end

      if (!push_valid || push_ready || job_abort) begin
        push_valid <= ($urandom_range(0, 99) < push_pct);
        push_entry <= random_entry();
      end
      if (!cont_valid || cont_ready || job_abort) begin
        cont_valid <= ($urandom_range(0, 99) < cont_pct);
        cont_entry <= random_entry();
      end
      pop_ready <= ($urandom_range(0, 99) < pop_pct);
    end
  end

  // ==========================================================================
  // Spill memory
  // ==========================================================================

  typedef struct {
    client_id_t      id;
    addr_t           addr;
    longint unsigned due;
  } pending_t;

  logic       [2*DataWidth-1:0] memory   [addr_t];
  pending_t                     pending  [     $];
  logic                         rsp_busy;
  logic       [2*DataWidth-1:0] rsp_line;
  logic       [  DataWidth-1:0] rsp_high;
  client_id_t                   rsp_id;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      wr_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      rd_rsp       <= '0;
      rsp_busy     <= 1'b0;
      pending.delete();
      fills_out <= 0;
    end else if (job_abort || job_load) begin
      // no responses after an abort or a load
      rd_req_ready <= 1'b0;
      wr_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      rsp_busy     <= 1'b0;
      pending.delete();
      fills_out <= 0;
    end else begin
      rd_req_ready <= ($urandom_range(0, 99) < rd_ready_pct);
      wr_req_ready <= ($urandom_range(0, 99) < wr_ready_pct);

      // requests
      if (rd_req_valid && rd_req_ready) begin
        pending_t p;
        if (rd_req.rng != RngSpill || !rd_req.line || rd_req.addr[5:0] != 0 ||
            rd_req.addr < ctx.spill_base ||
            rd_req.addr >= ctx.spill_base + 64 * addr_t'(ctx.spill_blocks)) begin
          $error("bad fill request %p", rd_req);
          errors++;
        end
        p.id   = rd_req.id;
        p.addr = rd_req.addr;
        p.due  = cycle + longint'($urandom_range(lat_min, lat_max));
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
            line_addr < ctx.spill_base ||
            line_addr >= ctx.spill_base + 64 * addr_t'(ctx.spill_blocks)) begin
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
      if (wr_req_valid && fills_out != 0) begin
        spill_while_fill++;
      end

      // Responses come out of order across ids. A line starts only in a
      // cycle with room, as early as the cycle of the previous line's last
      // beat, and its two beats follow in the next two cycles.
      if (rd_rsp_valid && !rd_rsp.beat) begin
        rd_rsp_valid <= 1'b1;
        rd_rsp.data  <= rsp_high;
        rd_rsp.beat  <= 1'b1;
        rd_rsp.last  <= 1'b1;
      end else begin
        rd_rsp_valid <= 1'b0;
        if (rsp_busy && rd_room && $urandom_range(0, 3) != 0) begin
          rd_rsp_valid <= 1'b1;
          rd_rsp.data  <= rsp_line[DataWidth-1:0];
          rd_rsp.id    <= rsp_id;
          rd_rsp.beat  <= 1'b0;
          rd_rsp.last  <= 1'b0;
          rsp_high     <= rsp_line[DataWidth+:DataWidth];
          rsp_busy     <= 1'b0;
        end else if (!rsp_busy && pending.size() != 0) begin
          int pick;
          pick = $urandom_range(0, pending.size() - 1);
          if (pending[pick].due <= cycle) begin
            rsp_busy <= 1'b1;
            rsp_id   <= pending[pick].id;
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

  always @(posedge clk) begin
    if (max_fills_out < fills_out) begin
      max_fills_out <= fills_out;
    end
    if (spill) begin
      spills++;
    end
    if (rd_req_valid && rd_req_ready) begin
      fills++;
    end
    if (overflow) begin
      overflows++;
    end
    // high watermark reached while a fill is outstanding
    if (u_dut.ram_used >= Cfg.StackHighMark && u_dut.fills_q != 0) begin
      stalled_spills++;
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================

  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic load_job(int unsigned blocks);
    @(negedge clk);
    ctx              = '0;
    ctx.spill_base   = SpillBase;
    ctx.spill_blocks = 16'(blocks);
    job_load         = 1'b1;
    @(negedge clk);
    job_load = 1'b0;
    clear_scoreboard();
    memory.delete();
  endtask

  task automatic drain(int unsigned limit);
    int unsigned waited;
    push_pct = 0;
    cont_pct = 0;
    pop_pct  = 100;
    waited   = 0;
    while (held != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    run(50);
    if (held != 0 || pop_valid) begin
      $error("drain left %0d entries (pop_valid %0b)", held, pop_valid);
      errors++;
    end
    if (present.size() != 0) begin
      $error("scoreboard holds %0d distinct entries after drain", present.size());
      errors++;
    end
  endtask

  task automatic set_traffic(int unsigned push, int unsigned cont, int unsigned pop);
    push_pct = push;
    cont_pct = cont;
    pop_pct  = pop;
  endtask

  // Pushes must stop only once the deque is full, and the top buffer and pop
  // register are full behind it.
  task automatic check_full(string name, int unsigned extra);
    int unsigned pushes_at_full;
    pushes_at_full = pushes;
    run(200);
    if (pushes != pushes_at_full || push_ready || cont_ready) begin
      $error("%s: pushes not held at full (%0d taken)", name, pushes - pushes_at_full);
      errors++;
    end
    if (u_dut.ram_used != Capacity) begin
      $error("%s: deque stopped at %0d of %0d entries", name, u_dut.ram_used, Capacity);
      errors++;
    end
    if (held != Capacity + 8 + 1 + extra) begin
      $error("%s: full stack holds %0d entries, expected %0d", name, held,
             Capacity + 8 + 1 + extra);
      errors++;
    end
    $display("%s: deque %0d of %0d, %0d entries held", name, u_dut.ram_used, Capacity, held);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog expired");
    end
  end

  initial begin
    cycle            = 0;
    errors           = 0;
    pushes           = 0;
    pops             = 0;
    spills           = 0;
    fills            = 0;
    overflows        = 0;
    max_fills_out    = 0;
    spill_while_fill = 0;
    stalled_spills   = 0;
    ctx              = '0;
    ctx.spill_base   = SpillBase;
    ctx.spill_blocks = 16'd64;
    job_load         = 1'b0;
    job_abort        = 1'b0;
    rd_ready_pct     = 80;
    wr_ready_pct     = 80;
    lat_min          = 130;
    lat_max          = 250;
    set_traffic(0, 0, 0);
    clear_scoreboard();
    rst_n = 1'b0;
    run(5);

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
    if (spills == 0 || fills == 0) begin
      $error("no spill and fill before the first load (spills %0d fills %0d)", spills, fills);
      errors++;
    end

    // mixed traffic with spills and fills
    load_job(64);
    for (int round = 0; round < 6; round++) begin
      set_traffic(90, 40, 20);
      run(600);
      set_traffic(40, 10, 70);
      run(800);
      set_traffic(60, 30, 60);
      run(600);
    end
    drain(50_000);
    $display("mixed: pushes %0d pops %0d spills %0d max fills %0d", pushes, pops, spills,
             max_fills_out);
    if (spills == 0) begin
      $error("no spill exercised");
      errors++;
    end

    // pushes past the high watermark while fills are outstanding
    load_job(64);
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
      $error("spill write raised while a fill was outstanding (%0d cycles)", spill_while_fill);
      errors++;
    end

    // spill area full
    load_job(2);
    overflows = 0;
    set_traffic(100, 100, 0);
    run(1500);
    if (overflows != 1) begin
      $error("expected one overflow pulse, saw %0d", overflows);
      errors++;
    end
    if (held != Capacity + 8 + 1 + 16) begin
      $error("full stack holds %0d entries", held);
      errors++;
    end
    set_traffic(0, 0, 100);
    run(100);
    set_traffic(100, 100, 50);
    run(100);

    // exactly full with no spill area
    load_job(0);
    overflows = 0;
    set_traffic(100, 100, 0);
    run(1200);
    check_full("full, no spill", 0);
    if (u_dut.ram_count != Capacity || overflows != 1) begin
      $error("full, no spill: deque count %0d, %0d overflow pulses", u_dut.ram_count, overflows);
      errors++;
    end
    drain(5000);

    // exactly full with a spill waiting for the memory, which holds the
    // pair read from the RAM on top of a full deque
    load_job(64);
    wr_ready_pct = 0;
    set_traffic(100, 100, 0);
    run(1200);
    if (!u_dut.spill_write_q || u_dut.blocks_q != 0) begin
      $error("full, spill waiting: no spill write held (blocks %0d)", u_dut.blocks_q);
      errors++;
    end
    check_full("full, spill waiting", 2);
    wr_ready_pct = 80;
    drain(50_000);

    // exactly full with fills outstanding, which reserve their blocks
    load_job(64);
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
    if (u_dut.fills_q == 0 || u_dut.ram_count == Capacity) begin
      $error("full, fills outstanding: %0d fills, deque count %0d", u_dut.fills_q, u_dut.ram_count);
      errors++;
    end
    check_full("full, fills outstanding", 8 * u_dut.blocks_q);
    lat_min = 130;
    lat_max = 250;
    drain(50_000);

    // abort while spill writes are in flight
    @(negedge clk);
    job_abort = 1'b1;
    run(20);
    if (pop_valid || rd_req_valid || wr_req_valid || !push_ready || !cont_ready || rd_room) begin
      $error("abort left the stack busy");
      errors++;
    end
    @(negedge clk);
    job_abort = 1'b0;
    set_traffic(0, 0, 0);
    load_job(64);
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
    job_abort = 1'b1;
    run(30);
    @(negedge clk);
    job_abort = 1'b0;
    wr_ready_pct = 80;
    load_job(64);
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
    clear_scoreboard();
    memory.delete();
    set_traffic(0, 0, 0);
    load_job(64);
    set_traffic(80, 30, 40);
    run(3000);
    drain(50_000);

    $display("pushes %0d pops %0d spills %0d max fills outstanding %0d", pushes, pops, spills,
             max_fills_out);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
