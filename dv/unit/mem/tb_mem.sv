// ============================================================================
// tb_mem.sv : memory request unit testbench
// ============================================================================

module tb_mem;
  import sbg_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned WindowLines = 16;
  localparam int unsigned WindowBeats = 2 * WindowLines + 1;
  localparam int unsigned WindowShift = 16;
  localparam int unsigned IdOutside = 63;
  localparam int unsigned IdsInUse = 48;
  localparam int unsigned Watchdog = 60000;
  localparam int unsigned RequestAge = 5000;
  localparam int unsigned ThroughputWindow = 1000;
  localparam int unsigned OpenLimit = 8;
  localparam int unsigned WithholdCycles = 2500;
  localparam int unsigned StallAge = 1000;
  localparam int unsigned NumWindows = NumSlots * NumRanges;
  localparam int unsigned KeptWriteWait = 200;
  localparam int unsigned AbortHoldCycles = 600;
  localparam int unsigned ShareCycles = 2000;
  localparam int unsigned SlowWriteMin = 1500;
  localparam int unsigned SlowWriteSpan = 1000;
  localparam int unsigned HeldWrites = 7;
  localparam int unsigned OtherSlotBound = 40;
  localparam int unsigned OtherIdleBound = 100;

  // client classes
  localparam mem_range_e RdRange[NumRdClients] = '{
      RngJobRing,
      RngRoot,
      RngHeap,
      RngBitmap,
      RngSpill,
      RngLive
  };
  localparam mem_range_e WrRange[NumWrClients] = '{
      RngCplRing,
      RngBitmap,
      RngSpill,
      RngLive,
      RngDisc
  };
  localparam int unsigned WithheldClasses[2] = '{RoomMark, RoomScanSlot};

  typedef logic [DataWidth-1:0] beat_t;

  typedef enum int {
    PhaseRandom,
    PhaseThroughput,
    PhaseWithhold,
    PhaseAbort,
    PhaseSlots,
    PhaseSlotAbort,
    PhaseKeptWrite,
    PhaseShare,
    PhaseOtherSlot,
    PhaseDrain
  } phase_e;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  mem_range_t  [NumSlots-1:0][NumRanges-1:0] ranges;
  logic        [NumSlots-1:0]                job_load;
  logic        [NumSlots-1:0]                job_abort;
  addr_t       [  NumRdClients-1:0] rd_fault_addr;
  logic        [  NumRdClients-1:0] rd_req_valid;
  mem_rd_req_t [  NumRdClients-1:0] rd_req;
  logic        [  NumRdClients-1:0] rd_req_ready;
  logic        [  NumRdClients-1:0] rd_rsp_valid;
  mem_rd_rsp_t                      rd_rsp;
  logic        [NumRoomClasses-1:0] rd_room;
  logic        [  NumWrClients-1:0] wr_req_valid;
  mem_wr_req_t [  NumWrClients-1:0] wr_req;
  logic        [  NumWrClients-1:0] wr_req_ready;
  logic        [      NumSlots-1:0] rd_idle;
  logic        [      NumSlots-1:0] wr_idle;
  logic                             fault_valid;
  mem_fault_t                       fault;

  logic                             awvalid;
  logic                             awready;
  logic        [    AxiIdWidth-1:0] awid;
  addr_t                            awaddr;
  logic        [               7:0] awlen;
  logic        [               2:0] awsize;
  logic        [               1:0] awburst;
  logic        [               3:0] awcache;
  logic        [               2:0] awprot;
  logic                             wvalid;
  logic                             wready;
  beat_t                            wdata;
  logic        [     StrbWidth-1:0] wstrb;
  logic                             wlast;
  logic                             bvalid;
  logic                             bready;
  logic        [    AxiIdWidth-1:0] bid;
  logic        [               1:0] bresp;
  logic                             arvalid;
  logic                             arready;
  logic        [    AxiIdWidth-1:0] arid;
  addr_t                            araddr;
  logic        [               7:0] arlen;
  logic        [               2:0] arsize;
  logic        [               1:0] arburst;
  logic        [               3:0] arcache;
  logic        [               2:0] arprot;
  logic                             rvalid;
  logic                             rready;
  logic        [    AxiIdWidth-1:0] rid;
  beat_t                            rdata;
  logic        [               1:0] rresp;
  logic                             rlast;
  logic                             ruser;

  sbg_mem u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ranges_i       (ranges),
      .job_load_i     (job_load),
      .job_abort_i    (job_abort),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_i       (rd_req),
      .rd_req_ready_o (rd_req_ready),
      .rd_rsp_valid_o (rd_rsp_valid),
      .rd_rsp_o       (rd_rsp),
      .rd_room_i      (rd_room),
      .rd_fault_addr_i(rd_fault_addr),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_i       (wr_req),
      .wr_req_ready_o (wr_req_ready),
      .rd_idle_o      (rd_idle),
      .wr_idle_o      (wr_idle),
      .fault_valid_o  (fault_valid),
      .fault_o        (fault),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_ruser_i  (ruser)
  );

  // ==========================================================================
  // Address map
  // ==========================================================================

  // Each slot has a window per range class, window s * NumRanges + r.
  function automatic int window(int s, int r);
    return s * NumRanges + r;
  endfunction

  function automatic addr_t window_base(int w);
    return addr_t'(w + 1) << WindowShift;
  endfunction

  function automatic addr_t range_base(int r, int s = 0);
    return window_base(window(s, r));
  endfunction

  // Limits end half a line past the window, so a line at the end is outside
  // while a beat there is inside.
  function automatic addr_t window_limit(int w);
    return window_base(w) + addr_t'(WindowBeats * 32);
  endfunction

  function automatic addr_t range_limit(int r, int s = 0);
    return window_limit(window(s, r));
  endfunction

  function automatic int beat_index(addr_t addr);
    return int'((addr & ((addr_t'(1) << WindowShift) - 1)) >> 5);
  endfunction

  function automatic int range_of(addr_t addr);
    return int'(addr >> WindowShift) - 1;
  endfunction

  function automatic int class_of(addr_t addr);
    return range_of(addr) % NumRanges;
  endfunction

  function automatic slot_t slot_of(addr_t addr);
    return slot_t'(range_of(addr) / NumRanges);
  endfunction

  function automatic logic addr_known(addr_t addr);
    return (range_of(addr) >= 0) && (range_of(addr) < NumWindows) &&
        (addr >= window_base(range_of(addr))) && (addr < window_limit(range_of(addr)));
  endfunction

  // read errors on fixed beats of the heap and root windows, and of the
  // spill, bitmap, live-byte and job ring windows when every client is to
  // see faults
  logic all_faults;

  function automatic logic faulted_class(int r);
    return (r == RngHeap || r == RngRoot) ||
        (all_faults && (r == RngSpill || r == RngBitmap || r == RngLive || r == RngJobRing));
  endfunction

  function automatic logic [1:0] beat_resp(addr_t addr);
    int r = class_of(addr);
    int k = beat_index(addr);
    if (faulted_class(r)) begin
      if (k == 26) return 2'b10;
      if (k == 30) return 2'b11;
    end
    return 2'b00;
  endfunction

  function automatic logic beat_poison(addr_t addr);
    int r = class_of(addr);
    return faulted_class(r) && (beat_index(addr) == 29);
  endfunction

  function automatic logic [1:0] write_resp(addr_t addr);
    int r = class_of(addr);
    if (beat_index(addr) == 26) begin
      if (r == RngCplRing) return 2'b10;
      if (r == RngLive) return 2'b11;
    end
    return 2'b00;
  endfunction

  // fault kind of a read: a response error ranks above poison
  function automatic mem_fault_e read_kind(addr_t addr, logic line);
    logic err = 1'b0;
    logic decerr = 1'b0;
    for (int b = 0; b <= int'(line); b++) begin
      err |= beat_resp(addr + 32 * b) != 2'b00;
      decerr |= beat_resp(addr + 32 * b) == 2'b11;
    end
    return !err ? FaultPoison : decerr ? FaultDecErr : FaultSlvErr;
  endfunction

  function automatic beat_t initial_beat(int r, int k);
    return {8{32'(r * 1000 + k) ^ 32'h5A5A_0000}};
  endfunction

  // ==========================================================================
  // Memory: slave contents and reference history
  // ==========================================================================

  beat_t memory [NumWindows][WindowBeats];
  beat_t history[NumWindows][WindowBeats] [$];

  function automatic beat_t merge(beat_t old_data, beat_t new_data, logic [StrbWidth-1:0] strb);
    beat_t result = old_data;
    for (int b = 0; b < StrbWidth; b++) begin
      if (strb[b]) result[8*b+:8] = new_data[8*b+:8];
    end
    return result;
  endfunction

  task automatic resync_history();
    for (int r = 0; r < NumWindows; r++) begin
      for (int k = 0; k < WindowBeats; k++) begin
        history[r][k].delete();
        history[r][k].push_back(memory[r][k]);
      end
    end
  endtask

  // ==========================================================================
  // Test state
  // ==========================================================================

  int unsigned                      cycle;
  int unsigned                      errors;
  phase_e                           phase;
  logic                             traffic;
  int unsigned                      read_rate;
  int unsigned                      write_rate;
  int unsigned                      outside_rate;
  logic                             stress;
  logic        [  NumRdClients-1:0] read_mask;
  logic        [  NumWrClients-1:0] write_mask;
  int unsigned                      slot1_rate;
  logic                             kept_write_case;
  logic                             b_hold;

  // reads and writes open per slot, for the idle flags; a slot's figures
  // are exact only until it aborts
  int unsigned                      rd_open_slot   [NumSlots];
  int unsigned                      wr_open_slot   [NumSlots];
  logic        [      NumSlots-1:0] slot_exact;

  // outstanding reads per client and id
  logic                             open_valid     [  NumRdClients] [64];
  addr_t                            open_addr      [  NumRdClients] [64];
  logic                             open_line      [  NumRdClients] [64];
  logic                             open_beat      [  NumRdClients] [64];
  slot_t                            open_slot      [  NumRdClients] [64];
  int                               open_floor     [  NumRdClients] [64] [2];
  int unsigned                      open_time      [  NumRdClients] [64];
  int unsigned                      open_count     [  NumRdClients];

  // Each delivery class is a client buffer of a few lines, emptied at random.
  // A withheld class keeps its room low however empty it is.
  int unsigned                      stored         [NumRoomClasses];
  int unsigned                      capacity       [NumRoomClasses];
  logic        [NumRoomClasses-1:0] one_line;
  logic        [NumRoomClasses-1:0] withheld;
  int unsigned                      consume_rate;
  int unsigned                      withheld_lines;
  int unsigned                      others_lines;
  logic                             second_due;
  int                               second_client;
  int                               second_id;

  // expected faults: slot, kind, address, write
  typedef struct packed {
    slot_t      slot;
    mem_fault_e kind;
    addr_t      addr;
    logic       write;
  } fault_key_t;

  // the client side of read faults: the address of a read whose first beat
  // is faulted, presented in the next cycle
  logic        read_fault_due;
  fault_key_t  read_fault_key;
  logic        read_fault_next;
  fault_key_t  read_fault_next_key;
  logic        scan_addr_next;
  addr_t       scan_addr;
  int unsigned read_faults_at_once;
  int unsigned client_faults     [NumRdClients];
  int unsigned roomless_lines;
  int unsigned aborted_lines;

  fault_key_t expected_faults[$];
  int unsigned fault_seen[4];
  int unsigned fault_expected[4];

  // coverage counters
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned raw_holds;
  int unsigned cap_hits;
  int unsigned ar_count;
  int unsigned beat_count;
  int unsigned wr_taken[NumWrClients];

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // ==========================================================================
  // AXI slave state
  // ==========================================================================

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    addr_t                 addr;
    logic                  line;
    int unsigned           ready_at;
    beat_t                 data[2];
  } read_txn_t;

  typedef struct {
    addr_t                addr;
    logic                 line;
    int unsigned          beats;
    beat_t                data[2];
    logic [StrbWidth-1:0] strb[2];
    int unsigned          ready_at;
  } write_txn_t;

  read_txn_t   reads_pending [ $];
  logic        tag_busy      [32];
  logic        r_active;
  read_txn_t   r_txn;
  int unsigned r_beat;
  write_txn_t  aw_queue      [ $];
  write_txn_t  b_queue       [ $];
  int unsigned writes_open;
  int unsigned shared_open;
  int unsigned latency_min;
  int unsigned latency_span;
  int unsigned write_delay_min;
  int unsigned write_delay_span;
  int unsigned ready_percent;

  // ==========================================================================
  // Reset of the test state
  // ==========================================================================

  task automatic clear_state();
    for (int c = 0; c < NumRdClients; c++) begin
      open_count[c] = 0;
      for (int i = 0; i < 64; i++) open_valid[c][i] = 1'b0;
    end
    for (int t = 0; t < 32; t++) tag_busy[t] = 1'b0;
    reads_pending.delete();
    aw_queue.delete();
    b_queue.delete();
    expected_faults.delete();
    r_active    = 1'b0;
    writes_open = 0;
    shared_open = 0;
    read_fault_due = 1'b0;
    read_fault_next = 1'b0;
    scan_addr_next = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      rd_open_slot[s] = 0;
      wr_open_slot[s] = 0;
    end
    slot_exact = '1;
    second_due  = 1'b0;
    for (int k = 0; k < NumRoomClasses; k++) stored[k] = 0;
    resync_history();
  endtask

  // ==========================================================================
  // Client sizes
  // ==========================================================================

  // A one-line class stores one line and is sent only 64-byte reads. A
  // two-line class stores two to four and is sent reads of either size.
  // Sizes change only while no read is open.
  task automatic size_clients(logic [NumRoomClasses-1:0] lines_one);
    one_line = lines_one;
    for (int k = 0; k < NumRoomClasses; k++) begin
      capacity[k] = one_line[k] ? 1 : 2 + $urandom % 3;
    end
    $display("one-line classes %b", one_line);
  endtask

  function automatic logic [NumRoomClasses-1:0] unit_sizes();
    logic [NumRoomClasses-1:0] lines_one = '0;
    lines_one[RoomMark]       = 1'b1;
    lines_one[RoomStack]      = 1'b1;
    lines_one[RoomScanHeader] = 1'b1;
    lines_one[RoomScanFill]   = 1'b1;
    lines_one[RoomScanSlot]   = 1'b1;
    return lines_one;
  endfunction

  // ==========================================================================
  // Request generation
  // ==========================================================================

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // A request outside its range: past the limit, below the base, or a line
  // straddling the limit. Clients send only the nine range classes, and the
  // unit asserts that, so no unknown class is sent here.
  // A request in the other slot's window of its class is outside as well.
  function automatic void outside_request(input int r, input int s, input logic whole_line,
                                          output mem_range_e rng, output addr_t addr,
                                          output logic line);
    int pick = $urandom % 4;
    rng  = mem_range_e'(r);
    line = whole_line || chance(50);
    case (pick)
      0: addr = range_limit(r, s) + 32 * ($urandom % 2) + 64;
      1: addr = range_base(r, s) - 64;
      2: addr = range_base(r, 1 - s) + addr_t'(64 * ($urandom % WindowLines));
      default: begin
        addr = range_base(r, s) + addr_t'(2 * WindowLines * 32);
        line = 1'b1;
      end
    endcase
    if (line) addr[5:0] = '0;
  endfunction

  // A write that the unit refuses although its range would hold it: offset
  // bits set, a line at an odd beat, or a class that is only read (the SATB
  // buffer, the heap or the job ring).
  function automatic void refused_write(input int r, input int s, output mem_range_e rng,
                                        output addr_t addr, output logic line);
    mem_range_e read_only[3] = '{RngSatbBuf, RngHeap, RngJobRing};
    rng  = mem_range_e'(r);
    line = chance(50);
    addr = range_base(r, s) + addr_t'(64 * ($urandom % WindowLines));
    case ($urandom % 3)
      0: addr = addr + addr_t'(4 * (1 + $urandom % 7));
      1: addr = addr + addr_t'(32);
      default: begin
        rng  = read_only[$urandom % 3];
        addr = range_base(rng, s) + addr_t'(64 * ($urandom % WindowLines));
      end
    endcase
  endfunction

  function automatic logic misaligned(addr_t addr, logic line);
    return (addr[4:0] != '0) || (line && addr[5]);
  endfunction

  function automatic void inside_request(input int r, input int s, input logic whole_line,
                                         output addr_t addr, output logic line);
    line = chance(50);
    if (stress) line = 1'b0;
    if (whole_line) line = 1'b1;
    if (line) addr = range_base(r, s) + addr_t'(64 * ($urandom % WindowLines));
    else addr = range_base(r, s) + addr_t'(32 * ($urandom % WindowBeats));
  endfunction

  // In the kept-write case the job unit writes in slot 0 and the other
  // write clients in slot 1.
  function automatic slot_t pick_slot(int c, logic write);
    if (kept_write_case && write) return slot_t'(c != WrJob);
    return slot_t'(chance(slot1_rate));
  endfunction

  // ==========================================================================
  // Clients and checks, one step per clock edge
  // ==========================================================================

  // Clients bound their reads in flight per class, as the units do with
  // their own buffers, so a withheld class cannot take every tag.
  function automatic int unsigned open_in_class(int c, int unsigned kind);
    int unsigned count = 0;
    for (int i = 0; i < 64; i++) begin
      if (open_valid[c][i] && room_class(c, 2'(i >> ScanKindLsb)) == kind) count++;
    end
    return count;
  endfunction

  task automatic step_read_clients();
    // Clients present their read fault address in the cycle after a faulted
    // first beat, the scanner a cycle later, and noise at other times.
    for (int c = 0; c < NumRdClients; c++) begin
      rd_fault_addr[c] <= {$urandom, $urandom};
    end
    if (scan_addr_next) rd_fault_addr[RdScan] <= scan_addr;
    scan_addr_next = 1'b0;

    // the read fault of the first beat delivered two cycles ago
    if (read_fault_due) begin
      if (!fault_valid) fail("read fault not reported two cycles after its first beat");
      else if (fault == mem_fault_t'(read_fault_key)) read_faults_at_once++;
    end
    read_fault_due  = read_fault_next;
    read_fault_key  = read_fault_next_key;
    read_fault_next = 1'b0;

    // responses delivered in the cycle that ends now, all taken
    if (second_due && !(rd_rsp_valid[second_client] && rd_rsp.beat &&
                        int'(rd_rsp.id) == second_id))
      fail("second beat of a line not in the next cycle");
    second_due = 1'b0;
    if (!$onehot0(rd_rsp_valid)) fail("response to more than one client");
    for (int c = 0; c < NumRdClients; c++) begin
      if (rd_rsp_valid[c]) begin
        int    id = int'(rd_rsp.id);
        int    k;
        int    r;
        int    kind;
        addr_t beat_addr;
        logic  found;
        logic  dropped;
        beat_count++;
        kind = int'(room_class(c, rd_rsp.id[ScanKindLsb+:2]));
        // a faulted line or a line of an aborting slot is dropped by its client
        dropped = rd_rsp.err || rd_rsp.poison || job_abort[rd_rsp.slot];
        if (!rd_rsp.beat) begin
          if (dropped) begin
            if (withheld[kind]) roomless_lines++;
            if (job_abort[rd_rsp.slot]) aborted_lines++;
          end else begin
            stored[kind]++;
            if (stored[kind] > capacity[kind])
              fail($sformatf("class %0d: line delivered past its room", kind));
            if (withheld[kind]) withheld_lines++;
            else others_lines++;
          end
        end
        if (!rd_rsp.last) begin
          second_due    = 1'b1;
          second_client = c;
          second_id     = id;
        end
        if (!open_valid[c][id]) begin
          fail($sformatf("client %0d: response for id %0d not open", c, id));
          continue;
        end
        if (rd_rsp.slot != open_slot[c][id]) fail("response slot wrong");
        if (rd_rsp.beat != open_beat[c][id]) fail("beat out of order");
        if (rd_rsp.last != (rd_rsp.beat == open_line[c][id])) fail("last flag wrong");
        beat_addr = open_addr[c][id] + (rd_rsp.beat ? 32 : 0);
        r = range_of(beat_addr);
        k = beat_index(beat_addr);
        found = 1'b0;
        for (int v = open_floor[c][id][rd_rsp.beat]; v < history[r][k].size(); v++) begin
          if (history[r][k][v] == rd_rsp.data) found = 1'b1;
        end
        // A read of an aborting slot dropped before issue is still delivered,
        // with no data and no flags, and its client drops it.
        if (!found && !job_abort[rd_rsp.slot])
          fail($sformatf("client %0d id %0d: stale or wrong data at %h", c, id, beat_addr));
        begin
          logic exp_err = 1'b0;
          logic exp_poison = 1'b0;
          for (int b = 0; b <= int'(open_line[c][id]); b++) begin
            exp_err |= beat_resp(open_addr[c][id] + 32 * b) != 2'b00;
            exp_poison |= beat_poison(open_addr[c][id] + 32 * b);
          end
          if ((rd_rsp.err != exp_err || rd_rsp.poison != exp_poison) &&
              !(job_abort[rd_rsp.slot] && !rd_rsp.err && !rd_rsp.poison))
            fail("err or poison flag wrong");
        end
        if (!rd_rsp.beat && (rd_rsp.err || rd_rsp.poison)) begin
          mem_fault_e fault_kind = read_kind(open_addr[c][id], open_line[c][id]);
          read_fault_next     = 1'b1;
          read_fault_next_key = '{
              slot: open_slot[c][id],
              kind: fault_kind,
              addr: open_addr[c][id],
              write: 1'b0
          };
          expected_faults.push_back(read_fault_next_key);
          fault_expected[fault_kind]++;
          client_faults[c]++;
          if (c == RdScan) begin
            scan_addr_next = 1'b1;
            scan_addr      = open_addr[c][id];
          end else begin
            rd_fault_addr[c] <= open_addr[c][id];
          end
        end
        open_beat[c][id] = 1'b1;
        if (rd_rsp.last) begin
          open_valid[c][id] = 1'b0;
          open_count[c]--;
          rd_open_slot[open_slot[c][id]]--;
          reads_done++;
        end
      end
    end

    // requests accepted in the cycle that ends now
    for (int c = 0; c < NumRdClients; c++) begin
      if (rd_req_valid[c] && rd_req_ready[c]) begin
        int    id = int'(rd_req[c].id);
        slot_t slot = rd_req[c].slot;
        if (job_abort[slot]) begin
          // dropped by the unit
        end else if (id == IdOutside) begin
          expected_faults.push_back('{slot: slot, kind: FaultRange, addr: rd_req[c].addr,
                                      write: 1'b0});
          fault_expected[FaultRange]++;
        end else begin
          open_valid[c][id] = 1'b1;
          open_addr[c][id]  = rd_req[c].addr;
          open_line[c][id]  = rd_req[c].line;
          open_beat[c][id]  = 1'b0;
          open_slot[c][id]  = slot;
          open_time[c][id]  = cycle;
          for (int b = 0; b <= int'(rd_req[c].line); b++) begin
            addr_t a = rd_req[c].addr + 32 * b;
            open_floor[c][id][b] = history[range_of(a)][beat_index(a)].size() - 1;
          end
          open_count[c]++;
          rd_open_slot[slot]++;
        end
        rd_req_valid[c] <= 1'b0;
      end else if (rd_req_valid[c] && job_abort[rd_req[c].slot]) begin
        fail($sformatf("read client %0d not taken during abort", c));
      end
    end

    // new requests
    for (int c = 0; c < NumRdClients; c++) begin
      logic busy = rd_req_valid[c] && !rd_req_ready[c];
      if (!busy && traffic && read_mask[c] && chance(read_rate)) begin
        mem_rd_req_t req;
        int          id;
        int          tries = 0;
        req      = '0;
        req.slot = pick_slot(c, 1'b0);
        if (chance(outside_rate)) begin
          id = IdOutside;
          outside_request(RdRange[c], req.slot, one_line[room_class(c, 2'(id >> ScanKindLsb))],
                          req.rng, req.addr, req.line);
        end else begin
          req.rng = RdRange[c];
          do begin
            id = $urandom % IdsInUse;
            tries++;
          end while (open_valid[c][id] && tries < 200);
          if (open_valid[c][id]) continue;
          if (open_in_class(c, room_class(c, 2'(id >> ScanKindLsb))) >= OpenLimit) continue;
          inside_request(RdRange[c], req.slot, one_line[room_class(c, 2'(id >> ScanKindLsb))],
                         req.addr, req.line);
        end
        req.id = client_id_t'(id);
        rd_req[c]       <= req;
        rd_req_valid[c] <= 1'b1;
      end else if (!busy) begin
        rd_req_valid[c] <= 1'b0;
      end
    end

    // Client buffers drain, and room is a flop sized by the delivery rules. A
    // line may have started in this cycle only if room is high now, and one
    // more may start in the next cycle unless the class takes only 64-byte
    // lines, after which no line starts in the next cycle.
    for (int k = 0; k < NumRoomClasses; k++) begin
      int unsigned margin;
      margin = one_line[k] ? 0 : int'(rd_room[k]);
      if (stored[k] != 0 && (stress || chance(consume_rate))) stored[k]--;
      rd_room[k] <= !withheld[k] && (capacity[k] >= stored[k] + 1 + margin) &&
                    (stress || chance(95));
    end
  endtask

  task automatic step_write_clients();
    for (int c = 0; c < NumWrClients; c++) begin
      if (wr_req_valid[c] && wr_req_ready[c]) begin
        slot_t slot = wr_req[c].slot;
        if (job_abort[slot]) begin
          // dropped by the unit
        end else if (!addr_known(
                wr_req[c].addr
            ) || misaligned(
                wr_req[c].addr, wr_req[c].line
            ) || wr_req[c].rng != WrRange[c] || class_of(wr_req[c].addr) != WrRange[c] ||
                     slot_of(wr_req[c].addr) != slot || (wr_req[c].line && !addr_known(
                wr_req[c].addr + 32
            ))) begin
          expected_faults.push_back('{slot: slot, kind: FaultRange, addr: wr_req[c].addr,
                                      write: 1'b1});
          fault_expected[FaultRange]++;
        end else begin
          wr_open_slot[slot]++;
          for (int b = 0; b <= int'(wr_req[c].line); b++) begin
            addr_t a = wr_req[c].addr + 32 * b;
            int    r = range_of(a);
            int    k = beat_index(a);
            history[r][k].push_back(merge(
                                    history[r][k][$],
                                    wr_req[c].data[DataWidth*b+:DataWidth],
                                    wr_req[c].strb[StrbWidth*b+:StrbWidth]
                                    ));
          end
          writes_done++;
          wr_taken[c]++;
        end
        wr_req_valid[c] <= 1'b0;
      end else if (wr_req_valid[c] && job_abort[wr_req[c].slot]) begin
        fail($sformatf("write client %0d not taken during abort", c));
      end
    end

    for (int c = 0; c < NumWrClients; c++) begin
      logic busy = wr_req_valid[c] && !wr_req_ready[c];
      if (!busy && traffic && write_mask[c] && chance(write_rate)) begin
        mem_wr_req_t req;
        req      = '0;
        req.rng  = WrRange[c];
        req.slot = pick_slot(c, 1'b1);
        if (chance(outside_rate)) begin
          if (chance(50)) outside_request(WrRange[c], req.slot, 1'b0, req.rng, req.addr, req.line);
          else refused_write(WrRange[c], req.slot, req.rng, req.addr, req.line);
        end else begin
          inside_request(WrRange[c], req.slot, 1'b0, req.addr, req.line);
        end
        for (int w = 0; w < 2 * DataWidth / 32; w++) req.data[32*w+:32] = $urandom;
        // clients strobe whole 32-bit words
        if (c == WrLive) begin
          req.strb = '0;
          req.strb[4*($urandom%8)+:4] = 4'hF;
        end else begin
          for (int w = 0; w < 2 * StrbWidth / 4; w++) req.strb[4*w+:4] = {4{chance(50)}};
          if (chance(50)) req.strb = '1;
        end
        if (!req.line) req.strb[2*StrbWidth-1:StrbWidth] = '0;
        wr_req[c]       <= req;
        wr_req_valid[c] <= 1'b1;
      end else if (!busy) begin
        wr_req_valid[c] <= 1'b0;
      end
    end
  endtask

  task automatic step_faults();
    if (fault_valid) begin
      int match = -1;
      fault_seen[fault.kind]++;
      foreach (expected_faults[i]) begin
        if (match < 0 && expected_faults[i] == fault_key_t'(fault)) begin
          match = i;
        end
      end
      if (match < 0)
        fail($sformatf("unexpected fault %s at %h write %0d slot %0d", fault.kind.name(),
                       fault.addr, fault.write, fault.slot));
      else expected_faults.delete(match);
    end
  endtask

  // ==========================================================================
  // AXI slave
  // ==========================================================================

  task automatic step_slave();
    // AR
    if (arvalid && arready) begin
      read_txn_t txn;
      ar_count++;
      if (arlen > 1 || arsize != 3'd5 || arburst != 2'b01 || arcache != 4'b0011 || arprot != '0)
        fail("AR attributes");
      if (araddr[4:0] != '0 || (arlen == 1 && araddr[5])) fail("AR misaligned");
      if (!addr_known(araddr) || (arlen == 1 && !addr_known(araddr + 32)))
        fail($sformatf("AR outside every range: %h", araddr));
      else if (tag_busy[arid]) fail($sformatf("AR tag %0d already in use", arid));
      else begin
        txn.id       = arid;
        txn.addr     = araddr;
        txn.line     = arlen[0];
        txn.ready_at = cycle + latency_min + ($urandom % latency_span);
        for (int b = 0; b <= int'(arlen[0]); b++) begin
          txn.data[b] = memory[range_of(araddr+32*b)][beat_index(araddr+32*b)];
        end
        tag_busy[arid] = 1'b1;
        reads_pending.push_back(txn);
      end
    end
    arready <= chance(ready_percent);

    // R
    if (rvalid && rready) begin
      if (rlast) begin
        tag_busy[r_txn.id] = 1'b0;
        r_active = 1'b0;
      end else begin
        r_beat++;
      end
    end
    if (!r_active) begin
      int pick = -1;
      int seen = 0;
      foreach (reads_pending[i]) begin
        if (reads_pending[i].ready_at <= cycle) begin
          seen++;
          if (($urandom % seen) == 0) pick = i;
        end
      end
      if (pick >= 0) begin
        r_txn    = reads_pending[pick];
        r_beat   = 0;
        r_active = 1'b1;
        reads_pending.delete(pick);
      end
    end
    if (r_active && (rvalid && !rready)) begin
      // hold the beat
    end else if (r_active && (stress || chance(85))) begin
      addr_t a = r_txn.addr + 32 * r_beat;
      rvalid <= 1'b1;
      rid    <= r_txn.id;
      rdata  <= r_txn.data[r_beat];
      rresp  <= beat_resp(a);
      ruser  <= beat_poison(a);
      rlast  <= (r_beat == int'(r_txn.line));
    end else begin
      rvalid <= 1'b0;
    end

    // AW
    if (awvalid && awready) begin
      write_txn_t txn;
      if (awid != '0 || awlen > 1 || awsize != 3'd5 || awburst != 2'b01 || awcache != 4'b0011 ||
          awprot != '0)
        fail("AW attributes");
      if (!addr_known(awaddr) || (awlen == 1 && !addr_known(awaddr + 32)))
        fail($sformatf("AW outside every range: %h", awaddr));
      txn.addr  = awaddr;
      txn.line  = awlen[0];
      txn.beats = 0;
      aw_queue.push_back(txn);
      writes_open++;
      if (writes_open > max_writes()) fail("more than MaxWrites writes outstanding");
      if (class_of(awaddr) != RngCplRing) shared_open++;
      if (shared_open > max_writes() - 1) fail("the write kept for the job unit taken");
    end
    awready <= chance(ready_percent);

    // W
    if (wvalid && wready) begin
      if (aw_queue.size() == 0) fail("W beat without AW");
      else begin
        aw_queue[0].data[aw_queue[0].beats] = wdata;
        aw_queue[0].strb[aw_queue[0].beats] = wstrb;
        if (wlast != (aw_queue[0].beats == int'(aw_queue[0].line))) fail("wlast wrong");
        if (wlast) begin
          write_txn_t txn = aw_queue.pop_front();
          txn.ready_at = cycle + latency_min / 2 + ($urandom % latency_span) + write_delay_min +
                         (write_delay_span != 0 ? $urandom % write_delay_span : 0);
          b_queue.push_back(txn);
        end else begin
          aw_queue[0].beats++;
        end
      end
    end
    wready <= (aw_queue.size() != 0 || (awvalid && awready)) && chance(ready_percent);

    // B
    if (bvalid && bready) begin
      write_txn_t txn = b_queue.pop_front();
      for (int b = 0; b <= int'(txn.line); b++) begin
        addr_t a = txn.addr + 32 * b;
        memory[range_of(a)][beat_index(a)] =
            merge(memory[range_of(a)][beat_index(a)], txn.data[b], txn.strb[b]);
      end
      if (write_resp(txn.addr) != 2'b00) begin
        mem_fault_e kind = write_resp(txn.addr) == 2'b10 ? FaultSlvErr : FaultDecErr;
        expected_faults.push_back('{slot: slot_of(txn.addr), kind: kind, addr: txn.addr,
                                    write: 1'b1});
        fault_expected[kind]++;
      end
      writes_open--;
      if (class_of(txn.addr) != RngCplRing) shared_open--;
      if (wr_open_slot[slot_of(txn.addr)] != 0) wr_open_slot[slot_of(txn.addr)]--;
    end
    if (bvalid && !bready) begin
      // hold the response
    end else if (b_queue.size() != 0 && b_queue[0].ready_at <= cycle && !b_hold) begin
      bvalid <= 1'b1;
      bid    <= '0;
      bresp  <= write_resp(b_queue[0].addr);
    end else begin
      bvalid <= 1'b0;
    end
  endtask

  function automatic int unsigned fault_total();
    return fault_seen[0] + fault_seen[1] + fault_seen[2] + fault_seen[3];
  endfunction

  function automatic int unsigned max_writes();
    return SbgDefaultCfg.MaxWrites;
  endfunction

  // ==========================================================================
  // Per-cycle monitors
  // ==========================================================================

  task automatic step_monitors();
    if (u_dut.u_rd.scan_ingest_count_q > SbgDefaultCfg.ScanIngestTagCap)
      fail("scan and ingest over cap");
    if (u_dut.u_rd.scan_ingest_count_q == SbgDefaultCfg.ScanIngestTagCap) cap_hits++;
    if ((u_dut.u_rd.s2_valid_q & u_dut.u_rd.s2_hold) != '0) raw_holds++;
    for (int c = 0; c < NumRdClients; c++) begin
      for (int i = 0; i < 64; i++) begin
        if (open_valid[c][i] && (withheld != '0) && !withheld[room_class(
                c, 2'(i>>ScanKindLsb)
            )] && (cycle - open_time[c][i]) > StallAge) begin
          fail($sformatf("client %0d id %0d stalls behind a withheld class", c, i));
          open_valid[c][i] = 1'b0;
        end
        if (open_valid[c][i] && (cycle - open_time[c][i]) > RequestAge) begin
          fail($sformatf("client %0d id %0d waits too long", c, i));
          open_valid[c][i] = 1'b0;
        end
      end
    end
  endtask

  // A slot with a read or write open is not idle. Checked on the figures
  // before this cycle's events, as the flags are flops.
  task automatic step_idle();
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_exact[s] && rd_open_slot[s] != 0 && rd_idle[s])
        fail($sformatf("slot %0d: %0d reads open but read idle", s, rd_open_slot[s]));
      if (slot_exact[s] && wr_open_slot[s] != 0 && wr_idle[s])
        fail($sformatf("slot %0d: %0d writes open but write idle", s, wr_open_slot[s]));
      if (job_abort[s]) slot_exact[s] = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      step_idle();
      // a write range fault is reported in the cycle its request is taken
      step_write_clients();
      step_read_clients();
      step_faults();
      step_slave();
      step_monitors();
    end
    cycle++;
    if (cycle > Watchdog) $fatal(1, "watchdog expired");
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drive_idle();
    rd_req_valid = '0;
    wr_req_valid = '0;
    rd_room      = '0;
    arready      = 1'b0;
    awready      = 1'b0;
    wready       = 1'b0;
    rvalid       = 1'b0;
    bvalid       = 1'b0;
    rd_req       = '0;
    wr_req       = '0;
    rid          = '0;
    rdata        = '0;
    rresp        = '0;
    rlast        = 1'b0;
    ruser        = 1'b0;
    bid          = '0;
    bresp        = '0;
  endtask

  task automatic wait_quiet(string label);
    int unsigned limit;
    limit   = cycle + 8000;
    traffic = 1'b0;
    while ((rd_idle != '1 || wr_idle != '1 || (rd_req_valid != '0) || (wr_req_valid != '0) ||
            reads_pending.size() != 0 || b_queue.size() != 0 || r_active) && cycle < limit) begin
      @(posedge clk);
    end
    wait_cycles(4);
    if (rd_idle != '1 || wr_idle != '1) fail($sformatf("%s: unit not idle", label));
    for (int c = 0; c < NumRdClients; c++) begin
      if (open_count[c] != 0 && job_abort == '0)
        fail($sformatf("%s: client %0d has reads open", label, c));
    end
  endtask

  // Ends the abort of a slot with a load: its reads dropped by the unit are
  // closed and its windows take the memory's contents.
  task automatic load_slot(int s);
    @(negedge clk);
    job_load[s]  = 1'b1;
    job_abort[s] = 1'b0;
    for (int c = 0; c < NumRdClients; c++) begin
      for (int i = 0; i < 64; i++) begin
        if (open_valid[c][i] && open_slot[c][i] == slot_t'(s)) begin
          open_valid[c][i] = 1'b0;
          open_count[c]--;
        end
      end
    end
    for (int r = 0; r < NumRanges; r++) begin
      for (int k = 0; k < WindowBeats; k++) begin
        history[window(s, r)][k].delete();
        history[window(s, r)][k].push_back(memory[window(s, r)][k]);
      end
    end
    for (int i = expected_faults.size() - 1; i >= 0; i--) begin
      if (expected_faults[i].slot == slot_t'(s)) expected_faults.delete(i);
    end
    rd_open_slot[s] = 0;
    wr_open_slot[s] = 0;
    @(negedge clk);
    job_load[s]   = 1'b0;
    slot_exact[s] = 1'b1;
  endtask

  task automatic wait_slot_drained(int s, string label);
    int unsigned limit;
    limit = cycle + 8000;
    while ((!rd_idle[s] || !wr_idle[s]) && cycle < limit) begin
      @(posedge clk);
    end
    if (!rd_idle[s] || !wr_idle[s]) fail($sformatf("%s: slot %0d did not drain", label, s));
  endtask

  task automatic reset_cycle(int unsigned low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    job_abort = '0;
    job_load  = '0;
    repeat (low_cycles) @(negedge clk);
    clear_state();
    rst_n = 1'b1;
  endtask

  initial begin
    cycle         = 0;
    errors        = 0;
    traffic       = 1'b0;
    stress        = 1'b0;
    read_mask     = '1;
    write_mask    = '1;
    slot1_rate    = 0;
    kept_write_case = 1'b0;
    b_hold        = 1'b0;
    all_faults    = 1'b0;
    read_faults_at_once = 0;
    roomless_lines = 0;
    aborted_lines = 0;
    for (int c = 0; c < NumRdClients; c++) client_faults[c] = 0;
    read_rate     = 40;
    write_rate    = 20;
    outside_rate  = 2;
    latency_min   = 8;
    latency_span  = 80;
    write_delay_min  = 0;
    write_delay_span = 0;
    ready_percent = 70;
    consume_rate  = 40;
    withheld      = '0;
    reads_done    = 0;
    writes_done   = 0;
    raw_holds     = 0;
    cap_hits      = 0;
    for (int k = 0; k < 4; k++) begin
      fault_seen[k]     = 0;
      fault_expected[k] = 0;
    end
    size_clients(unit_sizes());
    for (int w = 0; w < NumWindows; w++) begin
      ranges[w/NumRanges][w%NumRanges].base  = window_base(w);
      ranges[w/NumRanges][w%NumRanges].limit = {1'b0, window_limit(w)};
      for (int k = 0; k < WindowBeats; k++) memory[w][k] = initial_beat(w, k);
    end
    job_abort = '0;
    job_load  = '0;
    rd_fault_addr = '0;
    drive_idle();
    clear_state();

    // random traffic, with a request in the first cycle after reset
    repeat (4) @(negedge clk);
    phase               = PhaseRandom;
    traffic             = 1'b1;
    rd_req_valid[RdJob] = 1'b1;
    rd_req[RdJob]       = '{slot: 1'b0, rng: RngJobRing, addr: range_base(RngJobRing), line: 1'b1,
                            id: 6'd1};
    wr_req_valid[WrJob] = 1'b1;
    wr_req[WrJob]       = '0;
    wr_req[WrJob].rng   = RngCplRing;
    wr_req[WrJob].addr  = range_base(RngCplRing);
    wr_req[WrJob].strb  = '1;
    rst_n               = 1'b1;
    wait_cycles(6000);

    // scan and ingest alone, to reach their tag cap
    read_mask    = '0;
    read_mask[RdScan]   = 1'b1;
    read_mask[RdIngest] = 1'b1;
    read_mask[RdMark]   = 1'b1;
    read_rate    = 100;
    write_rate   = 5;
    latency_min  = 150;
    latency_span = 50;
    wait_cycles(2000);
    wait_quiet("cap");

    // throughput: 32-byte reads, no backpressure, fixed latency
    size_clients('0);
    read_mask     = '1;
    phase         = PhaseThroughput;
    stress        = 1'b1;
    read_rate     = 100;
    write_rate    = 0;
    outside_rate  = 0;
    latency_min   = 16;
    latency_span  = 1;
    ready_percent = 100;
    traffic       = 1'b1;
    wait_cycles(300);
    begin
      int unsigned ar_start;
      int unsigned beat_start;
      ar_start   = ar_count;
      beat_start = beat_count;
      wait_cycles(ThroughputWindow);
      $display("throughput: %0d AR and %0d response beats in %0d cycles", ar_count - ar_start,
               beat_count - beat_start, ThroughputWindow);
      if ((ar_count - ar_start) < ThroughputWindow * 95 / 100) fail("AR rate below one per cycle");
      if ((beat_count - beat_start) < ThroughputWindow * 95 / 100)
        fail("delivery rate below one per cycle");
    end
    wait_quiet("throughput");

    // one class at a time withholds room while the others stream
    size_clients(NumRoomClasses'($urandom));
    phase         = PhaseWithhold;
    stress        = 1'b0;
    read_rate     = 40;
    write_rate    = 20;
    outside_rate  = 2;
    latency_min   = 8;
    latency_span  = 80;
    ready_percent = 70;
    traffic       = 1'b1;
    foreach (WithheldClasses[w]) begin
      int unsigned kind;
      int unsigned faults_before;
      kind = WithheldClasses[w];
      wait_cycles(300);
      withheld[kind] = 1'b1;
      wait_cycles(4);
      withheld_lines = 0;
      others_lines   = 0;
      faults_before  = fault_total();
      wait_cycles(WithholdCycles);
      $display("class %0d withheld for %0d cycles: %0d lines to it, %0d to the others", kind,
               WithholdCycles, withheld_lines, others_lines);
      begin
        int unsigned waiting;
        waiting = 0;
        for (int c = 0; c < NumRdClients; c++) waiting += open_in_class(c, kind);
        if (waiting == 0) fail($sformatf("class %0d had no reads waiting", kind));
      end
      if (withheld_lines != 0) fail($sformatf("class %0d got lines without room", kind));
      if (others_lines < WithholdCycles / 10) fail("other classes starved while one withheld");
      if (fault_total() == faults_before) fail("no fault reported while a class withheld");
      withheld[kind] = 1'b0;
    end
    wait_quiet("withhold");

    // abort under traffic
    size_clients(~unit_sizes());
    phase         = PhaseAbort;
    stress        = 1'b0;
    read_rate     = 50;
    write_rate    = 30;
    outside_rate  = 2;
    latency_min   = 8;
    latency_span  = 80;
    ready_percent = 60;
    traffic       = 1'b1;
    wait_cycles(500);
    @(negedge clk);
    job_abort[0] = 1'b1;
    wait_cycles(400);
    begin
      int unsigned limit;
      limit = cycle + 8000;
      while ((rd_idle != '1 || wr_idle != '1 || reads_pending.size() != 0 ||
              b_queue.size() != 0 || r_active) && cycle < limit) begin
        @(posedge clk);
      end
    end
    if (rd_idle != '1 || wr_idle != '1) fail("abort: unit did not drain");
    if (aw_queue.size() != 0) fail("abort: AW without all W beats");
    traffic = 1'b0;
    wait_cycles(4);
    load_slot(0);

    // random traffic with a reset in the middle
    phase = PhaseRandom;
    traffic = 1'b1;
    wait_cycles(3000);
    reset_cycle(5);
    size_clients(NumRoomClasses'($urandom));
    rd_req_valid[RdStack] = 1'b1;
    rd_req[RdStack]       = '{slot: 1'b0, rng: RngSpill, addr: range_base(RngSpill), line: 1'b1,
                              id: 6'd2};
    traffic               = 1'b1;
    wait_cycles(4000);

    // both slots, every read client sees faulted lines
    wait_quiet("reset");
    phase        = PhaseSlots;
    slot1_rate   = 50;
    all_faults   = 1'b1;
    read_rate    = 40;
    write_rate   = 20;
    outside_rate = 2;
    traffic      = 1'b1;
    wait_cycles(4000);
    wait_quiet("slots");

    // Every class withholds room while both slots read, then slot 1 aborts:
    // its lines go at once and are dropped, slot 0's keep waiting.
    phase        = PhaseSlotAbort;
    all_faults   = 1'b0;
    write_rate   = 0;
    outside_rate = 0;
    withheld     = '1;
    traffic      = 1'b1;
    wait_cycles(600);
    if (rd_open_slot[0] == 0 || rd_open_slot[1] == 0) fail("slot abort: a slot has no read open");
    begin
      int unsigned limit;
      withheld_lines = 0;
      aborted_lines  = 0;
      @(negedge clk);
      job_abort[1] = 1'b1;
      limit = cycle + AbortHoldCycles;
      while (!rd_idle[1] && cycle < limit) @(posedge clk);
      $display("slot 1 aborted: %0d lines dropped, read idle after %0d cycles, slot 0 has %0d reads open",
               aborted_lines, AbortHoldCycles - (limit - cycle), rd_open_slot[0]);
      if (!rd_idle[1]) fail("slot abort: slot 1 reads not drained while slot 0 waits for room");
      if (rd_idle[0]) fail("slot abort: slot 0 idle while its lines wait");
      if (aborted_lines == 0) fail("slot abort: no line of the aborting slot delivered");
      if (withheld_lines != 0) fail("slot abort: a line delivered without room");
    end
    traffic = 1'b0;
    wait_slot_drained(1, "slot abort");
    load_slot(1);
    withheld = '0;
    wait_quiet("slot abort");

    // The other write clients fill seven writes in slot 1 and hold them, and
    // the job unit's write in slot 0 still goes.
    phase           = PhaseKeptWrite;
    kept_write_case = 1'b1;
    read_mask       = '0;
    write_mask      = '1;
    write_mask[WrJob] = 1'b0;
    write_rate      = 100;
    outside_rate    = 0;
    ready_percent   = 100;
    latency_min     = 4;
    latency_span    = 4;
    b_hold          = 1'b1;
    traffic         = 1'b1;
    wait_cycles(300);
    $display("kept write: %0d writes held, %0d of them shared", writes_open, shared_open);
    if (shared_open != max_writes() - 1) fail("kept write: shared clients not at seven writes");
    if (wr_idle[1]) fail("kept write: slot 1 idle with writes open");
    if (!wr_idle[0]) fail("kept write: slot 0 busy with no write");
    write_mask[WrJob] = 1'b1;
    begin
      int unsigned limit;
      limit = cycle + KeptWriteWait;
      while (writes_open < max_writes() && cycle < limit) @(posedge clk);
      if (writes_open != max_writes()) fail("kept write: the job unit's write did not go");
      else $display("kept write: job write issued after %0d cycles",
                    KeptWriteWait - (limit - cycle));
      wait_cycles(2);
      if (wr_idle[0]) fail("kept write: slot 0 idle with its write open");
    end
    traffic = 1'b0;
    b_hold  = 1'b0;
    wait_quiet("kept write");
    kept_write_case = 1'b0;
    read_mask       = '1;
    ready_percent   = 70;
    latency_min     = 8;
    latency_span    = 80;

    // Every write client, the list writer included, writes at every chance
    // while AW and W are held back, and each one gets its turn. Then a list
    // write past the discovery area and a read of the area, which nothing
    // reads, are refused as range faults.
    phase         = PhaseShare;
    read_mask     = '0;
    write_mask    = '1;
    write_rate    = 100;
    outside_rate  = 0;
    ready_percent = 25;
    latency_min   = 8;
    latency_span  = 40;
    slot1_rate    = 50;
    traffic       = 1'b1;
    wait_cycles(100);
    begin
      int unsigned total;
      int unsigned taken_before[NumWrClients];
      total = 0;
      for (int c = 0; c < NumWrClients; c++) taken_before[c] = wr_taken[c];
      wait_cycles(ShareCycles);
      for (int c = 0; c < NumWrClients; c++) total += wr_taken[c] - taken_before[c];
      $display("shared writes under backpressure: %0d in %0d cycles, list writer %0d", total,
               ShareCycles, wr_taken[WrList] - taken_before[WrList]);
      for (int c = 0; c < NumWrClients; c++) begin
        if ((wr_taken[c] - taken_before[c]) * 2 * NumWrClients < total)
          fail($sformatf("share: write client %0d took %0d of %0d writes", c,
                         wr_taken[c] - taken_before[c], total));
      end
    end
    wait_quiet("share");
    begin
      int unsigned range_before;
      range_before = fault_seen[FaultRange];
      @(negedge clk);
      wr_req[WrList]       = '0;
      wr_req[WrList].slot  = 1'b1;
      wr_req[WrList].rng   = RngDisc;
      wr_req[WrList].addr  = range_limit(RngDisc, 1) + 32;
      wr_req[WrList].strb  = {32'h0, 32'hFFFF_FFFF};
      wr_req_valid[WrList] = 1'b1;
      wait_quiet("list write past its area");
      if (fault_seen[FaultRange] != range_before + 1)
        fail("list write past its area: no range fault");
      @(negedge clk);
      rd_req[RdJob]       = '{slot: 1'b0, rng: RngDisc, addr: range_base(RngDisc), line: 1'b1,
                              id: 6'(IdOutside)};
      rd_req_valid[RdJob] = 1'b1;
      wait_quiet("read of the discovery area");
      if (fault_seen[FaultRange] != range_before + 2)
        fail("read of the discovery area: no range fault");
    end
    read_mask     = '1;
    ready_percent = 70;
    latency_min   = 8;
    latency_span  = 80;
    slot1_rate    = 0;

    // Slot 0 writes seven bitmap lines whose responses take 1,500 to 2,500
    // cycles and reads the first of them, which must wait. Slot 1 then reads
    // on four clients. Its reads must issue while slot 0's read waits, and in
    // a second round slot 1 aborts and must go read idle within the bound.
    phase            = PhaseOtherSlot;
    traffic          = 1'b0;
    ready_percent    = 100;
    latency_min      = 20;
    latency_span     = 60;
    write_delay_min  = SlowWriteMin;
    write_delay_span = SlowWriteSpan;
    size_clients(unit_sizes());
    for (int round = 0; round < 2; round++) begin
      int unsigned ar_before;
      int unsigned limit;
      int          other_clients[4];
      other_clients = '{RdJob, RdIngest, RdStack, RdLive};
      for (int i = 0; i < HeldWrites; i++) begin
        @(negedge clk);
        wr_req[WrMark]       = '0;
        wr_req[WrMark].slot  = 1'b0;
        wr_req[WrMark].rng   = RngBitmap;
        wr_req[WrMark].addr  = range_base(RngBitmap, 0) + addr_t'(64 * i);
        wr_req[WrMark].line  = 1'b1;
        wr_req[WrMark].data  = {16{$urandom}};
        wr_req[WrMark].strb  = '1;
        wr_req_valid[WrMark] = 1'b1;
        while (wr_req_valid[WrMark]) @(posedge clk);
      end
      limit = cycle + 100;
      while (writes_open < HeldWrites && cycle < limit) @(posedge clk);
      if (writes_open != HeldWrites) fail("other slot: slot 0 writes not all issued");
      @(negedge clk);
      rd_req[RdMark]       = '{slot: 1'b0, rng: RngBitmap, addr: range_base(RngBitmap, 0),
                               line: 1'b1, id: 6'd5};
      rd_req_valid[RdMark] = 1'b1;
      wait_cycles(6);
      ar_before = ar_count;
      @(negedge clk);
      foreach (other_clients[i]) begin
        rd_req[other_clients[i]]       = '{slot: 1'b1, rng: RdRange[other_clients[i]],
                                           addr: range_base(RdRange[other_clients[i]], 1) +
                                                 addr_t'(64 * i), line: 1'b1, id: 6'(8 + i)};
        rd_req_valid[other_clients[i]] = 1'b1;
      end
      if (round == 0) begin
        limit = cycle + OtherSlotBound;
        while ((ar_count - ar_before) < 4 && cycle < limit) @(posedge clk);
        $display("other slot: %0d slot 1 reads issued in %0d cycles while slot 0 waits",
                 ar_count - ar_before, OtherSlotBound - (limit - cycle));
        if ((ar_count - ar_before) < 4)
          fail("other slot: slot 1 reads wait behind slot 0's held read");
        if (rd_open_slot[0] == 0) fail("other slot: slot 0 read not held by its write");
      end else begin
        wait_cycles(3);
        @(negedge clk);
        job_abort[1] = 1'b1;
        limit = cycle + OtherIdleBound;
        while (!rd_idle[1] && cycle < limit) @(posedge clk);
        $display("other slot: slot 1 read idle %0d cycles after its abort",
                 OtherIdleBound - (limit - cycle));
        if (!rd_idle[1]) fail("other slot: aborting slot 1 waits on slot 0's writes");
        if (rd_open_slot[0] == 0) fail("other slot: slot 0 read not held by its write");
        wait_slot_drained(1, "other slot");
        load_slot(1);
      end
      wait_quiet("other slot");
    end
    write_delay_min  = 0;
    write_delay_span = 0;
    ready_percent    = 70;
    latency_min      = 8;
    latency_span     = 80;

    phase = PhaseDrain;
    wait_quiet("drain");
    if (expected_faults.size() > 8)
      fail($sformatf("%0d faults never reported", expected_faults.size()));

    $display("reads %0d, writes %0d, read-after-write holds %0d, cycles at tag cap %0d",
             reads_done, writes_done, raw_holds, cap_hits);
    $display("faults seen: slverr %0d decerr %0d poison %0d range %0d", fault_seen[FaultSlvErr],
             fault_seen[FaultDecErr], fault_seen[FaultPoison], fault_seen[FaultRange]);
    $display("read faults reported at once %0d, lines without room %0d, aborted lines %0d",
             read_faults_at_once, roomless_lines, aborted_lines);
    for (int k = 0; k < 4; k++) begin
      if (fault_seen[k] == 0) fail($sformatf("fault kind %0d never seen", k));
    end
    if (raw_holds == 0) fail("no read-after-write hold exercised");
    for (int c = 0; c < NumRdClients; c++) begin
      if (client_faults[c] == 0) fail($sformatf("client %0d never saw a faulted line", c));
    end
    if (read_faults_at_once == 0) fail("no read fault reported two cycles after its beat");
    if (roomless_lines == 0) fail("no line delivered without room");
    if (cap_hits == 0) fail("scan and ingest cap never reached");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
