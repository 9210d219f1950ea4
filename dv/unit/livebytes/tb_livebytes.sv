// ============================================================================
// tb_livebytes.sv : live-byte accumulator unit testbench
// ============================================================================

module tb_livebytes;
  import sbg_pkg::*;

  localparam sbg_cfg_t Cfg = SbgDefaultCfg;
  localparam longint unsigned Watchdog = 600_000;
  localparam addr_t LiveBase = 48'h0000_00ab_cd40;
  localparam int unsigned Window = 24;
  localparam int unsigned PoolSize = 40;
  localparam longint unsigned CountMax = 64'hFFFF_FFFF;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic               clk;
  logic               rst_n;
  job_ctx_t           ctx;
  logic               job_load;
  logic               job_abort;
  logic               flush;
  logic               flush_done;
  logic               alloc_valid;
  region_t            alloc_region;
  logic               alloc_ready;
  logic               add_valid;
  region_t            add_region;
  logic        [35:0] add_bytes;
  logic               add_ok;
  logic               add_ready;
  logic               rd_req_valid;
  mem_rd_req_t        rd_req;
  logic               rd_req_ready;
  logic               rd_rsp_valid;
  mem_rd_rsp_t        rd_rsp;
  logic               rd_room;
  logic               wr_req_valid;
  mem_wr_req_t        wr_req;
  logic               wr_req_ready;
  logic               stat_valid;
  logic        [35:0] stat_bytes;
  work_delta_t        work_dec;

  initial clk = 1'b0;
  always #5 clk = !clk;

  sbg_livebytes #(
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
      .flush_i       (flush),
      .flush_done_o  (flush_done),
      .alloc_valid_i (alloc_valid),
      .alloc_region_i(alloc_region),
      .alloc_ready_o (alloc_ready),
      .add_valid_i   (add_valid),
      .add_region_i  (add_region),
      .add_bytes_i   (add_bytes),
      .add_ok_i      (add_ok),
      .add_ready_o   (add_ready),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_o      (rd_req),
      .rd_req_ready_i(rd_req_ready),
      .rd_rsp_valid_i(rd_rsp_valid),
      .rd_rsp_i      (rd_rsp),
      .rd_room_o     (rd_room),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_o      (wr_req),
      .wr_req_ready_i(wr_req_ready),
      .stat_valid_o  (stat_valid),
      .stat_bytes_o  (stat_bytes),
      .work_dec_o    (work_dec)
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
  int unsigned            objects_left;
  int unsigned            errors;
  longint unsigned        cycle;
  longint unsigned        ok_adds;
  longint unsigned        all_adds;
  longint unsigned        decs;
  longint unsigned        stat_count;
  longint unsigned        stat_sum;
  longint unsigned        byte_sum;
  region_t                pool         [PoolSize];

  // ==========================================================================
  // Region table and expected counts
  // ==========================================================================

  logic            [31:0] table_word   [region_t];
  longint unsigned        expected     [region_t];

  function automatic addr_t word_addr(region_t r);
    return ctx.live_base + 4 * addr_t'(r);
  endfunction

  function automatic logic [31:0] table_read(region_t r);
    if (!table_word.exists(r)) begin
      table_word[r] = $urandom();
    end
    return table_word[r];
  endfunction

  // expected value of a region, seeded with the table at first touch
  task automatic expect_add(region_t r, longint unsigned bytes);
    longint unsigned sum;
    if (!expected.exists(r)) begin
      expected[r] = longint'(table_read(r));
    end
    sum = expected[r] + bytes;
    expected[r] = (sum > CountMax) ? CountMax : sum;
  endtask

  // ==========================================================================
  // Scanner model
  // ==========================================================================

  region_t allocated[$];
  int unsigned in_window;

  function automatic region_t pick_region();
    if (span != 0) begin
      return pool[$urandom_range(0, span-1)];
    end
    if ($urandom_range(0, 3) == 0) begin
      return pool[$urandom_range(0, PoolSize-1)];
    end
    return pool[$urandom_range(0, 5)];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // an allocation waits at the first edge after reset
      alloc_valid  <= 1'b1;
      alloc_region <= pool[0];
      add_valid    <= 1'b0;
      add_region   <= '0;
      add_bytes    <= '0;
      add_ok       <= 1'b0;
      allocated.delete();
      in_window <= 1;
    end else if (job_abort || job_load) begin
      alloc_valid <= 1'b0;
      add_valid   <= 1'b0;
      allocated.delete();
      in_window <= 0;
    end else begin
      int unsigned window_next;
      window_next = in_window;

      if (alloc_valid && alloc_ready) begin
        allocated.push_back(alloc_region);
      end
      if (!alloc_valid || alloc_ready) begin
        if (objects_left != 0 && window_next < Window && $urandom_range(0, 3) != 0) begin
          alloc_valid  <= 1'b1;
          alloc_region <= pick_region();
          objects_left <= objects_left - 1;
          window_next++;
        end else begin
          alloc_valid <= 1'b0;
        end
      end

      if (add_valid && add_ready) begin
        window_next--;
        all_adds <= all_adds + 1;
        if (add_ok) begin
          expect_add(add_region, longint'(add_bytes));
          ok_adds  <= ok_adds + 1;
          byte_sum <= byte_sum + add_bytes;
        end
      end
      if (!add_valid || add_ready) begin
        if (allocated.size() != 0 && $urandom_range(0, 2) != 0) begin
          int pick;
          pick = $urandom_range(0, allocated.size() - 1);
          add_valid  <= 1'b1;
          add_region <= allocated[pick];
          add_ok     <= ($urandom_range(0, 9) != 0);
          if ($urandom_range(0, 99) < big_pct) begin
            add_bytes <= 36'h0_8000_0000 + 36'(16 * $urandom_range(0, 256));
          end else begin
            add_bytes <= 36'(16 * $urandom_range(1, 256));
          end
          allocated.delete(pick);
        end else begin
          add_valid <= 1'b0;
        end
      end
      in_window <= window_next;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !job_abort && !job_load) begin
      decs <= decs + longint'(work_dec);
      if (stat_valid) begin
        stat_count <= stat_count + 1;
        stat_sum   <= stat_sum + stat_bytes;
      end
    end
  end

  // ==========================================================================
  // Memory model
  // ==========================================================================

  // read data is taken when the request is accepted, as a memory may serve
  // a read ahead of any write handed over after it
  typedef struct {
    client_id_t           id;
    logic [DataWidth-1:0] data;
    longint unsigned      due;
  } pending_t;

  pending_t pending[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      wr_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      rd_rsp       <= '0;
      pending.delete();
    end else if (job_abort || job_load) begin
      rd_req_ready <= 1'b0;
      wr_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      pending.delete();
    end else begin
      rd_req_ready <= ($urandom_range(0, 99) < rd_ready_pct);
      wr_req_ready <= ($urandom_range(0, 99) < wr_ready_pct);

      if (rd_req_valid && rd_req_ready) begin
        pending_t p;
        if (rd_req.rng != RngLive || rd_req.line || rd_req.addr[4:0] != 0 ||
            rd_req.addr < ctx.live_base || rd_req.addr >= ctx.live_base + 4 * (1 << 20)) begin
          $error("bad read request %p", rd_req);
          errors++;
        end
        p.id = rd_req.id;
        for (int w = 0; w < 8; w++) begin
          p.data[32*w+:32] = table_read(region_t'((rd_req.addr - ctx.live_base) / 4 + addr_t'(w)));
        end
        p.due = cycle + longint'($urandom_range(lat_min, lat_max));
        pending.push_back(p);
      end

      if (wr_req_valid && wr_req_ready) begin
        int words;
        words = 0;
        if (wr_req.rng != RngLive || wr_req.line || wr_req.addr[4:0] != 0 ||
            wr_req.strb[63:32] != 0) begin
          $error("bad write request %p", wr_req);
          errors++;
        end
        for (int w = 0; w < 8; w++) begin
          if (wr_req.strb[4*w+:4] == 4'hF) begin
            region_t r;
            r = region_t'((wr_req.addr - ctx.live_base) / 4 + addr_t'(w));
            table_word[r] = wr_req.data[32*w+:32];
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
      rd_rsp_valid <= 1'b0;
      if (pending.size() != 0 && $urandom_range(0, 3) != 0) begin
        int pick;
        pick = $urandom_range(0, pending.size() - 1);
        if (pending[pick].due <= cycle) begin
          rd_rsp_valid <= 1'b1;
          rd_rsp.id    <= pending[pick].id;
          rd_rsp.beat  <= 1'b0;
          rd_rsp.last  <= 1'b1;
          rd_rsp.data  <= pending[pick].data;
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

  task automatic load_job();
    @(negedge clk);
    ctx           = '0;
    ctx.live_base = LiveBase;
    job_load      = 1'b1;
    @(negedge clk);
    job_load = 1'b0;
    expected.delete();
    ok_adds    = 0;
    all_adds   = 0;
    decs       = 0;
    stat_count = 0;
    stat_sum   = 0;
    byte_sum   = 0;
  endtask

  task automatic run_job(int unsigned objects);
    int unsigned waited;
    objects_left = objects;
    waited = 0;
    while ((objects_left != 0 || in_window != 0) && waited < 200_000) begin
      @(posedge clk);
      waited++;
    end
    if (objects_left != 0 || in_window != 0) begin
      $error("scanner model stuck with %0d objects in the window", in_window);
      errors++;
    end
  endtask

  task automatic flush_and_check();
    int unsigned waited;
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush  = 1'b0;
    waited = 0;
    while (!flush_done && waited < 20_000) begin
      @(posedge clk);
      waited++;
    end
    run(10);
    if (!flush_done) begin
      $error("flush did not finish");
      errors++;
    end
    foreach (expected[r]) begin
      if (longint'(table_word[r]) != expected[r]) begin
        $error("region %h: table %h, expected %h", r, table_word[r], expected[r]);
        errors++;
      end
    end
    if (decs != all_adds) begin
      $error("work decrements %0d, adds %0d", decs, all_adds);
      errors++;
    end
    if (stat_count != ok_adds || stat_sum != byte_sum) begin
      $error("statistics %0d objects %0d bytes, expected %0d and %0d", stat_count, stat_sum,
             ok_adds, byte_sum);
      errors++;
    end
    $display("job: %0d regions, %0d counted adds", expected.size(), ok_adds);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog expired");
    end
  end

  initial begin
    cycle         = 0;
    errors        = 0;
    flush         = 1'b0;
    job_load      = 1'b0;
    job_abort     = 1'b0;
    objects_left  = 0;
    ctx           = '0;
    ctx.live_base = LiveBase;
    rd_ready_pct  = 80;
    wr_ready_pct  = 80;
    lat_min       = 20;
    lat_max       = 250;
    big_pct       = 0;
    span          = 0;
    ok_adds       = 0;
    all_adds      = 0;
    decs          = 0;
    stat_count    = 0;
    stat_sum      = 0;
    byte_sum      = 0;

    // a run of neighbours shares beats, the rest are scattered
    for (int i = 0; i < PoolSize; i++) begin
      pool[i] = (i < 12) ? region_t'(20'h00100 + i) : region_t'($urandom());
    end
    pool[6] = 20'hFFFFF;
    table_word[pool[3]] = 32'hFFFF_F000;
    table_word[pool[4]] = 32'hFFFF_FFFF;

    rst_n = 1'b0;
    run(5);
    @(negedge clk);
    rst_n = 1'b1;

    // the first allocation has no add, so an add is made for it here
    run(400);
    load_job();
    run_job(3000);
    flush_and_check();

    // saturation and backpressure
    load_job();
    big_pct      = 10;
    rd_ready_pct = 40;
    wr_ready_pct = 30;
    lat_max      = 400;
    run_job(3000);
    flush_and_check();
    big_pct = 0;
    rd_ready_pct = 80;
    wr_ready_pct = 80;
    lat_max = 250;

    // evictions whose write-back waits while the region comes back
    load_job();
    span         = 18;
    wr_ready_pct = 10;
    run_job(3000);
    flush_and_check();
    span         = 0;
    wr_ready_pct = 80;

    // abort in mid-traffic, then a clean job
    load_job();
    objects_left = 2000;
    run(2500);
    @(negedge clk);
    job_abort = 1'b1;
    run(20);
    if (rd_req_valid || wr_req_valid || !alloc_ready || !add_ready || !rd_room) begin
      $error("abort left the accumulator busy");
      errors++;
    end
    @(negedge clk);
    job_abort = 1'b0;
    load_job();
    run_job(2000);
    flush_and_check();

    // reset in mid-traffic, then a clean job
    load_job();
    objects_left = 2000;
    run(1500);
    @(negedge clk);
    rst_n = 1'b0;
    run(3);
    @(negedge clk);
    rst_n = 1'b1;
    objects_left = 0;
    run(50);
    load_job();
    run_job(3000);
    flush_and_check();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
