// ============================================================================
// sbg_axi_mem.sv : behavioural AXI4 memory with protocol checks
// ============================================================================

module sbg_axi_mem
  import sbg_pkg::*;
  import sbg_tb_pkg::*;
#(
    parameter sbg_cfg_t    Cfg      = SbgDefaultCfg,
    parameter int unsigned Instance = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                   s_axi_awvalid_i,
    output logic                   s_axi_awready_o,
    input  logic  [AxiIdWidth-1:0] s_axi_awid_i,
    input  addr_t                  s_axi_awaddr_i,
    input  logic  [           7:0] s_axi_awlen_i,
    input  logic  [           2:0] s_axi_awsize_i,
    input  logic  [           1:0] s_axi_awburst_i,
    input  logic  [           3:0] s_axi_awcache_i,
    input  logic  [           2:0] s_axi_awprot_i,
    input  logic                   s_axi_wvalid_i,
    output logic                   s_axi_wready_o,
    input  logic  [ DataWidth-1:0] s_axi_wdata_i,
    input  logic  [ StrbWidth-1:0] s_axi_wstrb_i,
    input  logic                   s_axi_wlast_i,
    output logic                   s_axi_bvalid_o,
    input  logic                   s_axi_bready_i,
    output logic  [AxiIdWidth-1:0] s_axi_bid_o,
    output logic  [           1:0] s_axi_bresp_o,
    input  logic                   s_axi_arvalid_i,
    output logic                   s_axi_arready_o,
    input  logic  [AxiIdWidth-1:0] s_axi_arid_i,
    input  addr_t                  s_axi_araddr_i,
    input  logic  [           7:0] s_axi_arlen_i,
    input  logic  [           2:0] s_axi_arsize_i,
    input  logic  [           1:0] s_axi_arburst_i,
    input  logic  [           3:0] s_axi_arcache_i,
    input  logic  [           2:0] s_axi_arprot_i,
    output logic                   s_axi_rvalid_o,
    input  logic                   s_axi_rready_i,
    output logic  [AxiIdWidth-1:0] s_axi_rid_o,
    output logic  [ DataWidth-1:0] s_axi_rdata_o,
    output logic  [           1:0] s_axi_rresp_o,
    output logic                   s_axi_rlast_o,
    output logic                   s_axi_ruser_o
);

  // --------------------------------------------------------------------------
  // Protocol constants
  // --------------------------------------------------------------------------

  localparam logic [2:0] SizeBeat = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheNormal = 4'b0011;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;
  localparam int unsigned BeatBytes = 32;

  typedef struct packed {
    logic                  slot;
    logic [AxiIdWidth-1:0] id;
    addr_t                 addr;
    logic [7:0]            len;
    logic [7:0]            beat;
    longint unsigned       due;
    inject_e               fault;
    logic [1:0]            fault_beats;
  } read_t;

  typedef struct packed {
    logic       slot;
    addr_t      addr;
    logic [7:0] len;
    logic [1:0] resp;
  } write_addr_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strb;
    logic                 last;
  } write_beat_t;

  typedef struct packed {
    logic                      slot;
    addr_t                     addr;
    logic [7:0]                len;
    logic [1:0][DataWidth-1:0] data;
    logic [1:0][StrbWidth-1:0] strb;
    logic [1:0]                resp;
    longint unsigned           due;
  } write_t;

  read_t       reads         [$];
  write_addr_t write_addrs   [$];
  write_beat_t write_beats   [$];
  write_t      writes        [$];

  int          present;
  bit          present_fault;
  bit          ar_waiting;
  bit          aw_waiting;
  int unsigned ar_stall;
  int unsigned aw_stall;
  int unsigned w_stall;
  int unsigned write_cycles;

  // latency ranges of the random mode set by plusargs, zero when not given
  int          late_write_slot;
  int unsigned late_write_min;
  int unsigned late_write_max;
  int unsigned read_min;
  int unsigned read_max;
  int unsigned bitmap_read_min;
  int unsigned bitmap_read_max;
  int          rfault_inst;
  bit          rfault_first_beat;

  initial begin
    if (!$value$plusargs("write_cycles=%d", write_cycles)) write_cycles = fixed_cycles;
    if (!$value$plusargs("late_write_slot=%d", late_write_slot)) late_write_slot = -1;
    if (!$value$plusargs("late_write_min=%d", late_write_min)) late_write_min = 1500;
    if (!$value$plusargs("late_write_max=%d", late_write_max)) late_write_max = 2500;
    if (!$value$plusargs("read_min=%d", read_min)) read_min = 0;
    if (!$value$plusargs("read_max=%d", read_max)) read_max = read_min;
    if (!$value$plusargs("bitmap_read_min=%d", bitmap_read_min)) bitmap_read_min = 0;
    if (!$value$plusargs("bitmap_read_max=%d", bitmap_read_max)) bitmap_read_max = bitmap_read_min;
    if (!$value$plusargs("rfault_inst=%d", rfault_inst)) rfault_inst = -1;
    rfault_first_beat = $test$plusargs("rfault_first_beat");
  end

  // --------------------------------------------------------------------------
  // Random timing
  // --------------------------------------------------------------------------

  function automatic longint unsigned read_delay(int unsigned slot, addr_t addr);
    if (slow_read_cycles[Instance] != 0)
      return longint'(slow_read_cycles[Instance]) + longint'($urandom_range(40, 0));
    if (slow_slot_cycles[slot] != 0)
      return longint'(slow_slot_cycles[slot]) + longint'($urandom_range(40, 0));
    if (fixed_latency) return longint'(fixed_cycles) - 1;
    if (bitmap_read_min != 0 && in_range(slot, Instance, RngBitmap, addr))
      return longint'($urandom_range(bitmap_read_max, bitmap_read_min)) - 1;
    if (read_min != 0) return longint'($urandom_range(read_max, read_min)) - 1;
    if ($urandom_range(19, 0) == 0) return longint'($urandom_range(400, 160));
    return longint'($urandom_range(150, 6));
  endfunction

  // Late writes are keyed by the slot whose memory they hit.
  function automatic longint unsigned write_delay(int unsigned slot);
    if (late_write_slot == int'(slot))
      return longint'($urandom_range(late_write_max, late_write_min)) - 1;
    if (fixed_latency) return longint'(write_cycles) - 1;
    if ($urandom_range(15, 0) == 0) return longint'($urandom_range(200, 60));
    return longint'($urandom_range(40, 1));
  endfunction

  // Long stalls now and then, otherwise ready three cycles in four.
  function automatic bit ready_next(ref int unsigned stall);
    if (fixed_latency) return 1'b1;
    if (stall != 0) begin
      stall--;
      return 1'b0;
    end
    if ($urandom_range(63, 0) == 0) begin
      stall = $urandom_range(40, 8);
      return 1'b0;
    end
    return $urandom_range(3, 0) != 0;
  endfunction

  function automatic string where();
    return $sformatf("instance %0d cycle %0d", Instance, cycle);
  endfunction

  // --------------------------------------------------------------------------
  // Request checks
  // --------------------------------------------------------------------------

  function automatic void check_request(string channel, addr_t addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                        logic [2:0] prot);
    if (len > 8'd1) fail($sformatf("%s: %slen %0d", where(), channel, len));
    if (size != SizeBeat) fail($sformatf("%s: %ssize %0d", where(), channel, size));
    if (burst != BurstIncr) fail($sformatf("%s: %sburst %0d", where(), channel, burst));
    if (cache != CacheNormal) fail($sformatf("%s: %scache %b", where(), channel, cache));
    if (prot != 3'b000) fail($sformatf("%s: %sprot %b", where(), channel, prot));
    if ((len == 8'd1 && addr[5:0] != 0) || addr[4:0] != 0)
      fail($sformatf("%s: %saddr %012h not aligned to %0d beats", where(), channel, addr, len + 1));
  endfunction

  function automatic int unsigned reads_of(int unsigned slot);
    int unsigned count = 0;
    foreach (reads[k]) if (reads[k].slot == slot) count++;
    return count;
  endfunction

  function automatic int unsigned writes_of(int unsigned slot);
    int unsigned count = 0;
    foreach (write_addrs[k]) if (write_addrs[k].slot == slot) count++;
    foreach (writes[k]) if (writes[k].slot == slot) count++;
    return count;
  endfunction

  function automatic bit line_written(addr_t addr);
    foreach (write_addrs[k]) begin
      if (write_addrs[k].addr[47:6] == addr[47:6]) return 1'b1;
    end
    foreach (writes[k]) begin
      if (writes[k].addr[47:6] == addr[47:6]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void arm_heap_fault(int unsigned slot, addr_t addr, logic [7:0] len);
    if (heap_fault_kind[slot] == InjectNone || heap_fault_inst[slot] >= 0) return;
    if (range_of_read(slot, Instance, addr, BeatBytes * (int'(len) + 1)) != int'(RngHeap)) return;
    if (heap_fault_skip[slot] > 0) begin
      heap_fault_skip[slot]--;
      return;
    end
    heap_fault_inst[slot]  = int'(Instance);
    heap_fault_addr[slot]  = addr;
    heap_fault_beats[slot] = int'(len) + 1;
    for (int beat = 0; beat <= int'(len); beat++) begin
      injections[slot][addr+addr_t'(BeatBytes*beat)] = heap_fault_kind[slot];
    end
    note($sformatf("slot %0d instance %0d: heap read %012h faulted", slot, Instance, addr));
  endfunction

  // Faults the beats of the chosen read of one range, and only on this
  // instance, because another may read the same live-byte or heap line.
  function automatic void arm_read_fault(int unsigned slot, addr_t addr, logic [7:0] len,
                                         output inject_e kind, output logic [1:0] beats);
    kind  = InjectNone;
    beats = 2'b00;
    if (read_fault_kind[slot] == InjectNone || read_fault_inst[slot] >= 0 || !block_active[slot])
      return;
    if (range_of_read(slot, Instance, addr, BeatBytes * (int'(len) + 1)) !=
        int'(read_fault_range[slot]))
      return;
    if (rfault_inst >= 0 && rfault_inst != int'(Instance)) return;
    if (read_fault_skip[slot] > 0) begin
      read_fault_skip[slot]--;
      return;
    end
    kind = read_fault_kind[slot];
    beats = len == 8'd0 || rfault_first_beat ? 2'b01 : 2'($urandom_range(3, 1));
    read_fault_inst[slot] = int'(Instance);
    read_fault_addr[slot] = addr;
    for (int beat = 0; beat <= int'(len); beat++) begin
      if (beats[beat]) read_fault_beat_addr[slot].push_back(addr + addr_t'(BeatBytes * beat));
    end
    note($sformatf(
         "slot %0d instance %0d: %s read %012h faulted on beats %b",
         slot,
         Instance,
         read_fault_range[slot].name(),
         addr,
         beats
         ));
  endfunction

  // The response is chosen when the address is taken.
  function automatic logic [1:0] write_response(int unsigned slot, addr_t addr);
    bit after_done = done_cycle[slot][Instance] != 0;
    if (write_fault_kind[slot] == InjectNone || write_fault_count[slot] == 0 || !block_active[slot])
      return RespOkay;
    if (write_fault_inst[slot] >= 0 && write_fault_inst[slot] != int'(Instance)) return RespOkay;
    if (!in_range(slot, Instance, write_fault_range[slot], addr)) return RespOkay;
    if ((write_fault_phase[slot] == PhaseMark && after_done) ||
        (write_fault_phase[slot] == PhaseDone && !after_done))
      return RespOkay;
    if (write_fault_skip[slot] > 0) begin
      write_fault_skip[slot]--;
      return RespOkay;
    end
    write_fault_inst[slot] = int'(Instance);
    write_fault_count[slot]--;
    write_fault_addr[slot].push_back(addr);
    note($sformatf(
         "slot %0d instance %0d: write %012h answered with %s",
         slot,
         Instance,
         addr,
         write_fault_kind[slot] == InjectDecErr ? "DECERR" : "SLVERR"
         ));
    return write_fault_kind[slot] == InjectDecErr ? RespDecErr : RespSlvErr;
  endfunction

  // A failed write does not land, so its strobed bytes are left out of the check.
  function automatic void skip_compare(write_t entry);
    addr_t        word_addr;
    logic  [63:0] mask;
    for (int k = 0; k <= int'(entry.len); k++) begin
      for (int w = 0; w < 4; w++) begin
        mask = '0;
        for (int b = 0; b < 8; b++) if (entry.strb[k][8*w+b]) mask[8*b+:8] = 8'hFF;
        if (mask != 0) begin
          word_addr = entry.addr + addr_t'(BeatBytes * k + 8 * w);
          if (!compare_skip[entry.slot].exists(word_addr)) compare_skip[entry.slot][word_addr] = '0;
          compare_skip[entry.slot][word_addr] |= mask;
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Read channels
  // --------------------------------------------------------------------------

  function automatic int pick_read();
    int open_burst = -1;
    int choices         [$];
    bit older_same_id;
    foreach (reads[k]) begin
      if (reads[k].beat != 0) open_burst = k;
    end
    if (open_burst >= 0 && !interleave) return open_burst;
    foreach (reads[k]) begin
      if (reads[k].due <= cycle) begin
        older_same_id = 1'b0;
        for (int j = 0; j < k; j++) begin
          if (reads[j].id == reads[k].id) older_same_id = 1'b1;
        end
        if (!older_same_id) begin
          if (fixed_latency) return k;
          choices.push_back(k);
        end
      end
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1, 0)];
  endfunction

  // The AXI port carries no slot, so each access is checked against the slot
  // whose memory it hits: inside that slot's window and one of its job's ranges.
  function automatic void check_access(string what, addr_t addr, int unsigned bytes);
    int unsigned slot = slot_of(addr);
    if (!in_window(slot, Instance, addr, bytes))
      fail($sformatf("%s: %s %012h outside the window of slot %0d", where(), what, addr, slot));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin : p_read
    int            pick;
    int unsigned   slot;
    int unsigned   bytes;
    addr_t         beat_addr;
    inject_e       kind;
    inject_e       fault;
    logic    [1:0] fault_beats;
    // In reset the readies are random, which AXI allows, so the instance also
    // meets a ready high while its port holds the valid low.
    if (!rst_ni) begin
      reads.delete();
      for (int s = 0; s < NumSlots; s++) reads_open[s][Instance] = 0;
      present = -1;
      present_fault = 1'b0;
      ar_stall = 0;
      s_axi_arready_o <= 1'($urandom);
      s_axi_rvalid_o  <= 1'b0;
      s_axi_rid_o     <= '0;
      s_axi_rdata_o   <= '0;
      s_axi_rresp_o   <= RespOkay;
      s_axi_rlast_o   <= 1'b0;
      s_axi_ruser_o   <= 1'b0;
    end else begin
      // beat taken
      if (s_axi_rvalid_o && s_axi_rready_i) begin
        slot = reads[present].slot;
        last_response[slot][Instance] = cycle;
        if (present_fault && read_fault_cycle[slot] == 0) read_fault_cycle[slot] = cycle;
        if (reads[present].beat == reads[present].len) reads.delete(present);
        else reads[present].beat = reads[present].beat + 8'd1;
        present = -1;
      end

      // new read
      if (s_axi_arvalid_i && s_axi_arready_o) begin
        slot  = slot_of(s_axi_araddr_i);
        bytes = BeatBytes * (int'(s_axi_arlen_i) + 1);
        if ($isunknown(
                {s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i}
            ))
          fail($sformatf("%s: unknown bits in a read request", where()));
        check_request("ar", s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i,
                      s_axi_arcache_i, s_axi_arprot_i);
        check_access("read", s_axi_araddr_i, bytes);
        if (range_of_read(slot, Instance, s_axi_araddr_i, bytes) < 0)
          fail($sformatf("%s: read %012h outside the ranges of slot %0d's job", where(),
                         s_axi_araddr_i, slot));
        if (line_written(s_axi_araddr_i))
          fail($sformatf(
               "%s: read %012h while a write to its line is outstanding", where(), s_axi_araddr_i));
        arm_heap_fault(slot, s_axi_araddr_i, s_axi_arlen_i);
        arm_read_fault(slot, s_axi_araddr_i, s_axi_arlen_i, fault, fault_beats);
        if (in_range(slot, Instance, RngJobRing, s_axi_araddr_i)) begin
          job_reads[slot][Instance]++;
          job_read_addrs[slot][Instance].push_back(s_axi_araddr_i);
        end
        if (in_range(slot, Instance, RngBitmap, s_axi_araddr_i)) bitmap_fills[slot][Instance]++;
        if (recorded[slot][Instance])
          fail($sformatf("%s: read %012h of slot %0d after its completion record", where(),
                         s_axi_araddr_i, slot));
        // The SATB ring is drained before the instance can be passive, so it
        // reads no entry or buffer once DONE has reached it.
        if (block_active[slot] && done_cycle[slot][Instance] != 0 &&
            (in_range(slot, Instance, RngSatbRing, s_axi_araddr_i) ||
             (in_range(slot, Instance, RngSatbBuf, s_axi_araddr_i) &&
              !in_range(slot, Instance, RngHeap, s_axi_araddr_i))))
          fail($sformatf("%s: SATB read %012h of slot %0d after DONE", where(), s_axi_araddr_i,
                         slot));
        // A slot's work starts at its go, the second START pass, so no read but
        // the descriptor's comes earlier.
        if (block_active[slot] && !go_seen[slot][Instance] &&
            !in_range(slot, Instance, RngJobRing, s_axi_araddr_i))
          fail($sformatf("%s: read %012h of slot %0d before its second START pass", where(),
                         s_axi_araddr_i, slot));
        if (trace_memory)
          note($sformatf(
               "instance %0d: AR  %012h len %0d id %0d",
               Instance,
               s_axi_araddr_i,
               s_axi_arlen_i,
               s_axi_arid_i
               ));
        reads.push_back('{slot: slot[0], id: s_axi_arid_i, addr: s_axi_araddr_i,
                        len: s_axi_arlen_i, beat: 8'd0,
                        due: cycle + read_delay(slot, s_axi_araddr_i), fault: fault,
                        fault_beats: fault_beats});
      end
      s_axi_arready_o <= !ready_hold[Instance][ChanAr] && ready_next(ar_stall);

      for (int s = 0; s < NumSlots; s++) reads_open[s][Instance] = reads_of(s);

      // next beat
      if (present < 0) begin
        pick = pick_read();
        if (pick >= 0 && (fixed_latency || $urandom_range(3, 0) != 0)) begin
          present       = pick;
          slot          = reads[pick].slot;
          beat_addr     = reads[pick].addr + addr_t'(BeatBytes * int'(reads[pick].beat));
          kind          = injections[slot].exists(beat_addr) ? injections[slot][beat_addr] :
              InjectNone;
          // an armed heap fault answers only the instance that armed it
          if (heap_fault_kind[slot] != InjectNone && heap_fault_inst[slot] >= 0 &&
              heap_fault_inst[slot] != int'(Instance) && beat_addr >= heap_fault_addr[slot] &&
              beat_addr < heap_fault_addr[slot] + addr_t'(BeatBytes * heap_fault_beats[slot]))
            kind = InjectNone;
          present_fault = reads[pick].fault_beats[reads[pick].beat[0]];
          if (present_fault) kind = reads[pick].fault;
          if (beat_fault_inst[slot] == int'(Instance) && block_active[slot] &&
              !in_range(slot, Instance, RngJobRing, beat_addr)) begin
            kind                    = beat_fault_kind[slot];
            present_fault           = 1'b1;
            beat_fault_inst[slot]   = -1;
            read_fault_inst[slot]   = int'(Instance);
            read_fault_addr[slot]   = reads[pick].addr;
            read_fault_cycle[slot]  = 0;
            read_fault_beat_addr[slot].delete();
            read_fault_beat_addr[slot].push_back(beat_addr);
            note($sformatf("slot %0d instance %0d: beat %012h of read %012h faulted", slot,
                           Instance, beat_addr, reads[pick].addr));
          end
          s_axi_rvalid_o <= 1'b1;
          s_axi_rid_o <= reads[pick].id;
          s_axi_rdata_o <= mem_read_beat(beat_addr);
          s_axi_rlast_o <= reads[pick].beat == reads[pick].len;
          s_axi_rresp_o  <= kind == InjectSlvErr ? RespSlvErr :
                            kind == InjectDecErr ? RespDecErr : RespOkay;
          s_axi_ruser_o <= kind == InjectPoison;
        end else begin
          s_axi_rvalid_o <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write channels
  // --------------------------------------------------------------------------

  always @(posedge clk_i or negedge rst_ni) begin : p_write
    write_t      entry;
    write_beat_t beat;
    addr_t       beat_addr;
    int unsigned slot;
    if (!rst_ni) begin
      write_addrs.delete();
      write_beats.delete();
      writes.delete();
      for (int s = 0; s < NumSlots; s++) writes_open[s][Instance] = 0;
      aw_stall = 0;
      w_stall  = 0;
      write_burst_open[Instance] = 1'b0;
      s_axi_awready_o <= 1'($urandom);
      s_axi_wready_o  <= 1'($urandom);
      s_axi_bvalid_o  <= 1'b0;
      s_axi_bid_o     <= '0;
      s_axi_bresp_o   <= RespOkay;
    end else begin
      // response taken: the write lands now
      if (s_axi_bvalid_o && s_axi_bready_i) begin
        entry = writes.pop_front();
        if (entry.resp == RespOkay) begin
          for (int k = 0; k <= int'(entry.len); k++) begin
            mem_write_beat(entry.addr + addr_t'(BeatBytes * k), entry.data[k], entry.strb[k]);
          end
        end else if (write_fault_b_cycle[entry.slot] == 0) begin
          write_fault_b_cycle[entry.slot] = cycle;
        end
        last_response[entry.slot][Instance] = cycle;
        if (trace_memory)
          note($sformatf("instance %0d: B   %012h resp %0d", Instance, entry.addr, entry.resp));
        if (in_range(entry.slot, Instance, RngCplRing, entry.addr)) begin
          cpl_writes[entry.slot][Instance]++;
          cpl_b_cycle[entry.slot][Instance] = cycle;
        end
      end

      // new address
      if (s_axi_awvalid_i && s_axi_awready_o) begin
        if ($isunknown(
                {s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i}
            ))
          fail($sformatf("%s: unknown bits in a write request", where()));
        check_request("aw", s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i,
                      s_axi_awcache_i, s_axi_awprot_i);
        if (s_axi_awid_i != '0) fail($sformatf("%s: awid %0d", where(), s_axi_awid_i));
        if (write_addrs.size() + writes.size() >= Cfg.MaxWrites)
          fail($sformatf("%s: more than %0d writes outstanding", where(), Cfg.MaxWrites));
        slot = slot_of(s_axi_awaddr_i);
        check_access("write", s_axi_awaddr_i, BeatBytes * (int'(s_axi_awlen_i) + 1));
        if (in_range(slot, Instance, RngSpill, s_axi_awaddr_i)) spill_writes[slot][Instance]++;
        // only the record's own slot must be drained, the other job runs on
        // A write-back of the slot's lines that arrives after its record
        // would land in the bitmap of the host's next job.
        if (recorded[slot][Instance] && !in_range(slot, Instance, RngCplRing, s_axi_awaddr_i))
          fail($sformatf("%s: write %012h of slot %0d after its completion record", where(),
                         s_axi_awaddr_i, slot));
        if (in_range(slot, Instance, RngCplRing, s_axi_awaddr_i)) begin
          cpl_aw_cycle[slot][Instance] = cycle;
          recorded[slot][Instance]     = 1'b1;
          if (writes_of(slot) != 0 || reads_of(slot) != 0)
            fail($sformatf(
                 "%s: completion record of slot %0d written with %0d reads and %0d writes open",
                 where(),
                 slot,
                 reads_of(slot),
                 writes_of(slot)
                 ));
        end
        write_addrs.push_back('{slot: slot[0], addr: s_axi_awaddr_i, len: s_axi_awlen_i,
                              resp: write_response(slot, s_axi_awaddr_i)});
        if (trace_memory)
          note($sformatf("instance %0d: AW  %012h len %0d", Instance, s_axi_awaddr_i, s_axi_awlen_i
               ));
      end
      s_axi_awready_o <= !ready_hold[Instance][ChanAw] &&
          (late_write_slot >= 0 || ready_next(aw_stall));

      // data beat
      if (s_axi_wvalid_i && s_axi_wready_o) begin
        if ($isunknown({s_axi_wstrb_i, s_axi_wlast_i}))
          fail($sformatf("%s: unknown strobe or wlast", where()));
        write_beats.push_back('{data: s_axi_wdata_i, strb: s_axi_wstrb_i, last: s_axi_wlast_i});
        write_burst_open[Instance] = !s_axi_wlast_i;
      end

      // A held W channel takes beats until one opens a burst, and then holds
      // the next beat of that burst.
      if (ready_hold[Instance][ChanW]) s_axi_wready_o <= !write_burst_open[Instance];
      else s_axi_wready_o <= late_write_slot >= 0 || ready_next(w_stall);

      // address and data paired in order
      while (write_addrs.size() != 0 && write_beats.size() > int'(write_addrs[0].len)) begin
        entry      = '0;
        entry.slot = write_addrs[0].slot;
        entry.addr = write_addrs[0].addr;
        entry.len  = write_addrs[0].len;
        entry.resp = write_addrs[0].resp;
        entry.due  = cycle + write_delay(entry.slot);
        for (int k = 0; k <= int'(entry.len); k++) begin
          beat = write_beats.pop_front();
          if (beat.last != (k == int'(entry.len)))
            fail($sformatf(
                 "%s: wlast %0d on beat %0d of write %012h", where(), beat.last, k, entry.addr));
          entry.data[k] = beat.data;
          entry.strb[k] = beat.strb;
          beat_addr     = entry.addr + addr_t'(BeatBytes * k);
          if (range_of_write(entry.slot, Instance, beat_addr, beat.strb) < 0)
            fail($sformatf(
                 "%s: write %012h strobe %08h outside the ranges of slot %0d's job",
                 where(),
                 beat_addr,
                 beat.strb,
                 entry.slot
                 ));
        end
        void'(write_addrs.pop_front());
        if (entry.resp != RespOkay) skip_compare(entry);
        writes.push_back(entry);
      end

      for (int s = 0; s < NumSlots; s++) writes_open[s][Instance] = writes_of(s);

      // next response, in order
      if (!(s_axi_bvalid_o && !s_axi_bready_i)) begin
        if (writes.size() != 0 && writes[0].due <= cycle && (fixed_latency || $urandom_range(
                3, 0
            ) != 0)) begin
          s_axi_bvalid_o <= 1'b1;
          s_axi_bid_o    <= '0;
          s_axi_bresp_o  <= writes[0].resp;
        end else begin
          s_axi_bvalid_o <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Requests issued before the completion record
  // --------------------------------------------------------------------------

  // A request counts from the first cycle of its valid, because one that
  // waits for ready was issued before its handshake. Descriptor reads are
  // left out, because an instance that has not loaded the job when its ABORT
  // arrives may still fetch the descriptor.
  always @(posedge clk_i) begin : p_request
    int unsigned aw_slot;
    int unsigned ar_slot;
    if (!rst_ni) begin
      ar_waiting <= 1'b0;
      aw_waiting <= 1'b0;
    end else begin
      // The record is issued when its AW is first presented, so the stall of
      // this model's awready does not count against the abort bound.
      aw_slot = slot_of(s_axi_awaddr_i);
      ar_slot = slot_of(s_axi_araddr_i);
      if (s_axi_awvalid_i && !aw_waiting && cpl_aw_first[aw_slot][Instance] == 0 &&
          in_range(aw_slot, Instance, RngCplRing, s_axi_awaddr_i)) begin
        cpl_aw_first[aw_slot][Instance]   = cycle;
        cpl_quiet_from[aw_slot][Instance] = last_response[aw_slot][Instance];
      end
      if (s_axi_arvalid_i && !ar_waiting && block_active[ar_slot] &&
          cpl_aw_cycle[ar_slot][Instance] == 0 &&
          !in_range(ar_slot, Instance, RngJobRing, s_axi_araddr_i))
        request_cycle[ar_slot][Instance] = cycle;
      if (s_axi_awvalid_i && !aw_waiting && block_active[aw_slot] &&
          cpl_aw_cycle[aw_slot][Instance] == 0 &&
          !in_range(aw_slot, Instance, RngCplRing, s_axi_awaddr_i))
        request_cycle[aw_slot][Instance] = cycle;
      ar_waiting <= s_axi_arvalid_i && !s_axi_arready_o;
      aw_waiting <= s_axi_awvalid_i && !s_axi_awready_o;
    end
  end

  // --------------------------------------------------------------------------
  // Reset behaviour of the master
  // --------------------------------------------------------------------------

  int unsigned up_cycles;
  int unsigned down_edges = 0;

  // A pulse that no rising edge sees still restarts the count, because the
  // instance synchronizes the release of its reset.
  always @(negedge rst_ni) up_cycles <= 0;

  // The instance may still drive rready and bready high at the first two edges
  // with rst_ni low, which the fabric in reset ignores. Its valids are low at
  // every such edge, which tb_top checks from power-up on. After the release,
  // rready and bready are set at the first edge at which the logic acts, so
  // they are checked from the edge after it.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      up_cycles <= 0;
      if (down_edges < 8) down_edges <= down_edges + 1;
      if (down_edges >= ResetRunEdges && (s_axi_arvalid_i || s_axi_awvalid_i || s_axi_wvalid_i))
        fail($sformatf("%s: AXI valid driven in reset", where()));
      if (down_edges >= ResetRunEdges && (s_axi_rready_i || s_axi_bready_i))
        fail($sformatf("%s: rready or bready high in reset", where()));
    end else begin
      down_edges <= 0;
      if (up_cycles < 8) up_cycles <= up_cycles + 1;
      if (up_cycles >= ResetReleaseEdges + 1 && !(s_axi_rready_i && s_axi_bready_i))
        fail($sformatf("%s: rready or bready low outside reset", where()));
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_arvalid_i && !s_axi_arready_o |=> s_axi_arvalid_i && $stable(
      {s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i,
       s_axi_arcache_i, s_axi_arprot_i}
  ));

  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_awvalid_i && !s_axi_awready_o |=> s_axi_awvalid_i && $stable(
      {s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i,
       s_axi_awcache_i, s_axi_awprot_i}
  ));

  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_wvalid_i && !s_axi_wready_o |=> s_axi_wvalid_i && $stable(
      {s_axi_wdata_i, s_axi_wstrb_i, s_axi_wlast_i}
  ));

endmodule
