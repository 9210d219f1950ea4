// ============================================================================
// tb_ingest.sv : root and SATB ingest testbench
// ============================================================================

module tb_ingest;
  import sbg_pkg::*;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  localparam time ClockPeriod = 10ns;
  localparam int unsigned Watchdog = 2_000_000;

  logic clk;
  logic rst_n;
  int   errors;
  int   cycle;

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired");
  end

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $error("%s", msg);
  endtask

  // ==========================================================================
  // Device under test
  // ==========================================================================

  job_ctx_t                    ctx;
  mem_range_t  [NumRanges-1:0] ranges;
  satb_cfg_t                   satb_cfg;
  logic        [         31:0] satb_cons;
  logic                        job_load;
  logic                        job_active;
  logic                        job_abort;
  logic                        rd_req_valid;
  mem_rd_req_t                 rd_req;
  logic                        rd_req_ready;
  logic                        rd_rsp_valid;
  mem_rd_rsp_t                 rd_rsp;
  logic                        rd_room;
  logic                        ref_valid;
  ref_t                        ref_out;
  logic                        ref_ready;
  logic                        idle;
  logic                        satb_fault_valid;
  addr_t                       satb_fault_addr;

  sbg_ingest u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ctx_i             (ctx),
      .ranges_i          (ranges),
      .satb_cfg_i        (satb_cfg),
      .satb_cons_o       (satb_cons),
      .job_load_i        (job_load),
      .job_active_i      (job_active),
      .job_abort_i       (job_abort),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_o          (rd_req),
      .rd_req_ready_i    (rd_req_ready),
      .rd_rsp_valid_i    (rd_rsp_valid),
      .rd_rsp_i          (rd_rsp),
      .rd_room_o         (rd_room),
      .ref_valid_o       (ref_valid),
      .ref_o             (ref_out),
      .ref_ready_i       (ref_ready),
      .idle_o            (idle),
      .satb_fault_valid_o(satb_fault_valid),
      .satb_fault_addr_o (satb_fault_addr)
  );

  // ==========================================================================
  // Memory contents
  // ==========================================================================

  // Every 32-bit word holds a value derived from its own address, except the
  // SATB ring entries, which the host model writes.
  logic [63:0] ring_mem[addr_t];

  function automatic logic [31:0] word32(input addr_t addr);
    return 32'(addr >> 2) ^ 32'hA5C3_0000;
  endfunction

  function automatic logic [63:0] word64(input addr_t addr);
    if (ring_mem.exists(addr)) return ring_mem[addr];
    return {word32(addr + 4), word32(addr)};
  endfunction

  function automatic ref_t ref_at(input addr_t addr, input logic compressed);
    return compressed ? ref_t'(word32(addr)) : word64(addr);
  endfunction

  // buffers handed over in this job, by ring index
  addr_t buffer_base[$];
  int    buffer_bytes[$];

  // a line may be read only while a buffer not yet released holds it
  function automatic logic buffer_live(input addr_t line);
    for (int index = int'(satb_cons); index < buffer_base.size(); index++) begin
      if (buffer_bytes[index] > 0 && line < buffer_base[index] + addr_t'(buffer_bytes[index])
          && line + 64 > buffer_base[index])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Memory responder
  // ==========================================================================

  typedef struct {
    addr_t      addr;
    logic       line;
    client_id_t id;
    int         ready_cycle;
    int         next_beat;
    logic       poison;
    mem_range_e rng;
  } pending_t;

  pending_t pending           [$];
  int       rd_ready_pct = 70;
  int       max_latency = 40;
  int       poison_next;
  int       req_count;
  int       line_count;

  // request ranges the guard would accept, rounded out to the read size
  addr_t    root_low;
  addr_t    root_high;
  addr_t    ring_low;
  addr_t    ring_high;
  addr_t    window_low;
  addr_t    window_high;

  initial begin
    rd_req_ready = 1'b0;
    rd_rsp_valid = 1'b0;
    rd_rsp       = '0;
  end

  always begin
    @(negedge clk);
    rd_rsp_valid = 1'b0;
    rd_req_ready = rst_n && (($urandom % 100) < rd_ready_pct);
    #100ps;
    if (!rst_n || job_abort) begin
      pending.delete();
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        pending_t entry;
        addr_t    last;
        last = rd_req.addr + (rd_req.line ? 63 : 31);
        req_count++;
        if (rd_req.addr % (rd_req.line ? 64 : 32) != 0) fail("misaligned read");
        foreach (pending[i])
        if (pending[i].id == rd_req.id) fail("read id reused while outstanding");
        case (rd_req.rng)
          RngRoot: begin
            line_count++;
            if (!rd_req.line || rd_req.addr < root_low || last >= root_high)
              fail($sformatf(
                   "root read 0x%012x outside [0x%012x, 0x%012x)", rd_req.addr, root_low, root_high
                   ));
          end
          RngSatbRing: begin
            if (rd_req.line || rd_req.addr < ring_low || last >= ring_high)
              fail($sformatf("SATB ring read 0x%012x outside its range", rd_req.addr));
          end
          RngSatbBuf: begin
            line_count++;
            if (!rd_req.line || rd_req.addr < window_low || last >= window_high)
              fail($sformatf("SATB buffer read 0x%012x outside the window", rd_req.addr));
          end
          default: fail("read with a wrong range class");
        endcase
        entry.addr        = rd_req.addr;
        entry.line        = rd_req.line;
        entry.id          = rd_req.id;
        entry.ready_cycle = cycle + 2 + $urandom % max_latency;
        entry.next_beat   = 0;
        entry.poison      = 1'b0;
        entry.rng         = rd_req.rng;
        if (poison_next > 0 && rd_req.rng != RngSatbRing) begin
          poison_next--;
          entry.poison = poison_next == 0;
        end
        pending.push_back(entry);
      end

      // one beat a cycle from a random ready read, in order within a read
      begin
        int ready_list[$];
        ready_list.delete();
        foreach (pending[i]) if (pending[i].ready_cycle <= cycle) ready_list.push_back(i);
        if (ready_list.size() > 0 && ($urandom % 4) != 0) begin
          int    pick;
          addr_t beat_addr;
          pick          = ready_list[$urandom%ready_list.size()];
          beat_addr     = pending[pick].addr + addr_t'(pending[pick].next_beat * 32);
          rd_rsp_valid  = 1'b1;
          rd_rsp.id     = pending[pick].id;
          rd_rsp.beat   = pending[pick].next_beat[0];
          rd_rsp.last   = !pending[pick].line || pending[pick].next_beat == 1;
          rd_rsp.err    = 1'b0;
          rd_rsp.poison = pending[pick].poison;
          for (int word = 0; word < 4; word++) begin
            rd_rsp.data[word*64+:64] = word64(beat_addr + addr_t'(word * 8));
          end
          if (!rd_room) fail("response room low");
          if (pending[pick].rng == RngSatbBuf && !buffer_live(pending[pick].addr))
            fail($sformatf("line 0x%012x read after its buffer was released", pending[pick].addr));
          if (rd_rsp.last) begin
            pending.delete(pick);
          end else begin
            pending_t item;
            item = pending[pick];
            item.next_beat = 1;
            pending.delete(pick);
            pending.insert(pick, item);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Reference sink
  // ==========================================================================

  ref_t expected[$];
  int received;
  int ref_ready_pct = 70;
  int expected_total;

  initial ref_ready = 1'b0;

  always begin
    @(negedge clk);
    ref_ready = rst_n && (($urandom % 100) < ref_ready_pct);
    #100ps;
    if (rst_n && !job_abort && ref_valid && ref_ready) begin
      if (expected.size() == 0) begin
        fail($sformatf("unexpected reference 0x%016x", ref_out));
      end else begin
        ref_t want;
        want = expected.pop_front();
        if (ref_out !== want)
          fail($sformatf("reference %0d: got 0x%016x, expected 0x%016x", received, ref_out, want));
      end
      received++;
    end
  end

  // ==========================================================================
  // Host model
  // ==========================================================================

  localparam addr_t RingBase = 48'h0000_0040_1010;
  addr_t window_base;
  addr_t window_size;

  int    ring_log2;
  logic  compressed;
  int    fault_seen;
  addr_t fault_addr;
  addr_t fault_expect;

  always @(posedge clk) begin
    if (rst_n && satb_fault_valid) begin
      fault_seen <= fault_seen + 1;
      fault_addr <= satb_fault_addr;
    end
  end

  function automatic addr_t round_down(input addr_t addr, input int size);
    return addr - addr_t'(addr % size);
  endfunction

  function automatic addr_t round_up(input addr_t addr, input int size);
    return round_down(addr + addr_t'(size - 1), size);
  endfunction

  task automatic set_ranges(input addr_t root_base, input int root_count);
    int    ref_bytes;
    addr_t window_end;
    window_end = window_base + window_size;
    ref_bytes = compressed ? 4 : 8;
    root_low = round_down(root_base, 64);
    root_high = round_up(root_base + addr_t'(root_count * ref_bytes), 64);
    ring_low = round_down(RingBase, 32);
    ring_high = round_up(RingBase + addr_t'(16 << ring_log2), 32);
    window_low = round_down(window_base, 64);
    window_high = round_up(window_base + window_size, 64);
    // the widened window with its exact edge bits, as the job unit gives it
    ranges = '0;
    ranges[RngSatbBuf].base = round_down(window_base, 64);
    ranges[RngSatbBuf].limit = 49'(round_up(window_base + window_size, 64)) |
        49'({window_base[5:4], window_end[5:4]});
  endtask

  task automatic load_job(input addr_t root_base, input int root_count, input logic mode);
    compressed  = mode;
    window_base = 48'h0000_0AFF_8000 + addr_t'(16 * ($urandom % 4));
    window_size = 48'h0000_0010_0000 + addr_t'(16 * ($urandom % 4));
    @(negedge clk);
    ctx                = '0;
    ctx.compressed     = mode;
    ctx.root_base      = root_base;
    ctx.root_count     = 16'(root_count);
    satb_cfg           = '0;
    satb_cfg.ring_base = RingBase;
    satb_cfg.ring_log2 = 5'(ring_log2);
    ring_mem.delete();
    expected.delete();
    buffer_base.delete();
    buffer_bytes.delete();
    set_ranges(root_base, root_count);
    for (int index = 0; index < root_count; index++) begin
      expected.push_back(ref_at(root_base + addr_t'(index * (mode ? 4 : 8)), mode));
    end
    received       = 0;
    expected_total = root_count;
    fault_seen     = 0;
    job_load       = 1'b1;
    job_active     = 1'b1;
    job_abort      = 1'b0;
    @(negedge clk);
    job_load = 1'b0;
  endtask

  // Writes one SATB entry at the producer index and advances it.
  task automatic push_entry(input addr_t buffer, input int count);
    addr_t entry;
    int    ref_bytes;
    ref_bytes = compressed ? 4 : 8;
    while (satb_cfg.prod - satb_cons >= (32'd1 << ring_log2)) @(negedge clk);
    entry             = RingBase + addr_t'((satb_cfg.prod % (32'd1 << ring_log2)) * 16);
    ring_mem[entry]   = 64'(buffer) | 64'hFFFF_0000_0000_0000;
    ring_mem[entry+8] = {32'hDEAD_0000, 32'(count)};
    for (int index = 0; index < count; index++) begin
      expected.push_back(ref_at(buffer + addr_t'(index * ref_bytes), compressed));
    end
    expected_total += count;
    buffer_base.push_back(buffer);
    buffer_bytes.push_back(count * ref_bytes);
    satb_cfg.prod = satb_cfg.prod + 1;
    @(negedge clk);
  endtask

  function automatic addr_t random_buffer(input int count);
    addr_t offset;
    int    ref_bytes;
    ref_bytes = compressed ? 4 : 8;
    offset    = addr_t'($urandom % (int'(window_size) - count * ref_bytes));
    return window_base + round_down(offset, ref_bytes);
  endfunction

  task automatic wait_drained(input int limit_cycles, input string name);
    int start;
    start = cycle;
    while (!(idle && expected.size() == 0)) begin
      @(negedge clk);
      if (cycle - start > limit_cycles) begin
        fail($sformatf("%s: not drained, %0d references left, idle %0d", name, expected.size(), idle
             ));
        return;
      end
    end
    if (satb_cons !== satb_cfg.prod)
      fail($sformatf("%s: SATB_CONS %0d, PROD %0d", name, satb_cons, satb_cfg.prod));
    wait_cycles(5);
    if (!idle) fail($sformatf("%s: idle dropped", name));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // idle must never be seen while references are still owed to the filter
  always @(negedge clk) begin
    #200ps;
    if (rst_n && job_active && !job_abort && !job_load && idle && fault_seen == 0) begin
      if (expected.size() != 0) fail($sformatf("idle with %0d references owed", expected.size()));
      if (!satb_cfg.closed) fail("idle with the ring open");
    end
  end

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_roots();
    int counts[] = '{0, 1, 2, 3, 7, 8, 9, 15, 16, 17, 31, 100, 257, 1000};
    for (int mode = 0; mode < 2; mode++) begin
      foreach (counts[i]) begin
        for (int align = 0; align < 64; align += (mode ? 4 : 8) * (1 + $urandom % 3)) begin
          addr_t base;
          base = 48'h0000_0100_0000 + addr_t'(($urandom % 4096) * 64 + align);
          ring_log2 = 2;
          load_job(base, counts[i], mode[0]);
          satb_cfg.closed = 1'b1;
          wait_drained(20000, $sformatf("roots %0d at +%0d mode %0d", counts[i], align, mode));
          job_active = 1'b0;
        end
      end
    end
    // arrays across a 16 MiB line-address carry
    for (int mode = 0; mode < 2; mode++) begin
      ring_log2 = 2;
      load_job(48'h0000_00FF_FF00 + addr_t'(mode * 4), 200, mode[0]);
      satb_cfg.closed = 1'b1;
      wait_drained(20000, $sformatf("roots across a carry, mode %0d", mode));
      job_active = 1'b0;
    end
    // the largest root array
    ring_log2 = 2;
    load_job(48'h0000_0200_0008, 65535, 1'b0);
    satb_cfg.closed = 1'b1;
    wait_drained(400000, "roots 65535");
    job_active = 1'b0;
  endtask

  task automatic test_satb(input int jobs);
    for (int job = 0; job < jobs; job++) begin
      int entries;
      int close_after;
      ring_log2   = 1 + $urandom % 3;
      entries     = 1 + $urandom % 20;
      close_after = $urandom % (entries + 1);
      load_job(48'h0000_0300_0000 + addr_t'(($urandom % 64) * 8), $urandom % 40, job[0]);
      for (int entry = 0; entry < entries; entry++) begin
        int count;
        case ($urandom % 6)
          0: count = 0;
          1: count = 1;
          2: count = 1 + $urandom % 8;
          default: count = $urandom % 300;
        endcase
        if (entry == close_after) satb_cfg.closed = 1'b1;
        push_entry(random_buffer(count), count);
        wait_cycles($urandom % 60);
      end
      satb_cfg.closed = 1'b1;
      wait_drained(100000, $sformatf("SATB job %0d", job));
      job_active = 1'b0;
    end
  endtask

  // Misaligned, below or past the window: fault with the entry address.
  // Kind 5 ends far past a window whose end is just above a 16 MiB line, so
  // the low half of the buffer end and the pad carry twice.
  task automatic test_bad_satb();
    for (int kind = 0; kind < 6; kind++) begin
      addr_t buffer;
      int    count;
      addr_t entry;
      ring_log2 = 2;
      load_job(48'h0000_0300_0000, 5, 1'b0);
      if (kind == 5) begin
        window_base = 48'h0000_0AFF_FF00;
        window_size = 48'h0000_0000_0110;
        set_ranges(48'h0000_0300_0000, 5);
        push_entry(window_base, 4);
      end else begin
        push_entry(random_buffer(10), 10);
      end
      count = 4;
      case (kind)
        0: buffer = random_buffer(count) + 4;
        1: buffer = window_base - 16;
        2: buffer = window_base + window_size - 24;
        3: begin
          buffer = window_base + window_size - 32;
          count  = 5;
        end
        4: buffer = 48'hFFFF_FFFF_FF00;
        default: begin
          buffer = 48'h0000_0AFF_FFF0;
          count  = 32'h001F_FFFC;
        end
      endcase
      entry             = RingBase + addr_t'((satb_cfg.prod % (32'd1 << ring_log2)) * 16);
      ring_mem[entry]   = 64'(buffer);
      ring_mem[entry+8] = 64'(count);
      satb_cfg.prod     = satb_cfg.prod + 1;
      begin
        int start;
        start = cycle;
        while (fault_seen == 0 && cycle - start < 5000) @(negedge clk);
      end
      if (fault_seen != 1) fail($sformatf("bad SATB %0d: fault count %0d", kind, fault_seen));
      else if (fault_addr !== entry)
        fail($sformatf(
             "bad SATB %0d: fault address 0x%012x, expected 0x%012x", kind, fault_addr, entry));
      // the job unit aborts; nothing is requested afterwards
      @(negedge clk);
      job_abort = 1'b1;
      req_count = 0;
      wait_cycles(100);
      if (req_count != 0) fail("read issued during abort");
      job_active = 1'b0;
      @(negedge clk);
    end
    // the same edge cases inside the window are accepted
    ring_log2 = 2;
    load_job(48'h0000_0300_0000, 3, 1'b1);
    push_entry(window_base, 4);
    push_entry(window_base + window_size - 16, 4);
    push_entry(window_base + window_size, 0);
    satb_cfg.closed = 1'b1;
    wait_drained(20000, "window edges");
    if (fault_seen != 0) fail("fault for a buffer on the window edge");
    job_active = 1'b0;
  endtask

  task automatic test_abort_and_poison();
    // abort in mid-stream, then a clean job
    ring_log2 = 3;
    load_job(48'h0000_0400_0010, 3000, 1'b0);
    push_entry(random_buffer(200), 200);
    wait_cycles(300 + $urandom % 300);
    job_abort = 1'b1;
    wait_cycles(2);
    req_count = 0;
    wait_cycles(100);
    if (req_count != 0) fail("read issued during abort");
    if (ref_valid) fail("reference offered during abort");
    job_active = 1'b0;
    load_job(48'h0000_0400_0010, 300, 1'b1);
    satb_cfg.closed = 1'b1;
    wait_drained(20000, "after abort");
    job_active = 1'b0;

    // a poisoned line sends nothing from that line
    load_job(48'h0000_0400_0000, 64, 1'b0);
    for (int index = 0; index < 8; index++) expected.delete(16);
    poison_next = 3;
    satb_cfg.closed = 1'b1;
    wait_drained(20000, "poisoned line");
    poison_next = 0;
    job_active  = 1'b0;
  endtask

  task automatic test_reset();
    ring_log2 = 2;
    load_job(48'h0000_0500_0000, 2000, 1'b0);
    push_entry(random_buffer(100), 100);
    wait_cycles(200 + $urandom % 200);
    rst_n = 1'b0;
    job_active = 1'b0;
    wait_cycles(3);
    if (rd_req_valid || ref_valid || satb_fault_valid) fail("outputs active in reset");
    if (satb_cons !== 0) fail("SATB_CONS in reset");
    @(negedge clk);
    rst_n = 1'b1;
    // a job in the first cycle after reset
    load_job(48'h0000_0500_0040, 50, 1'b1);
    push_entry(random_buffer(30), 30);
    satb_cfg.closed = 1'b1;
    wait_drained(20000, "after reset");
    job_active = 1'b0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors     = 0;
    cycle      = 0;
    rst_n      = 1'b0;
    ctx        = '0;
    ranges     = '0;
    satb_cfg   = '0;
    job_load   = 1'b0;
    job_active = 1'b0;
    job_abort  = 1'b0;
    ring_log2  = 2;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(2);

    test_roots();
    test_satb(12);
    ref_ready_pct = 100;
    rd_ready_pct  = 100;
    max_latency   = 10;
    test_satb(4);
    ref_ready_pct = 30;
    rd_ready_pct  = 50;
    max_latency   = 120;
    test_satb(4);
    ref_ready_pct = 70;
    rd_ready_pct  = 70;
    max_latency   = 40;
    test_bad_satb();
    test_abort_and_poison();
    test_reset();

    $display("cycles %0d, line reads %0d", cycle, line_count);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
