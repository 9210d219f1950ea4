// ============================================================================
// tb_job.sv : job and register unit testbench
// ============================================================================

module tb_job;
  import sbg_pkg::*;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  localparam time ClockPeriod = 10ns;
  localparam int unsigned Watchdog = 400_000;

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
    $error("%s", msg);
  endtask

  // ==========================================================================
  // Device under test
  // ==========================================================================

  localparam int unsigned Slots = NumSlots;

  logic                                      awvalid;
  logic                                      awready;
  logic        [LiteAddrWidth-1:0]           awaddr;
  logic                                      wvalid;
  logic                                      wready;
  logic        [         31:0]               wdata;
  logic        [          3:0]               wstrb;
  logic                                      bvalid;
  logic                                      bready;
  logic        [          1:0]               bresp;
  logic                                      arvalid;
  logic                                      arready;
  logic        [LiteAddrWidth-1:0]           araddr;
  logic                                      rvalid;
  logic                                      rready;
  logic        [         31:0]               rdata;
  logic        [          1:0]               rresp;

  job_ctx_t    [Slots-1:0]                   ctx_all;
  mem_range_t  [Slots-1:0][NumRanges-1:0]    ranges_all;
  satb_cfg_t   [Slots-1:0]                   satb_cfg_all;
  logic        [Slots-1:0][31:0]             satb_cons;
  logic        [Slots-1:0]                   job_load;
  logic        [Slots-1:0]                   job_active_all;
  logic        [Slots-1:0]                   job_abort_all;
  logic        [Slots-1:0]                   job_flush;
  logic        [Slots-1:0]                   mem_abort;
  logic                                      split;
  logic        [Slots-1:0]                   go;

  logic                                      rd_req_valid;
  mem_rd_req_t                               rd_req;
  logic                                      rd_req_ready;
  logic                                      rd_rsp_valid;
  mem_rd_rsp_t                               rd_rsp;
  logic                                      rd_room;
  addr_t                                     rd_fault_addr;
  logic                                      wr_req_valid;
  mem_wr_req_t                               wr_req;
  logic                                      wr_req_ready;
  logic        [Slots-1:0]                   mem_rd_idle;
  logic        [Slots-1:0]                   mem_wr_idle;
  logic        [Slots-1:0]                   mark_wb_idle;
  logic        [Slots-1:0]                   mark_mshr_idle;
  logic        [Slots-1:0]                   live_wb_idle;
  logic                                      mem_fault_valid;
  mem_fault_t                                mem_fault;

  logic        [Slots-1:0]                   term_done;
  logic        [Slots-1:0]                   term_abort;
  logic        [Slots-1:0]                   abort_drained;
  logic        [Slots-1:0]                   drained_q;
  logic        [Slots-1:0]                   abort_req;
  logic        [Slots-1:0]                   mark_flush_done;
  logic        [Slots-1:0]                   live_flush_done;
  logic        [Slots-1:0]                   list_flush_done;
  logic                                      filter_bad_valid;
  slot_t                                     filter_bad_slot;
  ref_t                                      filter_bad_ref;
  logic                                      scan_bad_valid;
  slot_t                                     scan_bad_slot;
  ref_t                                      scan_bad_ref;
  logic                                      live_stat_valid;
  slot_t                                     live_stat_slot;
  logic        [         35:0]               live_stat_bytes;
  logic        [Slots-1:0]                   stack_spill;
  logic        [Slots-1:0]                   stack_overflow;
  logic                                      satb_fault_valid;
  slot_t                                     satb_fault_slot;
  addr_t                                     satb_fault_addr;
  logic        [Slots-1:0]                   irq_all;

  localparam inst_t InstanceId = 2'd2;

  logic egress_up;
  logic ingress_up;

  initial begin
    egress_up  = 1'b0;
    ingress_up = 1'b0;
  end

  sbg_job u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .instance_id_i     (InstanceId),
      .egress_up_i       (egress_up),
      .ingress_up_i      (ingress_up),
      .s_axil_awvalid_i  (awvalid),
      .s_axil_awready_o  (awready),
      .s_axil_awaddr_i   (awaddr),
      .s_axil_awprot_i   (3'd0),
      .s_axil_wvalid_i   (wvalid),
      .s_axil_wready_o   (wready),
      .s_axil_wdata_i    (wdata),
      .s_axil_wstrb_i    (wstrb),
      .s_axil_bvalid_o   (bvalid),
      .s_axil_bready_i   (bready),
      .s_axil_bresp_o    (bresp),
      .s_axil_arvalid_i  (arvalid),
      .s_axil_arready_o  (arready),
      .s_axil_araddr_i   (araddr),
      .s_axil_arprot_i   (3'd0),
      .s_axil_rvalid_o   (rvalid),
      .s_axil_rready_i   (rready),
      .s_axil_rdata_o    (rdata),
      .s_axil_rresp_o    (rresp),
      .ctx_o             (ctx_all),
      .ranges_o          (ranges_all),
      .satb_cfg_o        (satb_cfg_all),
      .satb_cons_i       (satb_cons),
      .job_load_o        (job_load),
      .job_active_o      (job_active_all),
      .job_abort_o       (job_abort_all),
      .mem_abort_o       (mem_abort),
      .job_flush_o       (job_flush),
      .split_o           (split),
      .go_i              (go),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_o          (rd_req),
      .rd_req_ready_i    (rd_req_ready),
      .rd_rsp_valid_i    (rd_rsp_valid),
      .rd_rsp_i          (rd_rsp),
      .rd_room_o         (rd_room),
      .rd_fault_addr_o   (rd_fault_addr),
      .wr_req_valid_o    (wr_req_valid),
      .wr_req_o          (wr_req),
      .wr_req_ready_i    (wr_req_ready),
      .mem_rd_idle_i     (mem_rd_idle),
      .mem_wr_idle_i     (mem_wr_idle),
      .mark_wb_idle_i    (mark_wb_idle),
      .mark_mshr_idle_i  (mark_mshr_idle),
      .live_wb_idle_i    (live_wb_idle),
      .mem_fault_valid_i (mem_fault_valid),
      .mem_fault_i       (mem_fault),
      .term_done_i       (term_done),
      .term_abort_i      (term_abort),
      .abort_drained_i   (abort_drained),
      .abort_req_o       (abort_req),
      .mark_flush_done_i (mark_flush_done),
      .live_flush_done_i (live_flush_done),
      .list_flush_done_i (list_flush_done),
      .filter_bad_valid_i(filter_bad_valid),
      .filter_bad_slot_i (filter_bad_slot),
      .filter_bad_ref_i  (filter_bad_ref),
      .scan_bad_valid_i  (scan_bad_valid),
      .scan_bad_slot_i   (scan_bad_slot),
      .scan_bad_ref_i    (scan_bad_ref),
      .live_stat_valid_i (live_stat_valid),
      .live_stat_slot_i  (live_stat_slot),
      .live_stat_bytes_i (live_stat_bytes),
      .stack_spill_i     (stack_spill),
      .stack_overflow_i  (stack_overflow),
      .satb_fault_valid_i(satb_fault_valid),
      .satb_fault_slot_i (satb_fault_slot),
      .satb_fault_addr_i (satb_fault_addr),
      .irq_o             (irq_all)
  );

  // The release 1.0 sequence runs in the current slot, cur, through its own
  // page. The views below follow it.
  int cur = 0;

  job_ctx_t                   ctx;
  mem_range_t [NumRanges-1:0] ranges;
  satb_cfg_t                  satb_cfg;
  logic                       job_active;
  logic                       job_abort;
  logic                       irq;

  assign ctx        = ctx_all[cur];
  assign ranges     = ranges_all[cur];
  assign satb_cfg   = satb_cfg_all[cur];
  assign job_active = job_active_all[cur];
  assign job_abort  = job_abort_all[cur];
  assign irq        = irq_all[cur];

  function automatic string slot_state(input int slot);
    return (slot == 0) ? u_dut.g_slot[0].u_slot.state_q.name()
                       : u_dut.g_slot[1].u_slot.state_q.name();
  endfunction

  // an abort cause taken in the cycle that DONE arrives
  int abort_with_done_count;

  always @(posedge clk) begin
    if (rst_n && term_done[0] && u_dut.g_slot[0].u_slot.abort_enter) abort_with_done_count++;
    if (rst_n && term_done[1] && u_dut.g_slot[1].u_slot.abort_enter) abort_with_done_count++;
  end

  function automatic logic slot_host_abort(input int slot);
    return (slot == 0) ? u_dut.g_slot[0].u_slot.host_abort : u_dut.g_slot[1].u_slot.host_abort;
  endfunction

  function automatic logic [31:0] slot_cons(input int slot);
    return (slot == 0) ? u_dut.g_slot[0].u_slot.job_cons : u_dut.g_slot[1].u_slot.job_cons;
  endfunction

  function automatic logic [31:0] slot_prod(input int slot);
    return (slot == 0) ? u_dut.g_slot[0].u_slot.job_prod : u_dut.g_slot[1].u_slot.job_prod;
  endfunction

  function automatic logic [3:0] slot_job_size(input int slot);
    return (slot == 0) ? u_dut.g_slot[0].u_slot.u_page.job_size_q
                       : u_dut.g_slot[1].u_slot.u_page.job_size_q;
  endfunction

  // ==========================================================================
  // Register port driver
  // ==========================================================================

  // Inputs change at the falling edge and outputs are sampled just after it,
  // so every handshake is decided before the rising edge that completes it.
  int lite_stall = 3;

  task automatic lite_write(input logic [LiteAddrWidth-1:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    fork
      begin
        repeat ($urandom % lite_stall) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b1;
        awaddr  = addr;
        #100ps;
        while (!awready) begin
          @(negedge clk);
          #100ps;
        end
        @(negedge clk);
        awvalid = 1'b0;
        awaddr  = LiteAddrWidth'($urandom);
      end
      begin
        repeat ($urandom % lite_stall) @(negedge clk);
        @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        #100ps;
        while (!wready) begin
          @(negedge clk);
          #100ps;
        end
        @(negedge clk);
        wvalid = 1'b0;
        wdata  = $urandom;
      end
    join
    forever begin
      @(negedge clk);
      bready = ($urandom % 3) != 0;
      #100ps;
      if (bvalid && bready) break;
    end
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic lite_read(input logic [LiteAddrWidth-1:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    repeat ($urandom % lite_stall) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    #100ps;
    while (!arready) begin
      @(negedge clk);
      #100ps;
    end
    @(negedge clk);
    arvalid = 1'b0;
    forever begin
      rready = ($urandom % 3) != 0;
      #100ps;
      if (rvalid && rready) break;
      @(negedge clk);
    end
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  // an offset in the current slot's page
  function automatic logic [LiteAddrWidth-1:0] pa(input logic [11:0] offset);
    return {2'(cur), offset};
  endfunction

  logic [31:0] job_index;
  logic [31:0] cpl_index;
  int          cpl_size_log2;

  // SATB ring and buffer window of each slot as last written
  addr_t       satb_base[Slots];
  int          satb_log2[Slots];
  addr_t       satb_win_base[Slots];
  addr_t       satb_win_size[Slots];

  // discovery registers of each slot as last written
  addr_t       disc_base[Slots];
  logic [15:0] disc_size[Slots];
  logic [63:0] soft_clock[Slots];

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    if (slot_state(cur) == "StIdle") begin
      case (addr)
        RegSatbBaseLo:  satb_base[cur][31:0] = data & 32'hFFFF_FFF0;
        RegSatbBaseHi:  satb_base[cur][47:32] = data[15:0];
        RegSatbSize:    satb_log2[cur] = int'(data[3:0]);
        RegSatbWinLo:   satb_win_base[cur][31:0] = data & 32'hFFFF_FFF0;
        RegSatbWinHi:   satb_win_base[cur][47:32] = data[15:0];
        RegSatbWinSzLo: satb_win_size[cur][31:0] = data & 32'hFFFF_FFF0;
        RegSatbWinSzHi: satb_win_size[cur][47:32] = data[15:0];
        RegDiscBaseLo:  disc_base[cur][31:0] = data & 32'hFFFF_FFC0;
        RegDiscBaseHi:  disc_base[cur][47:32] = data[15:0];
        RegDiscSize:    disc_size[cur] = data[15:0];
        RegSoftClockLo: soft_clock[cur][31:0] = data;
        RegSoftClockHi: soft_clock[cur][63:32] = data;
        default: ;
      endcase
    end
    lite_write(pa(addr), data, 4'hF, resp);
    if (resp != 2'b00) fail($sformatf("write 0x%03x: resp %0d", addr, resp));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    lite_read(pa(addr), data, resp);
    if (resp != 2'b00) fail($sformatf("read 0x%03x: resp %0d", addr, resp));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] data;
    rd(addr, data);
    if (data !== value)
      fail($sformatf("reg 0x%03x: got 0x%08x, expected 0x%08x", addr, data, value));
  endtask

  // ==========================================================================
  // Memory responder
  // ==========================================================================

  logic [63:0] mem[addr_t];

  int rd_ready_pct = 70;
  int wr_ready_pct = 70;
  int rd_fault_beat = -1;
  logic rd_fault_poison;
  int rd_outstanding;
  int wr_outstanding[Slots];
  int record_writes;
  int record_resp_cycle;
  int record_accept_cycle;
  int max_latency = 20;

  // each slot's window as the testbench last wrote it, in bytes
  logic [48:0] win_lo[Slots];
  logic [48:0] win_hi[Slots];
  int          window_escapes;

  function automatic logic [63:0] mem_word(input addr_t addr);
    return mem.exists(addr) ? mem[addr] : 64'h0;
  endfunction

  function automatic logic in_window(input int slot, input addr_t addr, input int bytes);
    return (49'(addr) >= win_lo[slot]) && (49'(addr) + 49'(bytes) <= win_hi[slot]);
  endfunction

  initial begin
    rd_req_ready = 1'b0;
    rd_rsp_valid = 1'b0;
    rd_rsp       = '0;
    wr_req_ready = 1'b0;
    mem_rd_idle  = '1;
    mem_wr_idle  = '1;
    mark_wb_idle = '1;
    mark_mshr_idle = '1;
    live_wb_idle = '1;
    foreach (win_lo[slot]) begin
      win_lo[slot] = '0;
      win_hi[slot] = '0;
    end
  end

  // reads: one at a time from this client, both beats in order
  always begin
    @(negedge clk);
    rd_req_ready = rst_n && (($urandom % 100) < rd_ready_pct);
    #100ps;
    if (rst_n && rd_req_valid && rd_req_ready) begin
      automatic addr_t base = rd_req.addr;
      automatic int    fault_beat = rd_fault_beat;
      automatic slot_t slot = rd_req.slot;
      if (rd_req.rng != RngJobRing || !rd_req.line || base[5:0] != 0)
        fail($sformatf("bad read request %p", rd_req));
      if (!in_window(slot, base, 64)) begin
        window_escapes++;
        fail($sformatf("read 0x%012x outside the window of slot %0d", base, slot));
      end
      if (!rd_room) fail("response room low");
      rd_outstanding++;
      mem_rd_idle[slot] = 1'b0;
      @(negedge clk);
      rd_req_ready = 1'b0;
      repeat ($urandom % max_latency) @(negedge clk);
      for (int beat = 0; beat < 2; beat++) begin
        rd_rsp_valid = rst_n;
        rd_rsp.id    = '0;
        rd_rsp.slot  = slot;
        rd_rsp.beat  = beat[0];
        rd_rsp.last  = (beat == 1);
        rd_rsp.err   = (fault_beat == beat) && !rd_fault_poison;
        rd_rsp.poison = (fault_beat == beat) && rd_fault_poison;
        for (int word = 0; word < 4; word++) begin
          rd_rsp.data[word*64+:64] = mem_word(base + addr_t'(beat * 32 + word * 8));
        end
        @(negedge clk);
        // the address of the faulted read follows its first faulted beat
        if (fault_beat == beat && rd_fault_addr !== base)
          fail($sformatf("fault address 0x%012x, read at 0x%012x", rd_fault_addr, base));
      end
      rd_rsp_valid = 1'b0;
      rd_outstanding--;
      mem_rd_idle[slot] = 1'b1;
    end
  end

  // writes: the record lands at once, its response after a delay, with a
  // write fault reported beside it, or record_fault_lag cycles later, when
  // record_fault is set
  bit    record_fault = 0;
  int    record_fault_lag = 0;
  addr_t record_addr;

  always begin
    @(negedge clk);
    wr_req_ready = rst_n && (($urandom % 100) < wr_ready_pct);
    #100ps;
    if (rst_n && wr_req_valid && wr_req_ready) begin
      automatic slot_t slot = wr_req.slot;
      if (wr_req.rng != RngCplRing || wr_req.line || wr_req.addr[4:0] != 0
          || wr_req.strb != {32'h0, 32'hFFFF_FFFF})
        fail("bad completion write request");
      if (!in_window(slot, wr_req.addr, 32)) begin
        window_escapes++;
        fail($sformatf("write 0x%012x outside the window of slot %0d", wr_req.addr, slot));
      end
      for (int word = 0; word < 4; word++)
      mem[wr_req.addr+addr_t'(word*8)] = wr_req.data[word*64+:64];
      record_writes++;
      record_accept_cycle = cycle;
      record_addr = wr_req.addr;
      wr_outstanding[slot]++;
      fork
        begin
          automatic slot_t write_slot = slot;
          @(negedge clk);
          mem_wr_idle[write_slot] = 1'b0;
          repeat (2 + $urandom % max_latency) @(negedge clk);
          wr_outstanding[write_slot]--;
          mem_wr_idle[write_slot] = (wr_outstanding[write_slot] == 0);
          record_resp_cycle = cycle;
          if (record_fault) begin
            record_fault = 0;
            repeat (record_fault_lag) @(negedge clk);
            mem_fault_valid = 1;
            mem_fault.slot  = write_slot;
            mem_fault.kind  = FaultSlvErr;
            mem_fault.addr  = record_addr;
            mem_fault.write = 1;
            @(negedge clk);
            mem_fault_valid = 0;
          end
        end
      join_none
    end
  end

  // ==========================================================================
  // Unit stimulus
  // ==========================================================================

  int flush_delay = 10;
  int drain_delay = 10;
  bit flush_hold = 0;
  bit list_flush_hold = 0;

  initial begin
    awvalid = 0;
    awaddr = 0;
    wvalid = 0;
    wdata = 0;
    wstrb = 0;
    bready = 0;
    arvalid = 0;
    araddr = 0;
    rready = 0;
    satb_cons[0] = 32'h1234_0000;
    satb_cons[1] = 32'h5678_0000;
    term_done = 0;
    term_abort = 0;
    drained_q = 0;
    mark_flush_done = 0;
    live_flush_done = 0;
    list_flush_done = 0;
    go = 0;
    filter_bad_valid = 0;
    filter_bad_slot = 0;
    filter_bad_ref = 0;
    scan_bad_valid = 0;
    scan_bad_slot = 0;
    scan_bad_ref = 0;
    live_stat_valid = 0;
    live_stat_slot = 0;
    live_stat_bytes = 0;
    stack_spill = 0;
    stack_overflow = 0;
    satb_fault_valid = 0;
    satb_fault_slot = 0;
    satb_fault_addr = 0;
    mem_fault_valid = 0;
    mem_fault = '0;
  end

  // flush completes some cycles after the pulse, cleared at load
  for (genvar slot = 0; slot < Slots; slot++) begin : g_units
    always @(posedge clk) begin
      if (job_load[slot]) begin
        mark_flush_done[slot] <= 1'b0;
        live_flush_done[slot] <= 1'b0;
        list_flush_done[slot] <= 1'b0;
      end else if (job_flush[slot]) begin
        fork
          begin
            repeat (1 + $urandom % flush_delay) @(posedge clk);
            while (flush_hold) @(posedge clk);
            mark_flush_done[slot] <= 1'b1;
          end
          begin
            repeat (1 + $urandom % flush_delay) @(posedge clk);
            while (flush_hold) @(posedge clk);
            live_flush_done[slot] <= 1'b1;
          end
          begin
            repeat (1 + $urandom % flush_delay) @(posedge clk);
            while (flush_hold || list_flush_hold) @(posedge clk);
            list_flush_done[slot] <= 1'b1;
          end
        join_none
      end
    end

    // Drained rises some time after an abort, or after the request of a
    // failed descriptor. It falls with the request, as in the termination
    // unit.
    always @(posedge clk) begin
      if ((job_active_all[slot] && !job_abort_all[slot]) || abort_req[slot])
        drained_q[slot] <= 1'b0;
      else if (($urandom % drain_delay) == 0) drained_q[slot] <= 1'b1;
    end

    assign abort_drained[slot] = drained_q[slot] && !abort_req[slot];

    // the job ends and the interrupt rises only once the record's response is in
    logic irq_prev;
    logic active_prev;

    always @(negedge clk) begin
      #200ps;
      if (rst_n) begin
        if (irq_all[slot] && !irq_prev && wr_outstanding[slot] != 0)
          fail("interrupt before the record's response");
        if (!job_active_all[slot] && active_prev && wr_outstanding[slot] != 0)
          fail("job ended before the record's response");
      end
      if (rst_n && wr_req_valid && wr_req.slot == slot && job_active_all[slot]
          && !job_abort_all[slot]) begin
        if (!(mark_flush_done[slot] && live_flush_done[slot] && list_flush_done[slot]
              && mem_wr_idle[slot]))
          fail("record offered before the flush is done");
      end
      if (rst_n && wr_req_valid && wr_req.slot == slot && !job_active_all[slot]
          && !abort_drained[slot])
        fail("record of a failed descriptor offered before its ABORT drained");
      if (rst_n && wr_req_valid && wr_req.slot == slot && job_abort_all[slot]
          && !(mem_rd_idle[slot] && mem_wr_idle[slot] && mark_wb_idle[slot] && live_wb_idle[slot]
               && abort_drained[slot]))
        fail("record offered before the abort drained");
      irq_prev    = irq_all[slot];
      active_prev = job_active_all[slot];
    end
  end

  // pulses seen by the checks
  int    abort_req_count;
  int    load_count;
  int    flush_count;
  int    mem_abort_cycles;
  int    read_count;
  addr_t last_read_addr;

  always @(posedge clk) begin
    if (rst_n && mem_abort[cur]) mem_abort_cycles <= mem_abort_cycles + 1;
    if (rst_n && rd_req_valid && rd_req_ready) begin
      read_count     <= read_count + 1;
      last_read_addr <= rd_req.addr;
    end
    if (rst_n && abort_req[cur]) abort_req_count <= abort_req_count + 1;
    if (rst_n && job_load[cur]) load_count <= load_count + 1;
    if (rst_n && job_flush[cur]) flush_count <= flush_count + 1;
  end

  // ==========================================================================
  // Descriptor reference
  // ==========================================================================

  typedef logic [7:0][63:0] desc_t;

  // a header block and two lists of DISC_SIZE blocks each
  function automatic logic [64:0] disc_bytes(input int slot);
    return 65'(64) * (65'(1) + 65'(2) * 65'(disc_size[slot]));
  endfunction

  function automatic logic desc_ok(input desc_t desc);
    logic [64:0] va_end;
    logic [64:0] pa_end;
    logic [64:0] bitmap_end;
    logic [64:0] live_end;
    logic [64:0] spill_end;
    logic [64:0] root_end;
    logic [64:0] disc_end;
    logic [63:0] limit;
    logic [63:0] tams;
    logic        compressed;
    logic [63:0] two48;
    two48      = 64'h1 << 48;
    limit      = desc[2];
    tams       = desc[3];
    compressed = desc[1][48];
    va_end     = 65'(desc[0]) + 65'(limit);
    pa_end     = 65'(desc[1][47:0]) + 65'(limit);
    bitmap_end = 65'(desc[4][47:0]) + 65'((limit + 8191) / 8192 * 64);
    live_end   = 65'(desc[5][47:0]) + 65'(((limit + 64'hFFFFF) / 64'h100000 * 4 + 63) / 64 * 64);
    spill_end  = 65'(desc[6][47:0]) + 65'(desc[6][63:48]) * 64;
    root_end   = 65'(desc[7][47:0]) + 65'(desc[7][63:48]) * (compressed ? 4 : 8);
    disc_end   = 65'(disc_base[cur]) + disc_bytes(cur);
    if (limit == 0 || limit > (64'h1 << 40) || limit % 64 != 0) return 0;
    if (tams > limit || tams % 16 != 0) return 0;
    if (desc[0] % 16 != 0 || desc[1][47:0] % 64 != 0) return 0;
    if (pa_end > 65'(two48) || va_end > (65'h1 << 64)) return 0;
    if (desc[4][47:0] % 64 != 0 || desc[5][47:0] % 64 != 0) return 0;
    if (bitmap_end > 65'(two48) || live_end > 65'(two48)) return 0;
    if (desc[6][47:0] % 64 != 0 || desc[6][63:48] == 0 || spill_end > 65'(two48)) return 0;
    if (desc[7][47:0] % (compressed ? 4 : 8) != 0 || root_end > 65'(two48)) return 0;
    if (desc[1][DescFlagDiscover] && disc_end > 65'(two48)) return 0;
    if (desc[1][63:50] != 0 || desc[2][63:41] != 0 || desc[3][63:41] != 0
        || desc[4][63:48] != 0 || desc[5][63:48] != 0)
      return 0;
    return 1;
  endfunction


  function automatic logic range_in(input int slot, input logic [64:0] base,
                                    input logic [64:0] bytes);
    if (bytes == 0) return 1;
    return (base >= 65'(win_lo[slot])) && (base + bytes <= 65'(win_hi[slot]));
  endfunction

  // every range of a checked descriptor and the slot's SATB ranges
  function automatic logic desc_in_window(input int slot, input desc_t desc);
    logic [63:0] limit;
    logic        compressed;
    limit      = desc[2];
    compressed = desc[1][48];
    return range_in(slot, 65'(desc[1][47:0]), 65'(limit))
           && range_in(slot, 65'(desc[4][47:0]), 65'((limit + 8191) / 8192 * 64))
           && range_in(slot, 65'(desc[5][47:0]),
                       65'(((limit + 64'hFFFFF) / 64'h100000 * 4 + 63) / 64 * 64))
           && range_in(slot, 65'(desc[6][47:0]), 65'(desc[6][63:48]) * 64)
           && range_in(slot, 65'(desc[7][47:0]), 65'(desc[7][63:48]) * (compressed ? 4 : 8))
           && range_in(slot, 65'(satb_base[slot]), 65'(16) << satb_log2[slot])
           && range_in(slot, 65'(satb_win_base[slot]), 65'(satb_win_size[slot]))
           && (!desc[1][DescFlagDiscover]
               || range_in(slot, 65'(disc_base[slot]), disc_bytes(slot)));
  endfunction

  function automatic desc_t good_desc();
    desc_t desc;
    desc[0] = 64'h0000_7F00_0000_0000;
    desc[1] = 64'h0000_0010_0000_0000;
    desc[2] = 64'h0000_0000_0400_0000;
    desc[3] = 64'h0000_0000_0200_0000;
    desc[4] = 64'h0000_0020_0000_0000;
    desc[5] = 64'h0000_0021_0000_0000;
    desc[6] = {16'd64, 48'h0000_0022_0000};
    desc[7] = {16'd100, 48'h0000_0023_0008};
    return desc;
  endfunction

  // ==========================================================================
  // Job helpers
  // ==========================================================================

  localparam addr_t JobBase = 48'h0000_0001_0000;
  localparam addr_t CplBase = 48'h0000_0002_0000;

  // ring bases of the current slot
  addr_t job_base = JobBase;
  addr_t cpl_base = CplBase;

  // --------------------------------------------------------------------------
  // Management page
  // --------------------------------------------------------------------------

  localparam logic [47:0] WindowTop = 48'hFFFF_FFFF_F000;

  function automatic logic [LiteAddrWidth-1:0] mgmt(input logic [11:0] offset);
    return {PageMgmt, offset};
  endfunction

  task automatic mgmt_write(input logic [11:0] offset, input logic [31:0] data,
                            input logic [1:0] expect_resp = 2'b00);
    logic [1:0] resp;
    lite_write(mgmt(offset), data, 4'hF, resp);
    if (resp !== expect_resp) fail($sformatf("management write 0x%03x: resp %0d", offset, resp));
  endtask

  task automatic mgmt_expect(input logic [11:0] offset, input logic [31:0] value,
                             input logic [1:0] expect_resp = 2'b00);
    logic [31:0] data;
    logic [ 1:0] resp;
    lite_read(mgmt(offset), data, resp);
    if (resp !== expect_resp) fail($sformatf("management read 0x%03x: resp %0d", offset, resp));
    else if (resp == 2'b00 && data !== value)
      fail($sformatf("management 0x%03x: got 0x%08x, expected 0x%08x", offset, data, value));
  endtask

  // [base, limit) in bytes, both 4 KiB aligned
  task automatic set_window(input int slot, input logic [47:0] base, input logic [47:0] limit);
    logic [11:0] stride;
    stride = 12'(slot * WinStride);
    mgmt_write(RegWinBaseLo + stride, base[31:0]);
    mgmt_write(RegWinBaseHi + stride, 32'(base[47:32]));
    mgmt_write(RegWinLimitLo + stride, limit[31:0]);
    mgmt_write(RegWinLimitHi + stride, 32'(limit[47:32]));
    win_lo[slot] = 49'({base[47:12], 12'd0});
    win_hi[slot] = (limit[47:12] > base[47:12]) ? 49'({limit[47:12], 12'd0}) : 49'(win_lo[slot]);
  endtask

  // what the testbench knows of the registers after a reset
  task automatic forget_registers();
    for (int slot = 0; slot < Slots; slot++) begin
      win_lo[slot]        = '0;
      win_hi[slot]        = '0;
      satb_base[slot]     = '0;
      satb_log2[slot]     = 0;
      satb_win_base[slot] = '0;
      satb_win_size[slot] = '0;
      disc_base[slot]     = '0;
      disc_size[slot]     = '0;
      soft_clock[slot]    = '0;
    end
  endtask

  // Each slot keeps its own ring indices; switching saves the current ones.
  logic [31:0] saved_job_index[Slots];
  logic [31:0] saved_cpl_index[Slots];
  int          saved_cpl_log2[Slots];
  addr_t       saved_job_base[Slots];
  addr_t       saved_cpl_base[Slots];

  task automatic select_slot(input int slot);
    saved_job_index[cur] = job_index;
    saved_cpl_index[cur] = cpl_index;
    saved_cpl_log2[cur]  = cpl_size_log2;
    saved_job_base[cur]  = job_base;
    saved_cpl_base[cur]  = cpl_base;
    cur                  = slot;
    job_index            = saved_job_index[slot];
    cpl_index            = saved_cpl_index[slot];
    cpl_size_log2        = saved_cpl_log2[slot];
    job_base             = saved_job_base[slot];
    cpl_base             = saved_cpl_base[slot];
    #1ps;
  endtask

  task automatic place_rings(input addr_t job_at, input int job_log2, input addr_t cpl_at,
                             input int cpl_log2);
    job_base = job_at;
    cpl_base = cpl_at;
    wr(RegJobBaseLo, job_at[31:0]);
    wr(RegJobBaseHi, 32'(job_at[47:32]));
    wr(RegJobSize, 32'(job_log2));
    wr(RegCplBaseLo, cpl_at[31:0]);
    wr(RegCplBaseHi, 32'(cpl_at[47:32]));
    wr(RegCplSize, 32'(cpl_log2));
    cpl_size_log2 = cpl_log2;
  endtask

  task automatic setup_rings(input int job_log2, input int cpl_log2);
    set_window(cur, 48'h0, WindowTop);
    job_base = JobBase;
    cpl_base = CplBase;
    wr(RegJobBaseLo, JobBase[31:0]);
    wr(RegJobBaseHi, 32'(JobBase[47:32]));
    wr(RegJobSize, 32'(job_log2));
    wr(RegCplBaseLo, CplBase[31:0]);
    wr(RegCplBaseHi, 32'(CplBase[47:32]));
    wr(RegCplSize, 32'(cpl_log2));
    cpl_size_log2 = cpl_log2;
  endtask

  function automatic addr_t job_slot_addr(input logic [31:0] index);
    logic [31:0] size;
    size = 32'(slot_job_size(cur));
    return job_base + addr_t'((index % (32'd1 << size)) * 64);
  endfunction

  function automatic addr_t cpl_slot_addr(input logic [31:0] index);
    return cpl_base + addr_t'((index % (32'd1 << cpl_size_log2)) * 32);
  endfunction

  task automatic post_job(input desc_t desc);
    addr_t slot;
    slot = job_slot_addr(job_index);
    for (int word = 0; word < 8; word++) mem[slot+addr_t'(word*8)] = desc[word];
    job_index++;
    wr(RegJobProd, job_index);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_idle_record(input int limit_cycles);
    int start;
    start = cycle;
    while (slot_state(cur) != "StIdle" || slot_cons(cur) != slot_prod(cur)) begin
      @(negedge clk);
      if (cycle - start > limit_cycles) begin
        fail("job did not complete");
        break;
      end
    end
  endtask

  bit consume = 1;

  task automatic check_record(input job_status_e status, input logic [7:0] tag,
                              input logic [63:0] fault, input logic check_fault);
    addr_t        addr;
    logic  [63:0] word0;
    addr  = cpl_slot_addr(cpl_index);
    word0 = mem_word(addr);
    if (word0[7:0] !== status)
      fail($sformatf("record %0d status 0x%02x, expected 0x%02x", cpl_index, word0[7:0], status));
    if (word0[8] !== (status == StatusOk)) fail("record bitmap valid");
    if (word0[23:16] !== tag)
      fail($sformatf("record tag 0x%02x, expected 0x%02x", word0[23:16], tag));
    if (word0[15:9] != 0 || word0[31:24] != 0) fail("record reserved bits");
    if (check_fault && mem_word(addr + 24) !== fault)
      fail($sformatf("record fault 0x%016x, expected 0x%016x", mem_word(addr + 24), fault));
    cpl_index++;
    if (consume) wr(RegCplCons, cpl_index);
  endtask

  // Runs one loaded job to termination with some counted events.
  int exp_bad;
  int exp_objects;
  logic [63:0] exp_bytes;
  int exp_spills;
  logic [63:0] exp_first_bad;

  task automatic drive_events(input int count);
    for (int event_index = 0; event_index < count; event_index++) begin
      @(negedge clk);
      filter_bad_valid = ($urandom % 4) == 0;
      scan_bad_valid   = ($urandom % 4) == 0;
      filter_bad_ref   = {$urandom, $urandom};
      scan_bad_ref     = {$urandom, $urandom};
      live_stat_valid  = ($urandom % 2) == 0;
      live_stat_bytes  = {$urandom, $urandom} & 36'hF_FFFF_FFF0;
      filter_bad_slot  = slot_t'(cur);
      scan_bad_slot    = slot_t'(cur);
      live_stat_slot   = slot_t'(cur);
      stack_spill[cur] = ($urandom % 5) == 0;
      if (exp_bad == 0 && filter_bad_valid) exp_first_bad = filter_bad_ref;
      else if (exp_bad == 0 && scan_bad_valid) exp_first_bad = scan_bad_ref;
      exp_bad += int'(filter_bad_valid) + int'(scan_bad_valid);
      exp_objects += int'(live_stat_valid);
      exp_bytes += live_stat_valid ? 64'(live_stat_bytes) : 64'd0;
      exp_spills += int'(stack_spill[cur]);
    end
    @(negedge clk);
    filter_bad_valid = 0;
    scan_bad_valid   = 0;
    live_stat_valid  = 0;
    stack_spill[cur] = 0;
  endtask

  task automatic wait_load(output logic loaded);
    int start;
    start  = cycle;
    loaded = 0;
    while (cycle - start < 200) begin
      @(negedge clk);
      if (job_active) begin
        loaded = 1;
        break;
      end
      if (slot_state(cur) == "StRecord") break;
    end
  endtask

  task automatic pulse_slot(ref logic [Slots-1:0] sig);
    @(negedge clk);
    sig[cur] = 1'b1;
    @(negedge clk);
    sig[cur] = 1'b0;
  endtask

  task automatic pulse(ref logic sig);
    @(negedge clk);
    sig = 1'b1;
    @(negedge clk);
    sig = 1'b0;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_reset_values();
    logic [31:0] data;
    expect_reg(RegId, BlockId);
    expect_reg(RegInstance, 32'(InstanceId));
    expect_reg(RegStatus, 32'h0);
    egress_up = 1'b1;
    expect_reg(RegStatus, 32'h4);
    ingress_up = 1'b1;
    expect_reg(RegStatus, 32'hC);
    egress_up = 1'b0;
    expect_reg(RegStatus, 32'h8);
    ingress_up = 1'b0;
    expect_reg(RegStatus, 32'h0);

    // A job aborts with LINK_DOWN while a link is down, so the jobs that
    // follow run with both links up.
    egress_up  = 1'b1;
    ingress_up = 1'b1;
    for (int offset = 12'h010; offset <= 12'h0B4; offset += 4) begin
      logic [1:0] resp;
      lite_read(pa(12'(offset)), data, resp);
      if (offset == RegSatbCons) begin
        if (data !== satb_cons[cur]) fail("SATB_CONS passthrough");
      end else if (resp == 2'b00 && data !== 0) begin
        fail($sformatf("reset value of 0x%03x is 0x%08x", offset, data));
      end
    end
    if (irq !== 1'b0) fail("irq after reset");
  endtask

  // A read is served while a write waits for its data, and W may lead AW.
  task automatic test_channels();
    logic [31:0] data;
    logic [ 1:0] resp;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = pa(RegIrqEnable);
    #100ps;
    while (!awready) begin
      @(negedge clk);
      #100ps;
    end
    @(negedge clk);
    awvalid = 1'b0;
    lite_read(pa(RegId), data, resp);
    if (data !== BlockId || resp !== 2'b00) fail("read while a write is pending");
    expect_reg(RegIrqEnable, 0);
    wvalid = 1'b1;
    wdata  = 32'h1;
    wstrb  = 4'hF;
    #100ps;
    while (!wready) begin
      @(negedge clk);
      #100ps;
    end
    @(negedge clk);
    wvalid = 1'b0;
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    @(negedge clk);
    bready = 1'b0;
    expect_reg(RegIrqEnable, 1);
    // data first, address later
    @(negedge clk);
    wvalid = 1'b1;
    wdata  = 32'h0;
    wstrb  = 4'hF;
    #100ps;
    while (!wready) begin
      @(negedge clk);
      #100ps;
    end
    @(negedge clk);
    wvalid = 1'b0;
    wait_cycles(5);
    if (bvalid) fail("write answered without its address");
    awvalid = 1'b1;
    awaddr  = pa(RegIrqEnable);
    #100ps;
    while (!awready) begin
      @(negedge clk);
      #100ps;
    end
    @(negedge clk);
    awvalid = 1'b0;
    bready  = 1'b1;
    while (!bvalid) @(negedge clk);
    @(negedge clk);
    bready = 1'b0;
    expect_reg(RegIrqEnable, 0);
  endtask

  task automatic test_decode();
    logic [31:0] data;
    logic [1:0] resp;
    logic [11:0] unmapped[8] = '{
        12'h038,
        12'h03C,
        12'h068,
        12'h06C,
        12'h078,
        12'h0AC,
        12'hFFC,
        12'h012
    };
    foreach (unmapped[i]) begin
      lite_read(pa(unmapped[i]), data, resp);
      if (resp != 2'b10) fail($sformatf("read 0x%03x: expected SLVERR", unmapped[i]));
      lite_write(pa(unmapped[i]), 32'hFFFF_FFFF, 4'hF, resp);
      if (resp != 2'b10) fail($sformatf("write 0x%03x: expected SLVERR", unmapped[i]));
    end
    // writes to read-only registers are accepted and ignored
    lite_write(pa(RegId), 32'h0, 4'hF, resp);
    if (resp != 2'b00) fail("write to ID");
    expect_reg(RegId, BlockId);
    lite_write(pa(RegCplProd), 32'h55, 4'hF, resp);
    expect_reg(RegCplProd, 32'h0);
    // CTRL reads zero
    expect_reg(RegCtrl, 32'h0);
  endtask

  task automatic test_rw();
    logic [1:0] resp;
    logic [11:0] addrs[13] = '{
        RegJobBaseLo,
        RegJobBaseHi,
        RegJobSize,
        RegCplBaseLo,
        RegCplBaseHi,
        RegCplSize,
        RegSatbBaseLo,
        RegSatbBaseHi,
        RegSatbSize,
        RegSatbProd,
        RegSatbCtrl,
        RegSatbWinLo,
        RegIrqEnable
    };
    logic [31:0] masks[13] = '{
        32'hFFFF_FFC0,
        32'h0000_FFFF,
        32'hF,
        32'hFFFF_FFE0,
        32'h0000_FFFF,
        32'hF,
        32'hFFFF_FFF0,
        32'h0000_FFFF,
        32'hF,
        32'hFFFF_FFFF,
        32'h1,
        32'hFFFF_FFF0,
        32'h1
    };
    for (int i = 0; i < 13; i++) begin
      logic [31:0] value;
      value = $urandom;
      wr(addrs[i], value);
      expect_reg(addrs[i], value & masks[i]);
      // partial strobe keeps the other bytes
      lite_write(pa(addrs[i]), ~value, 4'b0101, resp);
      expect_reg(addrs[i], ((value & 32'hFF00_FF00) | (~value & 32'h00FF_00FF)) & masks[i]);
      wr(addrs[i], 0);
    end
    wr(RegSatbWinSzLo, 32'hDEAD_BEEF);
    wr(RegSatbWinSzHi, 32'h0001_2345);
    expect_reg(RegSatbWinSzLo, 32'hDEAD_BEE0);
    expect_reg(RegSatbWinSzHi, 32'h0000_2345);
    wr(RegSatbWinHi, 32'h0000_0077);
    wr(RegSatbWinLo, 32'h1000_0010);
    wait_cycles(8);
    if (ranges[RngSatbBuf].base !== 48'h0077_1000_0000) fail("window base range");
    // end 0x23BC_EEAD_BEF0, widened to 0x23BC_EEAD_BF00 with edge bits 01 and 11
    if (ranges[RngSatbBuf].limit !== 49'h23BC_EEAD_BF07) fail("window limit range");
    wr(RegSatbBaseLo, 32'h0000_0110);
    wr(RegSatbSize, 3);
    wr(RegSatbProd, 7);
    wr(RegSatbCtrl, 1);
    wait_cycles(4);
    if (satb_cfg.ring_base !== 48'h110 || satb_cfg.ring_log2 !== 3 || satb_cfg.prod !== 7
        || !satb_cfg.closed)
      fail("SATB configuration output");
    if (ranges[RngSatbRing].base !== 48'h100 || ranges[RngSatbRing].limit !== 49'h100 + 49'd160)
      fail($sformatf("SATB ring range %p", ranges[RngSatbRing]));
    wr(RegSatbCtrl, 0);
    wr(RegSatbProd, 0);
    wr(RegSatbBaseLo, 0);
    wr(RegSatbSize, 0);
  endtask

  // Posts one descriptor, checks the outcome against the reference and, when
  // it loads, runs it to termination with events.
  task automatic run_desc(input desc_t desc, input string name);
    logic        loaded;
    logic        expect_ok;
    logic  [7:0] tag;
    int          aborts_before;
    addr_t       slot;
    logic        expect_window;
    expect_ok     = desc_ok(desc);
    expect_window = expect_ok && !desc_in_window(cur, desc);
    expect_ok     = expect_ok && !expect_window;
    tag           = job_index[7:0];
    slot          = job_slot_addr(job_index);
    aborts_before = abort_req_count;
    post_job(desc);
    wait_load(loaded);
    if (loaded !== expect_ok) begin
      fail($sformatf("%s: loaded %0d, reference %0d", name, loaded, expect_ok));
    end
    if (ctx.tag !== tag) fail($sformatf("%s: context tag", name));
    if (loaded) begin
      if (ctx.heap_limit !== desc[2][40:0] || ctx.root_count !== desc[7][63:48]
          || ctx.compressed !== desc[1][48] || ctx.seq !== job_index - 1)
        fail($sformatf("%s: context fields", name));
      if (ranges[RngHeap].base !== desc[1][47:0]
          || ranges[RngHeap].limit !== 49'(desc[1][47:0]) + 49'(desc[2]))
        fail($sformatf("%s: heap range", name));
      if (ranges[RngBitmap].limit !== 49'(desc[4][47:0]) + 49'((desc[2] + 8191) / 8192 * 64))
        fail($sformatf("%s: bitmap range", name));
      if (ranges[RngSpill].limit !== 49'(desc[6][47:0]) + 49'(desc[6][63:48]) * 64)
        fail($sformatf("%s: spill range", name));
      if (ctx.discover !== desc[1][DescFlagDiscover])
        fail($sformatf("%s: context discover flag", name));
      if (desc[1][DescFlagDiscover]) begin
        if (ctx.disc_base !== disc_base[cur] || ctx.disc_blocks !== disc_size[cur]
            || ctx.soft_clock !== soft_clock[cur])
          fail($sformatf("%s: context discovery fields", name));
        if (ranges[RngDisc].base !== disc_base[cur]
            || ranges[RngDisc].limit !== 49'(disc_base[cur]) + 49'(disc_bytes(cur)))
          fail($sformatf("%s: discovery range %p", name, ranges[RngDisc]));
      end else if (ranges[RngDisc].limit !== '0) begin
        fail($sformatf("%s: discovery range of a job that does not discover", name));
      end
      exp_bad = 0;
      exp_objects = 0;
      exp_bytes = 0;
      exp_spills = 0;
      exp_first_bad = 0;
      drive_events(20 + $urandom % 30);
      pulse_slot(term_done);
      wait_idle_record(2000);
      expect_reg(RegCntBadRefs, 32'(exp_bad));
      expect_reg(RegCntObjects, 32'(exp_objects));
      expect_reg(RegCntBytesLo, exp_bytes[31:0]);
      expect_reg(RegCntBytesHi, exp_bytes[63:32]);
      expect_reg(RegCntSpills, 32'(exp_spills));
      begin
        addr_t addr;
        addr = cpl_slot_addr(cpl_index);
        if (mem_word(addr) [63:32] !== 32'(exp_bad)) fail("record bad refs");
        if (mem_word(addr + 8) !== {32'(exp_spills), 32'(exp_objects)}) fail("record objects");
        if (mem_word(addr + 16) !== exp_bytes) fail("record bytes");
      end
      check_record(StatusOk, tag, exp_first_bad, 1);
      expect_reg(RegLastStatus, 32'h100);
    end else begin
      wait_idle_record(2000);
      if (abort_req_count != aborts_before + 1) fail($sformatf("%s: no abort request", name));
      if (expect_window) begin
        check_record(StatusWindow, tag, 64'(slot), 1);
        expect_reg(RegLastStatus, 32'(StatusWindow));
      end else begin
        check_record(StatusBadDesc, tag, 64'(slot), 1);
        expect_reg(RegLastStatus, 32'(StatusBadDesc));
      end
    end
  endtask

  // The cases are queued and run from one call site, which keeps the
  // simulator's build time down.
  desc_t desc_cases[$];
  string desc_names[$];

  function automatic void queue_desc(input desc_t desc, input string name);
    desc_cases.push_back(desc);
    desc_names.push_back(name);
  endfunction

  task automatic test_descriptors();
    desc_t base;
    desc_t desc;
    logic [63:0] two40;
    logic [63:0] two48;
    two40 = 64'h1 << 40;
    two48 = 64'h1 << 48;
    base  = good_desc();
    queue_desc(base, "good");

    desc = base;
    desc[1][48] = 1;
    desc[7][2] = 1;
    queue_desc(desc, "compressed root 4-aligned");
    desc = base;
    desc[7][2] = 1;
    queue_desc(desc, "root misaligned 64-bit");
    desc = base;
    desc[7][1] = 1;
    desc[1][48] = 1;
    queue_desc(desc, "root misaligned compressed");
    desc = base;
    desc[2] = 0;
    desc[3] = 0;
    queue_desc(desc, "limit zero");
    desc = base;
    desc[2] = 16;
    desc[3] = 16;
    queue_desc(desc, "limit 16");
    desc = base;
    desc[2] = 24;
    desc[3] = 0;
    queue_desc(desc, "limit misaligned");
    desc = base;
    desc[2] = two40;
    desc[3] = two40;
    desc[1][47:0] = 48'h0000_1000_0000;
    queue_desc(desc, "limit 1 TiB");
    desc = base;
    desc[2] = two40 + 16;
    desc[3] = 0;
    desc[1][47:0] = 48'h0000_1000_0000;
    queue_desc(desc, "limit past 1 TiB");
    desc = base;
    desc[3] = desc[2] + 16;
    queue_desc(desc, "TAMS past limit");
    desc = base;
    desc[3] = desc[2];
    queue_desc(desc, "TAMS at limit");
    desc = base;
    desc[3] = 8;
    queue_desc(desc, "TAMS misaligned");
    desc = base;
    desc[0][3] = 1;
    queue_desc(desc, "VA misaligned");
    desc = base;
    desc[1][2] = 1;
    queue_desc(desc, "PA misaligned");
    desc = base;
    desc[1][47:0] = 48'(two48 - desc[2]);
    queue_desc(desc, "heap ends at 2^48");
    desc = base;
    desc[1][47:0] = 48'(two48 - desc[2] + 16);
    queue_desc(desc, "heap past 2^48");
    desc = base;
    desc[0] = 64'h0 - desc[2];
    queue_desc(desc, "VA ends at 2^64");
    desc = base;
    desc[0] = 64'h0 - desc[2] + 16;
    queue_desc(desc, "VA past 2^64");
    desc = base;
    desc[4] = 64'(two48 - 64'h2_0000);
    desc[2] = 64'h400_0000;
    desc[3] = 0;
    queue_desc(desc, "bitmap ends at 2^48");
    desc = base;
    desc[4] = 64'(two48 - 64'h1_0000);
    desc[2] = 64'h400_0010;
    desc[3] = 0;
    queue_desc(desc, "bitmap past 2^48");
    desc = base;
    desc[4][5] = 1;
    queue_desc(desc, "bitmap misaligned");
    desc = base;
    desc[4][48] = 1;
    queue_desc(desc, "bitmap reserved");
    desc = base;
    desc[5] = 64'(two48 - 64'h100);
    queue_desc(desc, "live ends at 2^48");
    desc = base;
    desc[5] = 64'(two48 - 64'hC0);
    queue_desc(desc, "live past 2^48");
    desc = base;
    desc[5][63] = 1;
    queue_desc(desc, "live reserved");
    desc = base;
    desc[6][63:48] = 0;
    queue_desc(desc, "spill empty");
    desc = base;
    desc[6] = {16'd4, 48'(two48 - 256)};
    queue_desc(desc, "spill ends at 2^48");
    desc = base;
    desc[6] = {16'd5, 48'(two48 - 256)};
    queue_desc(desc, "spill past 2^48");
    desc = base;
    desc[6][3] = 1;
    queue_desc(desc, "spill misaligned");
    desc = base;
    desc[7] = {16'd32, 48'(two48 - 256)};
    queue_desc(desc, "root ends at 2^48");
    desc = base;
    desc[7] = {16'd33, 48'(two48 - 256)};
    queue_desc(desc, "root past 2^48");
    desc = base;
    desc[7] = {16'd0, 48'h0000_0023_0008};
    queue_desc(desc, "no roots");
    for (int bit_index = 50; bit_index < 64; bit_index++) begin
      desc = base;
      desc[1][bit_index] = 1;
      queue_desc(desc, $sformatf("word 1 bit %0d reserved", bit_index));
    end
    desc = base;
    desc[2][41] = 1;
    queue_desc(desc, "limit reserved");
    desc = base;
    desc[3][63] = 1;
    queue_desc(desc, "TAMS reserved");
    for (int trial = 0; trial < 30; trial++) begin
      desc = base;
      desc[$urandom%8] ^= 64'h1 << ($urandom % 64);
      queue_desc(desc, $sformatf("random flip %0d", trial));
    end
    foreach (desc_cases[i]) run_desc(desc_cases[i], desc_names[i]);
    desc_cases.delete();
    desc_names.delete();
  endtask

  task automatic test_desc_fault();
    logic  [7:0] tag;
    addr_t       slot;
    for (int trial = 0; trial < 4; trial++) begin
      int aborts_before;
      tag             = job_index[7:0];
      slot            = job_slot_addr(job_index);
      rd_fault_beat   = trial % 2;
      rd_fault_poison = trial >= 2;
      aborts_before   = abort_req_count;
      post_job(good_desc());
      wait_idle_record(2000);
      rd_fault_beat = -1;
      if (abort_req_count != aborts_before + 1) fail("descriptor fault: no abort request");
      check_record(StatusDescFault, tag, 64'(slot), 1);
    end
  endtask

  // One loaded job ended by an abort cause.
  task automatic run_abort(input int cause);
    logic               loaded;
    logic        [ 7:0] tag;
    int                 aborts_before;
    job_status_e        status;
    logic        [63:0] fault;
    desc_t              desc;
    desc = good_desc();
    tag  = job_index[7:0];
    post_job(desc);
    wait_load(loaded);
    if (!loaded) begin
      fail("abort test: job did not load");
      return;
    end
    exp_bad = 0;
    exp_objects = 0;
    exp_bytes = 0;
    exp_spills = 0;
    drive_events(5);
    aborts_before = abort_req_count;
    fault = 0;
    case (cause)
      0: begin
        wr(RegCtrl, 1);
        status = StatusHostAbort;
      end
      1: begin
        pulse_slot(term_abort);
        status = StatusRemoteAbort;
      end
      2, 3, 4, 5: begin
        @(negedge clk);
        mem_fault_valid = 1;
        mem_fault.slot = slot_t'(cur);
        mem_fault.kind = mem_fault_e'(cause - 2);
        mem_fault.addr = {$urandom, $urandom};
        mem_fault.write = cause[0];
        fault = 64'(mem_fault.addr);
        status = (cause == 4) ? StatusPoison : (cause == 5) ? StatusRangeFault : StatusAxiError;
        @(negedge clk);
        mem_fault_valid = 0;
      end
      6: begin
        pulse_slot(stack_overflow);
        status = StatusSpillFull;
        fault  = 64'(desc[6][47:0]);
      end
      8: begin
        @(negedge clk);
        egress_up = 1'b0;
        status    = StatusLinkDown;
      end
      default: begin
        satb_fault_addr = {$urandom, $urandom};
        satb_fault_slot = slot_t'(cur);
        fault           = 64'(satb_fault_addr);
        pulse(satb_fault_valid);
        status = StatusBadSatb;
      end
    endcase
    // a later cause or DONE does not change the outcome
    wait_cycles(2);
    if (!job_abort) fail("job_abort not raised");
    pulse_slot(term_done);
    pulse_slot(stack_overflow);
    wait_idle_record(5000);
    if (abort_req_count != aborts_before + ((cause == 1) ? 0 : 1))
      fail($sformatf("abort cause %0d: abort request count", cause));
    egress_up = 1'b1;
    check_record(status, tag, fault, cause != 8);
    if (!job_abort) fail("job_abort dropped before the next load");
    expect_ended(tag, $sformatf("abort cause %0d", cause));
  endtask

  // Once the record is written, STATUS shows neither the job nor its abort.
  task automatic expect_ended(input logic [7:0] tag, input string name);
    logic [31:0] data;
    rd(RegStatus, data);
    if (data[1:0] != 2'b00 || data[4] || data[15:8] !== tag)
      fail($sformatf("%s: STATUS 0x%04x after the record", name, data[15:0]));
  endtask

  // DONE and an abort cause in one cycle: the abort decides the status, and
  // the job writes one record.
  task automatic run_abort_with_done(input int cause);
    logic        loaded;
    logic [ 7:0] tag;
    job_status_e status;
    int          met_before;
    tag        = job_index[7:0];
    met_before = abort_with_done_count;
    post_job(good_desc());
    wait_load(loaded);
    if (!loaded) begin
      fail("abort with DONE: job did not load");
      return;
    end
    exp_bad = 0;
    exp_objects = 0;
    exp_bytes = 0;
    exp_spills = 0;
    drive_events(3);
    @(negedge clk);
    case (cause)
      0: begin
        term_done[cur]  = 1'b1;
        term_abort[cur] = 1'b1;
        status          = StatusRemoteAbort;
      end
      1: begin
        term_done[cur]  = 1'b1;
        mem_fault_valid = 1;
        mem_fault.slot  = slot_t'(cur);
        mem_fault.kind  = FaultSlvErr;
        mem_fault.addr  = {$urandom, $urandom};
        mem_fault.write = 1'b0;
        status          = StatusAxiError;
      end
      2: begin
        term_done[cur] = 1'b1;
        egress_up      = 1'b0;
        status         = StatusLinkDown;
      end
      default: begin
        // DONE in the cycle that the CTRL write reaches the slot
        fork
          wr(RegCtrl, 1);
          begin
            while (!slot_host_abort(cur)) @(negedge clk);
            term_done[cur] = 1'b1;
          end
        join
        status = StatusHostAbort;
      end
    endcase
    @(negedge clk);
    term_done[cur]  = 1'b0;
    term_abort[cur] = 1'b0;
    mem_fault_valid = 0;
    wait_idle_record(5000);
    egress_up = 1'b1;
    if (abort_with_done_count != met_before + 1)
      fail($sformatf("abort cause %0d: not taken in the cycle of DONE", cause));
    check_record(status, tag, 0, 0);
    expect_reg(RegCplProd, cpl_index);
    expect_ended(tag, $sformatf("abort cause %0d with DONE", cause));
  endtask

  task automatic test_aborts();
    for (int cause = 0; cause < 9; cause++) run_abort(cause);
    for (int cause = 0; cause < 4; cause++) run_abort_with_done(cause);
    // the next job clears the abort level
    run_desc(good_desc(), "after abort");
  endtask

  task automatic test_ring_full();
    logic loaded;
    logic [31:0] data;
    // two-slot completion ring, not drained by the host
    wr(RegCplSize, 1);
    cpl_size_log2 = 1;
    wr(RegCplCons, cpl_index);
    for (int job = 0; job < 3; job++) begin
      post_job(good_desc());
      wait_load(loaded);
      pulse_slot(term_done);
      if (job < 2) wait_idle_record(2000);
    end
    wait_cycles(200);
    if (slot_state(cur) != "StRecord") fail("record not held on a full ring");
    rd(RegStatus, data);
    if (!data[4]) fail("STATUS completion pending");
    consume = 0;
    for (int job = 0; job < 2; job++) check_record(StatusOk, 8'(job_index - 3 + job), 0, 0);
    consume = 1;
    cpl_index -= 1;
    wr(RegCplCons, cpl_index);
    wait_idle_record(2000);
    cpl_index += 1;
    check_record(StatusOk, 8'(job_index - 1), 0, 0);
    wr(RegCplSize, 4);
    cpl_size_log2 = 4;
  endtask

  task automatic test_irq();
    logic loaded;
    wr(RegIrqStatus, 1);
    wr(RegIrqEnable, 1);
    if (irq) fail("irq before completion");
    max_latency = 60;
    post_job(good_desc());
    wait_load(loaded);
    pulse_slot(term_done);
    while (slot_state(cur) != "StRecordWait") @(negedge clk);
    while (slot_state(cur) == "StRecordWait") begin
      if (irq) fail("irq before the record's write response");
      @(negedge clk);
    end
    wait_cycles(2);
    if (!irq) fail("irq not raised");
    if (record_resp_cycle > cycle) fail("irq ahead of the write response");
    check_record(StatusOk, 8'(job_index - 1), 0, 0);
    wr(RegIrqEnable, 0);
    wait_cycles(2);
    if (irq) fail("irq with enable clear");
    expect_reg(RegIrqStatus, 1);
    wr(RegIrqStatus, 0);
    expect_reg(RegIrqStatus, 1);
    wr(RegIrqStatus, 1);
    expect_reg(RegIrqStatus, 0);
    max_latency = 20;
  endtask

  task automatic test_cons_rules();
    logic loaded;
    // ignored while active
    post_job(good_desc());
    wait_load(loaded);
    wr(RegJobCons, 32'h77);
    expect_reg(RegJobCons, job_index - 1);
    pulse_slot(term_done);
    wait_idle_record(2000);
    check_record(StatusOk, 8'(job_index - 1), 0, 0);
    expect_reg(RegJobCons, job_index);
    // taken while idle, and the tag follows it
    job_index = 32'h0000_01F0;
    wr(RegJobCons, job_index);
    wr(RegJobProd, job_index);
    expect_reg(RegJobCons, job_index);
    run_desc(good_desc(), "after JOB_CONS write");
    if (ctx.tag !== 8'hF0) fail("tag after JOB_CONS write");
  endtask

  task automatic test_reset_mid_job();
    logic loaded;
    post_job(good_desc());
    wait_load(loaded);
    drive_events(5);
    fork
      begin
        logic [1:0] resp;
        lite_write(pa(RegIrqEnable), 1, 4'hF, resp);
      end
      begin
        wait_cycles(1);
        @(negedge clk);
        rst_n = 0;
      end
    join_any
    disable fork;
    awvalid = 0;
    wvalid  = 0;
    arvalid = 0;
    bready  = 0;
    rready  = 0;
    wait_cycles(3);
    if (awready || wready || arready || bvalid || rvalid) fail("register port active in reset");
    if (rd_req_valid || wr_req_valid || job_active || irq) fail("outputs active in reset");
    @(negedge clk);
    rst_n   = 1;
    // an access in the first cycle after reset
    arvalid = 1;
    araddr  = pa(RegJobCons);
    rready  = 1;
    while (!(arvalid && arready)) begin
      @(negedge clk);
      #100ps;
    end
    @(negedge clk);
    arvalid = 0;
    while (!rvalid) @(negedge clk);
    if (rdata !== 0 || rresp !== 0) fail("JOB_CONS after reset");
    @(negedge clk);
    rready = 0;
    expect_reg(RegIrqEnable, 0);
    expect_reg(RegCplProd, 0);
    job_index = 0;
    cpl_index = 0;
    mem.delete();
    forget_registers();
    setup_rings(3, 4);
    run_desc(good_desc(), "after reset");
  endtask


  // ==========================================================================
  // Write faults and late aborts
  // ==========================================================================

  task automatic fault_pulse(input addr_t addr, input mem_fault_e kind);
    @(negedge clk);
    mem_fault_valid = 1;
    mem_fault.slot  = slot_t'(cur);
    mem_fault.kind  = kind;
    mem_fault.addr  = addr;
    mem_fault.write = 1;
    @(negedge clk);
    mem_fault_valid = 0;
  endtask

  task automatic expect_fault_reg(input logic [63:0] addr);
    expect_reg(RegFaultLo, addr[31:0]);
    expect_reg(RegFaultHi, addr[63:32]);
  endtask

  task automatic start_job(output logic loaded, output logic [7:0] tag);
    tag = job_index[7:0];
    post_job(good_desc());
    wait_load(loaded);
    exp_bad = 0;
    exp_objects = 0;
    exp_bytes = 0;
    exp_spills = 0;
    exp_first_bad = 0;
    if (loaded) drive_events(10);
  endtask

  // A bitmap, spill or live-byte write that fails while marking aborts the
  // job, which sends ABORT.
  task automatic run_write_fault(input addr_t addr, input mem_fault_e kind, input string name);
    logic       loaded;
    logic [7:0] tag;
    int         aborts_before;
    start_job(loaded, tag);
    if (!loaded) begin
      fail($sformatf("%s: job did not load", name));
      return;
    end
    aborts_before = abort_req_count;
    fault_pulse(addr, kind);
    wait_cycles(2);
    if (!job_abort) fail($sformatf("%s: job did not abort", name));
    wait_idle_record(5000);
    if (abort_req_count != aborts_before + 1) fail($sformatf("%s: no ABORT request", name));
    check_record(StatusAxiError, tag, 64'(addr), 1);
    expect_reg(RegLastStatus, 32'(StatusAxiError));
    expect_fault_reg(64'(addr));
  endtask

  task automatic test_write_faults();
    desc_t desc;
    desc = good_desc();
    run_write_fault(desc[4][47:0] + 48'h1_2340, FaultSlvErr, "bitmap write-back");
    run_write_fault(desc[6][47:0] + 48'h0_0240, FaultDecErr, "spill block write");
    run_write_fault(desc[5][47:0] + 48'h0_0080, FaultSlvErr, "live-byte write-back");
  endtask

  // Write-backs that fail during the flush mark the job but send no ABORT.
  // The flush and its responses are still waited for, and the first failing
  // address is kept.
  task automatic test_flush_fault();
    logic        loaded;
    logic  [7:0] tag;
    int          aborts_before;
    int          mem_aborts_before;
    addr_t       first_addr;
    addr_t       second_addr;
    desc_t       desc;
    desc        = good_desc();
    first_addr  = desc[4][47:0] + 48'h0_0400;
    second_addr = desc[5][47:0] + 48'h0_0040;
    start_job(loaded, tag);
    if (!loaded) begin
      fail("flush fault: job did not load");
      return;
    end
    aborts_before     = abort_req_count;
    mem_aborts_before = mem_abort_cycles;
    flush_hold        = 1;
    mem_wr_idle[cur]  = 0;
    pulse_slot(term_done);
    wait_cycles(2);
    fault_pulse(first_addr, FaultSlvErr);
    wait_cycles(4);
    fault_pulse(second_addr, FaultDecErr);
    wait_cycles(20);
    if (slot_state(cur) != "StFlush") fail("flush fault: flush not waited for");
    if (job_abort || wr_req_valid) fail("flush fault: job aborted or record offered");
    flush_hold = 0;
    wait_cycles(2 * flush_delay + 10);
    if (slot_state(cur) != "StFlush") fail("flush fault: write responses not waited for");
    mem_wr_idle[cur] = 1;
    wait_idle_record(5000);
    if (abort_req_count != aborts_before) fail("flush fault: ABORT sent after DONE");
    if (mem_abort_cycles != mem_aborts_before) fail("flush fault: memory abort raised");
    check_record(StatusAxiError, tag, 64'(first_addr), 1);
    expect_reg(RegLastStatus, 32'(StatusAxiError));
    expect_fault_reg(64'(first_addr));
  endtask

  // A fault on the record's own write leaves the record in memory untrusted.
  // The interrupt still rises, LAST_STATUS and FAULT carry the fault, and
  // both ring indexes advance.
  task automatic run_record_fault(input int lag);
    logic         loaded;
    logic  [ 7:0] tag;
    int           aborts_before;
    addr_t        addr;
    logic  [31:0] data;
    wr(RegIrqStatus, 1);
    expect_reg(RegIrqStatus, 0);
    start_job(loaded, tag);
    if (!loaded) begin
      fail("record fault: job did not load");
      return;
    end
    aborts_before    = abort_req_count;
    addr             = cpl_slot_addr(cpl_index);
    record_fault     = 1;
    record_fault_lag = lag;
    pulse_slot(term_done);
    wait_idle_record(5000);
    if (record_fault) fail("record fault: not injected");
    if (abort_req_count != aborts_before) fail("record fault: ABORT sent");
    expect_reg(RegIrqStatus, 1);
    expect_reg(RegLastStatus, 32'(StatusAxiError));
    expect_fault_reg(64'(addr));
    expect_reg(RegCplProd, cpl_index + 1);
    expect_reg(RegJobCons, job_index);
    rd(RegStatus, data);
    if (data[1:0] != 2'b00) fail("record fault: job still active");
    cpl_index++;
    wr(RegCplCons, cpl_index);
    wr(RegIrqStatus, 1);
    run_desc(good_desc(), "after a record fault");
  endtask

  // the fault beside the last response, and a cycle after it
  task automatic test_record_fault();
    run_record_fault(0);
    run_record_fault(1);
  endtask

  // ABORT from the ring or a CTRL abort after DONE is ignored, and the job
  // completes with its own outcome.
  task automatic run_late_abort(input bit host);
    logic        loaded;
    logic  [7:0] tag;
    int          aborts_before;
    string       name;
    name = host ? "CTRL abort after DONE" : "ABORT after DONE";
    start_job(loaded, tag);
    if (!loaded) begin
      fail($sformatf("%s: job did not load", name));
      return;
    end
    aborts_before = abort_req_count;
    flush_hold    = 1;
    pulse_slot(term_done);
    wait_cycles(2);
    if (host) wr(RegCtrl, 1);
    else pulse_slot(term_abort);
    wait_cycles(3);
    if (slot_state(cur) != "StFlush") fail($sformatf("%s: flush left", name));
    if (job_abort) fail($sformatf("%s: job aborted", name));
    flush_hold = 0;
    wait_idle_record(5000);
    if (abort_req_count != aborts_before) fail($sformatf("%s: ABORT request", name));
    check_record(StatusOk, tag, exp_first_bad, 1);
    expect_reg(RegLastStatus, 32'h100);
  endtask

  task automatic test_late_aborts();
    run_late_abort(0);
    run_late_abort(1);
  endtask

  // After a reset the host writes JOB_CONS and then JOB_PROD, both to the
  // next sequence index, and only then rings the doorbell. Neither write
  // starts a fetch, and the doorbell fetches the slot of that index.
  task automatic test_cons_then_prod();
    int    reads_before;
    addr_t slot;
    @(negedge clk);
    rst_n = 0;
    wait_cycles(3);
    rst_n = 1;
    wait_cycles(2);
    job_index = 32'h0000_0345;
    cpl_index = 0;
    mem.delete();
    forget_registers();
    setup_rings(3, 4);
    reads_before = read_count;
    wr(RegJobCons, job_index);
    wr(RegJobProd, job_index);
    wait_cycles(20);
    if (read_count != reads_before) fail("JOB_CONS then JOB_PROD: fetch before the doorbell");
    expect_reg(RegJobCons, job_index);
    slot = job_slot_addr(job_index);
    run_desc(good_desc(), "JOB_CONS then JOB_PROD");
    if (read_count != reads_before + 1 || last_read_addr !== slot)
      fail($sformatf(
           "JOB_CONS then JOB_PROD: fetch at 0x%012x, expected 0x%012x", last_read_addr, slot));
  endtask

  // ==========================================================================
  // Pages and windows
  // ==========================================================================

  // A write to one slot's page never changes the other page.
  task automatic test_pages();
    logic [11:0] offsets[12] = '{
        RegJobBaseLo,
        RegJobBaseHi,
        RegJobSize,
        RegCplBaseLo,
        RegCplBaseHi,
        RegCplSize,
        RegSatbBaseLo,
        RegSatbProd,
        RegSatbCtrl,
        RegSatbWinLo,
        RegSatbWinSzHi,
        RegIrqEnable
    };
    logic [31:0] masks[12] = '{
        32'hFFFF_FFC0,
        32'h0000_FFFF,
        32'hF,
        32'hFFFF_FFE0,
        32'h0000_FFFF,
        32'hF,
        32'hFFFF_FFF0,
        32'hFFFF_FFFF,
        32'h1,
        32'hFFFF_FFF0,
        32'h0000_FFFF,
        32'h1
    };
    logic [31:0] values[Slots][12];
    logic [31:0] data;
    logic [ 1:0] resp;
    int          reads_before;
    reads_before = read_count;
    for (int slot = 0; slot < Slots; slot++) begin
      select_slot(slot);
      for (int i = 0; i < 12; i++) begin
        values[slot][i] = $urandom & masks[i];
        wr(offsets[i], values[slot][i]);
      end
    end
    for (int slot = 0; slot < Slots; slot++) begin
      select_slot(slot);
      for (int i = 0; i < 12; i++) expect_reg(offsets[i], values[slot][i]);
      expect_reg(RegId, BlockId);
      expect_reg(RegInstance, 32'(InstanceId));
    end
    // each page cleared again, the other checked after every write
    for (int slot = 0; slot < Slots; slot++) begin
      select_slot(slot);
      for (int i = 0; i < 12; i++) wr(offsets[i], 0);
      select_slot(1 - slot);
      for (int i = 0; i < 12; i++) expect_reg(offsets[i], (slot == 0) ? values[1][i] : 0);
    end
    // a JOB_PROD write and a CTRL abort reach their own slot alone
    select_slot(1);
    wr(RegJobProd, 32'h0000_0011);
    wr(RegCtrl, 1);
    select_slot(0);
    expect_reg(RegJobProd, job_index);
    rd(RegStatus, data);
    if (data[4:0] != 5'h0C) fail($sformatf("slot 0 STATUS 0x%08x after slot 1 commands", data));
    // Slot 1's window is empty, so each of its jobs ends without a load,
    // once the stand-in reports its ABORT drained.
    select_slot(1);
    wait_cycles(600);
    expect_reg(RegJobCons, 32'h0000_0011);
    expect_reg(RegLastStatus, 32'(StatusWindow));
    expect_reg(RegCplProd, 0);
    if (read_count != reads_before || rd_req_valid) fail("slot 1 fetched with an empty window");
    job_index = 32'h0000_0011;
    wr(RegIrqStatus, 1);
    // page 3 answers SLVERR and changes nothing
    lite_read({2'd3, RegId}, data, resp);
    if (resp != 2'b10) fail("page 3 read: expected SLVERR");
    lite_write({2'd3, RegJobProd}, 32'h5, 4'hF, resp);
    if (resp != 2'b10) fail("page 3 write: expected SLVERR");
    lite_read({2'd1, 12'h038}, data, resp);
    if (resp != 2'b10) fail("page 1 unmapped read: expected SLVERR");
    select_slot(0);
    expect_reg(RegJobProd, job_index);
    select_slot(1);
    expect_reg(RegJobProd, 32'h0000_0011);
    select_slot(0);
  endtask

  // ID, INSTANCE and each slot's window on the management page
  task automatic test_mgmt();
    logic [11:0] unmapped[6] = '{12'h008, 12'h00C, 12'h012, 12'h030, 12'h100, 12'hFFC};
    mgmt_expect(RegId, BlockId);
    mgmt_expect(RegInstance, 32'(InstanceId));
    for (int slot = 0; slot < Slots; slot++) begin
      logic [11:0] stride;
      stride = 12'(slot * WinStride);
      mgmt_expect(RegWinBaseLo + stride, 0);
      mgmt_expect(RegWinBaseHi + stride, 0);
      mgmt_expect(RegWinLimitLo + stride, 0);
      mgmt_expect(RegWinLimitHi + stride, 0);
    end
    mgmt_write(RegWinBaseLo, 32'hDEAD_BEEF);
    mgmt_write(RegWinBaseHi, 32'h1234_5678);
    mgmt_write(RegWinLimitLo + 12'(WinStride), 32'hFFFF_FFFF);
    mgmt_write(RegWinLimitHi + 12'(WinStride), 32'hFFFF_FFFF);
    mgmt_expect(RegWinBaseLo, 32'hDEAD_B000);
    mgmt_expect(RegWinBaseHi, 32'h0000_5678);
    mgmt_expect(RegWinLimitLo, 0);
    mgmt_expect(RegWinBaseLo + 12'(WinStride), 0);
    mgmt_expect(RegWinLimitLo + 12'(WinStride), 32'hFFFF_F000);
    mgmt_expect(RegWinLimitHi + 12'(WinStride), 32'h0000_FFFF);
    // byte strobes
    begin
      logic [1:0] resp;
      lite_write(mgmt(RegWinBaseLo), 32'h0000_0000, 4'b1000, resp);
      mgmt_expect(RegWinBaseLo, 32'h00AD_B000);
    end
    // the ID is read-only, unlisted offsets answer SLVERR
    mgmt_write(RegId, 32'h0);
    mgmt_expect(RegId, BlockId);
    foreach (unmapped[i]) begin
      mgmt_write(unmapped[i], 32'hFFFF_FFFF, 2'b10);
      mgmt_expect(unmapped[i], 0, 2'b10);
    end
    // the slot pages hold no window
    expect_reg(RegSatbWinLo, 0);
    for (int slot = 0; slot < Slots; slot++) set_window(slot, 48'h0, 48'h0);
    mgmt_expect(RegWinBaseLo, 0);
    mgmt_expect(RegWinLimitHi + 12'(WinStride), 0);
  endtask

  // --------------------------------------------------------------------------
  // Window edges
  // --------------------------------------------------------------------------

  localparam logic [47:0] WinLo = 48'h0010_0000_0000;
  localparam logic [47:0] WinHi = 48'h0010_4000_0000;

  localparam int unsigned HeapBytes   = 32'h0040_0000;
  localparam int unsigned BitmapBytes = HeapBytes / 8192 * 64;
  localparam int unsigned LiveBytes   = 64;
  localparam int unsigned SpillBytes  = 64 * 64;
  localparam int unsigned RootBytes   = 100 * 8;
  localparam int unsigned RingBytes   = 8 * 64;
  localparam int unsigned CplBytes    = 16 * 32;
  localparam int unsigned SatbBytes   = 4 * 16;
  localparam int unsigned BufBytes    = 32'h1000;

  function automatic desc_t inner_desc();
    desc_t desc;
    desc    = good_desc();
    desc[1] = 64'(WinLo + 48'h2000_0000);
    desc[2] = 64'(HeapBytes);
    desc[3] = 64'(HeapBytes / 2);
    desc[4] = 64'(WinLo + 48'h3000_0000);
    desc[5] = 64'(WinLo + 48'h3100_0000);
    desc[6] = {16'd64, WinLo + 48'h3200_0000};
    desc[7] = {16'd100, WinLo + 48'h3300_0008};
    return desc;
  endfunction

  task automatic place_satb(input addr_t ring, input addr_t buffer, input addr_t bytes);
    wr(RegSatbBaseLo, ring[31:0]);
    wr(RegSatbBaseHi, 32'(ring[47:32]));
    wr(RegSatbSize, 2);
    wr(RegSatbWinLo, buffer[31:0]);
    wr(RegSatbWinHi, 32'(buffer[47:32]));
    wr(RegSatbWinSzLo, bytes[31:0]);
    wr(RegSatbWinSzHi, 32'(bytes[47:32]));
  endtask

  task automatic inner_layout();
    place_rings(WinLo + 48'h1000_0000, 3, WinLo + 48'h1001_0000, 4);
    place_satb(WinLo + 48'h1002_0000, WinLo + 48'h1003_0000, addr_t'(BufBytes));
  endtask

  // A job whose rings lie inside runs through run_desc, which predicts a
  // WINDOW completion from the testbench's own copy of the ranges.
  task automatic edge_desc(input desc_t desc, input string name, input logic expect_inside);
    if (desc_in_window(cur, desc) !== expect_inside)
      fail($sformatf("%s: the testbench places the range wrongly", name));
    run_desc(desc, name);
  endtask

  // The rings are checked before the fetch. Outside the window the job ends
  // with WINDOW and no read, and without a record when the completion ring
  // is the one outside.
  task automatic edge_rings(input addr_t job_at, input addr_t cpl_at, input string name);
    logic        inside_job;
    logic        inside_cpl;
    logic  [7:0] tag;
    addr_t       slot;
    int          reads_before;
    int          aborts_before;
    int          writes_before;
    logic [31:0] cpl_prod;
    inside_job = range_in(cur, 65'(job_at), 65'(RingBytes));
    inside_cpl = range_in(cur, 65'(cpl_at), 65'(CplBytes));
    place_rings(job_at, 3, cpl_at, 4);
    wr(RegCplCons, cpl_index);
    wr(RegIrqStatus, 1);
    if (inside_job && inside_cpl) begin
      run_desc(inner_desc(), name);
      return;
    end
    tag           = job_index[7:0];
    slot          = job_slot_addr(job_index);
    reads_before  = read_count;
    aborts_before = abort_req_count;
    writes_before = record_writes;
    rd(RegCplProd, cpl_prod);
    post_job(inner_desc());
    wait_idle_record(2000);
    if (read_count != reads_before) fail($sformatf("%s: descriptor read", name));
    if (abort_req_count != aborts_before + 1) fail($sformatf("%s: no abort request", name));
    expect_reg(RegJobCons, job_index);
    expect_reg(RegLastStatus, 32'(StatusWindow));
    expect_reg(RegIrqStatus, 1);
    expect_fault_reg(64'(slot));
    if (inside_cpl) begin
      check_record(StatusWindow, tag, 64'(slot), 1);
      if (record_writes != writes_before + 1) fail($sformatf("%s: record count", name));
    end else begin
      expect_reg(RegCplProd, cpl_prod);
      if (record_writes != writes_before) fail($sformatf("%s: record written", name));
    end
  endtask

  // One edge case: the descriptor, the SATB ring, the SATB buffer window and
  // the ring bases, all run from one call site
  typedef struct {
    desc_t desc;
    addr_t satb_ring;
    addr_t satb_buf;
    addr_t satb_bytes;
    addr_t job_at;
    addr_t cpl_at;
    logic  in_window;
    logic  rings;
    string name;
  } edge_case_t;

  edge_case_t edge_cases[$];

  function automatic void queue_edge(input desc_t desc, input addr_t satb_ring,
                                     input addr_t satb_buf, input addr_t satb_bytes,
                                     input logic expect_in, input string name);
    edge_case_t item;
    item.desc       = desc;
    item.satb_ring  = satb_ring;
    item.satb_buf   = satb_buf;
    item.satb_bytes = satb_bytes;
    item.job_at     = WinLo + 48'h1000_0000;
    item.cpl_at     = WinLo + 48'h1001_0000;
    item.in_window  = expect_in;
    item.rings      = 1'b0;
    item.name       = name;
    edge_cases.push_back(item);
  endfunction

  function automatic void queue_rings(input addr_t job_at, input addr_t cpl_at,
                                      input string name);
    edge_case_t item;
    item.desc       = inner_desc();
    item.satb_ring  = WinLo + 48'h1002_0000;
    item.satb_buf   = WinLo + 48'h1003_0000;
    item.satb_bytes = addr_t'(BufBytes);
    item.job_at     = job_at;
    item.cpl_at     = cpl_at;
    item.in_window  = 1'b0;
    item.rings      = 1'b1;
    item.name       = name;
    edge_cases.push_back(item);
  endfunction

  task automatic test_window_edges();
    desc_t desc;
    addr_t lo;
    addr_t hi;
    addr_t ring;
    addr_t buffer;
    lo     = WinLo;
    hi     = WinHi;
    ring   = WinLo + 48'h1002_0000;
    buffer = WinLo + 48'h1003_0000;
    set_window(cur, WinLo, WinHi);

    queue_edge(inner_desc(), ring, buffer, BufBytes, 1, "window: all inside");

    // heap
    desc = inner_desc();
    desc[1] = 64'(lo);
    queue_edge(desc, ring, buffer, BufBytes, 1, "window: heap at base");
    desc[1] = 64'(lo - 64);
    queue_edge(desc, ring, buffer, BufBytes, 0, "window: heap below base");
    desc[1] = 64'(hi - HeapBytes);
    queue_edge(desc, ring, buffer, BufBytes, 1, "window: heap ends at limit");
    desc[1] = 64'(hi - HeapBytes + 64);
    queue_edge(desc, ring, buffer, BufBytes, 0, "window: heap past limit");

    // bitmap
    desc = inner_desc();
    desc[4] = 64'(lo);
    queue_edge(desc, ring, buffer, BufBytes, 1, "window: bitmap at base");
    desc[4] = 64'(lo - 64);
    queue_edge(desc, ring, buffer, BufBytes, 0, "window: bitmap below base");
    desc[4] = 64'(hi - BitmapBytes);
    queue_edge(desc, ring, buffer, BufBytes, 1, "window: bitmap ends at limit");
    desc[4] = 64'(hi - BitmapBytes + 64);
    queue_edge(desc, ring, buffer, BufBytes, 0, "window: bitmap past limit");

    // live-byte table
    desc = inner_desc();
    desc[5] = 64'(lo);
    queue_edge(desc, ring, buffer, BufBytes, 1, "window: live table at base");
    desc[5] = 64'(lo - 64);
    queue_edge(desc, ring, buffer, BufBytes, 0, "window: live table below base");
    desc[5] = 64'(hi - LiveBytes);
    queue_edge(desc, ring, buffer, BufBytes, 1, "window: live table ends at limit");
    desc[5] = 64'(hi - LiveBytes + 64);
    queue_edge(desc, ring, buffer, BufBytes, 0, "window: live table past limit");

    // spill area
    desc = inner_desc();
    desc[6][47:0] = lo;
    queue_edge(desc, ring, buffer, BufBytes, 1, "window: spill at base");
    desc[6][47:0] = lo - 64;
    queue_edge(desc, ring, buffer, BufBytes, 0, "window: spill below base");
    desc[6][47:0] = hi - SpillBytes;
    queue_edge(desc, ring, buffer, BufBytes, 1, "window: spill ends at limit");
    desc[6][47:0] = hi - SpillBytes + 64;
    queue_edge(desc, ring, buffer, BufBytes, 0, "window: spill past limit");

    // root array, and an empty one outside
    desc = inner_desc();
    desc[7][47:0] = lo;
    queue_edge(desc, ring, buffer, BufBytes, 1, "window: roots at base");
    desc[7][47:0] = lo - 8;
    queue_edge(desc, ring, buffer, BufBytes, 0, "window: roots below base");
    desc[7][47:0] = hi - RootBytes;
    queue_edge(desc, ring, buffer, BufBytes, 1, "window: roots end at limit");
    desc[7][47:0] = hi - RootBytes + 8;
    queue_edge(desc, ring, buffer, BufBytes, 0, "window: roots past limit");
    desc[7] = {16'd0, hi + 48'h1000};
    queue_edge(desc, ring, buffer, BufBytes, 1, "window: no roots, base outside");

    // SATB ring
    desc = inner_desc();
    queue_edge(desc, lo, buffer, BufBytes, 1, "window: SATB ring at base");
    queue_edge(desc, lo - 16, buffer, BufBytes, 0, "window: SATB ring below base");
    queue_edge(desc, hi - SatbBytes, buffer, BufBytes, 1, "window: SATB ring ends at limit");
    queue_edge(desc, hi - SatbBytes + 16, buffer, BufBytes, 0, "window: SATB ring past limit");

    // SATB buffer window, and an empty one outside
    queue_edge(desc, ring, lo, BufBytes, 1, "window: SATB buffers at base");
    queue_edge(desc, ring, lo - 16, BufBytes, 0, "window: SATB buffers below base");
    queue_edge(desc, ring, hi - BufBytes, BufBytes, 1, "window: SATB buffers end at limit");
    queue_edge(desc, ring, hi - BufBytes, BufBytes + 16, 0, "window: SATB buffers past limit");
    queue_edge(desc, ring, hi + 48'h1_0000, 0, 1, "window: no SATB buffers, base outside");

    // job ring
    queue_rings(lo, lo + 48'h1001_0000, "window: job ring at base");
    queue_rings(lo - 64, lo + 48'h1001_0000, "window: job ring below base");
    queue_rings(hi - RingBytes, lo + 48'h1001_0000, "window: job ring ends at limit");
    queue_rings(hi - RingBytes + 64, lo + 48'h1001_0000, "window: job ring past limit");

    // completion ring
    queue_rings(lo + 48'h1000_0000, lo, "window: completion ring at base");
    queue_rings(lo + 48'h1000_0000, lo - 32, "window: completion ring below base");
    queue_rings(lo + 48'h1000_0000, hi - CplBytes, "window: completion ring ends at limit");
    queue_rings(lo + 48'h1000_0000, hi - CplBytes + 32, "window: completion ring past limit");

    foreach (edge_cases[i]) begin
      place_satb(edge_cases[i].satb_ring, edge_cases[i].satb_buf, edge_cases[i].satb_bytes);
      if (edge_cases[i].rings) begin
        edge_rings(edge_cases[i].job_at, edge_cases[i].cpl_at, edge_cases[i].name);
      end else begin
        place_rings(edge_cases[i].job_at, 3, edge_cases[i].cpl_at, 4);
        wr(RegCplCons, cpl_index);
        edge_desc(edge_cases[i].desc, edge_cases[i].name, edge_cases[i].in_window);
      end
    end
    edge_cases.delete();
    inner_layout();
  endtask

  // An empty window runs no job: every one ends with WINDOW and no record.
  task automatic test_empty_window();
    set_window(cur, WinLo, WinLo);
    edge_rings(WinLo, WinLo + 48'h1_0000, "empty window");
    set_window(cur, WinHi, WinLo);
    edge_rings(WinLo, WinLo + 48'h1_0000, "inverted window");
    set_window(cur, WinLo, WinHi);
    inner_layout();
    run_desc(inner_desc(), "window opened again");
  endtask

  // --------------------------------------------------------------------------
  // Two slots at once
  // --------------------------------------------------------------------------

  int slot_aborts[Slots];

  always @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (rst_n && abort_req[slot]) slot_aborts[slot] <= slot_aborts[slot] + 1;
    end
  end

  // Slot 1 runs in a window of its own while slot 0 marks. Both reach their
  // go and split rises; slot 1 is then aborted from its page, drains while
  // slot 0 keeps reads outstanding, and slot 0 completes OK with only its
  // own events counted.
  task automatic test_two_slots();
    logic       loaded;
    logic [7:0] tag0;
    logic [7:0] tag1;
    int         events0;
    int         aborts0;
    logic [63:0] bytes0;

    select_slot(0);
    setup_rings(3, 4);
    select_slot(1);
    set_window(1, WinLo, WinHi);
    inner_layout();
    wr(RegIrqStatus, 1);
    wr(RegIrqEnable, 1);

    // both jobs loaded
    select_slot(0);
    tag0 = job_index[7:0];
    post_job(good_desc());
    wait_load(loaded);
    if (!loaded) fail("two slots: slot 0 did not load");
    select_slot(1);
    tag1 = job_index[7:0];
    post_job(inner_desc());
    wait_load(loaded);
    if (!loaded) fail("two slots: slot 1 did not load");
    if (!job_active_all[0] || !job_active_all[1]) fail("two slots: not both active");

    // split from the later go only
    @(negedge clk);
    go[0] = 1'b1;
    wait_cycles(3);
    if (split) fail("two slots: split with one go");
    go[1] = 1'b1;
    wait_cycles(3);
    if (!split) fail("two slots: no split with both marking");

    // events for slot 0 only are counted in slot 0
    select_slot(0);
    exp_bad = 0;
    exp_objects = 0;
    exp_bytes = 0;
    exp_spills = 0;
    exp_first_bad = 0;
    drive_events(30);
    events0 = exp_objects;
    bytes0  = exp_bytes;

    // slot 0 keeps a read and a write-back outstanding through slot 1's abort
    mem_rd_idle[0]  = 1'b0;
    mark_wb_idle[0] = 1'b0;
    mark_wb_idle[1] = 1'b0;
    aborts0         = slot_aborts[0];
    select_slot(1);
    wr(RegCtrl, 1);
    wait_cycles(1);
    if (!job_abort_all[1]) fail("two slots: slot 1 did not abort");
    if (split) fail("two slots: split held through an abort");
    if (job_abort_all[0]) fail("two slots: slot 0 aborted");
    wait_cycles(40);
    if (wr_req_valid) fail("two slots: slot 1 record before its write-backs drained");
    mark_wb_idle[1] = 1'b1;
    wait_idle_record(2000);
    check_record(StatusHostAbort, tag1, 0, 0);
    if (slot_aborts[0] != aborts0) fail("two slots: slot 0 sent an abort");
    if (!job_active_all[0] || job_abort_all[0]) fail("two slots: slot 0 disturbed");
    go[1] = 1'b0;

    // slot 0 completes with its own counts
    select_slot(0);
    mem_rd_idle[0]  = 1'b1;
    mark_wb_idle[0] = 1'b1;
    pulse_slot(term_done);
    wait_idle_record(2000);
    go[0] = 1'b0;
    expect_reg(RegCntObjects, 32'(events0));
    expect_reg(RegCntBytesLo, bytes0[31:0]);
    check_record(StatusOk, tag0, exp_first_bad, 1);
    select_slot(1);
    expect_reg(RegCntObjects, 0);
    expect_reg(RegLastStatus, 32'(StatusHostAbort));
    select_slot(0);
  endtask

  // Split ends when either slot's DONE flush has finished.
  task automatic test_split_flush();
    logic loaded;
    select_slot(0);
    post_job(good_desc());
    wait_load(loaded);
    select_slot(1);
    post_job(inner_desc());
    wait_load(loaded);
    @(negedge clk);
    go = '1;
    wait_cycles(3);
    if (!split) fail("split: not raised");
    flush_hold = 1;
    select_slot(0);
    pulse_slot(term_done);
    wait_cycles(10);
    if (!split) fail("split: dropped before the flush finished");
    flush_hold = 0;
    wait_cycles(2 * flush_delay + 4);
    if (split) fail("split: held after the flush finished");
    wait_idle_record(2000);
    check_record(StatusOk, 8'(job_index - 1), 0, 0);
    select_slot(1);
    pulse_slot(term_done);
    wait_idle_record(2000);
    check_record(StatusOk, 8'(job_index - 1), 0, 0);
    go = '0;
    select_slot(0);
  endtask

  // A read of each page and of the management page in the first cycle after
  // a reset
  task automatic test_first_cycle();
    logic [LiteAddrWidth-1:0] addrs[3];
    addrs[0] = {2'd1, RegJobSize};
    addrs[1] = mgmt(RegWinLimitLo);
    addrs[2] = {2'd0, RegId};
    foreach (addrs[i]) begin
      @(negedge clk);
      rst_n = 0;
      wait_cycles(3);
      if (awready || wready || arready) fail("register port ready in reset");
      @(negedge clk);
      rst_n   = 1;
      arvalid = 1;
      araddr  = addrs[i];
      rready  = 1;
      #100ps;
      while (!arready) begin
        @(negedge clk);
        #100ps;
      end
      @(negedge clk);
      arvalid = 0;
      while (!rvalid) @(negedge clk);
      if (rresp !== 0 || rdata !== ((i == 2) ? BlockId : 0))
        fail($sformatf("first-cycle read of 0x%04x: 0x%08x resp %0d", addrs[i], rdata, rresp));
      @(negedge clk);
      rready = 0;
    end
    forget_registers();
    for (int slot = 0; slot < Slots; slot++) begin
      saved_job_index[slot] = 0;
      saved_cpl_index[slot] = 0;
      saved_cpl_log2[slot]  = 4;
      saved_job_base[slot]  = JobBase;
      saved_cpl_base[slot]  = CplBase;
    end
    cur       = 0;
    job_index = 0;
    cpl_index = 0;
  endtask

  // ==========================================================================
  // Reference discovery
  // ==========================================================================

  localparam int unsigned DiscRegs = 5;

  function automatic logic [11:0] disc_offset(input int index);
    case (index)
      0:       return RegDiscBaseLo;
      1:       return RegDiscBaseHi;
      2:       return RegDiscSize;
      3:       return RegSoftClockLo;
      default: return RegSoftClockHi;
    endcase
  endfunction

  function automatic logic [31:0] disc_mask(input int index);
    case (index)
      0:       return 32'hFFFF_FFC0;
      1:       return 32'h0000_FFFF;
      2:       return 32'h0000_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  task automatic set_disc(input addr_t base, input logic [15:0] blocks, input logic [63:0] clock);
    wr(RegDiscBaseLo, base[31:0]);
    wr(RegDiscBaseHi, 32'(base[47:32]));
    wr(RegDiscSize, 32'(blocks));
    wr(RegSoftClockLo, clock[31:0]);
    wr(RegSoftClockHi, clock[63:32]);
  endtask

  function automatic logic [31:0] disc_model(input int slot, input int index);
    case (index)
      0:       return disc_base[slot][31:0];
      1:       return 32'(disc_base[slot][47:32]);
      2:       return 32'(disc_size[slot]);
      3:       return soft_clock[slot][31:0];
      default: return soft_clock[slot][63:32];
    endcase
  endfunction

  task automatic expect_disc_regs(input int slot, input string name);
    int saved;
    saved = cur;
    select_slot(slot);
    for (int i = 0; i < DiscRegs; i++) begin
      logic [31:0] data;
      rd(disc_offset(i), data);
      if (data !== disc_model(slot, i))
        fail($sformatf("%s: slot %0d register 0x%03x is 0x%08x, expected 0x%08x", name, slot,
                       disc_offset(i), data, disc_model(slot, i)));
    end
    select_slot(saved);
  endtask

  // Read-back masks and byte strobes of each page, with the other page
  // checked after every change.
  task automatic test_disc_registers();
    logic [1:0] resp;
    for (int slot = 0; slot < Slots; slot++) begin
      select_slot(slot);
      for (int i = 0; i < DiscRegs; i++) begin
        logic [31:0] value;
        logic [31:0] merged;
        value = $urandom;
        wr(disc_offset(i), value);
        expect_reg(disc_offset(i), value & disc_mask(i));
        lite_write(pa(disc_offset(i)), ~value, 4'b1010, resp);
        if (resp != 2'b00) fail("discovery register strobe write");
        merged = ((value & 32'h00FF_00FF) | (~value & 32'hFF00_FF00)) & disc_mask(i);
        expect_reg(disc_offset(i), merged);
        wr(disc_offset(i), merged);
        expect_disc_regs(1 - slot, "discovery registers of the other page");
      end
    end
    for (int slot = 0; slot < Slots; slot++) begin
      select_slot(slot);
      set_disc(48'h0, 16'd0, 64'd0);
      expect_disc_regs(0, "discovery registers cleared");
      expect_disc_regs(1, "discovery registers cleared");
    end
    select_slot(0);
  endtask

  // A discovering job: the registers of its own page ignore writes from the
  // fetch to the completion, those of the other page do not, and the context
  // keeps the values taken at load.
  task automatic test_disc_held(input desc_t job_desc, input addr_t area);
    logic        loaded;
    logic  [7:0] tag;
    desc_t       desc;
    int          other;
    other = 1 - cur;
    set_disc(area, 16'd8, 64'h0123_4567_89AB_CDEF);
    desc = job_desc;
    desc[1][DescFlagDiscover] = 1;
    tag = job_index[7:0];
    post_job(desc);
    wait_load(loaded);
    if (!loaded) begin
      fail("discovery held: job did not load");
      return;
    end
    for (int i = 0; i < DiscRegs; i++) begin
      logic [1:0] resp;
      lite_write(pa(disc_offset(i)), 32'hA5A5_5A5A, 4'hF, resp);
      if (resp != 2'b00) fail("discovery held: write response");
      expect_disc_regs(cur, $sformatf("discovery held: write to 0x%03x", disc_offset(i)));
      if (ctx.disc_base !== disc_base[cur] || ctx.disc_blocks !== disc_size[cur]
          || ctx.soft_clock !== soft_clock[cur] || !ctx.discover)
        fail("discovery held: context moved");
    end
    // the other slot's page takes its writes while this job runs
    select_slot(other);
    set_disc(48'h0000_0040_0040, 16'hFFFF, 64'hFFFF_0000_FFFF_0000);
    expect_disc_regs(other, "discovery held: other page");
    select_slot(1 - other);
    expect_disc_regs(cur, "discovery held: own page after the other's writes");
    if (ranges[RngDisc].base !== area || ranges[RngDisc].limit !== 49'(area) + 49'd1088)
      fail($sformatf("discovery held: range %p", ranges[RngDisc]));
    pulse_slot(term_done);
    wait_idle_record(2000);
    check_record(StatusOk, tag, 64'h0, 0);
    // open again after the completion
    set_disc(area + 48'h1000, 16'd2, 64'd5);
    expect_disc_regs(cur, "discovery registers after the completion");
    select_slot(other);
    set_disc(48'h0, 16'd0, 64'd0);
    select_slot(1 - other);
  endtask

  // The area check of the descriptor, against the reference. An area that
  // ends at 2^48 passes the descriptor check and then fails the window check,
  // because the last 4 KiB below 2^48 lie in no window.
  task automatic run_disc_desc(input addr_t base, input logic [15:0] blocks, input logic discover,
                               input job_status_e expect_status, input string name);
    desc_t       desc;
    logic [31:0] data;
    set_disc(base, blocks, 64'd77);
    desc = good_desc();
    desc[1][DescFlagDiscover] = discover;
    run_desc(desc, name);
    rd(RegLastStatus, data);
    if (data[7:0] !== expect_status)
      fail($sformatf("%s: status 0x%02x, expected 0x%02x", name, data[7:0], expect_status));
  endtask

  task automatic test_disc_descriptors();
    logic [48:0] two48;
    two48 = 49'h1 << 48;
    run_disc_desc(48'h0000_0030_0000, 16'd0, 1, StatusOk, "discover, size zero");
    run_disc_desc(48'h0000_0030_0000, 16'd100, 1, StatusOk, "discover, 100 blocks");
    run_disc_desc(48'(two48 - 49'd576), 16'd4, 1, StatusWindow, "discovery area ends at 2^48");
    run_disc_desc(48'(two48 - 49'd512), 16'd4, 1, StatusBadDesc,
                  "discovery area one block past 2^48");
    run_disc_desc(48'(two48 - 49'd64 * 49'd131071), 16'hFFFF, 1, StatusWindow,
                  "largest discovery area ends at 2^48");
    run_disc_desc(48'(two48 - 49'd64 * 49'd131070), 16'hFFFF, 1, StatusBadDesc,
                  "largest discovery area one block past 2^48");
    run_disc_desc(48'(two48 - 49'd512), 16'd4, 0, StatusOk,
                  "no discovery, area past 2^48 unchecked");
    set_disc(48'h0, 16'd0, 64'd0);
  endtask

  // The area in the window check, at each edge, and outside it with
  // discovery off.
  task automatic test_disc_window();
    desc_t desc;
    addr_t lo;
    addr_t hi;
    lo = WinLo;
    hi = WinHi;
    set_window(cur, WinLo, WinHi);
    inner_layout();
    desc = inner_desc();
    desc[1][DescFlagDiscover] = 1;
    set_disc(lo + 48'h3400_0000, 16'd16, 64'd9);
    edge_desc(desc, "window: discovery area inside", 1);
    set_disc(lo, 16'd16, 64'd9);
    edge_desc(desc, "window: discovery area at base", 1);
    set_disc(lo - 64, 16'd16, 64'd9);
    edge_desc(desc, "window: discovery area below base", 0);
    set_disc(hi - 48'd64 * 48'd33, 16'd16, 64'd9);
    edge_desc(desc, "window: discovery area ends at limit", 1);
    set_disc(hi - 48'd64 * 48'd32, 16'd16, 64'd9);
    edge_desc(desc, "window: discovery area one block past limit", 0);
    set_disc(hi - 64, 16'd0, 64'd9);
    edge_desc(desc, "window: header block alone ends at limit", 1);
    set_disc(hi, 16'd0, 64'd9);
    edge_desc(desc, "window: header block alone at limit", 0);
    desc[1][DescFlagDiscover] = 0;
    set_disc(hi + 48'h10_0000, 16'd16, 64'd9);
    edge_desc(desc, "window: no discovery, area outside", 1);
    set_disc(48'h0, 16'd0, 64'd0);
  endtask

  // The list writer's flush holds the record back like the other units'
  // flushes. A list beat or header block write that fails after DONE ends
  // the job with AXI_ERROR and sends no ABORT.
  task automatic test_list_flush();
    logic        loaded;
    logic  [7:0] tag;
    desc_t       desc;
    int          aborts_before;
    int          mem_aborts_before;
    addr_t       area;
    addr_t       beat_addr;
    addr_t       header_addr;
    area = 48'h0000_0030_0000;
    set_disc(area, 16'd4, 64'd1);
    desc = good_desc();
    desc[1][DescFlagDiscover] = 1;
    for (int trial = 0; trial < 3; trial++) begin
      tag = job_index[7:0];
      post_job(desc);
      wait_load(loaded);
      if (!loaded) begin
        fail("list flush: job did not load");
        return;
      end
      aborts_before     = abort_req_count;
      mem_aborts_before = mem_abort_cycles;
      list_flush_hold   = 1;
      pulse_slot(term_done);
      wait_cycles(3 * flush_delay + 10);
      if (!mark_flush_done[cur] || !live_flush_done[cur]) fail("list flush: other flushes held");
      if (slot_state(cur) != "StFlush" || wr_req_valid)
        fail("list flush: record offered before the lists are flushed");
      // a weak list beat, then the header block, both after DONE
      beat_addr   = area + 48'd64 + 48'd64 * 48'd4 + 48'd32;
      header_addr = area;
      if (trial == 1) begin
        mem_wr_idle[cur] = 0;
        fault_pulse(beat_addr, FaultSlvErr);
        wait_cycles(3);
        fault_pulse(header_addr, FaultDecErr);
        wait_cycles(5);
        mem_wr_idle[cur] = 1;
      end else if (trial == 2) begin
        mem_wr_idle[cur] = 0;
        fault_pulse(header_addr, FaultDecErr);
        wait_cycles(5);
        mem_wr_idle[cur] = 1;
      end
      if (job_abort) fail("list flush: job aborted after DONE");
      list_flush_hold = 0;
      wait_idle_record(2000);
      if (abort_req_count != aborts_before) fail("list flush: ABORT sent after DONE");
      if (mem_abort_cycles != mem_aborts_before) fail("list flush: memory abort raised");
      case (trial)
        0: check_record(StatusOk, tag, 64'h0, 0);
        1: begin
          check_record(StatusAxiError, tag, 64'(beat_addr), 1);
          expect_fault_reg(64'(beat_addr));
        end
        default: begin
          check_record(StatusAxiError, tag, 64'(header_addr), 1);
          expect_fault_reg(64'(header_addr));
        end
      endcase
    end
    set_disc(48'h0, 16'd0, 64'd0);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors    = 0;
    cycle     = 0;
    job_index = 0;
    cpl_index = 0;
    for (int slot = 0; slot < Slots; slot++) begin
      saved_job_index[slot] = 0;
      saved_cpl_index[slot] = 0;
      saved_cpl_log2[slot]  = 4;
      saved_job_base[slot]  = JobBase;
      saved_cpl_base[slot]  = CplBase;
    end
    forget_registers();
    rst_n     = 0;
    wait_cycles(5);
    rst_n = 1;
    wait_cycles(2);

    test_reset_values();
    test_mgmt();
    test_decode();
    test_channels();
    test_rw();
    setup_rings(3, 4);
    test_descriptors();
    test_desc_fault();
    test_aborts();
    test_ring_full();
    test_irq();
    test_cons_rules();
    test_write_faults();
    test_flush_fault();
    test_record_fault();
    test_late_aborts();
    test_disc_registers();
    test_disc_held(good_desc(), 48'h0000_0030_0000);
    test_disc_descriptors();
    test_list_flush();
    lite_stall   = 1;
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    run_desc(good_desc(), "no backpressure");
    lite_stall = 4;
    test_reset_mid_job();
    test_cons_then_prod();

    // two slots and windows
    test_pages();
    setup_rings(3, 4);
    test_window_edges();
    test_disc_window();
    test_empty_window();
    select_slot(1);
    test_window_edges();
    test_disc_window();
    test_disc_held(inner_desc(), WinLo + 48'h3400_0000);
    test_empty_window();
    test_two_slots();
    test_split_flush();
    test_first_cycle();

    $display("jobs posted %0d, records checked %0d, cycles %0d", load_count, cpl_index, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
