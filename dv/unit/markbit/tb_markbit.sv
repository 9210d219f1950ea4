// ============================================================================
// tb_markbit.sv : mark-bit unit testbench
// ============================================================================

module tb_markbit;
  import sbg_pkg::*;

  localparam sbg_cfg_t Cfg = SbgDefaultCfg;
  localparam longint unsigned Watchdog = 2_000_000;
  localparam int unsigned LineBits = 512;
  localparam int unsigned LineWidth = GranuleWidth - 9;
  localparam int unsigned Sets = Cfg.BitmapSets;
  localparam int unsigned HotSets = 3;
  localparam int unsigned LinesPerSet = 9;
  localparam int unsigned History = 4;
  localparam int unsigned DrainLimit = 20_000;
  localparam int unsigned StreamLength = 32;
  localparam int unsigned StreamSets = 4;
  localparam int unsigned StreamFirstSet = 8;
  localparam int unsigned AnswerLimit = 8;

  typedef logic [LineWidth-1:0] line_t;
  typedef logic [LineBits-1:0] line_data_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic         clk;
  logic         rst_n;
  job_ctx_t     ctx;
  logic         job_load;
  logic         job_abort;
  logic         flush;
  logic         flush_done;
  logic         ring_valid;
  granule_t     ring_granule;
  logic         ring_ready;
  logic         local_valid;
  granule_t     local_granule;
  logic         local_ready;
  logic         clear_valid;
  granule_t     clear_granule;
  logic         clear_ready;
  logic         push_valid;
  stack_entry_t push_entry;
  logic         push_ready;
  logic         rd_req_valid;
  mem_rd_req_t  rd_req;
  logic         rd_req_ready;
  logic         rd_rsp_valid;
  mem_rd_rsp_t  rd_rsp;
  logic         rd_room;
  logic         wr_req_valid;
  mem_wr_req_t  wr_req;
  logic         wr_req_ready;
  work_delta_t  work_dec;
  logic         obs_mark;

  // the release 1.0 cases run in slot 0, with slot 1 idle
  job_ctx_t     [NumSlots-1:0] ctx_slots;
  logic         [NumSlots-1:0] flush_done_slots;
  logic         [NumSlots-1:0] wb_idle;
  logic         [NumSlots-1:0] mshr_idle;
  work_delta_t  [NumSlots-1:0] work_dec_slots;
  logic         [NumSlots-1:0] obs_mark_slots;
  addr_t                       rd_fault_addr;

  assign ctx_slots  = {job_ctx_t'('0), ctx};
  assign flush_done = flush_done_slots[0];
  assign work_dec   = work_dec_slots[0];
  assign obs_mark   = obs_mark_slots[0];

  initial clk = 1'b0;
  always #5 clk = !clk;

  sbg_markbit #(
      .Cfg     (Cfg),
      .rd_req_t(mem_rd_req_t),
      .rd_rsp_t(mem_rd_rsp_t),
      .wr_req_t(mem_wr_req_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctx_i          (ctx_slots),
      .job_load_i     ({1'b0, job_load}),
      .job_abort_i    ({1'b0, job_abort}),
      .flush_i        ({1'b0, flush}),
      .flush_done_o   (flush_done_slots),
      .split_i        (1'b0),
      .ring_valid_i   (ring_valid),
      .ring_slot_i    (slot_t'(0)),
      .ring_granule_i (ring_granule),
      .ring_ready_o   (ring_ready),
      .local_valid_i  (local_valid),
      .local_slot_i   (slot_t'(0)),
      .local_granule_i(local_granule),
      .local_ready_o  (local_ready),
      .clear_valid_i  (clear_valid),
      .clear_slot_i   (slot_t'(0)),
      .clear_granule_i(clear_granule),
      .clear_ready_o  (clear_ready),
      .push_valid_o   (push_valid),
      .push_entry_o   (push_entry),
      .push_ready_i   (push_ready),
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
      .wb_idle_o      (wb_idle),
      .mshr_idle_o    (mshr_idle),
      .work_dec_o     (work_dec_slots),
      .obs_mark_o     (obs_mark_slots)
  );

  // ==========================================================================
  // Knobs, counters and scoreboard
  // ==========================================================================

  int unsigned     push_pct;
  int unsigned     rd_ready_pct;
  int unsigned     wr_ready_pct;
  int unsigned     lat_max;
  int unsigned     mark_pct;
  int unsigned     repeat_pct;
  int unsigned     errors;
  int unsigned     abort_wait;
  longint unsigned cycle;
  longint unsigned accepted;
  longint unsigned pushes;
  longint unsigned decs;
  longint unsigned obs_count;
  longint unsigned remarks;
  longint unsigned line_reads;
  longint unsigned line_writes;
  longint unsigned yield_lines;
  longint unsigned victim_lines;
  int unsigned     marks_left;
  bit              traffic_on;
  bit              clear_burst;

  // memory image of the current job's bitmap, by line
  line_data_t      mem_img      [   line_t];
  // the image as the host left it, for the first expectation of a granule
  line_data_t      host_img     [   line_t];
  // expected mark of each touched granule, and granules reported since load
  bit              expect_bit   [granule_t];
  bit              reported     [granule_t];
  bit              was_cleared  [granule_t];
  granule_t        clear_list   [        $];
  granule_t        remark_list  [        $];
  granule_t        ring_list    [        $];
  granule_t        history      [  History];

  function automatic line_t line_of(granule_t g);
    return g[GranuleWidth-1:9];
  endfunction

  function automatic line_data_t mem_line(line_t line);
    if (!mem_img.exists(line)) mem_img[line] = '0;
    return mem_img[line];
  endfunction

  function automatic bit mem_bit(granule_t g);
    line_data_t d;
    d = mem_line(line_of(g));
    return d[g[8:0]];
  endfunction

  function automatic bit expected(granule_t g);
    if (!expect_bit.exists(g)) begin
      expect_bit[g] = host_img.exists(line_of(g)) ? host_img[line_of(g)][g[8:0]] : 1'b0;
    end
    return expect_bit[g];
  endfunction

  // Line bits 8:7 name the owner and stay zero, as on one instance, so the
  // line number k of a set goes to bits 6:5 and from bit 9 up.
  function automatic line_t line_at(int unsigned set, int unsigned k);
    return line_t'((1 << 14) + set + Sets * (k % 4) + 512 * (k / 4));
  endfunction

  // lines of a few sets, many lines each, so ways are evicted all the time
  function automatic granule_t pick_granule();
    line_t line;
    logic [8:0] bit_index;
    int unsigned r;
    r = $urandom_range(0, 99);
    if (r < repeat_pct) begin
      return history[$urandom_range(0, History-1)];
    end
    line = line_at($urandom_range(0, HotSets - 1), $urandom_range(0, LinesPerSet - 1));
    case ($urandom_range(
        0, 3
    ))
      0: bit_index = 9'($urandom_range(0, 3));
      1: bit_index = 9'(256 + $urandom_range(0, 3));
      2: bit_index = 9'($urandom_range(0, 511));
      default: bit_index = 9'(255 + $urandom_range(0, 2));
    endcase
    return {line, bit_index};
  endfunction

  function automatic void remember(granule_t g);
    for (int i = History - 1; i > 0; i--) history[i] = history[i-1];
    history[0] = g;
  endfunction

  // ==========================================================================
  // Request drivers
  // ==========================================================================

  // the ring and the filter draw from one budget, the scanner sends clears
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_valid    <= 1'b1;
      ring_granule  <= {line_t'(1 << 14), 9'd7};
      local_valid   <= 1'b0;
      local_granule <= '0;
      clear_valid   <= 1'b0;
      clear_granule <= '0;
    end else if (job_abort || job_load) begin
      if (job_load) begin
        ring_valid  <= 1'b0;
        local_valid <= 1'b0;
        clear_valid <= 1'b0;
      end
    end else begin
      if (ring_valid && ring_ready) accepted++;
      if (local_valid && local_ready) accepted++;
      if (clear_valid && clear_ready) accepted++;

      if (!ring_valid || ring_ready) begin
        ring_valid <= 1'b0;
        if (ring_list.size() != 0) begin
          ring_valid   <= 1'b1;
          ring_granule <= ring_list.pop_front();
        end else if (traffic_on && marks_left != 0 && $urandom_range(0, 99) < mark_pct) begin
          granule_t g;
          g = pick_granule();
          remember(g);
          ring_valid   <= 1'b1;
          ring_granule <= g;
          marks_left--;
        end
      end
      if (!local_valid || local_ready) begin
        local_valid <= 1'b0;
        if (remark_list.size() != 0) begin
          local_valid   <= 1'b1;
          local_granule <= remark_list.pop_front();
        end else if (traffic_on && marks_left != 0 && $urandom_range(0, 99) < mark_pct) begin
          granule_t g;
          g = pick_granule();
          remember(g);
          local_valid   <= 1'b1;
          local_granule <= g;
          marks_left--;
        end
      end
      if (!clear_valid || clear_ready) begin
        clear_valid <= 1'b0;
        if (clear_list.size() != 0 && (clear_burst || $urandom_range(0, 3) == 0)) begin
          clear_valid   <= 1'b1;
          clear_granule <= clear_list.pop_front();
        end
      end
    end
  end

  // ==========================================================================
  // Stack, counts and checks on every report
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) push_ready <= ($urandom_range(0, 99) < push_pct);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cycle > Watchdog) $fatal(1, "watchdog expired at cycle %0d", cycle);
      if (!job_abort && !job_load) begin
        decs += longint'(work_dec);
        obs_count += obs_mark;
      end
      if (push_valid && push_ready && !job_abort && !job_load) begin
        granule_t g;
        g = push_entry.granule;
        pushes++;
        if (push_entry.kind != EntryObject || push_entry.chunk != '0) begin
          $error("push of a non-object entry %p", push_entry);
          errors++;
        end
        if (expected(g)) begin
          $error("granule %h reported newly set but it was already set", g);
          errors++;
        end
        if (reported.exists(g) && !was_cleared.exists(g)) begin
          $error("granule %h reported twice", g);
          errors++;
        end
        if (was_cleared.exists(g)) remarks++;
        expect_bit[g] = 1'b1;
        reported[g]   = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Memory: reads with random latency, line writes
  // ==========================================================================

  typedef struct {
    client_id_t      id;
    line_t           line;
    longint unsigned due;
  } read_t;

  typedef struct {
    line_t           line;
    line_data_t      data;
    longint unsigned due;
  } write_t;

  read_t      reads      [$];
  write_t     writes     [$];
  bit         rsp_second;
  line_data_t rsp_data;

  function automatic line_t check_addr(addr_t addr, mem_range_e rng, logic line);
    if (rng != RngBitmap || !line || addr[5:0] != '0 || addr < ctx.bitmap_base) begin
      $error("bad bitmap access %h range %0d line %0b", addr, rng, line);
      errors++;
    end
    return line_t'((addr - ctx.bitmap_base) >> 6);
  endfunction

  function automatic bit write_pending(line_t line);
    foreach (writes[i]) if (writes[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  // lines that arrive on room that held back a read in stage 2
  logic room_yield_q;

  always @(posedge clk) begin
    room_yield_q <= u_dut.room_yield;
    if (rst_n && rd_rsp_valid && !rd_rsp.beat && room_yield_q) yield_lines++;
  end

  // Lines that arrive while a victim still has words to read in stage 2.
  // The kind is compared by value because the enum is local to the unit.
  localparam logic [2:0] VictimKind = 3'd3;

  always @(posedge clk) begin
    if (rst_n && rd_rsp_valid && !rd_rsp.beat && u_dut.s2_valid_q &&
        (3'(u_dut.s2_op_q.kind) == VictimKind)) begin
      victim_lines++;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      wr_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      rd_rsp       <= '0;
      rsp_second = 1'b0;
      reads.delete();
      writes.delete();
    end else begin
      // writes land after a delay
      for (int i = writes.size() - 1; i >= 0; i--) begin
        if (writes[i].due <= cycle) begin
          mem_img[writes[i].line] = writes[i].data;
          writes.delete(i);
        end
      end

      if (job_abort && wr_req_valid) begin
        $error("write-back during an abort");
        errors++;
      end
      if (wr_req_valid && wr_req_ready) begin
        write_t w;
        line_writes++;
        w.line = check_addr(wr_req.addr, wr_req.rng, wr_req.line);
        w.data = wr_req.data;
        w.due  = cycle + longint'($urandom_range(1, 30));
        if (wr_req.strb != '1) begin
          $error("partial bitmap write");
          errors++;
        end
        writes.push_back(w);
      end
      wr_req_ready <= ($urandom_range(0, 99) < wr_ready_pct);

      if (rd_req_valid && rd_req_ready) begin
        read_t r;
        line_reads++;
        r.id   = rd_req.id;
        r.line = check_addr(rd_req.addr, rd_req.rng, rd_req.line);
        r.due  = cycle + longint'($urandom_range(1, lat_max));
        reads.push_back(r);
      end
      rd_req_ready <= ($urandom_range(0, 99) < rd_ready_pct);

      // both beats of a line, back to back, in any order across lines, a
      // line started only in a cycle with room
      // Reads of an aborting slot are answered without waiting for room, as
      // the memory unit does.
      if (job_load) begin
        rd_rsp_valid <= 1'b0;
        rsp_second = 1'b0;
        reads.delete();
      end else if (rsp_second) begin
        rd_rsp_valid <= 1'b1;
        rd_rsp.data  <= rsp_data[511:256];
        rd_rsp.beat  <= 1'b1;
        rd_rsp.last  <= 1'b1;
        rsp_second = 1'b0;
      end else begin
        int pick;
        pick = -1;
        rd_rsp_valid <= 1'b0;
        foreach (reads[i]) begin
          if (pick < 0 && (rd_room || job_abort) && reads[i].due <= cycle && !write_pending(
                  reads[i].line
              ) && $urandom_range(
                  0, 2
              ) != 0) begin
            pick = i;
          end
        end
        if (pick >= 0) begin
          rsp_data = mem_line(reads[pick].line);
          rd_rsp_valid  <= 1'b1;
          rd_rsp.id     <= reads[pick].id;
          rd_rsp.data   <= rsp_data[255:0];
          rd_rsp.beat   <= 1'b0;
          rd_rsp.last   <= 1'b0;
          rd_rsp.err    <= 1'b0;
          rd_rsp.poison <= 1'b0;
          rsp_second = 1'b1;
          reads.delete(pick);
        end
      end
    end
  end

  // ==========================================================================
  // Job sequences
  // ==========================================================================

  int unsigned job_index;

  task automatic new_job(bit keep_bitmap);
    @(negedge clk);
    if (!keep_bitmap) job_index++;
    ctx = '0;
    ctx.tag = job_tag_t'(job_index);
    ctx.bitmap_base = 48'h0000_4000_0000 + addr_t'(job_index) * 48'h0100_0000;
    mem_img.delete();
    host_img.delete();
    expect_bit.delete();
    reported.delete();
    was_cleared.delete();
    clear_list.delete();
    remark_list.delete();
    ring_list.delete();
    // a few lines start with marks left by the host
    for (int i = 0; i < 6; i++) begin
      line_t line;
      line = line_t'($urandom_range(0, HotSets - 1) + Sets * $urandom_range(0, LinesPerSet - 1));
      line = line + line_t'(1 << 14);
      begin
        logic [31:0] low;
        low = $urandom() & 32'h0101_0101;
        mem_img[line] = {$urandom(), $urandom(), 416'd0, low};
      end
    end
    host_img = mem_img;
    job_load = 1'b1;
    @(negedge clk);
    job_load = 1'b0;
    accepted = 0;
    pushes = 0;
    decs = 0;
    obs_count = 0;
  endtask

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while ((marks_left != 0 || ring_valid || local_valid || clear_valid || clear_list.size() != 0 ||
            remark_list.size() != 0 || ring_list.size() != 0 ||
            accepted != pushes + decs) && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
    if (accepted != pushes + decs || obs_count != pushes) begin
      $error("accepted %0d, pushed %0d, already set or cleared %0d, observed %0d", accepted,
             pushes, decs, obs_count);
      errors++;
    end
  endtask

  task automatic run_marks(int unsigned count);
    marks_left = count;
    traffic_on = 1'b1;
    drain();
    traffic_on = 1'b0;
  endtask

  // clear some reported granules, then mark everything again
  task automatic clear_phase();
    foreach (reported[g]) begin
      if ($urandom_range(0, 2) == 0 && expect_bit[g]) clear_list.push_back(g);
    end
    foreach (clear_list[i]) begin
      expect_bit[clear_list[i]]  = 1'b0;
      was_cleared[clear_list[i]] = 1'b1;
    end
    drain();
  endtask

  task automatic flush_and_check();
    int unsigned waited;
    int unsigned bad;
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush  = 1'b0;
    waited = 0;
    while (!flush_done && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    if (!flush_done) begin
      $error("flush did not finish");
      errors++;
    end
    waited = 0;
    while (writes.size() != 0 && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    if (writes.size() != 0) begin
      $error("%0d writes still open after the flush", writes.size());
      errors++;
    end
    bad = 0;
    foreach (expect_bit[g]) begin
      if (mem_bit(g) != expect_bit[g]) begin
        if (bad < 8) $error("granule %h in memory %0b, expected %0b", g, mem_bit(g), expect_bit[g]);
        bad++;
      end
    end
    errors += bad;
    $display("job %0d at cycle %0d: %0d requests, %0d newly set, %0d remarked, %0d checked",
             job_index, cycle, accepted, pushes, remarks, expect_bit.size());
    $display("  %0d line reads, %0d line writes so far", line_reads, line_writes);
  endtask

  function automatic granule_t hot(int unsigned set, int unsigned k, int unsigned bit_index);
    return {line_at(set, k), 9'(bit_index)};
  endfunction

  // the cases found by the pipeline model, one after another
  task automatic directed_cases();
    // two requests for one granule of a missing line in one cycle
    ring_list.push_back(hot(0, 0, 5));
    remark_list.push_back(hot(0, 0, 5));
    drain();
    // two misses to one line in consecutive cycles
    ring_list.push_back(hot(1, 0, 9));
    ring_list.push_back(hot(1, 0, 300));
    ring_list.push_back(hot(1, 0, 9));
    drain();
    // A, B, A on a line that hits, B in the same word
    ring_list.push_back(hot(0, 0, 6));
    ring_list.push_back(hot(0, 0, 7));
    ring_list.push_back(hot(0, 0, 6));
    ring_list.push_back(hot(0, 0, 8));
    remark_list.push_back(hot(0, 0, 8));
    drain();
    // fill all ways of set 2 with dirty lines, then hit each while misses
    // to new lines of the set evict them
    for (int k = 0; k < 4; k++) ring_list.push_back(hot(2, k, 10 + k));
    drain();
    for (int round = 0; round < 3; round++) begin
      for (int k = 0; k < 4; k++) begin
        ring_list.push_back(hot(2, 4 + k + 4 * round, 20));
        ring_list.push_back(hot(2, k + 4 * round, 21 + round));
        remark_list.push_back(hot(2, k + 4 * round, 40 + round));
      end
    end
    drain();
    // a clean victim with a hit in flight: read-only hits, then a miss
    for (int k = 0; k < 4; k++) ring_list.push_back(hot(2, 20 + k, 0));
    drain();
    // dirty victims behind an open read, so a line arrives while a victim
    // still has words in the way that its own line will take
    for (int k = 0; k < 4; k++) ring_list.push_back(hot(5, k, 30 + k));
    drain();
    for (int k = 4; k < 12; k++) ring_list.push_back(hot(5, k, 30 + k));
    drain();
    flush_and_check();
  endtask

  // Clears of clear bits on resident lines write nothing, and room can hold
  // stage 2 only while a read is open, so they must be taken one per cycle.
  task automatic clear_stream();
    granule_t        clears        [$];
    longint unsigned decs_before;
    longint unsigned pushes_before;
    int unsigned     taken;
    int unsigned     cycles;
    int unsigned     memory_busy;
    int unsigned     waited;

    // warm one line in each of four sets
    for (int k = 0; k < StreamSets; k++) ring_list.push_back(hot(StreamFirstSet + k, 0, 0));
    drain();
    repeat (4) @(negedge clk);
    if (reads.size() != 0 || rsp_second || rd_rsp_valid || rd_req_valid) begin
      $error("clear stream: a read is still open after the warm-up");
      errors++;
    end

    // clear bits never set, back to back
    for (int k = 0; k < StreamLength; k++) begin
      granule_t g;
      g = hot(StreamFirstSet + k % StreamSets, 0, 16 * k + 1);
      expect_bit[g] = 1'b0;
      clears.push_back(g);
    end
    decs_before   = decs;
    pushes_before = pushes;
    clear_list    = clears;
    clear_burst   = 1'b1;
    @(negedge clk);
    taken       = 0;
    cycles      = 0;
    memory_busy = 0;
    while (taken < StreamLength && cycles < 4 * StreamLength) begin
      if (clear_valid && clear_ready) taken++;
      if (rd_req_valid || rd_rsp_valid) memory_busy++;
      cycles++;
      @(negedge clk);
    end
    clear_burst = 1'b0;

    // answers leave stage 4 a few cycles after the last take
    waited = 0;
    while (decs - decs_before < StreamLength && waited < AnswerLimit) begin
      @(negedge clk);
      waited++;
    end
    $display("clear stream: %0d clears taken in %0d cycles, %0d answered", taken, cycles,
             decs - decs_before);
    if (memory_busy != 0) begin
      $error("clear stream: memory was used in %0d cycles with every line present", memory_busy);
      errors++;
    end
    if (taken != StreamLength || cycles != StreamLength) begin
      $error("clear stream: %0d of %0d clears taken in %0d cycles, expected one per cycle", taken,
             StreamLength, cycles);
      errors++;
    end
    if (decs - decs_before != StreamLength || pushes != pushes_before) begin
      $error("clear stream: %0d answered and %0d pushed of %0d, %0d cycles after the last take",
             decs - decs_before, pushes - pushes_before, StreamLength, waited);
      errors++;
    end
  endtask

  task automatic set_knobs(int unsigned push, int unsigned rd, int unsigned wr, int unsigned lat,
                           int unsigned mark, int unsigned rep);
    push_pct     = push;
    rd_ready_pct = rd;
    wr_ready_pct = wr;
    lat_max      = lat;
    mark_pct     = mark;
    repeat_pct   = rep;
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    errors          = 0;
    job_index       = 0;
    remarks         = 0;
    line_reads      = 0;
    line_writes     = 0;
    yield_lines     = 0;
    victim_lines    = 0;
    marks_left      = 0;
    traffic_on      = 1'b0;
    clear_burst     = 1'b0;
    ctx             = '0;
    ctx.bitmap_base = 48'h0000_4000_0000;
    job_load        = 1'b0;
    job_abort       = 1'b0;
    flush           = 1'b0;
    foreach (history[i]) history[i] = {line_t'(1 << 14), 9'd7};
    set_knobs(80, 80, 80, 40, 60, 30);
    mem_img.delete();

    // reset with a ring request already waiting
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    accepted = 0;
    pushes = 0;
    decs = 0;
    obs_count = 0;
    drain();
    flush_and_check();

    // ---- directed cases
    new_job(0);
    set_knobs(100, 100, 100, 4, 0, 0);
    directed_cases();
    $display("%0d lines arrived while a victim was in stage 2", victim_lines);
    if (victim_lines == 0) begin
      $error("no line arrived while a victim was in stage 2");
      errors++;
    end

    // ---- clears on hits with no read open, one per cycle
    new_job(0);
    set_knobs(100, 100, 100, 4, 0, 0);
    clear_stream();
    flush_and_check();

    // ---- random traffic, collisions and evictions
    set_knobs(80, 80, 80, 40, 60, 30);
    new_job(0);
    run_marks(3000);
    flush_and_check();

    // ---- A, B, A patterns, fast memory, stack held off
    new_job(0);
    set_knobs(20, 100, 100, 3, 100, 70);
    run_marks(3000);
    flush_and_check();

    // ---- slow memory and write backpressure
    new_job(0);
    set_knobs(90, 30, 10, 120, 50, 40);
    run_marks(2000);
    flush_and_check();

    // ---- clears, then marks of the cleared granules again
    new_job(0);
    set_knobs(70, 80, 60, 30, 70, 50);
    run_marks(2000);
    clear_phase();
    foreach (was_cleared[g]) remark_list.push_back(g);
    run_marks(1500);
    drain();
    flush_and_check();
    if (remarks == 0) begin
      $error("no cleared granule was marked again");
      errors++;
    end

    // ---- the same bitmap again after a completed job, cleared by the host
    new_job(1);
    run_marks(1500);
    flush_and_check();

    // ---- abort in mid-traffic, then a clean job
    new_job(0);
    set_knobs(60, 70, 50, 60, 80, 40);
    marks_left = 4000;
    traffic_on = 1'b1;
    repeat (1500) @(negedge clk);
    job_abort  = 1'b1;
    traffic_on = 1'b0;
    marks_left = 0;
    repeat (50) @(negedge clk);
    // the job unit's drain and its next fetch: every read answered, no
    // write-back held and every MSHR retired
    abort_wait = 0;
    while ((reads.size() != 0 || rsp_second || rd_rsp_valid || !wb_idle[0] || !mshr_idle[0]) &&
           abort_wait < DrainLimit) begin
      @(negedge clk);
      abort_wait++;
    end
    if (abort_wait == DrainLimit) begin
      $error("abort did not drain");
      errors++;
    end
    job_abort = 1'b0;
    new_job(0);
    run_marks(1500);
    flush_and_check();

    // ---- reset in mid-traffic, then a clean job
    new_job(0);
    marks_left = 4000;
    traffic_on = 1'b1;
    repeat (1200) @(negedge clk);
    rst_n = 1'b0;
    traffic_on = 1'b0;
    marks_left = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    new_job(0);
    set_knobs(80, 80, 80, 40, 60, 30);
    run_marks(1500);
    flush_and_check();

    $display("%0d lines arrived on room that held back a read", yield_lines);
    if (yield_lines == 0) begin
      $error("no line arrived on room that held back a read");
      errors++;
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
