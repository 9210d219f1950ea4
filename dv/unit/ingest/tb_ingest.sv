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

  job_ctx_t    [NumSlots-1:0]                ctx;
  mem_range_t  [NumSlots-1:0][NumRanges-1:0] ranges;
  satb_cfg_t   [NumSlots-1:0]                satb_cfg;
  logic        [NumSlots-1:0][         31:0] satb_cons;
  logic        [NumSlots-1:0]                job_load;
  logic        [NumSlots-1:0]                job_active;
  logic        [NumSlots-1:0]                job_abort;
  logic        [NumSlots-1:0]                go;
  logic                                      rd_req_valid;
  mem_rd_req_t                               rd_req;
  logic                                      rd_req_ready;
  logic                                      rd_rsp_valid;
  mem_rd_rsp_t                               rd_rsp;
  logic                                      rd_room;
  addr_t                                     rd_fault_addr;
  logic                                      ref_valid;
  slot_t                                     ref_slot;
  ref_t                                      ref_out;
  logic                                      ref_ready;
  logic        [NumSlots-1:0]                idle;
  logic                                      satb_fault_valid;
  slot_t                                     satb_fault_slot;
  addr_t                                     satb_fault_addr;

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
      .go_i              (go),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_o          (rd_req),
      .rd_req_ready_i    (rd_req_ready),
      .rd_rsp_valid_i    (rd_rsp_valid),
      .rd_rsp_i          (rd_rsp),
      .rd_room_o         (rd_room),
      .rd_fault_addr_o   (rd_fault_addr),
      .ref_valid_o       (ref_valid),
      .ref_slot_o        (ref_slot),
      .ref_o             (ref_out),
      .ref_ready_i       (ref_ready),
      .idle_o            (idle),
      .satb_fault_valid_o(satb_fault_valid),
      .satb_fault_slot_o (satb_fault_slot),
      .satb_fault_addr_o (satb_fault_addr)
  );

  // ==========================================================================
  // Memory contents
  // ==========================================================================

  // Every 32-bit word holds a value derived from its own address, except the
  // SATB ring entries, which the host model writes. The slots use disjoint
  // addresses, so one memory serves both.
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

  // buffers handed over in each slot's job, by ring index
  addr_t buffer_base [NumSlots][$];
  int    buffer_bytes[NumSlots][$];

  // a line may be read only while a buffer not yet released holds it
  function automatic logic buffer_live(input int s, input addr_t line);
    for (int index = int'(satb_cons[s]); index < buffer_base[s].size(); index++) begin
      if (buffer_bytes[s][index] > 0
          && line < buffer_base[s][index] + addr_t'(buffer_bytes[s][index])
          && line + 64 > buffer_base[s][index])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Memory responder
  // ==========================================================================

  // A read of an aborting slot is delivered without waiting for its
  // latency, as the memory unit does. A faulted beat's read address is
  // checked against the fault address in the next cycle.
  typedef struct {
    slot_t      slot;
    addr_t      addr;
    logic       line;
    client_id_t id;
    int         issue_cycle;
    int         ready_cycle;
    int         next_beat;
    logic       poison;
    mem_range_e rng;
  } pending_t;

  pending_t pending           [       $];
  int       rd_ready_pct = 70;
  int       max_latency = 40;
  int       poison_next;
  slot_t    poison_slot;
  int       req_count         [NumSlots];
  int       line_count;
  logic     fault_check;
  addr_t    fault_expect;

  // request ranges the guard would accept, rounded out to the read size
  addr_t    root_low          [NumSlots];
  addr_t    root_high         [NumSlots];
  addr_t    ring_low          [NumSlots];
  addr_t    ring_high         [NumSlots];
  addr_t    window_low        [NumSlots];
  addr_t    window_high       [NumSlots];

  function automatic int pending_of(input int s);
    int count;
    count = 0;
    foreach (pending[i]) if (pending[i].slot == slot_t'(s)) count++;
    return count;
  endfunction

  initial begin
    rd_req_ready = 1'b0;
    rd_rsp_valid = 1'b0;
    rd_rsp       = '0;
    fault_check  = 1'b0;
  end

  // a request may still be offered in the first cycle of its slot's abort
  logic [NumSlots-1:0] abort_seen;

  always @(posedge clk) abort_seen <= job_abort;

  always begin
    @(negedge clk);
    rd_rsp_valid = 1'b0;
    rd_req_ready = rst_n && (($urandom % 100) < rd_ready_pct);
    #100ps;
    if (fault_check && rd_fault_addr !== fault_expect) begin
      fail($sformatf("fault address 0x%012x, read issued at 0x%012x", rd_fault_addr, fault_expect));
    end
    fault_check = 1'b0;
    if (!rst_n) begin
      pending.delete();
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        pending_t entry;
        addr_t    last;
        int       s;
        s    = int'(rd_req.slot);
        last = rd_req.addr + (rd_req.line ? 63 : 31);
        req_count[s]++;
        if (!go[s]) fail($sformatf("slot %0d read before its go", s));
        if (job_abort[s] && abort_seen[s]) fail($sformatf("slot %0d read during its abort", s));
        if (rd_req.addr % (rd_req.line ? 64 : 32) != 0) fail("misaligned read");
        foreach (pending[i])
        if (pending[i].id == rd_req.id && pending[i].slot == rd_req.slot)
          fail("read id reused while outstanding");
        case (rd_req.rng)
          RngRoot: begin
            line_count++;
            if (!rd_req.line || rd_req.addr < root_low[s] || last >= root_high[s])
              fail($sformatf(
                   "slot %0d root read 0x%012x outside [0x%012x, 0x%012x)",
                   s,
                   rd_req.addr,
                   root_low[s],
                   root_high[s]
                   ));
          end
          RngSatbRing: begin
            if (rd_req.line || rd_req.addr < ring_low[s] || last >= ring_high[s])
              fail($sformatf("slot %0d SATB ring read 0x%012x outside its range", s, rd_req.addr));
          end
          RngSatbBuf: begin
            line_count++;
            if (!rd_req.line || rd_req.addr < window_low[s] || last >= window_high[s])
              fail($sformatf("slot %0d SATB buffer read 0x%012x outside the window", s, rd_req.addr
                   ));
          end
          default: fail("read with a wrong range class");
        endcase
        entry.slot        = rd_req.slot;
        entry.addr        = rd_req.addr;
        entry.line        = rd_req.line;
        entry.id          = rd_req.id;
        entry.issue_cycle = cycle;
        entry.ready_cycle = cycle + 2 + $urandom % max_latency;
        entry.next_beat   = 0;
        entry.poison      = 1'b0;
        entry.rng         = rd_req.rng;
        if (poison_next > 0 && rd_req.rng != RngSatbRing && rd_req.slot == poison_slot) begin
          poison_next--;
          entry.poison = poison_next == 0;
        end
        pending.push_back(entry);
      end

      // one beat a cycle from a random ready read, in order within a read
      begin
        int ready_list[$];
        ready_list.delete();
        foreach (pending[i]) begin
          if (pending[i].ready_cycle <= cycle
              || (job_abort[pending[i].slot] && pending[i].issue_cycle < cycle))
            ready_list.push_back(i);
        end
        if (ready_list.size() > 0 && ($urandom % 4) != 0) begin
          int    pick;
          addr_t beat_addr;
          pick          = ready_list[$urandom%ready_list.size()];
          beat_addr     = pending[pick].addr + addr_t'(pending[pick].next_beat * 32);
          rd_rsp_valid  = 1'b1;
          rd_rsp.slot   = pending[pick].slot;
          rd_rsp.id     = pending[pick].id;
          rd_rsp.beat   = pending[pick].next_beat[0];
          rd_rsp.last   = !pending[pick].line || pending[pick].next_beat == 1;
          rd_rsp.err    = 1'b0;
          rd_rsp.poison = pending[pick].poison;
          for (int word = 0; word < 4; word++) begin
            rd_rsp.data[word*64+:64] = word64(beat_addr + addr_t'(word * 8));
          end
          if (pending[pick].poison) begin
            fault_check  = 1'b1;
            fault_expect = pending[pick].addr;
          end
          if (!rd_room) fail("response room low");
          if (pending[pick].rng == RngSatbBuf && !job_abort[pending[pick].slot] && !buffer_live(
                  pending[pick].slot, pending[pick].addr
              ))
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

  ref_t expected_a         [       $];
  ref_t expected_b         [       $];
  int   received           [NumSlots];
  int   ref_ready_pct = 70;
  int   expected_total     [NumSlots];

  function automatic int owed(input int s);
    return (s == 0) ? expected_a.size() : expected_b.size();
  endfunction

  task automatic expect_ref(input int s, input ref_t value);
    if (s == 0) expected_a.push_back(value);
    else expected_b.push_back(value);
  endtask

  task automatic forget_refs(input int s);
    if (s == 0) expected_a.delete();
    else expected_b.delete();
  endtask

  initial ref_ready = 1'b0;

  always begin
    @(negedge clk);
    ref_ready = rst_n && (($urandom % 100) < ref_ready_pct);
    #100ps;
    if (rst_n && ref_valid && ref_ready && !job_abort[ref_slot]) begin
      int s;
      s = int'(ref_slot);
      if (!go[s]) fail($sformatf("slot %0d reference before its go", s));
      if (owed(s) == 0) begin
        fail($sformatf("unexpected reference 0x%016x of slot %0d", ref_out, s));
      end else begin
        ref_t want;
        want = (s == 0) ? expected_a.pop_front() : expected_b.pop_front();
        if (ref_out !== want)
          fail(
              $sformatf(
              "slot %0d reference %0d: got 0x%016x, expected 0x%016x", s, received[s], ref_out, want
              ));
      end
      received[s]++;
    end
  end

  // ==========================================================================
  // Host model
  // ==========================================================================

  localparam addr_t RingBase0 = 48'h0000_0040_1010;
  localparam addr_t RingBase1 = 48'h0000_0050_2020;
  addr_t window_base[NumSlots];
  addr_t window_size[NumSlots];

  int    ring_log2   [NumSlots];
  logic  compressed  [NumSlots];
  int    fault_seen  [NumSlots];
  addr_t fault_addr  [NumSlots];

  function automatic addr_t ring_base(input int s);
    return (s == 0) ? RingBase0 : RingBase1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && satb_fault_valid) begin
      fault_seen[satb_fault_slot] <= fault_seen[satb_fault_slot] + 1;
      fault_addr[satb_fault_slot] <= satb_fault_addr;
    end
  end

  function automatic addr_t round_down(input addr_t addr, input int size);
    return addr - addr_t'(addr % size);
  endfunction

  function automatic addr_t round_up(input addr_t addr, input int size);
    return round_down(addr + addr_t'(size - 1), size);
  endfunction

  task automatic set_ranges(input int s, input addr_t root_base, input int root_count);
    int    ref_bytes;
    addr_t window_end;
    window_end = window_base[s] + window_size[s];
    ref_bytes = compressed[s] ? 4 : 8;
    root_low[s] = round_down(root_base, 64);
    root_high[s] = round_up(root_base + addr_t'(root_count * ref_bytes), 64);
    ring_low[s] = round_down(ring_base(s), 32);
    ring_high[s] = round_up(ring_base(s) + addr_t'(16 << ring_log2[s]), 32);
    window_low[s] = round_down(window_base[s], 64);
    window_high[s] = round_up(window_base[s] + window_size[s], 64);
    // the widened window with its exact edge bits, as the job unit gives it
    ranges[s] = '0;
    ranges[s][RngSatbBuf].base = round_down(window_base[s], 64);
    ranges[s][RngSatbBuf].limit = 49'(round_up(window_base[s] + window_size[s], 64)) |
        49'({window_base[s][5:4], window_end[5:4]});
  endtask

  // Loads a job in a slot. Its go follows at once unless the caller gives it
  // later.
  task automatic load_job(input int s, input addr_t root_base, input int root_count,
                          input logic mode, input logic late_go = 1'b0);
    addr_t window_offset;
    window_offset  = (s == 0) ? 48'h0 : 48'h0000_1000_0000;
    compressed[s]  = mode;
    window_base[s] = 48'h0000_0AFF_8000 + window_offset + addr_t'(16 * ($urandom % 4));
    window_size[s] = 48'h0000_0010_0000 + addr_t'(16 * ($urandom % 4));
    @(negedge clk);
    ctx[s]                = '0;
    ctx[s].compressed     = mode;
    ctx[s].root_base      = root_base;
    ctx[s].root_count     = 16'(root_count);
    satb_cfg[s]           = '0;
    satb_cfg[s].ring_base = ring_base(s);
    satb_cfg[s].ring_log2 = 5'(ring_log2[s]);
    forget_refs(s);
    buffer_base[s].delete();
    buffer_bytes[s].delete();
    set_ranges(s, root_base, root_count);
    for (int index = 0; index < root_count; index++) begin
      expect_ref(s, ref_at(root_base + addr_t'(index * (mode ? 4 : 8)), mode));
    end
    received[s]       = 0;
    expected_total[s] = root_count;
    fault_seen[s]     = 0;
    job_load[s]       = 1'b1;
    job_active[s]     = 1'b1;
    job_abort[s]      = 1'b0;
    go[s]             = 1'b0;
    @(negedge clk);
    job_load[s] = 1'b0;
    if (!late_go) go[s] = 1'b1;
  endtask

  task automatic end_job(input int s);
    job_active[s] = 1'b0;
    go[s]         = 1'b0;
  endtask

  // Writes one SATB entry at the producer index and advances it.
  task automatic push_entry(input int s, input addr_t buffer, input int count);
    addr_t entry;
    int    ref_bytes;
    ref_bytes = compressed[s] ? 4 : 8;
    while (satb_cfg[s].prod - satb_cons[s] >= (32'd1 << ring_log2[s])) @(negedge clk);
    entry             = ring_base(s) + addr_t'((satb_cfg[s].prod % (32'd1 << ring_log2[s])) * 16);
    ring_mem[entry]   = 64'(buffer) | 64'hFFFF_0000_0000_0000;
    ring_mem[entry+8] = {32'hDEAD_0000, 32'(count)};
    for (int index = 0; index < count; index++) begin
      expect_ref(s, ref_at(buffer + addr_t'(index * ref_bytes), compressed[s]));
    end
    expected_total[s] += count;
    buffer_base[s].push_back(buffer);
    buffer_bytes[s].push_back(count * ref_bytes);
    satb_cfg[s].prod = satb_cfg[s].prod + 1;
    @(negedge clk);
  endtask

  function automatic addr_t random_buffer(input int s, input int count);
    addr_t offset;
    int    ref_bytes;
    ref_bytes = compressed[s] ? 4 : 8;
    offset    = addr_t'($urandom % (int'(window_size[s]) - count * ref_bytes));
    return window_base[s] + round_down(offset, ref_bytes);
  endfunction

  task automatic wait_drained(input int s, input int limit_cycles, input string name);
    int start;
    start = cycle;
    while (!(idle[s] && owed(
        s
    ) == 0)) begin
      @(negedge clk);
      if (cycle - start > limit_cycles) begin
        fail($sformatf(
             "%s: slot %0d not drained, %0d references left, idle %0d", name, s, owed(s), idle[s]));
        return;
      end
    end
    if (satb_cons[s] !== satb_cfg[s].prod)
      fail($sformatf("%s: slot %0d SATB_CONS %0d, PROD %0d", name, s, satb_cons[s], satb_cfg[s].prod
           ));
    wait_cycles(5);
    if (!idle[s]) fail($sformatf("%s: slot %0d idle dropped", name, s));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Raises a slot's abort until its reads are back, as the job unit does,
  // and checks that it reads nothing and sends no reference meanwhile.
  task automatic abort_slot(input int s);
    int start;
    @(negedge clk);
    job_abort[s] = 1'b1;
    wait_cycles(2);
    req_count[s] = 0;
    start = cycle;
    while ((pending_of(
        s
    ) != 0 || cycle - start < 60) && cycle - start < 5000) begin
      @(negedge clk);
      if (ref_valid && ref_slot == slot_t'(s)) fail($sformatf("slot %0d reference in abort", s));
    end
    if (req_count[s] != 0) fail($sformatf("slot %0d read issued during abort", s));
    if (pending_of(s) != 0) fail($sformatf("slot %0d reads still out after abort", s));
    end_job(s);
    @(negedge clk);
    job_abort[s] = 1'b0;
  endtask

  // idle must never be seen while references are still owed to the filter
  always @(negedge clk) begin
    #200ps;
    for (int s = 0; s < NumSlots; s++) begin
      if (rst_n && job_active[s] && !job_abort[s] && !job_load[s] && idle[s]
          && fault_seen[s] == 0) begin
        if (owed(s) != 0) fail($sformatf("slot %0d idle with %0d references owed", s, owed(s)));
        if (!satb_cfg[s].closed) fail($sformatf("slot %0d idle with the ring open", s));
      end
    end
  end

  // The ring drains at the first clock edge that sees it closed with
  // SATB_CONS equal to SATB_PROD. From then to the next load no entry of the
  // slot may be read. Entry reads are counted per job.
  logic [NumSlots-1:0] drained_seen;
  int                  entry_reads  [NumSlots];

  initial begin
    drained_seen = '0;
    entry_reads  = '{0, 0};
  end

  always @(posedge clk) begin
    for (int s = 0; s < NumSlots; s++) begin
      if (!rst_n || job_load[s]) begin
        drained_seen[s] <= 1'b0;
        entry_reads[s]  <= 0;
      end else begin
        if (job_active[s] && !job_abort[s] && satb_cfg[s].closed
            && satb_cons[s] == satb_cfg[s].prod) begin
          drained_seen[s] <= 1'b1;
        end
        if (rd_req_valid && rd_req_ready && rd_req.rng == RngSatbRing
            && rd_req.slot == slot_t'(s)) begin
          entry_reads[s] <= entry_reads[s] + 1;
          if (drained_seen[s]) fail($sformatf("slot %0d SATB entry read after the drain", s));
        end
      end
    end
  end

  // never idle with an entry read open or a fetched entry's buffer unread
  always @(negedge clk) begin
    #200ps;
    for (int s = 0; s < NumSlots; s++) begin
      if (rst_n && job_active[s] && !job_abort[s] && !job_load[s] && idle[s]
          && fault_seen[s] == 0) begin
        foreach (pending[i]) begin
          if (pending[i].slot == slot_t'(s) && pending[i].rng == RngSatbRing)
            fail($sformatf("slot %0d idle with a SATB entry read open", s));
        end
        if (satb_cons[s] != 32'(entry_reads[s]))
          fail($sformatf(
               "slot %0d idle with %0d entries read and SATB_CONS %0d",
               s,
               entry_reads[s],
               satb_cons[s]
               ));
      end
    end
  end

  // ==========================================================================
  // Tests in slot 0, as in release 1.0
  // ==========================================================================

  task automatic test_roots();
    int counts[] = '{0, 1, 2, 3, 7, 8, 9, 15, 16, 17, 31, 100, 257, 1000};
    for (int mode = 0; mode < 2; mode++) begin
      foreach (counts[i]) begin
        for (int align = 0; align < 64; align += (mode ? 4 : 8) * (1 + $urandom % 3)) begin
          addr_t base;
          base = 48'h0000_0100_0000 + addr_t'(($urandom % 4096) * 64 + align);
          ring_log2[0] = 2;
          load_job(0, base, counts[i], mode[0]);
          satb_cfg[0].closed = 1'b1;
          wait_drained(0, 20000, $sformatf("roots %0d at +%0d mode %0d", counts[i], align, mode));
          end_job(0);
        end
      end
    end
    // arrays across a 16 MiB line-address carry
    for (int mode = 0; mode < 2; mode++) begin
      ring_log2[0] = 2;
      load_job(0, 48'h0000_00FF_FF00 + addr_t'(mode * 4), 200, mode[0]);
      satb_cfg[0].closed = 1'b1;
      wait_drained(0, 20000, $sformatf("roots across a carry, mode %0d", mode));
      end_job(0);
    end
    // the largest root array
    ring_log2[0] = 2;
    load_job(0, 48'h0000_0200_0008, 65535, 1'b0);
    satb_cfg[0].closed = 1'b1;
    wait_drained(0, 400000, "roots 65535");
    end_job(0);
  endtask

  task automatic fill_ring(input int s, input int entries, input int close_after);
    for (int entry = 0; entry < entries; entry++) begin
      int count;
      case ($urandom % 6)
        0: count = 0;
        1: count = 1;
        2: count = 1 + $urandom % 8;
        default: count = $urandom % 300;
      endcase
      if (entry == close_after) satb_cfg[s].closed = 1'b1;
      if (drained_seen[s]) break;
      push_entry(s, random_buffer(s, count), count);
      wait_cycles($urandom % 60);
    end
    satb_cfg[s].closed = 1'b1;
  endtask

  task automatic test_satb(input int jobs);
    for (int job = 0; job < jobs; job++) begin
      int entries;
      int close_after;
      ring_log2[0] = 1 + $urandom % 3;
      entries      = 1 + $urandom % 20;
      close_after  = $urandom % (entries + 1);
      load_job(0, 48'h0000_0300_0000 + addr_t'(($urandom % 64) * 8), $urandom % 40, job[0]);
      fill_ring(0, entries, close_after);
      wait_drained(0, 100000, $sformatf("SATB job %0d", job));
      end_job(0);
    end
  endtask

  // Misaligned, below or past the window: fault with the entry address.
  // Kind 5 ends far past a window whose end is just above a 16 MiB line, so
  // the low half of the buffer end and the pad carry twice.
  task automatic test_bad_satb(input int s);
    for (int kind = 0; kind < 6; kind++) begin
      addr_t buffer;
      int    count;
      addr_t entry;
      ring_log2[s] = 2;
      load_job(s, 48'h0000_0300_0000, 5, 1'b0);
      if (kind == 5) begin
        window_base[s] = 48'h0000_0AFF_FF00;
        window_size[s] = 48'h0000_0000_0110;
        set_ranges(s, 48'h0000_0300_0000, 5);
        push_entry(s, window_base[s], 4);
      end else begin
        push_entry(s, random_buffer(s, 10), 10);
      end
      count = 4;
      case (kind)
        0: buffer = random_buffer(s, count) + 4;
        1: buffer = window_base[s] - 16;
        2: buffer = window_base[s] + window_size[s] - 24;
        3: begin
          buffer = window_base[s] + window_size[s] - 32;
          count  = 5;
        end
        4: buffer = 48'hFFFF_FFFF_FF00;
        default: begin
          buffer = 48'h0000_0AFF_FFF0;
          count  = 32'h001F_FFFC;
        end
      endcase
      entry = ring_base(s) + addr_t'((satb_cfg[s].prod % (32'd1 << ring_log2[s])) * 16);
      ring_mem[entry] = 64'(buffer);
      ring_mem[entry+8] = 64'(count);
      satb_cfg[s].prod = satb_cfg[s].prod + 1;
      begin
        int start;
        start = cycle;
        while (fault_seen[s] == 0 && cycle - start < 5000) @(negedge clk);
      end
      if (fault_seen[s] != 1)
        fail($sformatf("slot %0d bad SATB %0d: fault count %0d", s, kind, fault_seen[s]));
      else if (fault_addr[s] !== entry)
        fail($sformatf(
             "slot %0d bad SATB %0d: fault address 0x%012x, expected 0x%012x",
             s,
             kind,
             fault_addr[s],
             entry
             ));
      // the job unit aborts; nothing is requested afterwards
      abort_slot(s);
    end
    // the same edge cases inside the window are accepted
    ring_log2[s] = 2;
    load_job(s, 48'h0000_0300_0000, 3, 1'b1);
    push_entry(s, window_base[s], 4);
    push_entry(s, window_base[s] + window_size[s] - 16, 4);
    push_entry(s, window_base[s] + window_size[s], 0);
    satb_cfg[s].closed = 1'b1;
    wait_drained(s, 20000, "window edges");
    if (fault_seen[s] != 0) fail("fault for a buffer on the window edge");
    end_job(s);
  endtask

  task automatic test_abort_and_poison();
    // abort in mid-stream, then a clean job
    ring_log2[0] = 3;
    load_job(0, 48'h0000_0400_0010, 3000, 1'b0);
    push_entry(0, random_buffer(0, 200), 200);
    wait_cycles(300 + $urandom % 300);
    abort_slot(0);
    load_job(0, 48'h0000_0400_0010, 300, 1'b1);
    satb_cfg[0].closed = 1'b1;
    wait_drained(0, 20000, "after abort");
    end_job(0);

    // a poisoned line sends nothing from that line, and its address is given
    load_job(0, 48'h0000_0400_0000, 64, 1'b0);
    for (int index = 0; index < 8; index++) expected_a.delete(16);
    poison_slot = 1'b0;
    poison_next = 3;
    satb_cfg[0].closed = 1'b1;
    wait_drained(0, 20000, "poisoned line");
    poison_next = 0;
    end_job(0);
  endtask

  task automatic test_reset();
    ring_log2[0] = 2;
    load_job(0, 48'h0000_0500_0000, 2000, 1'b0);
    push_entry(0, random_buffer(0, 100), 100);
    wait_cycles(200 + $urandom % 200);
    rst_n = 1'b0;
    end_job(0);
    wait_cycles(3);
    if (rd_req_valid || ref_valid || satb_fault_valid) fail("outputs active in reset");
    if (satb_cons[0] !== 0) fail("SATB_CONS in reset");
    @(negedge clk);
    rst_n = 1'b1;
    // a job in the first cycle after reset
    load_job(0, 48'h0000_0500_0040, 50, 1'b1);
    push_entry(0, random_buffer(0, 30), 30);
    satb_cfg[0].closed = 1'b1;
    wait_drained(0, 20000, "after reset");
    end_job(0);
  endtask

  // ==========================================================================
  // Tests with both slots
  // ==========================================================================

  // Both slots take roots and SATB buffers at once, with rings small enough
  // to wrap, closing at a random point in each.
  task automatic test_interleaved(input int jobs);
    for (int job = 0; job < jobs; job++) begin
      ring_log2[0] = 1 + $urandom % 2;
      ring_log2[1] = 1 + $urandom % 2;
      load_job(0, 48'h0000_0600_0000 + addr_t'(($urandom % 64) * 8), 100 + $urandom % 400, job[0]);
      load_job(1, 48'h0000_0700_0000 + addr_t'(($urandom % 64) * 8), 100 + $urandom % 400, !job[0]);
      fork
        fill_ring(0, 8 + $urandom % 8, $urandom % 16);
        fill_ring(1, 8 + $urandom % 8, $urandom % 16);
      join
      wait_drained(0, 100000, $sformatf("interleaved job %0d", job));
      wait_drained(1, 100000, $sformatf("interleaved job %0d", job));
      if (satb_cons[0] < (32'd1 << ring_log2[0]) || satb_cons[1] < (32'd1 << ring_log2[1]))
        fail("a ring did not wrap");
      end_job(0);
      end_job(1);
    end
  endtask

  // Slot 1 is loaded with work but gets its go only after slot 0 has
  // drained, and reads and sends nothing before it.
  task automatic test_late_go();
    ring_log2[0] = 2;
    ring_log2[1] = 2;
    load_job(1, 48'h0000_0800_0008, 500, 1'b0, 1'b1);
    push_entry(1, random_buffer(1, 50), 50);
    satb_cfg[1].closed = 1'b1;
    load_job(0, 48'h0000_0900_0000, 700, 1'b1);
    push_entry(0, random_buffer(0, 90), 90);
    satb_cfg[0].closed = 1'b1;
    req_count[1] = 0;
    wait_drained(0, 100000, "slot 0 before slot 1 goes");
    if (idle[1]) fail("slot 1 idle with its work before its go");
    if (req_count[1] != 0 || received[1] != 0) fail("slot 1 active before its go");
    wait_cycles(100);
    go[1] = 1'b1;
    wait_drained(1, 100000, "slot 1 after a late go");
    end_job(0);
    end_job(1);
  endtask

  // Slot 1 aborts in mid-stream while slot 0 streams on, then slot 1 runs a
  // clean job beside slot 0. Then the same with the slots swapped, and with a
  // SATB fault in slot 1.
  task automatic test_abort_one(input int victim);
    int other;
    other = 1 - victim;
    ring_log2[0] = 3;
    ring_log2[1] = 3;
    load_job(other, 48'h0000_0A00_0010, 3000, 1'b1);
    load_job(victim, 48'h0000_0B00_0010, 3000, 1'b0);
    push_entry(other, random_buffer(other, 200), 200);
    push_entry(victim, random_buffer(victim, 200), 200);
    wait_cycles(600 + $urandom % 600);
    abort_slot(victim);
    load_job(victim, 48'h0000_0B00_0010, 300, 1'b1);
    push_entry(victim, random_buffer(victim, 40), 40);
    satb_cfg[victim].closed = 1'b1;
    push_entry(other, random_buffer(other, 100), 100);
    satb_cfg[other].closed = 1'b1;
    wait_drained(victim, 100000, "slot after its abort");
    wait_drained(other, 100000, "slot beside an abort");
    end_job(0);
    end_job(1);
  endtask

  // a poisoned line in slot 1 while slot 0 streams
  task automatic test_poison_one();
    ring_log2[0] = 2;
    ring_log2[1] = 2;
    load_job(0, 48'h0000_0C00_0000, 800, 1'b0);
    load_job(1, 48'h0000_0D00_0000, 64, 1'b0);
    for (int index = 0; index < 8; index++) expected_b.delete(16);
    poison_slot = 1'b1;
    poison_next = 3;
    satb_cfg[0].closed = 1'b1;
    satb_cfg[1].closed = 1'b1;
    wait_drained(1, 20000, "poisoned line of slot 1");
    wait_drained(0, 20000, "slot beside a poisoned line");
    poison_next = 0;
    end_job(0);
    end_job(1);
  endtask

  // Two entries are handed over and read, the ring is closed and drains,
  // and a third entry is handed over 2 to 60 cycles later, while the other
  // slot streams. The third entry must not be read, and the next job of the
  // slot must read its own buffer.
  task automatic test_late_entry(input int s);
    int    other;
    int    reads;
    addr_t entry;
    int    start;
    other = 1 - s;
    ring_log2[0] = 2;
    ring_log2[1] = 2;
    load_job(other, 48'h0000_0E00_0000, 2000, 1'b0);
    push_entry(other, random_buffer(other, 200), 200);
    load_job(s, 48'h0000_0F00_0000, 40, 1'b1);
    push_entry(s, random_buffer(s, 30), 30);
    push_entry(s, random_buffer(s, 11), 11);
    start = cycle;
    while (satb_cons[s] != 2 && cycle - start < 20000) @(negedge clk);
    satb_cfg[s].closed = 1'b1;
    wait_cycles(2 + $urandom % 59);
    if (!drained_seen[s]) fail($sformatf("slot %0d ring not drained after its close", s));
    reads = entry_reads[s];
    entry = ring_base(s) + addr_t'((satb_cfg[s].prod % (32'd1 << ring_log2[s])) * 16);
    ring_mem[entry] = 64'(random_buffer(s, 11));
    ring_mem[entry+8] = 64'(11);
    satb_cfg[s].prod = satb_cfg[s].prod + 1;
    wait_cycles(400);
    if (entry_reads[s] != reads || satb_cons[s] != 2)
      fail($sformatf(
           "slot %0d late entry read: %0d entry reads, SATB_CONS %0d",
           s,
           entry_reads[s] - reads,
           satb_cons[s]
           ));
    if (owed(s) != 0 || !idle[s])
      fail($sformatf("slot %0d not idle after the close, %0d references owed", s, owed(s)));
    end_job(s);

    // the next job reads its own entry
    load_job(s, 48'h0000_0F00_0000, 10, 1'b1);
    push_entry(s, random_buffer(s, 20), 20);
    satb_cfg[s].closed = 1'b1;
    wait_drained(s, 20000, "job after a late entry");
    end_job(s);
    satb_cfg[other].closed = 1'b1;
    wait_drained(other, 100000, "slot beside a late entry");
    end_job(other);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors      = 0;
    cycle       = 0;
    rst_n       = 1'b0;
    ctx         = '0;
    ranges      = '0;
    satb_cfg    = '0;
    job_load    = '0;
    job_active  = '0;
    job_abort   = '0;
    go          = '0;
    ring_log2   = '{2, 2};
    compressed  = '{1'b0, 1'b0};
    fault_seen  = '{0, 0};
    req_count   = '{0, 0};
    received    = '{0, 0};
    poison_next = 0;
    poison_slot = 1'b0;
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
    test_bad_satb(0);
    test_abort_and_poison();
    test_reset();

    test_interleaved(6);
    test_late_go();
    test_abort_one(1);
    test_abort_one(0);
    test_bad_satb(1);
    test_poison_one();
    test_late_entry(0);
    test_late_entry(1);

    $display("cycles %0d, line reads %0d", cycle, line_count);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
