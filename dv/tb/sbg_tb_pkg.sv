// ============================================================================
// sbg_tb_pkg.sv : testbench memory, ranges and case files
// ============================================================================

package sbg_tb_pkg;

  import sbg_pkg::*;

  // --------------------------------------------------------------------------
  // Fixed memory map of the host rings
  // --------------------------------------------------------------------------

  localparam int unsigned NumInst = 4;

  // Host 1 keeps the layout of host 0 at its own device bases: its data lies
  // SlotDataOffset above host 0's and its rings in a page of their own.
  localparam addr_t JobRingBase = 48'hF000_0000_0000;
  localparam addr_t CplRingBase = 48'hF000_0010_0000;
  localparam addr_t SatbRingBase = 48'hF000_0020_0000;
  localparam addr_t RingStride = 48'h0000_0001_0000;
  localparam addr_t SlotRingOffset = 48'h0F00_0000_0000;
  localparam addr_t SlotDataOffset = 48'hF100_0000_0000;

  // default window of each slot, from its lowest data address to its rings' end
  localparam addr_t WindowBase[NumSlots] = '{48'h0010_0000_0000, 48'hF110_0000_0000};
  localparam addr_t WindowLimit[NumSlots] = '{48'hF000_0100_0000, 48'hFF00_0100_0000};
  localparam int unsigned JobRingLog2 = 4;
  localparam int unsigned CplRingLog2 = 4;
  localparam int unsigned SatbRingLog2 = 8;
  localparam int unsigned JobSlotBytes = 64;
  localparam int unsigned CplSlotBytes = 32;
  localparam int unsigned SatbSlotBytes = 16;

  // Through its reset synchronizer an instance runs on at the first two rising
  // edges after rst_ni falls and shows its reset values from the third. Its
  // ring link, interrupt and activity flops are reset synchronously, so they
  // take their reset values at the third edge and are sampled from the
  // fourth. After rst_ni rises
  // its logic first acts at the fifth edge.
  localparam int unsigned ResetRunEdges = 2;
  localparam int unsigned ResetLinkEdges = ResetRunEdges + 1;
  localparam int unsigned ResetReleaseEdges = 4;

  localparam int unsigned AbortBound = 256;
  localparam int unsigned TermTarget = 200;
  localparam int unsigned RateTarget = 60;

  function automatic addr_t job_ring(int unsigned slot, int unsigned inst);
    return JobRingBase + SlotRingOffset * slot + RingStride * inst;
  endfunction

  function automatic addr_t cpl_ring(int unsigned slot, int unsigned inst);
    return CplRingBase + SlotRingOffset * slot + RingStride * inst;
  endfunction

  function automatic addr_t satb_ring(int unsigned slot, int unsigned inst);
    return SatbRingBase + SlotRingOffset * slot + RingStride * inst;
  endfunction

  function automatic addr_t job_slot(int unsigned slot, int unsigned inst, logic [31:0] index);
    return job_ring(slot, inst) + addr_t'(JobSlotBytes) * addr_t'(index[JobRingLog2-1:0]);
  endfunction

  function automatic addr_t cpl_slot(int unsigned slot, int unsigned inst, logic [31:0] index);
    return cpl_ring(slot, inst) + addr_t'(CplSlotBytes) * addr_t'(index[CplRingLog2-1:0]);
  endfunction

  function automatic addr_t satb_slot(int unsigned slot, int unsigned inst, logic [31:0] index);
    return satb_ring(slot, inst) + addr_t'(SatbSlotBytes) * addr_t'(index[SatbRingLog2-1:0]);
  endfunction

  // --------------------------------------------------------------------------
  // Run state
  // --------------------------------------------------------------------------

  longint unsigned cycle;
  int unsigned errors;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  function automatic void note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  // --------------------------------------------------------------------------
  // Memory behaviour
  // --------------------------------------------------------------------------

  bit trace_memory;
  bit trace_ring;
  bit fixed_latency;
  int unsigned fixed_cycles = 120;
  bit interleave;

  typedef enum logic [1:0] {
    InjectNone   = 2'd0,
    InjectSlvErr = 2'd1,
    InjectDecErr = 2'd2,
    InjectPoison = 2'd3
  } inject_e;

  // keyed by 32-byte beat address, per slot
  inject_e injections[NumSlots][addr_t];

  // next heap read after a number of others fails on every beat
  inject_e heap_fault_kind[NumSlots];
  int heap_fault_skip[NumSlots];
  int heap_fault_inst[NumSlots];
  addr_t heap_fault_addr[NumSlots];
  int unsigned heap_fault_beats[NumSlots];

  // the writes of one range after a number of others fail, counted on one
  // instance or on the first that matches, before or after DONE reached it
  typedef enum logic [1:0] {
    PhaseAny  = 2'd0,
    PhaseMark = 2'd1,
    PhaseDone = 2'd2
  } write_phase_e;

  inject_e write_fault_kind[NumSlots];
  mem_range_e write_fault_range[NumSlots];
  write_phase_e write_fault_phase[NumSlots];
  int write_fault_skip[NumSlots];
  int unsigned write_fault_count[NumSlots];
  int write_fault_inst[NumSlots];
  addr_t write_fault_addr[NumSlots][$];
  longint unsigned write_fault_b_cycle[NumSlots];

  // the reads of one range after a number of others fail, on the first
  // instance that reads that range, on one beat or both
  inject_e read_fault_kind[NumSlots] = '{InjectNone, InjectNone};
  mem_range_e read_fault_range[NumSlots];
  int read_fault_skip[NumSlots];
  int read_fault_inst[NumSlots];
  addr_t read_fault_addr[NumSlots];
  addr_t read_fault_beat_addr[NumSlots][$];
  longint unsigned read_fault_cycle[NumSlots];

  // first cycle of the last new AR or AW of each instance before its record
  longint unsigned request_cycle[NumSlots][NumInst];

  // next R beat of one instance that is not a descriptor beat, faulted at once
  int beat_fault_inst[NumSlots] = '{-1, -1};
  inject_e beat_fault_kind[NumSlots] = '{InjectNone, InjectNone};

  // read latency of one instance's memory, zero for the timing mode in force
  int unsigned slow_read_cycles[NumInst];

  // read latency of one slot's reads on every instance, zero likewise
  int unsigned slow_slot_cycles[NumSlots];

  // --------------------------------------------------------------------------
  // Shared sparse memory, 64-bit words keyed by byte address
  // --------------------------------------------------------------------------

  logic [63:0] memory[addr_t];
  logic [63:0] snapshot[NumSlots][addr_t];

  function automatic logic [63:0] mem_read_word(addr_t addr);
    addr_t key = {addr[47:3], 3'b000};
    return memory.exists(key) ? memory[key] : 64'h0;
  endfunction

  function automatic void mem_write_word(addr_t addr, logic [63:0] word);
    memory[{addr[47:3], 3'b000}] = word;
  endfunction

  function automatic logic [255:0] mem_read_beat(addr_t addr);
    logic [255:0] beat;
    for (int w = 0; w < 4; w++) begin
      beat[64*w+:64] = mem_read_word({addr[47:5], 5'b00000} + 48'(8 * w));
    end
    return beat;
  endfunction

  function automatic void mem_write_beat(addr_t addr, logic [255:0] data, logic [31:0] strb);
    addr_t        word_addr;
    logic  [63:0] word;
    for (int w = 0; w < 4; w++) begin
      if (strb[8*w+:8] != 8'h00) begin
        word_addr = {addr[47:5], 5'b00000} + 48'(8 * w);
        word      = mem_read_word(word_addr);
        for (int b = 0; b < 8; b++) begin
          if (strb[8*w+b]) word[8*b+:8] = data[64*w+8*b+:8];
        end
        mem_write_word(word_addr, word);
      end
    end
  endfunction

  function automatic void mem_zero(addr_t base, logic [63:0] bytes);
    for (logic [63:0] offset = 0; offset < bytes; offset += 8) begin
      memory.delete(base + addr_t'(offset));
    end
  endfunction

  // Host 1's memory starts at its data offset, and everything below is host 0's.
  // A case may move that boundary down to host 0's last ring (data_base).
  addr_t slot_data_base = SlotDataOffset;

  function automatic int unsigned slot_of(addr_t addr);
    return addr >= slot_data_base ? 1 : 0;
  endfunction

  // Each host saves and restores only its own memory, because the other job runs on.
  function automatic void mem_save(int unsigned slot);
    snapshot[slot].delete();
    foreach (memory[addr]) if (slot_of(addr) == slot) snapshot[slot][addr] = memory[addr];
  endfunction

  function automatic void mem_restore(int unsigned slot);
    addr_t own[$];
    foreach (memory[addr]) if (slot_of(addr) == slot) own.push_back(addr);
    foreach (own[k]) memory.delete(own[k]);
    foreach (snapshot[slot][addr]) memory[addr] = snapshot[slot][addr];
  endfunction

  function automatic bit mem_load(string path);
    int           fd;
    string        line;
    logic  [63:0] addr;
    logic  [63:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(
        line, fd
    ) != 0) begin
      line = strip_comment(line);
      if ($sscanf(line, "%h %h", addr, word) == 2) mem_write_word(addr_t'(addr), word);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Access ranges per instance
  // --------------------------------------------------------------------------

  typedef struct packed {
    mem_range_e         rng;
    addr_t              base;
    logic [AddrWidth:0] limit;
  } tb_range_t;

  tb_range_t ranges[NumSlots][NumInst][$];

  // window of each slot as the host programmed it on each instance, empty at reset
  addr_t window_base[NumSlots][NumInst];
  addr_t window_limit[NumSlots][NumInst];

  function automatic bit range_writable(mem_range_e rng);
    return rng inside {RngBitmap, RngLive, RngSpill, RngCplRing, RngDisc};
  endfunction

  function automatic void add_range(int unsigned slot, int unsigned inst, mem_range_e rng,
                                    addr_t base, logic [63:0] bytes);
    tb_range_t entry;
    if (bytes == 0) return;
    entry.rng   = rng;
    entry.base  = base;
    entry.limit = {1'b0, base} + bytes[AddrWidth:0];
    ranges[slot][inst].push_back(entry);
  endfunction

  function automatic void ring_ranges(int unsigned slot, int unsigned inst);
    ranges[slot][inst].delete();
    add_range(slot, inst, RngJobRing, job_ring(slot, inst), 64'(JobSlotBytes) << JobRingLog2);
    add_range(slot, inst, RngCplRing, cpl_ring(slot, inst), 64'(CplSlotBytes) << CplRingLog2);
    add_range(slot, inst, RngSatbRing, satb_ring(slot, inst), 64'(SatbSlotBytes) << SatbRingLog2);
  endfunction

  // A job that fails the window check may touch only its completion record.
  function automatic void record_range(int unsigned slot, int unsigned inst);
    ranges[slot][inst].delete();
    add_range(slot, inst, RngCplRing, cpl_ring(slot, inst), 64'(CplSlotBytes) << CplRingLog2);
  endfunction

  function automatic logic [63:0] round_up(logic [63:0] value, logic [63:0] unit_bytes);
    return ((value + unit_bytes - 1) / unit_bytes) * unit_bytes;
  endfunction

  function automatic void job_ranges(int unsigned slot, int unsigned inst, logic [7:0][63:0] desc,
                                     addr_t win_base, logic [63:0] win_bytes);
    logic [63:0] limit = {23'h0, desc[DescWordLimit][40:0]};
    logic [63:0] ref_bytes = desc[DescWordHeapPa][DescFlagCompressed] ? 64'd4 : 64'd8;
    ring_ranges(slot, inst);
    add_range(slot, inst, RngHeap, desc[DescWordHeapPa][47:0], limit);
    add_range(slot, inst, RngBitmap, desc[DescWordBitmap][47:0], round_up(limit, 8192) / 128);
    add_range(slot, inst, RngLive, desc[DescWordLive][47:0], round_up(
              round_up(limit, 1 << 20) / 262144, 64));
    add_range(slot, inst, RngSpill, desc[DescWordSpill][47:0],
              64'(desc[DescWordSpill][63:48]) * 64);
    add_range(slot, inst, RngRoot, desc[DescWordRoot][47:0],
              64'(desc[DescWordRoot][63:48]) * ref_bytes);
    add_range(slot, inst, RngSatbBuf, win_base, win_bytes);
  endfunction

  // A read may cover bytes beside its range, because it is aligned to its size.
  function automatic int range_of_read(int unsigned slot, int unsigned inst, addr_t addr,
                                       int unsigned bytes);
    logic [AddrWidth:0] first = {1'b0, addr};
    logic [AddrWidth:0] last = first + (AddrWidth + 1)'(bytes);
    for (int k = 0; k < ranges[slot][inst].size(); k++) begin
      if (!(ranges[slot][inst][k].rng inside {RngCplRing, RngDisc}) &&
          first < ranges[slot][inst][k].limit &&
          last > {1'b0, ranges[slot][inst][k].base})
        return int'(ranges[slot][inst][k].rng);
    end
    return -1;
  endfunction

  function automatic int range_of_write(int unsigned slot, int unsigned inst, addr_t addr,
                                        logic [31:0] strb);
    logic [AddrWidth:0] first = {1'b0, addr};
    logic [AddrWidth:0] low = '1;
    logic [AddrWidth:0] high = '0;
    if (strb == 0) return int'(RngHeap);
    for (int b = 0; b < 32; b++) begin
      if (strb[b]) begin
        if (first + (AddrWidth + 1)'(b) < low) low = first + (AddrWidth + 1)'(b);
        high = first + (AddrWidth + 1)'(b + 1);
      end
    end
    for (int k = 0; k < ranges[slot][inst].size(); k++) begin
      if (range_writable(ranges[slot][inst][k].rng) &&
          low >= {1'b0, ranges[slot][inst][k].base} && high <= ranges[slot][inst][k].limit)
        return int'(ranges[slot][inst][k].rng);
    end
    return -1;
  endfunction

  function automatic bit in_range(int unsigned slot, int unsigned inst, mem_range_e rng,
                                  addr_t addr);
    for (int k = 0; k < ranges[slot][inst].size(); k++) begin
      if (ranges[slot][inst][k].rng == rng &&
          {1'b0, addr} >= {1'b0, ranges[slot][inst][k].base} &&
          {1'b0, addr} < ranges[slot][inst][k].limit)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // The whole access lies in the slot's window on that instance.
  function automatic bit in_window(int unsigned slot, int unsigned inst, addr_t addr,
                                   int unsigned bytes);
    return window_limit[slot][inst] > window_base[slot][inst] &&
        addr >= window_base[slot][inst] &&
        {1'b0, addr} + (AddrWidth + 1)'(bytes) <= {1'b0, window_limit[slot][inst]};
  endfunction

  // --------------------------------------------------------------------------
  // Events seen by the memory models and monitors
  // --------------------------------------------------------------------------

  longint unsigned last_response[NumSlots][NumInst];
  longint unsigned cpl_aw_cycle[NumSlots][NumInst];
  bit recorded[NumSlots][NumInst];
  longint unsigned cpl_aw_first[NumSlots][NumInst];
  longint unsigned cpl_quiet_from[NumSlots][NumInst];
  longint unsigned cpl_room_cycle[NumSlots][NumInst];
  longint unsigned link_down_cycle[NumSlots][NumInst];
  longint unsigned cpl_b_cycle[NumSlots][NumInst];
  int unsigned cpl_writes[NumSlots][NumInst];
  int unsigned spill_writes[NumSlots][NumInst];
  int unsigned marks[NumSlots][NumInst];
  longint unsigned abort_msg_cycle[NumSlots][NumInst];
  longint unsigned host_abort_cycle[NumSlots][NumInst];
  int unsigned link_credits[NumSlots][NumInst];
  longint unsigned done_cycle[NumSlots][NumInst];
  longint unsigned done_msg_cycle[NumSlots][NumInst];
  int unsigned job_reads[NumSlots][NumInst];
  addr_t job_read_addrs[NumSlots][NumInst][$];

  // ring traffic of the current job
  longint unsigned token_out_cycle[NumSlots][NumInst];
  longint unsigned ref_in_cycle[NumSlots][NumInst];
  int unsigned own_ref_run[NumSlots][NumInst];
  bit abort_sent[NumSlots][NumInst][int];
  int unsigned refs_sent[NumSlots][NumInst];
  int unsigned refs_arrived[NumSlots][NumInst];
  bit go_seen[NumSlots][NumInst];
  int unsigned reads_open[NumSlots][NumInst];
  bit work_idle[NumSlots][NumInst];

  // writes from AW to B, and the last cycle in which each link was down at
  // either end, for resets that no job block sees
  int unsigned writes_open[NumSlots][NumInst];
  longint unsigned sender_down_cycle[NumInst];
  longint unsigned receiver_down_cycle[NumInst];

  // link outputs of each instance as driven now, for tests that act between
  // edges, and the last edge at which each reset instance still ran
  bit ring_out_valid_now[NumInst];
  logic [NumSlots-1:0] ring_in_credit_now[NumInst];
  logic ring_out_up_now[NumInst];
  logic ring_in_link_up_now[NumInst];
  longint unsigned reset_last_run[NumInst];

  // rising edges at which the reset valid check of each instance was armed
  int unsigned reset_valid_edges[NumInst];

  // memory port request channels, indexing the levels and holds below
  typedef enum int unsigned {
    ChanAr = 0,
    ChanAw = 1,
    ChanW  = 2
  } axi_chan_e;

  localparam int unsigned NumReqChans = 3;

  // Request valids and readies of each memory port as driven now, the readies
  // that a reset test makes the memory model hold low, and a write burst with
  // a beat taken and its last beat still to come
  logic [NumReqChans-1:0] axi_valid_now[NumInst];
  logic [NumReqChans-1:0] axi_ready_now[NumInst];
  bit ready_hold[NumInst][NumReqChans];
  bit write_burst_open[NumInst];

  // termination and measurements
  bit measuring;
  bit terminated[NumSlots];
  longint unsigned term_latency[NumSlots];
  longint unsigned mark_times[NumSlots][NumInst][$];
  longint unsigned abort_latency_worst[NumSlots];
  bit abort_latency_seen[NumSlots];

  // host state read by the monitors
  longint unsigned host_progress;
  bit block_active[NumSlots];
  bit satb_closed[NumSlots][NumInst];
  bit in_reset[NumInst];
  job_tag_t current_tag[NumSlots];
  longint unsigned block_start[NumSlots];
  longint unsigned doorbell_cycle[NumSlots];
  longint unsigned watchdog_cycles = 64'd2_000_000;

  // the two hosts' programs, and the job of each slot as the other host sees it
  bit powered;
  bit host_finished[NumSlots];
  int unsigned blocks_done[NumSlots];
  int unsigned bitmap_fills[NumSlots][NumInst];
  int unsigned resets_done[NumInst];

  // host mutator: spill writes awaiting their response, and the first read of
  // each watched 64-byte line since the doorbells
  int unsigned spill_open[NumSlots][NumInst];
  bit line_watch[NumSlots][addr_t];
  longint unsigned line_read[NumSlots][addr_t];

  // descriptor read, its last beat and the first other read of the job, for
  // aborts timed against the phases of a job
  longint unsigned desc_ar_cycle[NumSlots][NumInst];
  longint unsigned desc_data_cycle[NumSlots][NumInst];
  longint unsigned run_read_cycle[NumSlots][NumInst];

  function automatic addr_t line_of(addr_t addr);
    return {addr[47:6], 6'h00};
  endfunction

  function automatic void clear_events(int unsigned slot);
    for (int i = 0; i < NumInst; i++) begin
      cpl_aw_cycle[slot][i]     = 0;
      recorded[slot][i]         = 1'b0;
      cpl_aw_first[slot][i]     = 0;
      cpl_quiet_from[slot][i]   = 0;
      link_down_cycle[slot][i]  = 0;
      token_out_cycle[slot][i]  = 0;
      ref_in_cycle[slot][i]     = 0;
      cpl_b_cycle[slot][i]      = 0;
      marks[slot][i]            = 0;
      abort_msg_cycle[slot][i]  = 0;
      host_abort_cycle[slot][i] = 0;
      refs_sent[slot][i]        = 0;
      refs_arrived[slot][i]     = 0;
      go_seen[slot][i]          = 0;
      done_cycle[slot][i]       = 0;
      done_msg_cycle[slot][i]   = 0;
    end
    terminated[slot]   = 1'b0;
    term_latency[slot] = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Case files
  // --------------------------------------------------------------------------

  function automatic string strip_comment(string line);
    for (int k = 0; k < line.len(); k++) begin
      if (line[k] == "#") return line.substr(0, k - 1);
    end
    return line;
  endfunction

  // --------------------------------------------------------------------------
  // Mutator programs
  // --------------------------------------------------------------------------

  typedef enum logic [3:0] {
    MutWaitMarks  = 4'd0,
    MutWaitCycles = 4'd1,
    MutWaitRead   = 4'd2,
    MutAlloc      = 4'd3,
    MutStore      = 4'd4,
    MutHand       = 4'd5,
    MutClose      = 4'd6,
    MutWaitIdle   = 4'd7,
    MutGet        = 4'd8,
    MutStamp      = 4'd9
  } mut_kind_e;

  typedef struct packed {
    mut_kind_e        kind;
    logic [4:0][63:0] arg;
  } mut_op_t;

  function automatic bit mut_kind_of(string word, output mut_kind_e kind);
    case (word)
      "wait_marks":  kind = MutWaitMarks;
      "wait_cycles": kind = MutWaitCycles;
      "wait_read":   kind = MutWaitRead;
      "alloc":       kind = MutAlloc;
      "store":       kind = MutStore;
      "hand":        kind = MutHand;
      "close":       kind = MutClose;
      "wait_idle":   kind = MutWaitIdle;
      "get":         kind = MutGet;
      "stamp":       kind = MutStamp;
      default:       return 1'b0;
    endcase
    return 1'b1;
  endfunction

  class case_block;
    logic        [ 7:0][63:0] desc        [NumInst];
    bit                       has_desc    [NumInst];
    addr_t                    satb_addr   [NumInst] [$];
    logic        [31:0]       satb_count  [NumInst] [$];
    addr_t                    zero_base   [      $];
    logic        [63:0]       zero_bytes  [      $];
    addr_t                    poke_addr   [      $];
    logic        [63:0]       poke_word   [      $];
    inject_e                  inject_kind [      $];
    addr_t                    inject_addr [      $];
    bit                       has_expect  [NumInst];
    logic        [ 7:0]       status      [NumInst];
    logic        [31:0]       objects     [NumInst];
    logic        [63:0]       bytes       [NumInst];
    logic        [31:0]       bad_min     [NumInst];
    logic        [31:0]       bad_max     [NumInst];
    logic        [63:0]       faults      [NumInst] [$];
    string                    checks      [      $];
    mut_op_t                  mut_ops     [NumInst] [$];
    addr_t                    win_base;
    logic        [63:0]       win_bytes;
    addr_t                    slot_base;
    addr_t                    slot_limit;
    logic        [NumInst-1:0] ring_mask;
    string                    wait_kind;
    longint unsigned          wait_value;
    bit                       hold_record;
    int unsigned              line_number;
    bit                       has_disc    [NumInst];
    addr_t                    disc_base   [NumInst];
    logic        [15:0]       disc_size   [NumInst];
    logic        [63:0]       disc_clock  [NumInst];
    bit                       dump;
    int unsigned              dump_seq;
    bit                       dump_fixed;
    bit                       has_seq;
    logic        [31:0]       seq_index;
    int                       abort_inst;
    int unsigned              abort_delay;
    int unsigned              repeats;
  endclass

  class case_program;
    case_block        blocks    [$];
    addr_t            win_base;
    logic      [63:0] win_bytes;
    addr_t            slot_base;
    addr_t            slot_limit;
    bit               has_window;

    function automatic inject_e inject_kind_of(string word);
      case (word)
        "slverr": return InjectSlvErr;
        "decerr": return InjectDecErr;
        "poison": return InjectPoison;
        default:  return InjectNone;
      endcase
    endfunction

    function automatic bit load(string folder, int unsigned slot);
      int               fd;
      int               number = 0;
      string            line;
      string            word;
      string            text;
      logic      [63:0] v          [9];
      int               inst;
      case_block        block;
      inject_e          held_kind  [$];
      addr_t            held_addr  [$];
      inject_e          kind;
      mut_op_t          op;
      slot_base  = WindowBase[slot];
      slot_limit = WindowLimit[slot];
      fd = $fopen({folder, "/case.txt"}, "r");
      if (fd == 0) return 1'b0;
      while ($fgets(
          line, fd
      ) != 0) begin
        number++;
        line = strip_comment(line);
        word = "";
        if ($sscanf(line, "%s", word) != 1) continue;
        case (word)
          "satb_win": begin
            void'($sscanf(line, "%s %h %h", word, v[0], v[1]));
            win_base  = addr_t'(v[0]);
            win_bytes = v[1];
          end
          "window": begin
            void'($sscanf(line, "%s %h %h", word, v[0], v[1]));
            slot_base  = addr_t'(v[0]);
            slot_limit = addr_t'(v[1]);
          end
          "data_base": begin
            if ($sscanf(line, "%s %h", word, v[0]) != 2 || slot != 1)
              fail($sformatf("case.txt line %0d: bad data_base", number));
            else slot_data_base = addr_t'(v[0]);
          end
          "job": begin
            block             = new;
            block.line_number = number;
            block.win_base    = win_base;
            block.win_bytes   = win_bytes;
            block.slot_base   = slot_base;
            block.slot_limit  = slot_limit;
            block.ring_mask   = '1;
            block.wait_kind   = "";
            block.inject_kind = held_kind;
            block.inject_addr = held_addr;
            block.abort_inst  = -1;
            block.repeats     = 1;
            held_kind.delete();
            held_addr.delete();
          end
          "desc": begin
            if ($sscanf(
                    line,
                    "%s %h %h %h %h %h %h %h %h %h",
                    word,
                    inst,
                    v[0],
                    v[1],
                    v[2],
                    v[3],
                    v[4],
                    v[5],
                    v[6],
                    v[7]
                ) != 10 || block == null)
              fail($sformatf("case.txt line %0d: bad desc", number));
            else begin
              for (int w = 0; w < 8; w++) block.desc[inst][w] = v[w];
              block.has_desc[inst] = 1'b1;
            end
          end
          "satb": begin
            if ($sscanf(line, "%s %h %h %h", word, inst, v[0], v[1]) != 4 || block == null)
              fail($sformatf("case.txt line %0d: bad satb", number));
            else begin
              block.satb_addr[inst].push_back(addr_t'(v[0]));
              block.satb_count[inst].push_back(v[1][31:0]);
            end
          end
          "mut": begin
            text = "";
            op   = '0;
            // Absent arguments read as zero. The padding also keeps the count
            // right in Verilator, whose $sscanf returns -1 when the line runs out.
            if ($sscanf(
                    {line, " 0 0 0 0 0"},
                    "%s %h %s %h %h %h %h %h",
                    word,
                    inst,
                    text,
                    v[0],
                    v[1],
                    v[2],
                    v[3],
                    v[4]
                ) < 4 || block == null || !mut_kind_of(
                    text, op.kind
                ))
              fail($sformatf("case.txt line %0d: bad mut", number));
            else begin
              for (int k = 0; k < 5; k++) op.arg[k] = v[k];
              block.mut_ops[inst].push_back(op);
            end
          end
          "zero": begin
            if ($sscanf(line, "%s %h %h", word, v[0], v[1]) != 3 || block == null)
              fail($sformatf("case.txt line %0d: bad zero", number));
            else begin
              block.zero_base.push_back(addr_t'(v[0]));
              block.zero_bytes.push_back(v[1]);
            end
          end
          "poke": begin
            if ($sscanf(line, "%s %h %h", word, v[0], v[1]) != 3 || block == null)
              fail($sformatf("case.txt line %0d: bad poke", number));
            else begin
              block.poke_addr.push_back(addr_t'(v[0]));
              block.poke_word.push_back(v[1]);
            end
          end
          "inject": begin
            text = "";
            if ($sscanf(line, "%s %s %h", word, text, v[0]) != 3) begin
              fail($sformatf("case.txt line %0d: bad inject", number));
            end else begin
              kind = inject_kind_of(text);
              if (kind == InjectNone) fail($sformatf("case.txt line %0d: kind %s", number, text));
              if (block == null) begin
                held_kind.push_back(kind);
                held_addr.push_back(addr_t'(v[0]));
              end else begin
                block.inject_kind.push_back(kind);
                block.inject_addr.push_back(addr_t'(v[0]));
              end
            end
          end
          "expect": begin
            if ($sscanf(
                    line, "%s %h %h %h %h %h %h", word, inst, v[0], v[1], v[2], v[3], v[4]
                ) != 7 || block == null)
              fail($sformatf("case.txt line %0d: bad expect", number));
            else begin
              block.has_expect[inst] = 1'b1;
              block.status[inst]     = v[0][7:0];
              block.objects[inst]    = v[1][31:0];
              block.bytes[inst]      = v[2];
              block.bad_min[inst]    = v[3][31:0];
              block.bad_max[inst]    = v[4][31:0];
            end
          end
          "fault": begin
            if ($sscanf(line, "%s %h %h", word, inst, v[0]) != 3 || block == null)
              fail($sformatf("case.txt line %0d: bad fault", number));
            else block.faults[inst].push_back(v[0]);
          end
          "ring": begin
            if ($sscanf(line, "%s %h", word, v[0]) != 2 || block == null)
              fail($sformatf("case.txt line %0d: bad ring", number));
            else block.ring_mask = v[0][NumInst-1:0];
          end
          "wait_other": begin
            text = "";
            if ($sscanf(line, "%s %s %h", word, text, v[0]) != 3 || block == null)
              fail($sformatf("case.txt line %0d: bad wait_other", number));
            else begin
              block.wait_kind  = text;
              block.wait_value = v[0];
            end
          end
          "seq": begin
            if ($sscanf(line, "%s %h", word, v[0]) != 2 || block == null)
              fail($sformatf("case.txt line %0d: bad seq", number));
            else begin
              block.has_seq   = 1'b1;
              block.seq_index = v[0][31:0];
            end
          end
          "abort": begin
            if ($sscanf(line, "%s %h %h", word, v[0], v[1]) != 3 || block == null ||
                v[0] >= NumInst)
              fail($sformatf("case.txt line %0d: bad abort", number));
            else begin
              block.abort_inst  = int'(v[0]);
              block.abort_delay = int'(v[1]);
            end
          end
          "repeat": begin
            if ($sscanf(line, "%s %h", word, v[0]) != 2 || block == null || v[0] == 0)
              fail($sformatf("case.txt line %0d: bad repeat", number));
            else block.repeats = int'(v[0]);
          end
          "hold_record": begin
            if (block == null) fail($sformatf("case.txt line %0d: hold_record outside a job", number));
            else block.hold_record = 1'b1;
          end
          "disc": begin
            if ($sscanf(line, "%s %h %h %h %h", word, inst, v[0], v[1], v[2]) != 5 || block == null)
              fail($sformatf("case.txt line %0d: bad disc", number));
            else begin
              block.has_disc[inst]   = 1'b1;
              block.disc_base[inst]  = addr_t'(v[0]);
              block.disc_size[inst]  = v[1][15:0];
              block.disc_clock[inst] = v[2];
            end
          end
          "dump": begin
            if ($sscanf(line, "%s %h %h", word, v[0], v[1]) != 3 || block == null)
              fail($sformatf("case.txt line %0d: bad dump", number));
            else begin
              block.dump       = 1'b1;
              block.dump_seq   = int'(v[0]);
              block.dump_fixed = v[1][0];
            end
          end
          "check": begin
            text = "";
            if ($sscanf(line, "%s %s", word, text) != 2 || block == null)
              fail($sformatf("case.txt line %0d: bad check", number));
            else block.checks.push_back(text);
          end
          "end": begin
            if (block == null) fail($sformatf("case.txt line %0d: end outside a job", number));
            else blocks.push_back(block);
            block = null;
          end
          default: fail($sformatf("case.txt line %0d: unknown command %s", number, word));
        endcase
      end
      $fclose(fd);
      if (block != null) fail("case.txt: job without end");
      return 1'b1;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Memory comparison against a check file
  // --------------------------------------------------------------------------

  // bits of a word left out of the comparison, keyed by word address
  logic [63:0] compare_skip[NumSlots][addr_t];

  function automatic int unsigned mem_compare(int unsigned slot, string path);
    int                 fd;
    string              line;
    logic        [63:0] addr;
    logic        [63:0] word;
    logic        [63:0] seen;
    int unsigned        mismatches = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open check file %s", path));
      return 1;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      line = strip_comment(line);
      if ($sscanf(line, "%h %h", addr, word) != 2) continue;
      seen = mem_read_word(addr_t'(addr));
      if (compare_skip[slot].exists(addr_t'(addr))) begin
        seen = seen & ~compare_skip[slot][addr_t'(addr)];
        word = word & ~compare_skip[slot][addr_t'(addr)];
      end
      if (seen !== word) begin
        mismatches++;
        if (mismatches <= 16)
          $display("MISMATCH %s: word %012h expected %016h seen %016h", path, addr, word, seen);
      end
    end
    $fclose(fd);
    if (mismatches != 0) fail($sformatf("%s: %0d words differ", path, mismatches));
    return mismatches;
  endfunction

endpackage
