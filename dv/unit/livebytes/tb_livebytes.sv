// ============================================================================
// tb_livebytes.sv : live-byte accumulator unit testbench
// ============================================================================

module tb_livebytes;
  import sbg_pkg::*;

  localparam sbg_cfg_t Cfg = SbgDefaultCfg;
  localparam longint unsigned Watchdog = 1_500_000;
  localparam addr_t LiveBase0 = 48'h0000_00ab_cd40;
  localparam addr_t LiveBase1 = 48'h0000_3f12_ffc0;
  localparam int unsigned Window = 24;
  localparam int unsigned PoolSize = 40;
  localparam longint unsigned CountMax = 64'hFFFF_FFFF;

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
  logic                       split;
  logic                       alloc_valid;
  slot_t                      alloc_slot;
  region_t                    alloc_region;
  logic                       alloc_ready;
  logic                       add_valid;
  slot_t                      add_slot;
  region_t                    add_region;
  logic        [        35:0] add_bytes;
  logic                       add_ok;
  logic                       add_ready;
  logic                       rd_req_valid;
  mem_rd_req_t                rd_req;
  logic                       rd_req_ready;
  logic                       rd_rsp_valid;
  mem_rd_rsp_t                rd_rsp;
  logic                       rd_room;
  addr_t                      rd_fault_addr;
  logic                       wr_req_valid;
  mem_wr_req_t                wr_req;
  logic                       wr_req_ready;
  logic        [NumSlots-1:0] wb_idle;
  logic                       stat_valid;
  slot_t                      stat_slot;
  logic        [        35:0] stat_bytes;
  work_delta_t [NumSlots-1:0] work_dec;

  initial clk = 1'b0;
  always #5 clk = !clk;

  sbg_livebytes #(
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
      .flush_i        (flush),
      .flush_done_o   (flush_done),
      .split_i        (split),
      .alloc_valid_i  (alloc_valid),
      .alloc_slot_i   (alloc_slot),
      .alloc_region_i (alloc_region),
      .alloc_ready_o  (alloc_ready),
      .add_valid_i    (add_valid),
      .add_slot_i     (add_slot),
      .add_region_i   (add_region),
      .add_bytes_i    (add_bytes),
      .add_ok_i       (add_ok),
      .add_ready_o    (add_ready),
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
      .stat_valid_o   (stat_valid),
      .stat_slot_o    (stat_slot),
      .stat_bytes_o   (stat_bytes),
      .work_dec_o     (work_dec)
  );

  // ==========================================================================
  // Knobs and counters
  // ==========================================================================

  int unsigned            rd_ready_pct;
  int unsigned            wr_ready_pct;
  int unsigned            lat_min;
  int unsigned            lat_max;
  int unsigned            big_pct;
  int unsigned            span;
  int unsigned            fault_pct;
  int unsigned            errors;
  longint unsigned        cycle;
  int unsigned            objects_left [NumSlots];
  longint unsigned        ok_adds      [NumSlots];
  longint unsigned        all_adds     [NumSlots];
  longint unsigned        decs         [NumSlots];
  longint unsigned        stat_count   [NumSlots];
  longint unsigned        stat_sum     [NumSlots];
  longint unsigned        byte_sum     [NumSlots];
  longint unsigned        wb_accepted  [NumSlots];
  region_t                pool         [PoolSize];

  // ==========================================================================
  // Region tables and expected counts, one of each per slot
  // ==========================================================================

  logic            [31:0] table_word   [NumSlots] [region_t];
  longint unsigned        expected     [NumSlots] [region_t];

  function automatic logic [31:0] table_read(int s, region_t r);
    if (!table_word[s].exists(r)) begin
      table_word[s][r] = $urandom();
    end
    return table_word[s][r];
  endfunction

  // expected value of a region, seeded with the table at first touch
  task automatic expect_add(int s, region_t r, longint unsigned bytes);
    longint unsigned sum;
    if (!expected[s].exists(r)) begin
      expected[s][r] = longint'(table_read(s, r));
    end
    sum = expected[s][r] + bytes;
    expected[s][r] = (sum > CountMax) ? CountMax : sum;
  endtask

  // ==========================================================================
  // Scanner model
  // ==========================================================================

  region_t allocated0[$];
  region_t allocated1[$];
  int unsigned in_window[NumSlots];

  function automatic region_t pick_region(int s);
    int unsigned offset;
    // slot 1 draws from the pool in the other order, so the slots share some
    // region numbers in their own tables
    offset = (s == 0) ? 0 : PoolSize / 2;
    if (span != 0) begin
      return pool[(offset+$urandom_range(0, span-1))%PoolSize];
    end
    if ($urandom_range(0, 3) == 0) begin
      return pool[$urandom_range(0, PoolSize-1)];
    end
    return pool[(offset+$urandom_range(0, 5))%PoolSize];
  endfunction

  function automatic int unsigned allocated_size(int s);
    return (s == 0) ? allocated0.size() : allocated1.size();
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // an allocation waits at the first edge after reset
      alloc_valid  <= 1'b1;
      alloc_slot   <= 1'b0;
      alloc_region <= pool[0];
      add_valid    <= 1'b0;
      add_slot     <= 1'b0;
      add_region   <= '0;
      add_bytes    <= '0;
      add_ok       <= 1'b0;
      allocated0.delete();
      allocated1.delete();
      in_window[0] <= 1;
      in_window[1] <= 0;
    end else begin
      int unsigned window_next[NumSlots];
      logic [NumSlots-1:0] clearing;
      clearing = job_abort | job_load;
      window_next = in_window;

      if (alloc_valid && alloc_ready && !clearing[alloc_slot]) begin
        if (alloc_slot == 0) allocated0.push_back(alloc_region);
        else allocated1.push_back(alloc_region);
      end
      if (add_valid && add_ready && !clearing[add_slot]) begin
        window_next[add_slot]--;
        all_adds[add_slot] <= all_adds[add_slot] + 1;
        if (add_ok) begin
          expect_add(add_slot, add_region, longint'(add_bytes));
          ok_adds[add_slot]  <= ok_adds[add_slot] + 1;
          byte_sum[add_slot] <= byte_sum[add_slot] + add_bytes;
        end
      end
      for (int s = 0; s < NumSlots; s++) begin
        if (clearing[s]) begin
          if (s == 0) allocated0.delete();
          else allocated1.delete();
          window_next[s] = 0;
        end
      end

      if (!alloc_valid || alloc_ready || clearing[alloc_slot]) begin
        int s;
        s = $urandom_range(0, NumSlots - 1);
        if (objects_left[s] == 0 || window_next[s] >= Window || clearing[s]) begin
          s = 1 - s;
        end
        if (objects_left[s] != 0 && window_next[s] < Window && !clearing[s] && $urandom_range(
                0, 3
            ) != 0) begin
          alloc_valid     <= 1'b1;
          alloc_slot      <= slot_t'(s);
          alloc_region    <= pick_region(s);
          objects_left[s] <= objects_left[s] - 1;
          window_next[s]++;
        end else begin
          alloc_valid <= 1'b0;
        end
      end

      if (!add_valid || add_ready || clearing[add_slot]) begin
        int s;
        s = $urandom_range(0, NumSlots - 1);
        if (allocated_size(s) == 0) begin
          s = 1 - s;
        end
        if (allocated_size(s) != 0 && $urandom_range(0, 2) != 0) begin
          int pick;
          pick = $urandom_range(0, allocated_size(s) - 1);
          add_valid <= 1'b1;
          add_slot  <= slot_t'(s);
          if (s == 0) begin
            add_region <= allocated0[pick];
            allocated0.delete(pick);
          end else begin
            add_region <= allocated1[pick];
            allocated1.delete(pick);
          end
          add_ok <= ($urandom_range(0, 9) != 0);
          if ($urandom_range(0, 99) < big_pct) begin
            add_bytes <= 36'h0_8000_0000 + 36'(16 * $urandom_range(0, 256));
          end else begin
            add_bytes <= 36'(16 * $urandom_range(1, 256));
          end
        end else begin
          add_valid <= 1'b0;
        end
      end
      in_window <= window_next;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (!job_abort[s] && !job_load[s]) begin
          decs[s] <= decs[s] + longint'(work_dec[s]);
        end
      end
      if (stat_valid && !job_abort[stat_slot] && !job_load[stat_slot]) begin
        stat_count[stat_slot] <= stat_count[stat_slot] + 1;
        stat_sum[stat_slot]   <= stat_sum[stat_slot] + stat_bytes;
      end
    end
  end

  // ==========================================================================
  // Memory model
  // ==========================================================================

  // Read data is taken when the request is accepted, as a memory may serve
  // a read ahead of any write handed over after it. A faulted read returns
  // its beat with err set, and the address it was issued with is checked
  // against the fault address in the cycle after the beat.
  typedef struct {
    slot_t                slot;
    client_id_t           id;
    addr_t                addr;
    logic                 err;
    logic [DataWidth-1:0] data;
    longint unsigned      due;
  } pending_t;

  pending_t    pending      [$];
  logic        fault_beat;
  logic        fault_check;
  addr_t       fault_expect;
  int unsigned faults_seen;

  function automatic int unsigned pending_of(int s);
    int unsigned n;
    n = 0;
    foreach (pending[i]) begin
      if (pending[i].slot == slot_t'(s)) n++;
    end
    return n;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      wr_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      rd_rsp       <= '0;
      fault_beat   <= 1'b0;
      fault_check  <= 1'b0;
      pending.delete();
    end else begin
      // a load finds its slot with no read out, so a read the model still
      // holds for it is dropped
      for (int i = pending.size() - 1; i >= 0; i--) begin
        if (job_load[pending[i].slot]) pending.delete(i);
      end

      rd_req_ready <= ($urandom_range(0, 99) < rd_ready_pct);
      wr_req_ready <= ($urandom_range(0, 99) < wr_ready_pct);

      if (fault_check && rd_fault_addr != fault_expect) begin
        $error("fault address %h, read issued at %h", rd_fault_addr, fault_expect);
        errors++;
      end
      fault_check <= fault_beat;
      fault_beat  <= 1'b0;

      if (rd_req_valid && rd_req_ready) begin
        pending_t p;
        addr_t    base;
        base = ctx[rd_req.slot].live_base;
        if (rd_req.rng != RngLive || rd_req.line || rd_req.addr[4:0] != 0 ||
            rd_req.addr < base || rd_req.addr >= base + 4 * (1 << 20)) begin
          $error("bad read request %p", rd_req);
          errors++;
        end
        if (job_abort[rd_req.slot]) begin
          $error("read issued by aborting slot %0d", rd_req.slot);
          errors++;
        end
        p.slot = rd_req.slot;
        p.id   = rd_req.id;
        p.addr = rd_req.addr;
        p.err  = ($urandom_range(0, 999) < fault_pct) && (rd_req.slot == 1'b1);
        for (int w = 0; w < 8; w++) begin
          p.data[32*w+:32] =
              table_read(rd_req.slot, region_t'((rd_req.addr - base) / 4 + addr_t'(w)));
        end
        p.due = cycle + longint'($urandom_range(lat_min, lat_max));
        pending.push_back(p);
      end

      if (wr_req_valid && wr_req_ready) begin
        int words;
        addr_t base;
        base  = ctx[wr_req.slot].live_base;
        words = 0;
        if (wr_req.rng != RngLive || wr_req.line || wr_req.addr[4:0] != 0 ||
            wr_req.strb[63:32] != 0 || wr_req.addr < base ||
            wr_req.addr >= base + 4 * (1 << 20)) begin
          $error("bad write request %p", wr_req);
          errors++;
        end
        if (wb_idle[wr_req.slot]) begin
          $error("write-back of slot %0d with its idle flag high", wr_req.slot);
          errors++;
        end
        wb_accepted[wr_req.slot]++;
        for (int w = 0; w < 8; w++) begin
          if (wr_req.strb[4*w+:4] == 4'hF) begin
            region_t r;
            r = region_t'((wr_req.addr - base) / 4 + addr_t'(w));
            table_word[wr_req.slot][r] = wr_req.data[32*w+:32];
            words++;
          end else if (wr_req.strb[4*w+:4] != 4'h0) begin
            $error("partial word strobe %h", wr_req.strb);
            errors++;
          end
        end
        if (words != 1) begin
          $error("write-back covers %0d words", words);
          errors++;
        end
      end

      if (rd_rsp_valid && !rd_room) begin
        $error("read response without room");
        errors++;
      end

      // A read of an aborting slot or a faulted read is returned at once,
      // as the memory unit does, and any other read after its latency.
      rd_rsp_valid <= 1'b0;
      if (pending.size() != 0 && $urandom_range(0, 3) != 0) begin
        int pick;
        pick = $urandom_range(0, pending.size() - 1);
        if (pending[pick].due <= cycle || job_abort[pending[pick].slot] || pending[pick].err) begin
          rd_rsp_valid <= 1'b1;
          rd_rsp.slot  <= pending[pick].slot;
          rd_rsp.id    <= pending[pick].id;
          rd_rsp.beat  <= 1'b0;
          rd_rsp.last  <= 1'b1;
          rd_rsp.err   <= pending[pick].err;
          rd_rsp.data  <= pending[pick].data;
          if (pending[pick].err) begin
            fault_beat   <= 1'b1;
            fault_expect <= pending[pick].addr;
            faults_seen++;
          end
          pending.delete(pick);
        end
      end
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================

  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_counts(int s);
    expected[s].delete();
    ok_adds[s]    = 0;
    all_adds[s]   = 0;
    decs[s]       = 0;
    stat_count[s] = 0;
    stat_sum[s]   = 0;
    byte_sum[s]   = 0;
  endtask

  task automatic load_job(int s);
    @(negedge clk);
    ctx[s]           = '0;
    ctx[s].live_base = (s == 0) ? LiveBase0 : LiveBase1;
    job_load[s]      = 1'b1;
    @(negedge clk);
    job_load[s] = 1'b0;
    reset_counts(s);
  endtask

  // waits until the scanner model of each slot in the mask is empty
  task automatic drain(logic [NumSlots-1:0] slots);
    int unsigned waited;
    logic busy;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      busy = 1'b0;
      for (int s = 0; s < NumSlots; s++) begin
        if (slots[s] && (objects_left[s] != 0 || in_window[s] != 0)) busy = 1'b1;
      end
    end while (busy && waited < 400_000);
    if (busy) begin
      $error("scanner model stuck with %0d and %0d objects in the window", in_window[0],
             in_window[1]);
      errors++;
    end
  endtask

  task automatic run_job(int unsigned objects);
    objects_left[0] = objects;
    drain(2'b01);
  endtask

  task automatic flush_and_check(int s);
    int unsigned waited;
    @(negedge clk);
    flush[s] = 1'b1;
    @(negedge clk);
    flush[s] = 1'b0;
    waited   = 0;
    while (!flush_done[s] && waited < 20_000) begin
      @(posedge clk);
      waited++;
    end
    if (!flush_done[s]) begin
      $error("flush of slot %0d did not finish", s);
      errors++;
    end
    if (!wb_idle[s]) begin
      $error("slot %0d flush done with a write-back outstanding", s);
      errors++;
    end
    // the other slot may still be adding, so only this slot's counts are
    // taken, at the flush
    foreach (expected[s][r]) begin
      if (longint'(table_word[s][r]) != expected[s][r]) begin
        $error("slot %0d region %h: table %h, expected %h", s, r, table_word[s][r], expected[s][r]);
        errors++;
      end
    end
    run(10);
    if (decs[s] != all_adds[s]) begin
      $error("slot %0d work decrements %0d, adds %0d", s, decs[s], all_adds[s]);
      errors++;
    end
    if (stat_count[s] != ok_adds[s] || stat_sum[s] != byte_sum[s]) begin
      $error("slot %0d statistics %0d objects %0d bytes, expected %0d and %0d", s, stat_count[s],
             stat_sum[s], ok_adds[s], byte_sum[s]);
      errors++;
    end
    $display("slot %0d job: %0d regions, %0d counted adds", s, expected[s].size(), ok_adds[s]);
  endtask

  // raises a slot's abort until its reads are back, as the job unit does
  task automatic abort_slot(int s);
    int unsigned waited;
    @(negedge clk);
    objects_left[s] = 0;
    job_abort[s]    = 1'b1;
    run(20);
    waited = 0;
    while (pending_of(
        s
    ) != 0 && waited < 10_000) begin
      @(posedge clk);
      waited++;
    end
    run(2);
    if (u_dut.own[s] != '0 || !wb_idle[s] || pending_of(s) != 0) begin
      $error("abort left slot %0d busy", s);
      errors++;
    end
    if ((rd_req_valid && rd_req.slot == slot_t'(s)) || (wr_req_valid && wr_req.slot == slot_t'(s))) begin
      $error("abort left slot %0d requesting", s);
      errors++;
    end
    @(negedge clk);
    job_abort[s] = 1'b0;
  endtask

  // counts the entries of each slot while split, and checks the shares once
  // the allocations have settled
  int unsigned split_checks;

  always @(posedge clk) begin
    if (rst_n && split && u_dut.alloc_miss_fire && u_dut.alloc_split) begin
      int unsigned owned;
      owned = u_dut.owned_q[u_dut.alloc_slot];
      if (owned >= Cfg.LiveSplitShare && !u_dut.own[u_dut.alloc_slot][u_dut.victim_id]) begin
        $error("slot %0d at its share took an entry not its own", u_dut.alloc_slot);
        errors++;
      end
      if (owned < Cfg.LiveSplitShare && u_dut.valid_q[u_dut.victim_id] &&
          u_dut.owned_q[u_dut.slot_q[u_dut.victim_id]] <= Cfg.LiveSplitShare) begin
        $error("slot %0d took an entry of a slot not above its share", u_dut.alloc_slot);
        errors++;
      end
      split_checks++;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog expired");
    end
  end

  initial begin
    cycle            = 0;
    errors           = 0;
    flush            = '0;
    split            = 1'b0;
    job_load         = '0;
    job_abort        = '0;
    objects_left     = '{0, 0};
    ctx              = '0;
    ctx[0].live_base = LiveBase0;
    ctx[1].live_base = LiveBase1;
    rd_ready_pct     = 80;
    wr_ready_pct     = 80;
    lat_min          = 20;
    lat_max          = 250;
    big_pct          = 0;
    span             = 0;
    fault_pct        = 0;
    faults_seen      = 0;
    split_checks     = 0;
    wb_accepted      = '{0, 0};
    reset_counts(0);
    reset_counts(1);

    // a run of neighbours shares beats, the rest are scattered
    for (int i = 0; i < PoolSize; i++) begin
      pool[i] = (i < 12) ? region_t'(20'h00100 + i) : region_t'($urandom());
    end
    pool[6] = 20'hFFFFF;
    table_word[0][pool[3]] = 32'hFFFF_F000;
    table_word[0][pool[4]] = 32'hFFFF_FFFF;

    rst_n = 1'b0;
    run(5);
    @(negedge clk);
    rst_n = 1'b1;

    // no flush is done before the first flush
    run(2);
    if (flush_done != '0) begin
      $error("flush done %b out of reset", flush_done);
      errors++;
    end

    // --------------------------------------------------------------------------
    // One slot, as in release 1.0
    // --------------------------------------------------------------------------

    // the first allocation has no add, so an add is made for it here
    run(400);
    load_job(0);
    run_job(3000);
    flush_and_check(0);

    // saturation and backpressure
    load_job(0);
    big_pct      = 10;
    rd_ready_pct = 40;
    wr_ready_pct = 30;
    lat_max      = 400;
    run_job(3000);
    flush_and_check(0);
    big_pct = 0;
    rd_ready_pct = 80;
    wr_ready_pct = 80;
    lat_max = 250;

    // evictions whose write-back waits while the region comes back
    load_job(0);
    span         = 18;
    wr_ready_pct = 10;
    run_job(3000);
    flush_and_check(0);
    span         = 0;
    wr_ready_pct = 80;

    // abort in mid-traffic, then a clean job
    load_job(0);
    objects_left[0] = 2000;
    run(2500);
    abort_slot(0);
    if (!alloc_ready || !add_ready || !rd_room) begin
      $error("abort left the accumulator busy");
      errors++;
    end
    load_job(0);
    run_job(2000);
    flush_and_check(0);

    // reset in mid-traffic, then a clean job
    load_job(0);
    objects_left[0] = 2000;
    run(1500);
    @(negedge clk);
    rst_n = 1'b0;
    run(3);
    @(negedge clk);
    rst_n = 1'b1;
    objects_left[0] = 0;
    run(50);
    load_job(0);
    run_job(3000);
    flush_and_check(0);

    // --------------------------------------------------------------------------
    // Two slots
    // --------------------------------------------------------------------------

    // Both slots run while the split changes with entries of both held, then
    // slot 0 flushes while slot 1 goes on adding, and slot 1 flushes last.
    load_job(0);
    load_job(1);
    span            = 14;
    objects_left[0] = 6000;
    run(600);
    objects_left[1] = 6000;
    for (int k = 0; k < 8; k++) begin
      run(400 + $urandom_range(0, 400));
      @(negedge clk);
      split = !split;
    end
    @(negedge clk);
    split = 1'b1;
    objects_left[0] = 0;
    drain(2'b01);
    if (objects_left[1] == 0) begin
      $error("slot 1 ran out of objects before slot 0 flushed");
      errors++;
    end
    flush_and_check(0);
    @(negedge clk);
    split = 1'b0;
    drain(2'b10);
    flush_and_check(1);
    span = 0;

    // A lone job in slot 1 under backpressure, with saturating counts.
    load_job(1);
    big_pct         = 10;
    wr_ready_pct    = 20;
    objects_left[1] = 3000;
    drain(2'b10);
    flush_and_check(1);
    big_pct      = 0;
    wr_ready_pct = 80;

    // Slot 1 aborts in mid-traffic while slot 0 goes on, both split, then
    // slot 1 runs a clean job beside slot 0.
    load_job(0);
    load_job(1);
    split           = 1'b1;
    span            = 18;
    wr_ready_pct    = 30;
    objects_left[0] = 5000;
    objects_left[1] = 5000;
    run(3000);
    abort_slot(1);
    split = 1'b0;
    run(500);
    load_job(1);
    split           = 1'b1;
    objects_left[1] = 2000;
    drain(2'b10);
    flush_and_check(1);
    split = 1'b0;
    objects_left[0] = 0;
    drain(2'b01);
    flush_and_check(0);
    span         = 0;
    wr_ready_pct = 80;

    // A faulted read of slot 1 is taken without room and its address given,
    // and slot 1 then aborts while slot 0 runs on.
    load_job(0);
    load_job(1);
    split           = 1'b1;
    objects_left[0] = 3000;
    objects_left[1] = 3000;
    run(800);
    fault_pct = 30;
    while (faults_seen == 0) run(1);
    fault_pct = 0;
    run(5);
    abort_slot(1);
    split = 1'b0;
    drain(2'b01);
    flush_and_check(0);

    if (split_checks == 0) begin
      $error("no allocation was made while split");
      errors++;
    end
    if (wb_accepted[1] == 0) begin
      $error("slot 1 wrote nothing back");
      errors++;
    end
    $display("%0d split allocations checked, %0d and %0d write-backs", split_checks,
             wb_accepted[0], wb_accepted[1]);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
