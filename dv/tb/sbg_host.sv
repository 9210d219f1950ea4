// ============================================================================
// sbg_host.sv : host model, job rings and directed tests
// ============================================================================

module sbg_host
  import sbg_pkg::*;
  import sbg_tb_pkg::*;
#(
    parameter sbg_cfg_t    Cfg  = SbgDefaultCfg,
    parameter int unsigned Slot = 0
) (
    input  logic                         clk_i,
    output logic           [NumInst-1:0] rst_no,
    input  logic           [NumInst-1:0] irq_i,
           sbg_axil_master               lite  [NumInst]
);

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  localparam logic [31:0] StatusEgressUp = 32'h0000_0004;
  localparam logic [31:0] StatusIngressUp = 32'h0000_0008;
  localparam logic [31:0] StatusActive = 32'h0000_0001;
  localparam logic [31:0] StatusAborting = 32'h0000_0002;
  localparam int unsigned DescReservedBit = 50;
  localparam int unsigned LinkCredits = Cfg.RingDepth;
  localparam int unsigned Other = 1 - Slot;
  localparam logic [1:0] Page = 2'(Slot);
  localparam string Prefix = Slot == 0 ? "" : "slot1 ";
  localparam int unsigned ProgressLimit = 200_000;
  localparam int unsigned SpillWaitLimit = 400_000;
  localparam int unsigned SpillWaitMany = 2_000;
  localparam int unsigned RaceCycles = 4;

  virtual sbg_axil_master               port         [NumInst];

  case_program                          cases;
  string                                test;
  string                                case_dir;
  bit                                   measure;
  bit                                   targets;
  string                                measure_mode;

  logic                   [       31:0] seq          [NumInst];
  logic                   [       31:0] cpl_cons     [NumInst];
  bit                                   restore_cons [NumInst];
  int unsigned                          cpl_base     [NumInst];
  addr_t                                win_base;
  logic                   [       63:0] win_bytes;
  bit                                   win_valid;
  addr_t                                slot_win_base;
  addr_t                                slot_win_limit;
  bit                                   completed    [NumInst];
  cpl_record_t                          records      [NumInst];
  int unsigned                          spill_base   [NumInst];
  int unsigned                          fill_base    [NumInst];
  case_block                            current_block;
  string                                dump_path;
  int unsigned                          repeat_index;

  // SATB ring of each instance, shared by the case's buffers and the mutator
  semaphore                             satb_lock    [NumInst];
  logic                   [       31:0] satb_prod    [NumInst];
  logic                   [       31:0] satb_cons    [NumInst];
  bit                                   close_spill  [NumInst];
  int unsigned                          mut_stores   [NumInst];
  int unsigned                          mut_logged   [NumInst];
  int unsigned                          mut_unread   [NumInst];

  // Host 0 drives the instance resets, and host 1 follows them through the
  // register ports' reset, because its own reset_q is never released.
  logic                   [NumInst-1:0] reset_q = '1;
  assign rst_no = reset_q;

  // Reset falls just after time 0 so that the asynchronous clears see an
  // edge, also from a two-state random start.
  initial #1 reset_q = '0;

  // Expected outcome of one completion record
  class outcome;
    logic [ 7:0] statuses[$];
    bit          counts;
    logic [31:0] objects;
    logic [63:0] bytes;
    logic [31:0] bad_min;
    logic [31:0] bad_max;
    logic [63:0] faults  [$];
    bit          any_fault;

    function new(logic [7:0] status);
      statuses.push_back(status);
      objects = '0;
      bytes   = '0;
      bad_min = '0;
      bad_max = '0;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------

  // Accesses of this host still in a port, so that a fork is only disabled
  // between accesses and never leaves a port held
  int unsigned accesses_open = 0;

  // Registers of the host's own slot sit in its page.
  task automatic page_write(int unsigned inst, logic [1:0] page, logic [11:0] addr,
                            logic [31:0] data, bit immediate = 0);
    int resp;
    accesses_open++;
    port[inst].write({page, addr}, data, 4'hF, resp, immediate);
    accesses_open--;
    if (resp != 0 && !(resp < 0 && in_reset[inst]))
      fail($sformatf("slot %0d instance %0d: register write %0d:%03h response %0d", Slot, inst,
                     page, addr, resp));
    host_progress = cycle;
  endtask

  task automatic page_read(int unsigned inst, logic [1:0] page, logic [11:0] addr,
                           output logic [31:0] data, input bit immediate = 0);
    int resp;
    accesses_open++;
    port[inst].read({page, addr}, data, resp, immediate);
    accesses_open--;
    if (resp != 0 && !(resp < 0 && in_reset[inst]))
      fail($sformatf("slot %0d instance %0d: register read %0d:%03h response %0d", Slot, inst,
                     page, addr, resp));
    host_progress = cycle;
  endtask

  task automatic reg_write(int unsigned inst, logic [11:0] addr, logic [31:0] data,
                           bit immediate = 0);
    page_write(inst, Page, addr, data, immediate);
  endtask

  task automatic reg_read(int unsigned inst, logic [11:0] addr, output logic [31:0] data,
                          input bit immediate = 0);
    page_read(inst, Page, addr, data, immediate);
  endtask

  // Access that must be refused with SLVERR and change nothing
  task automatic expect_slverr(int unsigned inst, logic [1:0] page, logic [11:0] addr);
    int          resp;
    logic [31:0] data;
    port[inst].write({page, addr}, 32'hFFFF_FFFF, 4'hF, resp);
    if (resp != 2)
      fail($sformatf("instance %0d: write %0d:%03h response %0d, expected SLVERR", inst, page,
                     addr, resp));
    port[inst].read({page, addr}, data, resp);
    if (resp != 2)
      fail($sformatf("instance %0d: read %0d:%03h response %0d, expected SLVERR", inst, page,
                     addr, resp));
    host_progress = cycle;
  endtask

  task automatic reg_expect(int unsigned inst, logic [11:0] addr, logic [31:0] mask,
                            logic [31:0] value, string name);
    logic [31:0] data;
    reg_read(inst, addr, data);
    if ((data & mask) !== (value & mask))
      fail($sformatf(
           "slot %0d instance %0d: %s reads %08h, expected %08h (mask %08h)", Slot, inst, name,
           data, value, mask));
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk_i);
  endtask

  task automatic measure_period(output realtime period);
    realtime start;
    @(posedge clk_i);
    start = $realtime;
    @(posedge clk_i);
    period = $realtime - start;
  endtask

  // --------------------------------------------------------------------------
  // Register writes as the block takes them
  // --------------------------------------------------------------------------

  bit                       lite_aw_taken  [NumInst];
  bit                       lite_w_taken   [NumInst];
  logic            [ 11:0]  lite_addr      [NumInst];
  logic            [  1:0]  lite_page      [NumInst];
  logic            [ 31:0]  lite_data      [NumInst];
  bit                       cpl_full       [NumInst];
  longint unsigned          lite_ar_cycle  [NumInst];

  // A write takes effect once both channels are taken. The CTRL abort and the
  // completion ring's room are timed from that cycle.
  function automatic void register_taken(int unsigned inst, logic [11:0] addr, logic [31:0] data);
    bit full;
    if (addr == RegCtrl && data[0] && host_abort_cycle[Slot][inst] == 0) host_abort_cycle[Slot][inst] = cycle;
    if (addr == RegCplCons) begin
      full = cpl_cons[inst] - data >= (32'd1 << CplRingLog2);
      if (cpl_full[inst] && !full) cpl_room_cycle[Slot][inst] = cycle;
      cpl_full[inst] = full;
    end
  endfunction

  always @(posedge clk_i) begin : p_lite_view
    for (int i = 0; i < NumInst; i++) begin
      if (port[i] == null || !port[i].rst_ni) begin
        lite_aw_taken[i] = 1'b0;
        lite_w_taken[i]  = 1'b0;
        cpl_full[i]      = 1'b0;
      end else begin
        if (port[i].awvalid && port[i].awready) begin
          lite_aw_taken[i] = 1'b1;
          lite_page[i]     = port[i].awaddr[LiteAddrWidth-1:PageLsb];
          lite_addr[i]     = port[i].awaddr[PageLsb-1:0];
        end
        if (port[i].wvalid && port[i].wready) begin
          lite_w_taken[i] = 1'b1;
          lite_data[i]    = port[i].wdata;
        end
        if (port[i].arvalid && port[i].arready &&
            port[i].araddr[LiteAddrWidth-1:PageLsb] == Page)
          lite_ar_cycle[i] = cycle;
        if (lite_aw_taken[i] && lite_w_taken[i]) begin
          lite_aw_taken[i] = 1'b0;
          lite_w_taken[i]  = 1'b0;
          if (lite_page[i] == Page) register_taken(i, lite_addr[i], lite_data[i]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reset and ring set-up
  // --------------------------------------------------------------------------

  // rst_ni falls just after an edge, and the instance still runs at the next
  // ResetRunEdges edges.
  task automatic hold_reset(int unsigned inst);
    if (Slot != 0) $fatal(1, "only host 0 drives the instance resets");
    @(posedge clk_i);
    in_reset[inst] = 1'b1;
    reset_q[inst] <= 1'b0;
    reset_last_run[inst] = cycle + ResetRunEdges;
  endtask

  // A reset clears the indices and both windows of the instance.
  function automatic void reset_taken(int unsigned inst);
    seq[inst]      = 32'h0;
    cpl_cons[inst] = 32'h0;
    resets_done[inst]++;
    window_base[0][inst]  = '0;
    window_limit[0][inst] = '0;
    window_base[1][inst]  = '0;
    window_limit[1][inst] = '0;
  endfunction

  // rst_ni rises just after the current edge. The instance acts from the
  // fifth edge after it, and an access started at once waits for it.
  task automatic release_reset(int unsigned inst);
    @(posedge clk_i);
    reset_q[inst] <= 1'b1;
    in_reset[inst] = 1'b0;
    reset_taken(inst);
  endtask

  // Window of the slot in the management page, read back in its register layout
  task automatic set_slot_window(int unsigned inst, addr_t base, addr_t limit);
    logic [11:0] offset = RegWinBaseLo + 12'(WinStride * Slot);
    // bits 11:0 are written as ones and must read zero
    page_write(inst, PageMgmt, offset, {base[31:12], 12'hFFF});
    page_write(inst, PageMgmt, offset + 4, {16'h0, base[47:32]});
    page_write(inst, PageMgmt, offset + 8, {limit[31:12], 12'hFFF});
    page_write(inst, PageMgmt, offset + 12, {16'h0, limit[47:32]});
    window_base[Slot][inst]  = {base[47:12], 12'h0};
    window_limit[Slot][inst] = {limit[47:12], 12'h0};
    mgmt_expect(inst, offset, {base[31:12], 12'h0}, "WIN_BASE_LO");
    mgmt_expect(inst, offset + 4, {16'h0, base[47:32]}, "WIN_BASE_HI");
    mgmt_expect(inst, offset + 8, {limit[31:12], 12'h0}, "WIN_LIMIT_LO");
    mgmt_expect(inst, offset + 12, {16'h0, limit[47:32]}, "WIN_LIMIT_HI");
  endtask

  task automatic mgmt_expect(int unsigned inst, logic [11:0] addr, logic [31:0] value,
                             string name);
    logic [31:0] data;
    page_read(inst, PageMgmt, addr, data);
    if (data !== value)
      fail($sformatf("instance %0d: management %s of slot %0d reads %08h, expected %08h", inst,
                     name, Slot, data, value));
  endtask

  task automatic set_window(int unsigned inst);
    reg_write(inst, RegSatbWinLo, win_base[31:0]);
    reg_write(inst, RegSatbWinHi, {16'h0, win_base[47:32]});
    reg_write(inst, RegSatbWinSzLo, win_bytes[31:0]);
    reg_write(inst, RegSatbWinSzHi, {16'h0, win_bytes[47:32]});
  endtask

  task automatic configure(int unsigned inst, bit write_indices);
    addr_t base;
    reg_expect(inst, RegId, '1, BlockId, "ID");
    reg_expect(inst, RegInstance, 32'h3, inst, "INSTANCE");
    mgmt_expect(inst, RegId, BlockId, "ID");
    mgmt_expect(inst, RegInstance, 32'(inst), "INSTANCE");
    set_slot_window(inst, slot_win_base, slot_win_limit);
    base = job_ring(Slot, inst);
    reg_write(inst, RegJobBaseLo, base[31:0]);
    reg_write(inst, RegJobBaseHi, {16'h0, base[47:32]});
    reg_write(inst, RegJobSize, JobRingLog2);
    base = cpl_ring(Slot, inst);
    reg_write(inst, RegCplBaseLo, base[31:0]);
    reg_write(inst, RegCplBaseHi, {16'h0, base[47:32]});
    reg_write(inst, RegCplSize, CplRingLog2);
    reg_write(inst, RegCplCons, cpl_cons[inst]);
    base = satb_ring(Slot, inst);
    reg_write(inst, RegSatbBaseLo, base[31:0]);
    reg_write(inst, RegSatbBaseHi, {16'h0, base[47:32]});
    reg_write(inst, RegSatbSize, SatbRingLog2);
    if (win_valid) set_window(inst);
    reg_write(inst, RegIrqEnable, 32'h1);
    if (write_indices) begin
      reg_write(inst, RegJobCons, seq[inst]);
      reg_write(inst, RegJobProd, seq[inst]);
      reg_expect(inst, RegJobCons, '1, seq[inst], "JOB_CONS");
    end
    reg_expect(inst, RegJobBaseLo, '1, {job_ring(Slot, inst) [31:6], 6'h0}, "JOB_BASE_LO");
    if (Slot == 0) begin
      expect_slverr(inst, 2'd3, RegId);
      expect_slverr(inst, PageMgmt, RegWinBaseLo + 12'(WinStride * NumSlots));
      expect_slverr(inst, Page, 12'h0AC);
    end
  endtask

  task automatic configure_all();
    fork
      configure(0, 1'b1);
      configure(1, 1'b1);
      configure(2, 1'b1);
      configure(3, 1'b1);
    join
  endtask

  // Host 0 releases every instance in a random order, a few cycles apart.
  task automatic power_up();
    int unsigned order[$];
    if (Slot == 0) begin
      for (int i = 0; i < NumInst; i++) begin
        order.push_back(i);
        in_reset[i] = 1'b1;
      end
      order.shuffle();
      wait_cycles(8);
      foreach (order[k]) begin
        wait_cycles($urandom_range(12, 0));
        release_reset(order[k]);
      end
      wait_cycles(4);
      powered = 1'b1;
    end else begin
      for (int i = 0; i < NumInst; i++) begin
        seq[i]      = 32'h0;
        cpl_cons[i] = 32'h0;
      end
      wait (powered);
      @(posedge clk_i);
    end
    for (int i = 0; i < NumInst; i++) ring_ranges(Slot, i);
    configure_all();
  endtask

  // --------------------------------------------------------------------------
  // One job block
  // --------------------------------------------------------------------------

  function automatic bit desc_rejected(case_block block, int unsigned inst);
    return block.has_expect[inst] &&
        block.status[inst] inside {StatusBadDesc, StatusDescFault, StatusWindow};
  endfunction

  // The completion ring of the instance lies in the slot's window, so a record is written.
  function automatic bit record_written(int unsigned inst);
    return in_window(Slot, inst, cpl_ring(Slot, inst), CplSlotBytes << CplRingLog2);
  endfunction

  // A job that fails the window check reads at most its descriptor and writes
  // at most its record.
  function automatic void window_ranges(int unsigned inst);
    ranges[Slot][inst].delete();
    if (in_window(Slot, inst, job_ring(Slot, inst), JobSlotBytes << JobRingLog2) &&
        record_written(inst))
      add_range(Slot, inst, RngJobRing, job_ring(Slot, inst), 64'(JobSlotBytes) << JobRingLog2);
    if (record_written(inst))
      add_range(Slot, inst, RngCplRing, cpl_ring(Slot, inst), 64'(CplSlotBytes) << CplRingLog2);
  endfunction

  task automatic prepare(case_block block, int bad_inst = -1);
    addr_t slot;
    bit    new_window;
    wait_other(block);
    foreach (block.zero_base[k]) mem_zero(block.zero_base[k], block.zero_bytes[k]);
    foreach (block.poke_addr[k]) mem_write_word(block.poke_addr[k], block.poke_word[k]);
    foreach (block.inject_addr[k]) begin
      injections[Slot][{block.inject_addr[k][47:5], 5'b00000}] = block.inject_kind[k];
    end

    new_window = !win_valid || block.win_base != win_base || block.win_bytes != win_bytes;
    win_base   = block.win_base;
    win_bytes  = block.win_bytes;
    win_valid  = 1'b1;
    if (block.slot_base != slot_win_base || block.slot_limit != slot_win_limit) begin
      slot_win_base  = block.slot_base;
      slot_win_limit = block.slot_limit;
      fork
        set_slot_window(0, slot_win_base, slot_win_limit);
        set_slot_window(1, slot_win_base, slot_win_limit);
        set_slot_window(2, slot_win_base, slot_win_limit);
        set_slot_window(3, slot_win_base, slot_win_limit);
      join
    end

    // The host may jump to another sequence index between jobs (section 8.1),
    // so the doorbell writes JOB_CONS and then JOB_PROD.
    if (block.has_seq && repeat_index == 0) begin
      for (int i = 0; i < NumInst; i++) begin
        seq[i]          = block.seq_index;
        restore_cons[i] = 1'b1;
      end
    end

    for (int i = 0; i < NumInst; i++) begin
      if (!block.has_desc[i])
        fail($sformatf("case line %0d: no descriptor for instance %0d", block.line_number, i));
      slot = job_slot(Slot, i, seq[i]);
      for (int w = 0; w < 8; w++) mem_write_word(slot + addr_t'(8 * w), block.desc[i][w]);
      if (block.has_expect[i] && block.status[i] == StatusWindow) window_ranges(i);
      else if (i == bad_inst || desc_rejected(block, i)) ring_ranges(Slot, i);
      else begin
        job_ranges(Slot, i, block.desc[i], win_base, win_bytes);
        disc_range(block, i);
      end
      cpl_base[i]  = cpl_writes[Slot][i];
      completed[i] = 1'b0;
    end

    fork
      prepare_satb(0, new_window);
      prepare_satb(1, new_window);
      prepare_satb(2, new_window);
      prepare_satb(3, new_window);
      program_disc(block);
    join
    current_block = block;
    line_watch[Slot].delete();
    line_read[Slot].delete();
    for (int i = 0; i < NumInst; i++) begin
      for (int k = 0; k < block.mut_ops[i].size(); k++)
      if (block.mut_ops[i][k].kind inside {MutWaitRead, MutStore, MutGet, MutStamp})
        line_watch[Slot][line_of(addr_t'(block.mut_ops[i][k].arg[0]))] = 1'b1;
    end
    clear_events(Slot);
    current_tag[Slot] = seq[0][7:0];
    for (int i = 0; i < NumInst; i++) abort_sent[Slot][i].delete(int'(current_tag[Slot]));
  endtask

  task automatic prepare_satb(int unsigned inst, bit new_window);
    // The other host's page writes must have left this page alone.
    reg_expect(inst, RegJobBaseLo, '1, {job_ring(Slot, inst) [31:6], 6'h0}, "JOB_BASE_LO");
    reg_expect(inst, RegCplBaseLo, '1, {cpl_ring(Slot, inst) [31:5], 5'h0}, "CPL_BASE_LO");
    reg_expect(inst, RegSatbBaseHi, '1, {16'h0, satb_ring(Slot, inst) [47:32]}, "SATB_BASE_HI");
    if (new_window) set_window(inst);
    reg_write(inst, RegSatbCtrl, 32'h0);
    reg_write(inst, RegSatbProd, 32'h0);
    satb_closed[Slot][inst] = 1'b0;
    satb_prod[inst]   = 32'h0;
    satb_cons[inst]   = 32'h0;
    close_spill[inst] = 1'b0;
    mut_stores[inst]  = 0;
    mut_logged[inst]  = 0;
    mut_unread[inst]  = 0;
  endtask

  function automatic addr_t desc_addr(int unsigned inst);
    return job_slot(Slot, inst, seq[inst]);
  endfunction

  // --------------------------------------------------------------------------
  // Reference discovery
  // --------------------------------------------------------------------------

  function automatic logic [63:0] disc_bytes(case_block block, int unsigned inst);
    return 64 * (1 + 2 * 64'(block.disc_size[inst]));
  endfunction

  function automatic void disc_range(case_block block, int unsigned inst);
    if (block.has_disc[inst] && block.desc[inst][DescWordHeapPa][DescFlagDiscover])
      add_range(Slot, inst, RngDisc, block.disc_base[inst], disc_bytes(block, inst));
  endfunction

  // The base's low word is written with bits 5:0 set, which must read back as zero.
  task automatic program_disc(case_block block);
    for (int i = 0; i < NumInst; i++) begin
      if (!block.has_disc[i]) continue;
      reg_write(i, RegDiscBaseLo, {block.disc_base[i][31:6], 6'h3F});
      reg_write(i, RegDiscBaseHi, {16'h0, block.disc_base[i][47:32]});
      reg_write(i, RegDiscSize, {16'h0, block.disc_size[i]});
      reg_write(i, RegSoftClockLo, block.disc_clock[i][31:0]);
      reg_write(i, RegSoftClockHi, block.disc_clock[i][63:32]);
      reg_expect(i, RegDiscBaseLo, '1, {block.disc_base[i][31:6], 6'h0}, "DISC_BASE_LO");
      reg_expect(i, RegDiscSize, '1, {16'h0, block.disc_size[i]}, "DISC_SIZE");
      reg_expect(i, RegSoftClockHi, '1, block.disc_clock[i][63:32], "SOFT_CLOCK_HI");
    end
  endtask

  // The records, bitmap, live-byte table and areas of a block go to the dump
  // file, whose lists are checked against the model after the run.
  function automatic void dump_block(case_block block);
    int           fd;
    logic  [63:0] limit;
    addr_t        base;
    logic  [63:0] bytes;
    if (block == null || !block.dump) return;
    if (dump_path == "") begin
      fail("a discovering job needs +disc_dump=<file> for the check of its lists");
      return;
    end
    fd = $fopen(dump_path, "a");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", dump_path));
      return;
    end
    limit = {23'h0, block.desc[0][DescWordLimit][40:0]};
    $fdisplay(fd, "block %0d %0d %02h", Slot, block.dump_seq, current_tag[Slot]);
    for (int i = 0; i < NumInst; i++)
    $fdisplay(fd, "record %0d %02h %0h %0h %0h %016h %0d", i, records[i].status, records[i].objects,
              records[i].bytes, records[i].bad_refs, records[i].fault_addr, done_at(i) != 0);
    for (int r = 0; r < 3; r++) begin
      for (int i = 0; i < NumInst; i++) begin
        if (r == 0 && i == 0) begin
          base  = block.desc[0][DescWordBitmap][47:0];
          bytes = round_up(limit, 8192) / 128;
        end else if (r == 1 && i == 0) begin
          base  = block.desc[0][DescWordLive][47:0];
          bytes = round_up(round_up(limit, 1 << 20) / 262144, 64);
        end else if (r == 2 && block.has_disc[i] && {1'b0, block.disc_base[i]} +
                     (AddrWidth + 1)'(disc_bytes(block, i)) <= {1'b1, {AddrWidth{1'b0}}}) begin
          base  = block.disc_base[i];
          bytes = disc_bytes(block, i);
        end else begin
          continue;
        end
        for (logic [63:0] k = 0; k < bytes; k += 8)
        $fdisplay(fd, "word %012h %016h", base + addr_t'(k), mem_read_word(base + addr_t'(k)));
      end
    end
    $fdisplay(fd, "end");
    $fclose(fd);
  endfunction

  task automatic doorbell(int unsigned inst, bit immediate = 0);
    if (restore_cons[inst]) begin
      reg_write(inst, RegJobCons, seq[inst], immediate);
      restore_cons[inst] = 1'b0;
    end
    reg_write(inst, RegJobProd, seq[inst] + 1, immediate);
  endtask

  function automatic bit credits_full();
    for (int i = 0; i < NumInst; i++) if (link_credits[Slot][i] != LinkCredits) return 1'b0;
    return 1'b1;
  endfunction

  // The ring is idle between jobs, so every sender must hold all its credits.
  task automatic wait_credits_full();
    int unsigned waited = 0;
    while (!credits_full() && waited < 256) begin
      @(posedge clk_i);
      waited++;
    end
    for (int i = 0; i < NumInst; i++)
    if (link_credits[Slot][i] != LinkCredits)
      fail($sformatf("link %0d holds %0d credits before the doorbells", i, link_credits[Slot][i]));
  endtask

  task automatic start_block(logic [NumInst-1:0] mask, bit immediate = 0);
    wait_credits_full();
    block_active[Slot] = 1'b1;
    block_start[Slot]  = cycle;
    fork
      if (mask[0]) doorbell(0, immediate);
      if (mask[1]) doorbell(1, immediate);
      if (mask[2]) doorbell(2, immediate);
      if (mask[3]) doorbell(3, immediate);
    join
    doorbell_cycle[Slot] = cycle;
  endtask

  // --------------------------------------------------------------------------
  // SATB ring and the mutator
  // --------------------------------------------------------------------------

  // The entry is written before SATB_PROD, and the host waits on SATB_CONS
  // while the ring is full.
  task automatic hand_over(int unsigned inst, addr_t addr, logic [31:0] count);
    addr_t entry;
    satb_lock[inst].get();
    while (satb_prod[inst] - satb_cons[inst] >= (1 << SatbRingLog2) && !completed[inst]) begin
      reg_read(inst, RegSatbCons, satb_cons[inst]);
      if (satb_prod[inst] - satb_cons[inst] >= (1 << SatbRingLog2)) wait_cycles(16);
    end
    if (!completed[inst]) begin
      entry = satb_slot(Slot, inst, satb_prod[inst]);
      mem_write_word(entry, {16'h0, addr});
      mem_write_word(entry + 8, {32'h0, count});
      satb_prod[inst] = satb_prod[inst] + 1;
      reg_write(inst, RegSatbProd, satb_prod[inst]);
    end
    satb_lock[inst].put();
  endtask

  task automatic feed_satb(case_block block, int unsigned inst);
    for (int k = 0; k < block.satb_addr[inst].size(); k++) begin
      wait_cycles($urandom_range(120, 0));
      if (completed[inst]) break;
      hand_over(inst, block.satb_addr[inst][k], block.satb_count[inst][k]);
    end
  endtask

  function automatic logic [63:0] read_slot(addr_t addr, logic [63:0] bytes);
    logic [63:0] word = mem_read_word(addr);
    return bytes == 4 ? 64'(addr[2] ? word[63:32] : word[31:0]) : word;
  endfunction

  function automatic void write_slot(addr_t addr, logic [63:0] bytes, logic [63:0] value);
    logic [63:0] word = mem_read_word(addr);
    if (bytes == 4) begin
      if (addr[2]) word[63:32] = value[31:0];
      else word[31:0] = value[31:0];
    end else begin
      word = value;
    end
    mem_write_word(addr, word);
  endfunction

  // Snapshot-at-the-beginning barrier: the old value goes to the log buffer
  // before the new one is stored. Null is not logged.
  task automatic barrier_store(int unsigned inst, mut_op_t op);
    addr_t        slot = addr_t'(op.arg[0]);
    logic  [63:0] bytes = op.arg[1];
    logic  [63:0] old = read_slot(slot, bytes);
    if (old != op.arg[2])
      fail($sformatf(
           "instance %0d mutator: slot %012h holds %0h, planned %0h", inst, slot, old, op.arg[2]));
    if (op.arg[4] != 0) begin
      write_slot(addr_t'(op.arg[4]), bytes, old);
      mut_logged[inst]++;
    end
    write_slot(slot, bytes, op.arg[3]);
    mut_stores[inst]++;
    if (!line_read[Slot].exists(line_of(slot))) mut_unread[inst]++;
  endtask

  // The program gets a referent, which is logged first, or stores a timestamp.
  task automatic referent_access(int unsigned inst, mut_op_t op);
    addr_t        slot = addr_t'(op.arg[0]);
    logic  [63:0] bytes = op.kind == MutGet ? op.arg[1] : 64'd8;
    logic  [63:0] planned = op.kind == MutGet ? op.arg[2] : op.arg[1];
    logic  [63:0] seen = read_slot(slot, bytes);
    if (seen != planned)
      fail($sformatf(
           "instance %0d mutator: word %012h holds %0h, planned %0h", inst, slot, seen, planned));
    if (op.kind == MutGet) begin
      write_slot(addr_t'(op.arg[3]), bytes, seen);
      mut_logged[inst]++;
    end else begin
      write_slot(slot, bytes, op.arg[2]);
      mut_stores[inst]++;
    end
  endtask

  task automatic mutate(case_block block, int unsigned inst);
    mut_op_t     op;
    addr_t       line;
    int unsigned quiet;
    for (int k = 0; k < block.mut_ops[inst].size(); k++) begin
      op = block.mut_ops[inst][k];
      if (completed[inst]) break;
      case (op.kind)
        MutWaitMarks: while (marks_total() < op.arg[0] && irq_i == '0) @(posedge clk_i);
        MutWaitCycles: wait_cycles(int'(op.arg[0]));
        MutWaitRead: begin
          line = line_of(addr_t'(op.arg[0]));
          while (!line_read[Slot].exists(line) && irq_i == '0) @(posedge clk_i);
          if (line_read[Slot].exists(line))
            note($sformatf(
                 "instance %0d mutator: line of %012h first read at cycle %0d, %0d stores so far",
                 inst,
                 op.arg[0],
                 line_read[Slot][line],
                 mut_stores[inst]
                 ));
        end
        MutAlloc: begin
          mem_write_word(addr_t'(op.arg[0]), op.arg[1]);
          mem_write_word(addr_t'(op.arg[0]) + 8, op.arg[2]);
        end
        MutStore: barrier_store(inst, op);
        MutGet, MutStamp: referent_access(inst, op);
        MutHand: hand_over(inst, addr_t'(op.arg[0]), op.arg[1][31:0]);
        MutWaitIdle: begin
          quiet = 0;
          while (quiet < op.arg[0] && irq_i == '0) begin
            @(posedge clk_i);
            quiet = work_idle[Slot].and() ? quiet + 1 : 0;
          end
        end
        MutClose: close_spill[inst] = op.arg[0] == 1;
        default: fail($sformatf("instance %0d mutator: operation %0d", inst, op.kind));
      endcase
    end
  endtask

  // Closes the ring while a spill write of the instance awaits its response,
  // and logs the count seen when the register write was accepted.
  task automatic close_in_spill(int unsigned inst);
    longint unsigned from = cycle;
    bit              aw_done = 1'b0;
    bit              w_done = 1'b0;
    int unsigned     open_at;
    int unsigned     open_after;
    while (!completed[inst] && cycle - from < SpillWaitLimit &&
           !(spill_open[Slot][inst] >= 2 || (spill_open[Slot][inst] != 0 && cycle - from > SpillWaitMany)))
      @(posedge clk_i);
    if (spill_open[Slot][inst] == 0) begin
      fail($sformatf(
           "instance %0d: no spill write within %0d cycles to close the ring against",
           inst,
           cycle - from
           ));
      reg_write(inst, RegSatbCtrl, 32'h1);
      satb_closed[Slot][inst] = 1'b1;
      return;
    end
    fork
      reg_write(inst, RegSatbCtrl, 32'h1, 1'b1);
      while (!(aw_done && w_done)) begin
        @(posedge clk_i);
        if (port[inst].awvalid && port[inst].awready && port[inst].awaddr == {Page, RegSatbCtrl})
          aw_done = 1'b1;
        if (port[inst].wvalid && port[inst].wready && port[inst].awaddr == {Page, RegSatbCtrl})
          w_done = 1'b1;
        open_at = spill_open[Slot][inst];
      end
    join
    open_after = spill_open[Slot][inst];
    satb_closed[Slot][inst] = 1'b1;
    note($sformatf(
         "instance %0d: SATB close accepted at cycle %0d with %0d spill writes outstanding (%0d after)",
         inst,
         cycle,
         open_at,
         open_after
         ));
    if (open_at == 0)
      fail($sformatf("instance %0d: SATB close accepted with no spill write open", inst));
  endtask

  task automatic host_instance(case_block block, int unsigned inst);
    fork
      feed_satb(block, inst);
      mutate(block, inst);
    join
    if (block.mut_ops[inst].size() != 0)
      note($sformatf(
           "instance %0d mutator: %0d stores (%0d ahead of any read of their line), %0d logged, %0d SATB buffers handed over (%0d ring passes)",
           inst,
           mut_stores[inst],
           mut_unread[inst],
           mut_logged[inst],
           satb_prod[inst],
           satb_prod[inst] >> SatbRingLog2
           ));
    if (close_spill[inst]) begin
      close_in_spill(inst);
    end else begin
      wait_cycles($urandom_range(80, 0));
      reg_write(inst, RegSatbCtrl, 32'h1);
      satb_closed[Slot][inst] = 1'b1;
      if (block.mut_ops[inst].size() != 0)
        note($sformatf("instance %0d: SATB ring closed after %0d marks", inst, marks_total()));
    end
  endtask

  task automatic feed_all(case_block block);
    fork
      host_instance(block, 0);
      host_instance(block, 1);
      host_instance(block, 2);
      host_instance(block, 3);
    join
  endtask

  // --------------------------------------------------------------------------
  // Completion
  // --------------------------------------------------------------------------

  localparam int unsigned RecordRegs = 12;

  task automatic collect(int unsigned inst);
    addr_t              slot;
    cpl_record_t        record;
    logic        [11:0] expect_addr [RecordRegs];
    logic        [31:0] expect_mask [RecordRegs];
    logic        [31:0] expect_value[RecordRegs];
    string              expect_name [RecordRegs];
    while (!irq_i[inst]) @(posedge clk_i);
    completed[inst] = 1'b1;
    if (!record_written(inst)) begin
      collect_unrecorded(inst);
      return;
    end
    if (cpl_writes[Slot][inst] == cpl_base[inst])
      fail($sformatf("instance %0d: interrupt before the completion record's response", inst));

    slot = cpl_slot(Slot, inst, cpl_cons[inst]);
    for (int w = 0; w < 4; w++) record[64*w+:64] = mem_read_word(slot + addr_t'(8 * w));
    records[inst] = record;
    note($sformatf(
         "slot %0d instance %0d: status %02h tag %02h objects %0d bytes %0d",
         Slot,
         inst,
         record.status,
         record.tag,
         record.objects,
         record.bytes
         ));
    note($sformatf(
         "slot %0d instance %0d: bad %0d spills %0d fault %016h",
         Slot,
         inst,
         record.bad_refs,
         record.spills,
         record.fault_addr
         ));

    // registers that repeat the record, read in one loop so that Verilator
    // builds one copy of the read
    expect_addr = '{
        RegIrqStatus,
        RegCplProd,
        RegJobCons,
        RegStatus,
        RegLastStatus,
        RegCntObjects,
        RegCntBytesLo,
        RegCntBytesHi,
        RegCntSpills,
        RegCntBadRefs,
        RegFaultLo,
        RegFaultHi
    };
    expect_mask = '{32'h1, '1, '1, 32'h0000_FF03, 32'h1FF, '1, '1, '1, '1, '1, '1, '1};
    expect_value = '{
        32'h1,
        cpl_cons[inst] + 1,
        seq[inst] + 1,
        {16'h0, record.tag, 8'h0},
        {23'h0, record.bitmap_valid, record.status},
        record.objects,
        record.bytes[31:0],
        record.bytes[63:32],
        record.spills,
        record.bad_refs,
        record.fault_addr[31:0],
        record.fault_addr[63:32]
    };
    expect_name = '{
        "IRQ_STATUS",
        "CPL_PROD",
        "JOB_CONS",
        "STATUS",
        "LAST_STATUS",
        "CNT_OBJECTS",
        "CNT_BYTES_LO",
        "CNT_BYTES_HI",
        "CNT_SPILLS",
        "CNT_BAD_REFS",
        "FAULT_LO",
        "FAULT_HI"
    };
    for (int k = 0; k < RecordRegs; k++)
      reg_expect(inst, expect_addr[k], expect_mask[k], expect_value[k], expect_name[k]);

    // clear the interrupt and free the slot
    reg_write(inst, RegIrqStatus, 32'h1);
    wait_cycles(2);
    if (irq_i[inst]) fail($sformatf("instance %0d: interrupt still high after W1C", inst));
    cpl_cons[inst] = cpl_cons[inst] + 1;
    reg_write(inst, RegCplCons, cpl_cons[inst]);
    seq[inst] = seq[inst] + 1;
  endtask

  // A job whose completion ring lies outside the window leaves its outcome in
  // the registers alone. CPL_PROD stays, and JOB_CONS advances.
  task automatic collect_unrecorded(int unsigned inst);
    cpl_record_t record = '0;
    logic [31:0] data;
    if (cpl_writes[Slot][inst] != cpl_base[inst])
      fail($sformatf("slot %0d instance %0d: record written outside the window", Slot, inst));
    reg_expect(inst, RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS");
    reg_expect(inst, RegCplProd, '1, cpl_cons[inst], "CPL_PROD");
    reg_expect(inst, RegJobCons, '1, seq[inst] + 1, "JOB_CONS");
    reg_read(inst, RegLastStatus, data);
    record.status       = job_status_e'(data[7:0]);
    record.bitmap_valid = data[8];
    reg_read(inst, RegStatus, data);
    record.tag = data[15:8];
    if (data[1:0] != 2'b00)
      fail($sformatf("slot %0d instance %0d: STATUS reads %08h after the job ended", Slot, inst,
                     data));
    reg_read(inst, RegCntObjects, data);
    record.objects = data;
    reg_read(inst, RegCntBytesLo, data);
    record.bytes[31:0] = data;
    reg_read(inst, RegCntBytesHi, data);
    record.bytes[63:32] = data;
    reg_read(inst, RegCntBadRefs, data);
    record.bad_refs = data;
    reg_read(inst, RegFaultLo, data);
    record.fault_addr[31:0] = data;
    reg_read(inst, RegFaultHi, data);
    record.fault_addr[63:32] = data;
    records[inst] = record;
    note($sformatf("slot %0d instance %0d: no record, LAST_STATUS %02h tag %02h fault %016h",
                   Slot, inst, record.status, record.tag, record.fault_addr));
    reg_write(inst, RegIrqStatus, 32'h1);
    wait_cycles(2);
    if (irq_i[inst]) fail($sformatf("slot %0d instance %0d: interrupt still high after W1C", Slot,
                                    inst));
    seq[inst] = seq[inst] + 1;
  endtask

  task automatic collect_all(logic [NumInst-1:0] mask = '1);
    fork
      if (mask[0]) collect(0);
      if (mask[1]) collect(1);
      if (mask[2]) collect(2);
      if (mask[3]) collect(3);
    join
  endtask

  function automatic void check_record(int unsigned inst, logic [7:0] tag, outcome want);
    cpl_record_t     record = records[inst];
    string           label = $sformatf("slot %0d instance %0d tag %02h", Slot, inst, tag);
    bit              matched = 1'b0;
    bit              allowed = 1'b0;

    foreach (want.statuses[k]) if (record.status == want.statuses[k]) allowed = 1'b1;
    if (!allowed)
      fail($sformatf("%s: status %02h, expected one of %p", label, record.status, want.statuses));
    if (record.bitmap_valid != (record.status == StatusOk))
      fail($sformatf(
           "%s: bitmap valid %0d with status %02h", label, record.bitmap_valid, record.status));
    if (record.tag != tag) fail($sformatf("%s: record tag %02h", label, record.tag));
    if (want.counts) begin
      if (record.objects != want.objects)
        fail($sformatf("%s: objects %0d, expected %0d", label, record.objects, want.objects));
      if (record.bytes != want.bytes)
        fail($sformatf("%s: bytes %0d, expected %0d", label, record.bytes, want.bytes));
      if (record.bad_refs < want.bad_min || record.bad_refs > want.bad_max)
        fail($sformatf(
             "%s: bad references %0d, expected %0d to %0d",
             label,
             record.bad_refs,
             want.bad_min,
             want.bad_max
             ));
    end
    if (record.status == StatusOk && (record.bad_refs == 0) != (record.fault_addr == 64'h0))
      fail($sformatf(
           "%s: %0d bad references with fault address %016h",
           label,
           record.bad_refs,
           record.fault_addr
           ));
    if (want.faults.size() == 0) matched = record.fault_addr == 64'h0;
    if (want.any_fault) matched = 1'b1;
    foreach (want.faults[k]) if (record.fault_addr == want.faults[k]) matched = 1'b1;
    if (!matched)
      fail($sformatf("%s: fault address %016h, expected %p", label, record.fault_addr, want.faults
           ));

    if (record.status != StatusOk && record_written(inst))
      check_abort_bound(inst, record.status, label);
  endfunction

  // Port event that started an abort of the given status. A fault is a
  // response of the instance itself, and a full spill area shows at no port,
  // so these start from the last response alone.
  function automatic longint unsigned abort_cause(int unsigned inst, logic [7:0] status);
    case (status)
      StatusHostAbort:   return host_abort_cycle[Slot][inst];
      StatusRemoteAbort: return abort_msg_cycle[Slot][inst];
      StatusLinkDown:    return link_down_cycle[Slot][inst];
      default:           return 0;
    endcase
  endfunction

  // From the later of the abort, the last response before the record and the
  // completion ring regaining room, to the first cycle of the record's AW. A
  // response after the abort was outstanding at it, and the abort itself
  // stands in when none was.
  function automatic void check_abort_bound(int unsigned inst, logic [7:0] status, string label);
    longint unsigned start = abort_cause(inst, status);
    longint unsigned latency;
    if (cpl_quiet_from[Slot][inst] > start) start = cpl_quiet_from[Slot][inst];
    if (cpl_room_cycle[Slot][inst] > start) start = cpl_room_cycle[Slot][inst];
    if (cpl_aw_first[Slot][inst] == 0) begin
      fail($sformatf("%s: no AW of the record seen", label));
      return;
    end
    latency = cpl_aw_first[Slot][inst] > start ? cpl_aw_first[Slot][inst] - start : 0;
    note($sformatf(
         "%s: record issued %0d cycles after the abort settled at %0d", label, latency, start));
    if (!abort_latency_seen[Slot] || latency > abort_latency_worst[Slot]) abort_latency_worst[Slot] = latency;
    abort_latency_seen[Slot] = 1'b1;
    if (latency > longint'(AbortBound))
      fail($sformatf(
           "%s: record issued %0d cycles after the abort settled (bound %0d)",
           label,
           latency,
           AbortBound
           ));
  endfunction

  function automatic outcome case_outcome(case_block block, int unsigned inst);
    outcome want;
    if (!block.has_expect[inst]) begin
      fail($sformatf("case line %0d: no expect line for instance %0d", block.line_number, inst));
      want = new(StatusOk);
      return want;
    end
    want         = new(block.status[inst]);
    want.counts  = block.status[inst] == StatusOk;
    want.objects = block.objects[inst];
    want.bytes   = block.bytes[inst];
    want.bad_min = block.bad_min[inst];
    want.bad_max = block.bad_max[inst];
    want.faults  = block.faults[inst];
    // The counts of a discovering job depend on which candidates overflowed,
    // so the check after the run compares them with the lists written.
    if (block.dump && !block.dump_fixed) begin
      want.counts    = 1'b0;
      want.any_fault = 1'b1;
    end
    return want;
  endfunction

  function automatic string check_path(string name);
    int fd = $fopen({case_dir, "/", name}, "r");
    if (fd != 0) begin
      $fclose(fd);
      return {case_dir, "/", name};
    end
    return name;
  endfunction

  // --------------------------------------------------------------------------
  // Measurements
  // --------------------------------------------------------------------------

  task automatic report_measurements();
    longint unsigned last = 0;
    longint unsigned first;
    longint unsigned low;
    longint unsigned high;
    longint unsigned count;
    real             rate;
    real             lowest = 1.0e9;
    for (int i = 0; i < NumInst; i++) if (cpl_b_cycle[Slot][i] > last) last = cpl_b_cycle[Slot][i];
    first = doorbell_cycle[Slot];
    low   = first + (last - first) / 10;
    high  = first + 9 * (last - first) / 10;
    for (int i = 0; i < NumInst; i++) begin
      count = 0;
      for (int k = 0; k < mark_times[Slot][i].size(); k++)
      if (mark_times[Slot][i][k] >= low && mark_times[Slot][i][k] < high) count++;
      rate = high > low ? 1000.0 * real'(count) / real'(high - low) : 0.0;
      if (rate < lowest) lowest = rate;
      $display("MEASURE %sthroughput %0d %0.1f", Prefix, i, rate);
    end
    $display("MEASURE %sthroughput min %0.1f", Prefix, lowest);
    $display("MEASURE %scycles %0d", Prefix, last - first);
    if (terminated[Slot]) $display("MEASURE %sterm_latency %0d", Prefix, term_latency[Slot]);
    if (!targets) return;
    if (measure_mode != "latency" && lowest < real'(RateTarget))
      fail($sformatf("throughput %0.1f objects per 1000 cycles, target %0d", lowest, RateTarget));
    if (terminated[Slot] && term_latency[Slot] > longint'(TermTarget))
      fail($sformatf("termination latency %0d cycles, target %0d", term_latency[Slot], TermTarget));
  endtask

  // --------------------------------------------------------------------------
  // Normal run of one block
  // --------------------------------------------------------------------------

  task automatic finish_block();
    dump_block(current_block);
    current_block      = null;
    block_active[Slot] = 1'b0;
    blocks_done[Slot]++;
    injections[Slot].delete();
    heap_fault_kind[Slot] = InjectNone;
  endtask

  task automatic run_block(case_block block);
    outcome want;
    note($sformatf("slot %0d: job block from case line %0d, tag %02h", Slot, block.line_number,
                   block.has_seq && repeat_index == 0 ? block.seq_index[7:0] : seq[0][7:0]));
    prepare(block);
    for (int i = 0; i < NumInst; i++) mark_times[Slot][i].delete();
    if (block.ring_mask != '1) begin
      run_without_go(block);
      return;
    end
    if (block.abort_inst >= 0) begin
      run_with_abort(block);
      return;
    end
    if (block.hold_record) hold_ring(1'b1);
    start_block('1);
    fork
      feed_all(block);
      collect_all();
      if (block.hold_record) begin
        wait (host_finished[Other]);
        hold_ring(1'b0);
      end
    join
    for (int i = 0; i < NumInst; i++) begin
      want = case_outcome(block, i);
      check_record(i, current_tag[Slot], want);
    end
    foreach (block.checks[k]) void'(mem_compare(Slot, check_path(block.checks[k])));
    if (measure) report_measurements();
    finish_block();
  endtask

  // --------------------------------------------------------------------------
  // Two hosts: start points, jobs without their go, held records
  // --------------------------------------------------------------------------

  function automatic int unsigned other_marks();
    int unsigned total = 0;
    for (int i = 0; i < NumInst; i++) total += marks[Other][i];
    return total;
  endfunction

  function automatic int unsigned other_spills();
    int unsigned total = 0;
    for (int i = 0; i < NumInst; i++) total += spill_writes[Other][i] - spill_base[i];
    return total;
  endfunction

  // bitmap line fills of the other slot's busiest instance
  function automatic int unsigned other_fills();
    int unsigned most = 0;
    for (int i = 0; i < NumInst; i++)
    if (bitmap_fills[Other][i] - fill_base[i] > most) most = bitmap_fills[Other][i] - fill_base[i];
    return most;
  endfunction

  // A block may wait for the other slot's job to reach a point first. The
  // stack and cache point needs a spill of the other slot, which only a stack
  // past its watermark makes, and more bitmap fills than the cache has lines.
  task automatic wait_other(case_block block);
    longint unsigned from = cycle;
    case (block.wait_kind)
      "": ;
      "cycles": wait_cycles(int'(block.wait_value));
      "marks":
      while (other_marks() < block.wait_value && !host_finished[Other]) @(posedge clk_i);
      "blocks":
      while (blocks_done[Other] < block.wait_value && !host_finished[Other]) @(posedge clk_i);
      "active": begin
        while (!block_active[Other] && !host_finished[Other]) @(posedge clk_i);
        wait_cycles(int'(block.wait_value));
      end
      "done": while (!terminated[Other] && !host_finished[Other]) @(posedge clk_i);
      "go": begin
        while (!host_finished[Other] && !(go_seen[Other][0] && go_seen[Other][1] &&
                                          go_seen[Other][2] && go_seen[Other][3]))
          @(posedge clk_i);
        wait_cycles(int'(block.wait_value));
      end
      "lines": begin
        for (int i = 0; i < NumInst; i++) fill_base[i] = bitmap_fills[Other][i];
        while (!host_finished[Other] && other_fills() < block.wait_value) @(posedge clk_i);
      end
      "full": begin
        for (int i = 0; i < NumInst; i++) begin
          spill_base[i] = spill_writes[Other][i];
          fill_base[i]  = bitmap_fills[Other][i];
        end
        while (!host_finished[Other] &&
               !(other_spills() != 0 && other_fills() >= block.wait_value))
          @(posedge clk_i);
      end
      default: fail($sformatf("slot %0d: wait_other %s", Slot, block.wait_kind));
    endcase
    if (block.wait_kind != "" && host_finished[Other])
      fail($sformatf("slot %0d: the other slot finished before the start point %s", Slot,
                     block.wait_kind));
    else if (block.wait_kind != "")
      note($sformatf("slot %0d: start point %s %0d reached after %0d cycles", Slot,
                     block.wait_kind, block.wait_value, cycle - from));
  endtask

  // Keeps every completion ring full, so the records wait, or frees them again.
  task automatic hold_ring(bit hold);
    logic [31:0] behind = hold ? 32'd1 << CplRingLog2 : 32'd0;
    fork
      reg_write(0, RegCplCons, cpl_cons[0] - behind);
      reg_write(1, RegCplCons, cpl_cons[1] - behind);
      reg_write(2, RegCplCons, cpl_cons[2] - behind);
      reg_write(3, RegCplCons, cpl_cons[3] - behind);
    join
  endtask

  // The host rings only some doorbells, so the job's go never comes. Once the
  // other slot is done, the rung instances are aborted by CTRL and the rest
  // rung, and these load a job whose tag they recorded as aborted.
  task automatic run_without_go(case_block block);
    logic [NumInst-1:0] rung = block.ring_mask;
    outcome             want;
    if (block.abort_inst >= 0) begin
      run_abort_before_load(block);
      return;
    end
    start_block(rung);
    fork
      feed_all(block);
      begin
        wait (host_finished[Other]);
        wait_cycles(64);
        for (int i = 0; i < NumInst; i++)
        if (completed[i])
          fail($sformatf("slot %0d instance %0d: job completed without the fourth doorbell",
                         Slot, i));
        for (int i = 0; i < NumInst; i++) if (rung[i]) abort_command(i);
        for (int i = 0; i < NumInst; i++) if (!rung[i]) doorbell(i);
      end
      collect_all();
    join
    for (int i = 0; i < NumInst; i++) begin
      if (rung[i]) begin
        want = new(StatusHostAbort);
        want.statuses.push_back(StatusRemoteAbort);
      end else begin
        want = new(StatusRemoteAbort);
      end
      check_record(i, current_tag[Slot], want);
    end
    finish_block();
    mem_restore(Slot);
  endtask

  // --------------------------------------------------------------------------
  // Blocks aborted by a CTRL write of the case
  // --------------------------------------------------------------------------

  localparam int unsigned LoadCycles = 32;
  localparam int unsigned IdleCycles = 2_000;

  // Every instance must show no job and no abort, and its work count zero,
  // long after an aborted job has ended.
  task automatic check_ended(string label);
    wait_cycles(IdleCycles);
    for (int i = 0; i < NumInst; i++) begin
      reg_expect(i, RegStatus, StatusActive | StatusAborting, 32'h0, {label, " STATUS"});
      if (!work_idle[Slot][i])
        fail($sformatf("%s: slot %0d instance %0d work not idle %0d cycles after its record",
                       label, Slot, i, IdleCycles));
    end
  endtask

  function automatic outcome abort_outcome(case_block block, int unsigned inst);
    outcome want = new(inst == block.abort_inst ? StatusHostAbort : StatusRemoteAbort);
    return want;
  endfunction

  // The instance's own ABORT must leave it and reach every other instance.
  function automatic void check_abort_reached(int unsigned target, string label);
    for (int i = 0; i < NumInst; i++)
    if (i != target && abort_msg_cycle[Slot][i] == 0)
      fail($sformatf("%s: the ABORT of instance %0d never reached instance %0d", label, target, i));
  endfunction

  // CTRL abort once the go has reached every instance, the given delay has
  // passed and the target holds work.
  task automatic run_with_abort(case_block block);
    int unsigned     target = block.abort_inst;
    longint unsigned accepted = 0;
    string           label = $sformatf("abort of tag %02h", seq[0][7:0]);
    start_block('1);
    fork
      feed_all(block);
      begin
        while (!(go_seen[Slot][0] && go_seen[Slot][1] && go_seen[Slot][2] && go_seen[Slot][3]) &&
               irq_i == '0)
          @(posedge clk_i);
        wait_cycles(block.abort_delay);
        while (work_idle[Slot][target] && irq_i == '0) @(posedge clk_i);
        if (irq_i != '0) fail($sformatf("%s: a record came before the CTRL write", label));
        else abort_now(target, accepted);
        note($sformatf("%s: CTRL taken by instance %0d at %0d", label, target, accepted));
      end
      collect_all();
    join
    for (int i = 0; i < NumInst; i++) check_record(i, current_tag[Slot], abort_outcome(block, i));
    check_abort_reached(target, label);
    finish_block();
    mem_restore(Slot);
    check_ended(label);
  endtask

  // Some instances load the job and one of them is aborted by CTRL. The rest
  // are rung once the ABORT has passed them and the delay after the CTRL
  // write has run out, so they load a tag that they recorded as aborted.
  task automatic run_abort_before_load(case_block block);
    logic [NumInst-1:0] rung = block.ring_mask;
    int unsigned        target = block.abort_inst;
    longint unsigned    accepted = 0;
    string              label = $sformatf("abort of tag %02h before its load", seq[0][7:0]);
    if (!rung[target]) fail($sformatf("%s: instance %0d is not rung", label, target));
    for (int i = 0; i < NumInst; i++) desc_data_cycle[Slot][i] = 0;
    start_block(rung);
    fork
      feed_all(block);
      begin
        for (int i = 0; i < NumInst; i++)
        if (rung[i]) while (desc_data_cycle[Slot][i] == 0) @(posedge clk_i);
        wait_cycles(LoadCycles);
        abort_now(target, accepted);
        for (int i = 0; i < NumInst; i++)
        if (!rung[i]) while (abort_msg_cycle[Slot][i] == 0) @(posedge clk_i);
        while (cycle < accepted + block.abort_delay) @(posedge clk_i);
        note($sformatf("%s: CTRL taken by instance %0d at %0d, last doorbells at %0d", label,
                       target, accepted, cycle));
        for (int i = 0; i < NumInst; i++) if (!rung[i]) doorbell(i);
      end
      collect_all();
    join
    for (int i = 0; i < NumInst; i++) check_record(i, current_tag[Slot], abort_outcome(block, i));
    check_abort_reached(target, label);
    finish_block();
    mem_restore(Slot);
    check_ended(label);
  endtask

  // --------------------------------------------------------------------------
  // Directed tests on the first block
  // --------------------------------------------------------------------------

  function automatic int unsigned chosen(string name);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value % NumInst;
    return $urandom_range(NumInst - 1, 0);
  endfunction

  function automatic int unsigned expected_objects(case_block block);
    int unsigned total = 0;
    for (int i = 0; i < NumInst; i++) if (block.has_expect[i]) total += block.objects[i];
    return total;
  endfunction

  function automatic int unsigned marks_total();
    int unsigned total = 0;
    for (int i = 0; i < NumInst; i++) total += marks[Slot][i];
    return total;
  endfunction

  task automatic wait_mid_job(case_block block);
    int unsigned target = expected_objects(block) / 3;
    if (target == 0) target = 1;
    while (marks_total() < target && irq_i == '0) @(posedge clk_i);
    if (irq_i != '0) fail("the job completed before the disturbance could be applied");
  endtask

  task automatic check_links(bit expect_up);
    for (int i = 0; i < NumInst; i++) begin
      reg_expect(i, RegStatus, StatusEgressUp | StatusIngressUp,
                 expect_up ? (StatusEgressUp | StatusIngressUp) : 32'h0, "STATUS links");
      if (expect_up && link_credits[Slot][i] != LinkCredits)
        fail($sformatf("link from instance %0d holds %0d credits when idle", i, link_credits[Slot][i]));
    end
  endtask

  task automatic abort_command(int unsigned inst, bit immediate = 0);
    reg_write(inst, RegCtrl, 32'h1, immediate);
  endtask

  // --------------------------------------------------------------------------
  // Reset of one instance during a job
  // --------------------------------------------------------------------------

  function automatic bit allows(outcome want, logic [7:0] status);
    foreach (want.statuses[k]) if (want.statuses[k] == status) return 1'b1;
    return 1'b0;
  endfunction

  // Statuses of the earliest causes seen at the ports, and of any cause within
  // a few cycles of it, because the first to reach the job unit decides.
  function automatic outcome first_cause(logic [7:0] statuses[$], longint unsigned cycles[$],
                                         logic [7:0] fallback);
    longint unsigned earliest = 0;
    outcome          want;
    foreach (cycles[k]) if (cycles[k] != 0 && (earliest == 0 || cycles[k] < earliest))
      earliest = cycles[k];
    if (earliest == 0) begin
      want = new(fallback);
      return want;
    end
    want = null;
    foreach (cycles[k]) begin
      if (cycles[k] != 0 && cycles[k] <= earliest + RaceCycles) begin
        if (want == null) want = new(statuses[k]);
        else want.statuses.push_back(statuses[k]);
      end
    end
    return want;
  endfunction

  // A neighbour of the reset instance sees a link fall and aborts with
  // LINK_DOWN, and the rest of the ring takes the ABORT of the instance after
  // it. A CTRL abort or an ABORT that came first decides instead, and an
  // instance that held DONE before the reset keeps the case's outcome.
  function automatic outcome reset_outcome(case_block block, int unsigned target,
                                           int unsigned inst, longint unsigned reset_at);
    bit              neighbour = inst == (target + 1) % NumInst ||
                                 inst == (target + NumInst - 1) % NumInst;
    longint unsigned done = done_at(inst);
    logic [7:0]      statuses[$];
    longint unsigned cycles[$];
    outcome          want;
    outcome          own;
    if (done != 0 && done + RaceCycles < reset_at) return case_outcome(block, inst);
    statuses = '{StatusRemoteAbort, StatusHostAbort};
    cycles   = '{abort_msg_cycle[Slot][inst], host_abort_cycle[Slot][inst]};
    if (neighbour) begin
      statuses.push_back(StatusLinkDown);
      cycles.push_back(link_down_cycle[Slot][inst]);
    end
    want = first_cause(statuses, cycles, neighbour ? StatusLinkDown : StatusRemoteAbort);
    if (done != 0) begin
      own = case_outcome(block, inst);
      want.statuses.push_back(own.statuses[0]);
    end
    return want;
  endfunction

  // Both neighbours must see a link of theirs fall soon after the reset.
  task automatic wait_links_down(int unsigned target);
    int unsigned upstream = (target + NumInst - 1) % NumInst;
    int unsigned downstream = (target + 1) % NumInst;
    int unsigned waited = 0;
    while ((link_down_cycle[Slot][upstream] == 0 || link_down_cycle[Slot][downstream] == 0) && waited < 32) begin
      @(posedge clk_i);
      waited++;
    end
    if (link_down_cycle[Slot][upstream] == 0)
      fail($sformatf("instance %0d: egress link not down after the reset of %0d", upstream, target));
    if (link_down_cycle[Slot][downstream] == 0)
      fail($sformatf("instance %0d: ingress link not down after the reset of %0d", downstream, target));
  endtask

  // Once the ring has passed the abort on, every job still loaded is aborting.
  task automatic expect_ending(logic [NumInst-1:0] mask, string label);
    logic [31:0] data;
    for (int i = 0; i < NumInst; i++) begin
      if (!mask[i]) continue;
      reg_read(i, RegStatus, data);
      if ((data & StatusActive) != 0 && (data & StatusAborting) == 0)
        fail($sformatf("instance %0d: job running, not aborting, %s (STATUS %08h)", i, label, data
             ));
    end
  endtask

  // The records of the other three after a reset, then the instance back on
  // the ring with full credits. An instance that has already left reset is
  // not released again.
  task automatic finish_reset(case_block block, int unsigned target, longint unsigned reset_at,
                              bit held = 1'b1);
    logic [NumInst-1:0] others = ~(NumInst'(1) << target);
    collect_all(others);
    for (int i = 0; i < NumInst; i++) begin
      if (!others[i]) continue;
      check_record(i, current_tag[Slot], reset_outcome(block, target, i, reset_at));
      if (records[i].status == StatusOk && (done_at(i) == 0 || done_at(i) > reset_at))
        fail($sformatf("instance %0d: OK for a job that lost instance %0d before DONE", i, target));
    end
    finish_block();

    if (held) begin
      wait_cycles($urandom_range(40, 1));
      release_reset(target);
    end
    wait_cycles(4);
    seq[target] = seq[(target+1)%NumInst];
    ring_ranges(Slot, target);
    configure(target, 1'b0);
    restore_cons[target] = 1'b1;
    wait_cycles(64);
    check_links(1'b1);
    mem_restore(Slot);
  endtask

  localparam int unsigned SendWaitLimit = 20_000;
  localparam real ResetFallPoint = 0.6;

  // Drops rst_ni of an instance between the edges of a cycle in which it sends
  // a message and returns a credit, so that a reset acting between edges would
  // cut both short at the neighbours.
  task automatic reset_while_sending(int unsigned inst);
    realtime         period;
    longint unsigned edge_cycle;
    int unsigned     waited = 0;
    bit              found = 1'b0;
    if (Slot != 0) $fatal(1, "only host 0 drives the instance resets");
    measure_period(period);
    while (!found && irq_i == '0 && waited < SendWaitLimit) begin
      @(posedge clk_i);
      edge_cycle = cycle;
      #(period * ResetFallPoint);
      found = ring_out_valid_now[inst] && ring_in_credit_now[inst] != '0;
      waited++;
    end
    if (!found)
      $fatal(
          1, "instance %0d sent no message while returning a credit in %0d cycles", inst, waited
      );
    in_reset[inst]       = 1'b1;
    reset_q[inst]        = 1'b0;
    reset_last_run[inst] = edge_cycle + ResetRunEdges;
    note($sformatf(
         "instance %0d: reset falls at time %0.0f while sending, credits %b",
         inst,
         $realtime,
         ring_in_credit_now[inst]
         ));
  endtask

  localparam int unsigned HoldWaitLimit = 20_000;
  localparam int unsigned HoldEdgesMax = 6;

  // Channel held by reset_valid_axi, from +hold_channel or else the seed
  function automatic axi_chan_e hold_channel();
    string name;
    if (!$value$plusargs("hold_channel=%s", name))
      return axi_chan_e'($urandom_range(NumReqChans - 1, 0));
    case (name)
      "ar": return ChanAr;
      "aw": return ChanAw;
      "w": return ChanW;
      default: $fatal(1, "+hold_channel=%s: expected ar, aw or w", name);
    endcase
    return ChanAr;
  endfunction

  // The memory model holds one request ready of the instance low. Once the
  // instance has presented the valid against it for one to six edges, rst_ni
  // falls between edges. On W the held beat is the second of a burst.
  task automatic reset_under_backpressure(int unsigned inst, axi_chan_e chan);
    string           name = chan == ChanAr ? "ARVALID" : chan == ChanAw ? "AWVALID" : "WVALID";
    int unsigned     want = $urandom_range(HoldEdgesMax, 1);
    int unsigned     held = 0;
    int unsigned     waited = 0;
    realtime         period;
    longint unsigned edge_cycle;
    bit              pending;
    if (Slot != 0) $fatal(1, "only host 0 drives the instance resets");
    measure_period(period);
    ready_hold[inst][chan] = 1'b1;
    while (held < want && irq_i == '0 && waited < HoldWaitLimit) begin
      @(posedge clk_i);
      edge_cycle = cycle;
      waited++;
      if (axi_valid_now[inst][chan] === 1'b1 && axi_ready_now[inst][chan] === 1'b0 &&
          (chan != ChanW || write_burst_open[inst]))
        held++;
    end
    if (held < want)
      $fatal(1, "reset_valid_axi: instance %0d held %s against a low ready for %0d of %0d edges in %0d cycles",
             inst, name, held, want, waited);

    #(period * ResetFallPoint);
    pending = axi_valid_now[inst][chan] === 1'b1 && axi_ready_now[inst][chan] === 1'b0 &&
        (chan != ChanW || write_burst_open[inst]);
    ready_hold[inst][chan] = 1'b0;
    in_reset[inst]         = 1'b1;
    reset_q[inst]          = 1'b0;
    reset_last_run[inst]   = edge_cycle + ResetRunEdges;
    if (!pending)
      $fatal(1, "reset_valid_axi: instance %0d %s not high against a low ready when rst_ni fell",
             inst, name);
    note($sformatf(
         "instance %0d: reset falls at time %0.0f with %s held against its ready for %0d edges",
         inst,
         $realtime,
         chan == ChanW ? "WVALID on the second beat of a burst" : name,
         held
         ));

    // the fabric's ready at the two edges at which the instance still runs
    for (int k = 1; k <= ResetRunEdges; k++) begin
      @(posedge clk_i);
      note($sformatf("instance %0d: edge %0d in reset, %s %b, ready %b", inst, k, name,
                     axi_valid_now[inst][chan], axi_ready_now[inst][chan]));
    end
  endtask

  localparam int unsigned LiteLeadMin = 2;
  localparam int unsigned LiteLeadMax = 5;

  // Three register writes and three reads are started on the instance two to
  // five cycles before rst_ni falls between edges, with the response readies
  // held low. The driver carries one access of each direction at a time, so
  // the first write and read reach the port and their responses wait there.
  task automatic reset_during_accesses(int unsigned inst);
    int unsigned     write_lead[3];
    int unsigned     read_lead [3];
    logic     [31:0] data      [3];
    realtime         period;
    longint unsigned edge_cycle;
    bit              b_pending;
    bit              r_pending;
    if (Slot != 0) $fatal(1, "only host 0 drives the instance resets");
    for (int k = 0; k < 3; k++) begin
      write_lead[k] = k == 0 ? LiteLeadMax : $urandom_range(LiteLeadMax, LiteLeadMin);
      read_lead[k]  = k == 0 ? LiteLeadMax : $urandom_range(LiteLeadMax, LiteLeadMin);
    end
    measure_period(period);
    port[inst].hold_responses = 1'b1;
    fork
      begin
        wait_cycles(LiteLeadMax - write_lead[0]);
        reg_write(inst, RegIrqEnable, 32'h1, 1'b1);
      end
      begin
        wait_cycles(LiteLeadMax - write_lead[1]);
        reg_write(inst, RegCplCons, cpl_cons[inst], 1'b1);
      end
      begin
        wait_cycles(LiteLeadMax - write_lead[2]);
        reg_write(inst, RegIrqEnable, 32'h1, 1'b1);
      end
      begin
        wait_cycles(LiteLeadMax - read_lead[0]);
        reg_read(inst, RegId, data[0], 1'b1);
      end
      begin
        wait_cycles(LiteLeadMax - read_lead[1]);
        reg_read(inst, RegInstance, data[1], 1'b1);
      end
      begin
        wait_cycles(LiteLeadMax - read_lead[2]);
        reg_read(inst, RegStatus, data[2], 1'b1);
      end
      begin
        wait_cycles(LiteLeadMax);
        edge_cycle = cycle;
        #(period * ResetFallPoint);
        b_pending            = port[inst].bvalid === 1'b1 && port[inst].bready === 1'b0;
        r_pending            = port[inst].rvalid === 1'b1 && port[inst].rready === 1'b0;
        in_reset[inst]       = 1'b1;
        reset_q[inst]        = 1'b0;
        reset_last_run[inst] = edge_cycle + ResetRunEdges;
        note($sformatf(
             "instance %0d: reset falls %0d, %0d, %0d cycles after its writes and %0d, %0d, %0d after its reads, BVALID and RVALID pending %b%b",
             inst,
             write_lead[0],
             write_lead[1],
             write_lead[2],
             read_lead[0],
             read_lead[1],
             read_lead[2],
             b_pending,
             r_pending
             ));
        if (!b_pending && !r_pending)
          $fatal(1, "reset_valid_lite: instance %0d had no register response pending when rst_ni fell",
                 inst);
        for (int k = 1; k <= ResetRunEdges; k++) begin
          @(posedge clk_i);
          note($sformatf("instance %0d: edge %0d in reset, BVALID %b BREADY %b, RVALID %b RREADY %b",
                         inst, k, port[inst].bvalid, port[inst].bready, port[inst].rvalid,
                         port[inst].rready));
        end
      end
    join
    port[inst].hold_responses = 1'b0;
  endtask

  // One instance reset mid-job, at an edge or between the edges of a cycle in
  // which it sends, presents a memory request against a low ready, or has
  // register responses waiting. The host's CTRL abort to the others then finds
  // their job ending, and changes no status.
  task automatic test_reset_mid(case_block block, string kind);
    int unsigned        target = chosen("reset_inst");
    logic [NumInst-1:0] others = ~(NumInst'(1) << target);
    longint unsigned    reset_at;
    note($sformatf("%s: instance %0d", kind, target));
    prepare(block);
    start_block('1);
    feed_all(block);
    wait_mid_job(block);

    case (kind)
      "reset_mid_cycle": reset_while_sending(target);
      "reset_valid_axi": reset_under_backpressure(target, hold_channel());
      "reset_valid_lite": reset_during_accesses(target);
      default: hold_reset(target);
    endcase
    reset_at = reset_last_run[target];
    wait_links_down(target);
    wait_cycles(64);
    expect_ending(others, "64 cycles after the links fell");
    fork
      if (others[0]) abort_command(0);
      if (others[1]) abort_command(1);
      if (others[2]) abort_command(2);
      if (others[3]) abort_command(3);
    join
    reg_expect((target + 3) % NumInst, RegStatus, StatusEgressUp, 32'h0, "STATUS egress link");
    reg_expect((target + 1) % NumInst, RegStatus, StatusIngressUp, 32'h0, "STATUS ingress link");
    finish_reset(block, target, reset_at);
  endtask

  // --------------------------------------------------------------------------
  // The other host's reset of one instance, seen from this slot
  // --------------------------------------------------------------------------

  // Host 0 resets an instance while both slots run a job. Every instance but
  // the reset one completes this slot's job with an abort status, the reset
  // one loses it without a record, and once it is back with its window and
  // rings set again the next job runs clean.
  task automatic test_reset_follow(case_block block);
    logic [31:0]     id;
    int              target = -1;
    int unsigned     resets_before[NumInst];
    longint unsigned reset_at = 0;
    outcome          want;
    for (int i = 0; i < NumInst; i++) resets_before[i] = resets_done[i];
    prepare(block);
    start_block('1);
    fork
      feed_all(block);
    join_none
    while (target < 0) begin
      @(posedge clk_i);
      for (int i = 0; i < NumInst; i++) if (target < 0 && in_reset[i]) target = i;
    end
    reset_at = reset_last_run[target];
    note($sformatf("slot %0d: instance %0d reset during the job", Slot, target));
    collect_all(~(NumInst'(1) << target));
    wait (accesses_open == 0);
    disable fork;
    for (int i = 0; i < NumInst; i++) begin
      if (i == target) continue;
      want = reset_outcome(block, target, i, reset_at);
      check_record(i, current_tag[Slot], want);
    end
    finish_block();

    // The reset instance is back: a read of this slot's page in the first
    // cycle after the reset rises, its window cleared, then its window and rings.
    while (resets_done[target] == resets_before[target] || in_reset[target]) @(posedge clk_i);
    reg_read(target, RegId, id, 1'b1);
    if (id != BlockId)
      fail($sformatf("slot %0d instance %0d: ID %08h in the first access after the reset", Slot,
                     target, id));
    for (int k = 0; k < 4; k++)
      mgmt_expect(target, RegWinBaseLo + 12'(WinStride * Slot + 4 * k), 32'h0, "window word");
    seq[target]      = seq[(target+1)%NumInst];
    cpl_cons[target] = 32'h0;
    ring_ranges(Slot, target);
    configure(target, 1'b0);
    restore_cons[target] = 1'b1;
    wait_cycles(64);
    check_links(1'b1);
    mem_restore(Slot);
  endtask

  // CTRL abort of this slot's job shortly after the other slot's go, so the
  // other slot's misses have just taken ways that held this slot's dirty lines
  task automatic test_abort_other_go(case_block block);
    longint unsigned accepted;
    outcome          want;
    int unsigned     delay = $urandom_range(400, 20);
    prepare(block);
    start_block('1);
    fork
      feed_all(block);
      begin
        while (!(go_seen[Other][0] && go_seen[Other][1] && go_seen[Other][2] &&
                 go_seen[Other][3]) && irq_i == '0)
          @(posedge clk_i);
        wait_cycles(delay);
        if (irq_i != '0) fail($sformatf("slot %0d: the job ended before the abort", Slot));
        else begin
          note($sformatf("slot %0d: abort %0d cycles after the other slot's go", Slot, delay));
          fork
            abort_now(0, accepted);
            abort_now(1, accepted);
            abort_now(2, accepted);
            abort_now(3, accepted);
          join
        end
      end
      collect_all();
    join
    for (int i = 0; i < NumInst; i++) begin
      want = new(StatusHostAbort);
      want.statuses.push_back(StatusRemoteAbort);
      check_record(i, current_tag[Slot], want);
    end
    finish_block();
  endtask

  // --------------------------------------------------------------------------
  // Aborts and resets against a busy next instance
  // --------------------------------------------------------------------------

  localparam int unsigned SlowReadCycles = 1200;
  localparam int unsigned FullCycles = 40;

  // A sender sends its own REF only with 3 credits, so a link whose sender has
  // held at most 2 for a while, after 6 REFs of its own, has a buffer as full
  // as that sender can make it.
  task automatic wait_link_full(int unsigned link, bit own_refs, output bit full);
    int unsigned held = 0;
    while (held < FullCycles && irq_i == '0) begin
      @(posedge clk_i);
      held = link_credits[Slot][link] <= 2 && (!own_refs || own_ref_run[Slot][link] >= LinkCredits - 2) ?
          held + 1 : 0;
    end
    full = held >= FullCycles;
    if (!full) fail($sformatf("the buffer after instance %0d never filled", link));
    else note($sformatf("buffer after instance %0d full, %0d own REFs last sent", link,
                        own_ref_run[Slot][link]));
  endtask

  // Reads STATUS of an instance once its ABORT has arrived, until a read whose
  // address was taken 5 cycles or more after the arrival. The fifth cycle
  // leaves one for the register to sample a state set on the fourth.
  task automatic watch_abort_entry(int unsigned inst);
    logic [31:0]     data;
    longint unsigned arrival;
    while (abort_msg_cycle[Slot][inst] == 0 && !irq_i[inst]) @(posedge clk_i);
    arrival = abort_msg_cycle[Slot][inst];
    if (arrival == 0) return;
    do begin
      reg_read(inst, RegStatus, data, 1'b1);
    end while (lite_ar_cycle[inst] < arrival + 5 && !irq_i[inst]);
    note($sformatf(
         "instance %0d: ABORT arrived at %0d, STATUS %08h read at %0d",
         inst,
         arrival,
         data,
         lite_ar_cycle[inst]
         ));
    if (lite_ar_cycle[inst] >= arrival + 5 && (data & StatusActive) != 0 &&
        (data & StatusAborting) == 0)
      fail($sformatf("instance %0d: not aborting %0d cycles after its ABORT arrived", inst,
                     lite_ar_cycle[inst] - arrival));
  endtask

  function automatic void slow_next(logic [NumInst-1:0] origins, bit on);
    for (int i = 0; i < NumInst; i++)
    if (origins[i]) slow_read_cycles[(i+1)%NumInst] = on ? SlowReadCycles : 0;
  endfunction

  // Lets the other slot's reads run at the usual latency again once this
  // slot's next job has passed its go on every instance.
  task automatic release_other_reads();
    fork
      begin
        while (!host_finished[Slot] &&
               !(block_active[Slot] && go_seen[Slot][0] && go_seen[Slot][1] && go_seen[Slot][2] &&
                 go_seen[Slot][3]))
          @(posedge clk_i);
        wait_cycles($urandom_range(1500, 100));
        slow_slot_cycles[Other] = 0;
        note($sformatf("slot %0d: reads of slot %0d at the usual latency again", Slot, Other));
      end
    join_none
  endtask

  // CTRL or a read fault on one or two instances whose next instance has a
  // full ingress buffer and slow memory. With reload, the other slot's reads
  // are slowed first, so that its items hold up the shared queues with this
  // slot's items behind them, and stay slow until this slot's next job is
  // under way.
  task automatic test_abort_busy(case_block block, string kind, bit reload = 1'b0);
    int unsigned        first = chosen("abort_inst");
    int unsigned        second = (first + 2) % NumInst;
    bit                 dual = kind inside {"dual", "dual_mixed"};
    logic [NumInst-1:0] origins = NumInst'(1) << first;
    bit                 full;
    bit                 full_second = 1'b1;
    longint unsigned    accepted_first;
    longint unsigned    accepted_second;
    outcome             want;
    logic [7:0]         statuses[$];
    longint unsigned    cycles[$];
    if (dual) origins[second] = 1'b1;
    note($sformatf("abort_busy_%s: instance %0d%s", kind, first,
                   dual ? $sformatf(" and %0d", second) : ""));
    slow_next(origins, 1'b1);
    disarm_read_fault();
    read_fault_cycle[Slot] = 0;
    prepare(block);
    clear_requests();
    start_block('1);
    fork
      feed_all(block);
      begin
        fork
          wait_link_full(first, 1'b1, full);
          if (dual) wait_link_full(second, 1'b1, full_second);
        join
        if (reload && full && full_second) begin
          if (!block_active[Other] || host_finished[Other])
            fail($sformatf("abort_reload: slot %0d is not running", Other));
          slow_slot_cycles[Other] = SlowReadCycles;
          wait_cycles($urandom_range(600, 200));
          note($sformatf("abort_reload: reads of slot %0d slowed before the abort", Other));
          if (irq_i != '0) fail("abort_reload: the job ended before the abort");
        end
        // The mixed pair takes its CTRL write when the faulted beat is presented.
        if (full && full_second) begin
          if (kind inside {"rfault", "dual_mixed"}) begin
            beat_fault_kind[Slot] = $urandom_range(1, 0) ? InjectSlvErr : InjectDecErr;
            beat_fault_inst[Slot] = kind == "rfault" ? first : second;
          end
          if (kind == "dual_mixed")
            while (read_fault_inst[Slot] < 0 && irq_i == '0) @(posedge clk_i);
          fork
            if (kind != "rfault") abort_now(first, accepted_first);
            if (kind == "dual") abort_now(second, accepted_second);
          join
        end
      end
      watch_abort_entry((first + 1) % NumInst);
      if (dual) watch_abort_entry((second + 1) % NumInst);
      collect_all();
    join
    beat_fault_inst[Slot] = -1;
    slow_next(origins, 1'b0);
    if (kind inside {"rfault", "dual_mixed"} && read_fault_inst[Slot] < 0)
      fail("abort_busy: no read of the aborting instance was faulted");

    for (int i = 0; i < NumInst; i++) begin
      if (origins[i]) begin
        // the other originator's ABORT may come first
        if (read_fault_inst[Slot] == i) begin
          statuses = '{StatusAxiError, StatusRemoteAbort};
          cycles   = '{read_fault_cycle[Slot], abort_msg_cycle[Slot][i]};
        end else begin
          statuses = '{StatusHostAbort, StatusRemoteAbort};
          cycles   = '{host_abort_cycle[Slot][i], abort_msg_cycle[Slot][i]};
        end
        if (!dual) void'(statuses.pop_back());
        if (!dual) void'(cycles.pop_back());
        want = first_cause(statuses, cycles, statuses[0]);
        if (read_fault_inst[Slot] == i && allows(want, StatusAxiError)) begin
          want.faults.push_back(64'(read_fault_addr[Slot]));
          foreach (read_fault_beat_addr[Slot][k]) want.faults.push_back(64'(read_fault_beat_addr[Slot][k]));
          if (want.statuses.size() > 1) want.faults.push_back(64'h0);
        end
      end else begin
        want = new(StatusRemoteAbort);
        if (abort_msg_cycle[Slot][i] == 0) fail($sformatf("no ABORT reached instance %0d", i));
      end
      check_record(i, current_tag[Slot], want);
      check_abort_stop(i, abort_start(i, i == read_fault_inst[Slot] ? read_fault_cycle[Slot] : 0));
    end
    disarm_read_fault();
    finish_block();
    mem_restore(Slot);
    if (reload) release_other_reads();
  endtask

  // Reset of an instance while the next one's buffer is full of its REFs
  task automatic test_reset_held(case_block block);
    int unsigned        target = chosen("reset_inst");
    logic [NumInst-1:0] origins = NumInst'(1) << target;
    bit                 full;
    longint unsigned    reset_at = 0;
    note($sformatf("reset_held: instance %0d", target));
    slow_next(origins, 1'b1);
    prepare(block);
    start_block('1);
    fork
      feed_all(block);
      begin
        wait_link_full(target, 1'b1, full);
        if (full) begin
          hold_reset(target);
          reset_at = reset_last_run[target];
        end
      end
    join
    if (reset_at == 0) $fatal(1, "reset_held: no reset applied");
    wait_links_down(target);
    finish_reset(block, target, reset_at);
    slow_next(origins, 1'b0);
  endtask

  // Reset of an instance as a REF to it arrives after the token has left it.
  // The reset is applied on the falling edge after the REF was taken into the
  // ingress buffer. The instance runs on for two more edges, far too few for
  // the REF to leave it in any form, so the REF is lost with the reset.
  task automatic test_reset_token(case_block block);
    int unsigned     target = chosen("reset_inst");
    longint unsigned reset_at = 0;
    int unsigned     marks_at_ref = 0;
    note($sformatf("reset_token: instance %0d", target));
    prepare(block);
    start_block('1);
    fork
      feed_all(block);
      begin
        while (reset_at == 0 && irq_i == '0) begin
          @(negedge clk_i);
          if (token_out_cycle[Slot][target] != 0 && ref_in_cycle[Slot][target] > token_out_cycle[Slot][target]) begin
            in_reset[target]       = 1'b1;
            reset_q[target]        = 1'b0;
            reset_last_run[target] = ref_in_cycle[Slot][target] + ResetRunEdges;
            reset_at               = reset_last_run[target];
            marks_at_ref           = marks[Slot][target];
            note($sformatf(
                 "reset_token: TOKEN left at %0d, REF arrived at %0d",
                 token_out_cycle[Slot][target],
                 ref_in_cycle[Slot][target]
                 ));
          end
        end
      end
    join
    if (reset_at == 0) $fatal(1, "reset_token: no REF reached instance %0d after the token", target);
    wait_links_down(target);
    // The instance was passive when it passed the token, so a mark in the
    // edges at which it still ran would come from the REF.
    if (marks[Slot][target] != marks_at_ref)
      fail($sformatf(
           "reset_token: instance %0d marked %0d granules before its reset took effect",
           target,
           marks[Slot][target] - marks_at_ref
           ));
    finish_reset(block, target, reset_at);
  endtask

  // Host abort while the spill writes of one instance are in flight
  task automatic test_abort_spill(case_block block);
    int unsigned spills_before[NumInst];
    int          target = -1;
    outcome      want;
    prepare(block);
    for (int i = 0; i < NumInst; i++) spills_before[i] = spill_writes[Slot][i];
    start_block('1);
    fork
      feed_all(block);
      begin
        while (target < 0 && irq_i == '0) begin
          @(posedge clk_i);
          for (int i = 0; i < NumInst; i++)
          if (target < 0 && spill_writes[Slot][i] != spills_before[i]) target = i;
        end
        if (target < 0) fail("abort_spill: the job completed without a spill write");
        else begin
          note($sformatf("abort_spill: instance %0d", target));
          abort_command(target, 1'b1);
        end
      end
      collect_all();
    join
    if (target >= 0) begin
      for (int i = 0; i < NumInst; i++) begin
        want = new(i == target ? StatusHostAbort : StatusRemoteAbort);
        check_record(i, current_tag[Slot], want);
      end
    end
    finish_block();
    mem_restore(Slot);
  endtask

  // Host abort of both slots in one cycle while each has spill writes in
  // flight. Both hosts sample the same flags on the same falling edge, so they
  // write CTRL together, each to an instance of its own slot that spills.
  task automatic test_abort_spill_both(case_block block);
    int     target = -1;
    int     other_target;
    outcome want;
    prepare(block);
    start_block('1);
    fork
      feed_all(block);
      begin
        while (target < 0 && irq_i == '0 && !host_finished[Other]) begin
          @(negedge clk_i);
          other_target = -1;
          for (int i = NumInst - 1; i >= 0; i--) begin
            if (spill_open[Slot][i] != 0) target = i;
            if (spill_open[Other][i] != 0) other_target = i;
          end
          if (other_target < 0) target = -1;
        end
        if (target < 0) begin
          fail("abort_spill_both: no cycle with spill writes of both slots in flight");
        end else begin
          note($sformatf("abort_spill_both: instance %0d, slot %0d spilling on instance %0d",
                         target, Other, other_target));
          abort_command(target, 1'b1);
        end
      end
      collect_all();
    join
    if (target >= 0) begin
      for (int i = 0; i < NumInst; i++) begin
        want = new(i == target ? StatusHostAbort : StatusRemoteAbort);
        check_record(i, current_tag[Slot], want);
      end
    end
    finish_block();
    mem_restore(Slot);
  endtask

  // Fault or rejection of one instance's descriptor
  task automatic test_descriptor(case_block block, string kind);
    int unsigned        target = chosen("fault_inst");
    addr_t              slot = desc_addr(target);
    logic        [63:0] saved                         [8];
    outcome             want;
    int unsigned        rule = $urandom_range(3, 0);
    for (int w = 0; w < 8; w++) saved[w] = block.desc[target][w];
    if (kind == "bad_desc") begin
      case (rule)
        0: block.desc[target][DescWordHeapPa][DescReservedBit] = 1'b1;
        1: block.desc[target][DescWordLimit] = 64'h0;
        2: block.desc[target][DescWordTams] = block.desc[target][DescWordLimit] + 16;
        default: block.desc[target][DescWordBitmap] = block.desc[target][DescWordBitmap] | 64'h20;
      endcase
    end
    note($sformatf("%s: instance %0d, rule %0d", kind, target, rule));
    prepare(block, target);
    if (kind != "bad_desc") begin
      injections[Slot][slot]    = kind == "poison_desc" ? InjectPoison : InjectSlvErr;
      injections[Slot][slot+32] = injections[Slot][slot];
    end
    start_block('1);
    fork
      feed_all(block);
      collect_all();
    join
    for (int i = 0; i < NumInst; i++) begin
      if (i == target) begin
        want = new(kind == "bad_desc" ? StatusBadDesc : StatusDescFault);
        want.faults.push_back(64'(slot));
        want.counts = 1'b1;
      end else begin
        want = new(StatusRemoteAbort);
      end
      check_record(i, current_tag[Slot], want);
    end
    for (int w = 0; w < 8; w++) block.desc[target][w] = saved[w];
    finish_block();
    mem_restore(Slot);
  endtask

  // Fault on one heap read
  task automatic test_heap_fault(case_block block, inject_e kind);
    outcome want;
    heap_fault_kind[Slot] = kind;
    heap_fault_skip[Slot] = $urandom_range(12, 0);
    heap_fault_inst[Slot] = -1;
    prepare(block);
    start_block('1);
    fork
      feed_all(block);
      collect_all();
    join
    if (heap_fault_inst[Slot] < 0) begin
      fail("heap fault: no heap read was faulted");
    end else begin
      for (int i = 0; i < NumInst; i++) begin
        if (i == heap_fault_inst[Slot]) begin
          want = new(kind == InjectPoison ? StatusPoison : StatusAxiError);
          for (int b = 0; b < heap_fault_beats[Slot]; b++)
          want.faults.push_back(64'(heap_fault_addr[Slot] + addr_t'(32 * b)));
        end else begin
          want = new(StatusRemoteAbort);
        end
        check_record(i, current_tag[Slot], want);
      end
    end
    finish_block();
    mem_restore(Slot);
  endtask

  // A register access and doorbells in the first cycle after a reset ends
  task automatic test_reset_first_cycle(case_block block);
    int unsigned               target = chosen("reset_inst");
    logic        [NumInst-1:0] others = ~(NumInst'(1) << target);
    logic        [       31:0] id;
    outcome                    want;
    note($sformatf("reset_first_cycle: instance %0d", target));
    prepare(block);
    hold_reset(target);
    wait_cycles($urandom_range(12, 3));
    release_reset(target);
    block_active[Slot] = 1'b1;
    block_start[Slot]  = cycle;
    fork
      reg_read(target, RegId, id, 1'b1);
      reg_write(target, RegJobCons, seq[target], 1'b1);
      if (others[0]) doorbell(0, 1'b1);
      if (others[1]) doorbell(1, 1'b1);
      if (others[2]) doorbell(2, 1'b1);
      if (others[3]) doorbell(3, 1'b1);
    join
    if (id != BlockId) fail($sformatf("instance %0d: ID %08h in the first access", target, id));
    configure(target, 1'b0);
    prepare_satb(target, 1'b1);
    doorbell(target);
    doorbell_cycle[Slot] = cycle;
    fork
      feed_all(block);
      collect_all();
    join
    for (int i = 0; i < NumInst; i++) begin
      want = case_outcome(block, i);
      check_record(i, current_tag[Slot], want);
    end
    foreach (block.checks[k]) void'(mem_compare(Slot, check_path(block.checks[k])));
    finish_block();
  endtask

  // --------------------------------------------------------------------------
  // Write faults and aborts after DONE
  // --------------------------------------------------------------------------

  // Instance 0 declares termination, the others see DONE on their ingress link.
  function automatic longint unsigned done_at(int unsigned inst);
    return inst == 0 ? done_cycle[Slot][0] : done_msg_cycle[Slot][inst];
  endfunction

  // OK when DONE came ahead of the job's ABORT, REMOTE_ABORT when it came behind.
  // Instance 0 gets a few cycles of slack, because its DONE is seen at the output.
  function automatic outcome late_outcome(case_block block, int unsigned inst);
    outcome          want = case_outcome(block, inst);
    longint unsigned done = done_at(inst);
    longint unsigned abort = abort_msg_cycle[Slot][inst];
    int unsigned     slack = inst == 0 ? RaceCycles : 0;
    if (abort == 0 || (done != 0 && done + slack < abort)) return want;
    if (done == 0 || abort + slack < done) begin
      want = new(StatusRemoteAbort);
      return want;
    end
    want.statuses.push_back(StatusRemoteAbort);
    want.counts = 1'b0;
    return want;
  endfunction

  // Every bit owned by one instance is left out of the memory check.
  function automatic void skip_instance(case_block block, int unsigned inst);
    logic  [63:0] limit = {23'h0, block.desc[inst][DescWordLimit][40:0]};
    addr_t        bitmap = block.desc[inst][DescWordBitmap][47:0];
    addr_t        live = block.desc[inst][DescWordLive][47:0];
    logic  [63:0] words = round_up(limit, 8192) / 1024;
    logic  [63:0] regions = round_up(limit, 1 << 20) >> 20;
    addr_t        word_addr;
    for (logic [63:0] k = 0; k < words; k++) begin
      if (((k << 10) >> 20) % NumInst == inst) compare_skip[Slot][bitmap+addr_t'(8*k)] = '1;
    end
    for (logic [63:0] r = inst; r < regions; r += NumInst) begin
      word_addr = live + addr_t'(8 * (r / 2));
      if (!compare_skip[Slot].exists(word_addr)) compare_skip[Slot][word_addr] = '0;
      compare_skip[Slot][word_addr] |= 64'hFFFF_FFFF << (32 * (r % 2));
    end
  endfunction

  // Memory of the instances that completed OK
  task automatic compare_ok(case_block block);
    int unsigned ok = 0;
    for (int i = 0; i < NumInst; i++) begin
      if (records[i].status == StatusOk) ok++;
      else skip_instance(block, i);
    end
    if (ok != 0) foreach (block.checks[k]) void'(mem_compare(Slot, check_path(block.checks[k])));
    compare_skip[Slot].delete();
  endtask

  function automatic void arm_write_fault(mem_range_e rng, write_phase_e phase, int unsigned count,
                                          int inst = -1);
    int unsigned skip_max = phase == PhaseMark ? 6 : 3;
    if (phase == PhaseMark) void'($value$plusargs("wfault_skip=%d", skip_max));
    write_fault_kind[Slot]    = $urandom_range(1, 0) ? InjectSlvErr : InjectDecErr;
    write_fault_range[Slot]   = rng;
    write_fault_phase[Slot]   = phase;
    write_fault_skip[Slot]    = $urandom_range(skip_max, 0);
    write_fault_count[Slot]   = count;
    write_fault_inst[Slot]    = inst;
    write_fault_b_cycle[Slot] = 0;
    write_fault_addr[Slot].delete();
    compare_skip[Slot].delete();
  endfunction

  function automatic void disarm_write_fault();
    write_fault_kind[Slot]  = InjectNone;
    write_fault_count[Slot] = 0;
    compare_skip[Slot].delete();
  endfunction

  // SLVERR or DECERR on a bitmap, live-byte or spill write during the mark, or on
  // a bitmap or live-byte write of the flush after DONE
  task automatic test_write_fault(case_block block, mem_range_e rng, write_phase_e phase);
    outcome          want;
    int              target;
    longint unsigned done;
    arm_write_fault(rng, phase, phase == PhaseDone ? 2 : 1);
    // The flush of an instance writes its partial list beats, then its header
    // block, so the first two writes of its area after DONE are faulted.
    if (rng == RngDisc && phase == PhaseDone) begin
      write_fault_skip[Slot] = 0;
      write_fault_inst[Slot] = int'(chosen("fault_inst"));
    end
    prepare(block);
    clear_requests();
    start_block('1);
    fork
      feed_all(block);
      collect_all();
    join
    target = write_fault_inst[Slot];
    if (write_fault_addr[Slot].size() == 0) begin
      fail($sformatf("write fault: no %s write was faulted", rng.name()));
    end else begin
      done = done_at(target);
      note($sformatf(
           "write fault: instance %0d, first at %012h, response at %0d, DONE at %0d",
           target,
           write_fault_addr[Slot][0],
           write_fault_b_cycle[Slot],
           done
           ));
      for (int i = 0; i < NumInst; i++) begin
        if (i == target && done != 0 && done + RaceCycles < write_fault_b_cycle[Slot]) begin
          // the mark was complete, so the counts are the case's
          want          = case_outcome(block, i);
          want.statuses = '{StatusAxiError};
          want.faults   = '{64'(write_fault_addr[Slot][0])};
        end else if (i == target) begin
          want = new(StatusAxiError);
          want.faults.push_back(64'(write_fault_addr[Slot][0]));
        end else begin
          want = phase == PhaseDone ? case_outcome(block, i) : late_outcome(block, i);
        end
        check_record(i, current_tag[Slot], want);
      end
      if (phase == PhaseMark) check_write_fault_abort(target, done);
      if (phase == PhaseDone) begin
        for (int i = 0; i < NumInst; i++)
        if (abort_msg_cycle[Slot][i] != 0) fail($sformatf("ABORT reached instance %0d after DONE", i));
        // the target's other flush writes must have landed
        foreach (block.checks[k]) void'(mem_compare(Slot, check_path(block.checks[k])));
      end else begin
        compare_ok(block);
      end
    end
    disarm_write_fault();
    finish_block();
    mem_restore(Slot);
  endtask

  // A write that fails before DONE reached its instance aborts the job, and
  // the ABORT goes round every instance. One that fails after DONE sends none.
  function automatic void check_write_fault_abort(int unsigned target, longint unsigned done);
    bit early = done == 0 || write_fault_b_cycle[Slot] + RaceCycles < done;
    bit late = done != 0 && done + RaceCycles < write_fault_b_cycle[Slot];
    for (int i = 0; i < NumInst; i++) begin
      if (early && i != target && abort_msg_cycle[Slot][i] == 0)
        fail($sformatf("ABORT from instance %0d did not reach instance %0d", target, i));
      if (late && abort_msg_cycle[Slot][i] != 0)
        fail($sformatf("ABORT reached instance %0d after a write fault past DONE", i));
      if (records[i].status != StatusOk && (early || i != target))
        check_abort_stop(i, abort_start(i, i == target ? write_fault_b_cycle[Slot] : 0));
    end
  endfunction

  // The completion record's own write fails on one instance.
  task automatic collect_failed_record(case_block block, int unsigned inst, addr_t record);
    while (!irq_i[inst]) @(posedge clk_i);
    completed[inst] = 1'b1;
    if (cpl_writes[Slot][inst] == cpl_base[inst])
      fail($sformatf("instance %0d: interrupt before the completion record's response", inst));
    if (write_fault_addr[Slot].size() == 0 || write_fault_addr[Slot][0] != record)
      fail($sformatf("instance %0d: the record write at %012h was not faulted", inst, record));
    reg_expect(inst, RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS");
    reg_expect(inst, RegCplProd, '1, cpl_cons[inst] + 1, "CPL_PROD");
    reg_expect(inst, RegJobCons, '1, seq[inst] + 1, "JOB_CONS");
    reg_expect(inst, RegStatus, 32'h0000_FF01, {16'h0, current_tag[Slot], 8'h0}, "STATUS");
    reg_expect(inst, RegLastStatus, 32'h1FF, {24'h0, StatusAxiError}, "LAST_STATUS");
    reg_expect(inst, RegFaultLo, '1, record[31:0], "FAULT_LO");
    reg_expect(inst, RegFaultHi, '1, {16'h0, record[47:32]}, "FAULT_HI");
    reg_expect(inst, RegCntObjects, '1, block.objects[inst], "CNT_OBJECTS");
    reg_expect(inst, RegCntBytesLo, '1, block.bytes[inst][31:0], "CNT_BYTES_LO");
    reg_expect(inst, RegCntBytesHi, '1, block.bytes[inst][63:32], "CNT_BYTES_HI");
    reg_write(inst, RegIrqStatus, 32'h1);
    wait_cycles(2);
    if (irq_i[inst]) fail($sformatf("instance %0d: interrupt still high after W1C", inst));
    cpl_cons[inst] = cpl_cons[inst] + 1;
    reg_write(inst, RegCplCons, cpl_cons[inst]);
    seq[inst] = seq[inst] + 1;
  endtask

  task automatic test_record_fault(case_block block);
    int unsigned               target = chosen("fault_inst");
    logic        [NumInst-1:0] others = ~(NumInst'(1) << target);
    addr_t                     record = cpl_slot(Slot, target, cpl_cons[target]);
    note($sformatf("record fault: instance %0d, record %012h", target, record));
    arm_write_fault(RngCplRing, PhaseAny, 1, target);
    write_fault_skip[Slot] = 0;
    prepare(block);
    start_block('1);
    fork
      feed_all(block);
      collect_all(others);
      collect_failed_record(block, target, record);
    join
    for (int i = 0; i < NumInst; i++) begin
      if (others[i]) check_record(i, current_tag[Slot], case_outcome(block, i));
      if (abort_msg_cycle[Slot][i] != 0) fail($sformatf("ABORT reached instance %0d", i));
    end
    foreach (block.checks[k]) void'(mem_compare(Slot, check_path(block.checks[k])));
    disarm_write_fault();
    finish_block();
    mem_restore(Slot);
  endtask

  // CTRL abort once DONE has reached the instance: ignored, and no ABORT is sent
  task automatic test_abort_after_done(case_block block);
    int unsigned target = chosen("fault_inst");
    note($sformatf("abort_after_done: instance %0d", target));
    prepare(block);
    start_block('1);
    fork
      feed_all(block);
      begin
        while (done_cycle[Slot][target] == 0 && !irq_i[target]) @(posedge clk_i);
        if (done_cycle[Slot][target] == 0) fail("abort_after_done: no DONE seen before the interrupt");
        wait_cycles($urandom_range(6, 0));
        abort_command(target, 1'b1);
      end
      collect_all();
    join
    for (int i = 0; i < NumInst; i++) begin
      check_record(i, current_tag[Slot], case_outcome(block, i));
      if (abort_msg_cycle[Slot][i] != 0) fail($sformatf("ABORT reached instance %0d after DONE", i));
    end
    foreach (block.checks[k]) void'(mem_compare(Slot, check_path(block.checks[k])));
    finish_block();
    mem_restore(Slot);
  endtask

  // CTRL abort on the last instance on DONE's path as instance 0 declares
  // termination, so its ABORT reaches instances that already hold DONE
  task automatic test_abort_msg_after_done(case_block block);
    int unsigned     target = NumInst - 1;
    longint unsigned write_start = 0;
    longint unsigned write_end = 0;
    longint unsigned done;
    bit              sent;
    bit              reached = 1'b0;
    outcome          want;
    prepare(block);
    start_block('1);
    fork
      feed_all(block);
      begin
        while (done_cycle[Slot][0] == 0 && irq_i == '0) @(posedge clk_i);
        write_start = cycle;
        abort_command(target, 1'b1);
        write_end = cycle;
      end
      collect_all();
    join
    sent = abort_msg_cycle[Slot][(target+1)%NumInst] != 0;
    done = done_at(target);
    note($sformatf(
         "abort_msg_after_done: CTRL %0d to %0d, DONE at %0d, ABORT sent %0d",
         write_start,
         write_end,
         done,
         sent
         ));
    if (sent && done != 0 && done < write_start)
      fail($sformatf("instance %0d: aborted by CTRL after DONE", target));
    if (!sent && (done == 0 || done > write_end + RaceCycles))
      fail($sformatf("instance %0d: CTRL abort before DONE sent no ABORT", target));
    if (sent) want = new(StatusHostAbort);
    else want = case_outcome(block, target);
    check_record(target, current_tag[Slot], want);
    for (int i = 0; i < NumInst; i++) begin
      if (i == target) continue;
      if (sent && abort_msg_cycle[Slot][i] == 0)
        fail($sformatf("ABORT not forwarded to instance %0d", i));
      if (abort_msg_cycle[Slot][i] != 0 && done_at(i) != 0 && done_at(i) < abort_msg_cycle[Slot][i])
        reached = 1'b1;
      check_record(i, current_tag[Slot], late_outcome(block, i));
    end
    if (!reached) fail("abort_msg_after_done: no ABORT arrived after DONE");
    compare_ok(block);
    finish_block();
    mem_restore(Slot);
  endtask

  // One instance reset between two jobs. Before the doorbells of the second job
  // the host writes JOB_CONS and then JOB_PROD to its sequence index, and the
  // instance must fetch that slot and no other.
  task automatic test_reset_indices(case_block first_block, case_block next_block);
    int unsigned target = chosen("reset_inst");
    outcome      want;
    addr_t       slot;
    run_block(first_block);
    note($sformatf("reset_indices: instance %0d", target));
    hold_reset(target);
    wait_cycles($urandom_range(20, 4));
    release_reset(target);
    wait_cycles(4);
    seq[target] = seq[(target+1)%NumInst];
    ring_ranges(Slot, target);
    configure(target, 1'b0);
    wait_cycles(64);
    check_links(1'b1);

    note($sformatf("job block from case line %0d, tag %02h", next_block.line_number, seq[0][7:0]));
    prepare(next_block);
    slot = desc_addr(target);
    job_read_addrs[Slot][target].delete();
    reg_write(target, RegJobCons, seq[target]);
    reg_write(target, RegJobProd, seq[target]);
    reg_expect(target, RegJobProd, '1, seq[target], "JOB_PROD");
    start_block('1);
    fork
      feed_all(next_block);
      collect_all();
    join
    if (job_read_addrs[Slot][target].size() == 0)
      fail($sformatf("instance %0d: no descriptor read", target));
    foreach (job_read_addrs[Slot][target][k])
      if (job_read_addrs[Slot][target][k][47:6] != slot[47:6])
        fail($sformatf(
             "instance %0d: job ring read %012h, expected slot %012h",
             target,
             job_read_addrs[Slot][target][k],
             slot
             ));
    for (int i = 0; i < NumInst; i++) begin
      want = case_outcome(next_block, i);
      check_record(i, current_tag[Slot], want);
    end
    foreach (next_block.checks[k]) void'(mem_compare(Slot, check_path(next_block.checks[k])));
    finish_block();
  endtask

  // --------------------------------------------------------------------------
  // CTRL abort timed against each phase of a job
  // --------------------------------------------------------------------------

  localparam int unsigned QuietCycles = 300;

  // Writes CTRL at once and returns the cycle in which both channels were taken.
  task automatic abort_now(int unsigned inst, output longint unsigned accepted);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    fork
      abort_command(inst, 1'b1);
      while (!(aw_done && w_done)) begin
        @(posedge clk_i);
        if (port[inst].awvalid && port[inst].awready && port[inst].awaddr == {Page, RegCtrl})
          aw_done = 1'b1;
        if (port[inst].wvalid && port[inst].wready && port[inst].wdata == 32'h1 &&
            port[inst].awaddr == {Page, RegCtrl})
          w_done = 1'b1;
      end
    join
    accepted = cycle;
  endtask

  function automatic bit flush_quiet(int unsigned inst);
    return cycle - done_at(inst) >= QuietCycles && cycle - last_response[Slot][inst] >= QuietCycles &&
        reads_open[Slot][inst] == 0;
  endfunction

  // Waits for the event that starts a phase, as the host sees it at the ports.
  task automatic wait_phase(string phase, int unsigned inst, int unsigned step);
    case (phase)
      "fetch_data": while (desc_ar_cycle[Slot][inst] == 0 && !irq_i[inst]) @(posedge clk_i);
      "check":      while (desc_data_cycle[Slot][inst] == 0 && !irq_i[inst]) @(posedge clk_i);
      "flush":      while (done_at(inst) == 0 && !irq_i[inst]) @(posedge clk_i);
      "record": begin
        if (step % 2 == 0) begin
          // The record is held by the full completion ring, so the instance
          // waits in its record phase once the flush has gone quiet.
          while (done_at(inst) == 0 && !irq_i[inst]) @(posedge clk_i);
          while (!irq_i[inst] && !flush_quiet(inst)) @(posedge clk_i);
        end else begin
          while (cpl_aw_cycle[Slot][inst] == 0 && !irq_i[inst]) @(posedge clk_i);
        end
      end
      default:      ;
    endcase
  endtask

  // Delay after the phase event, so that the runs of one row walk through it.
  function automatic int unsigned phase_offset(string phase, int unsigned step);
    case (phase)
      "fetch":      return step % 3;
      "fetch_data": return 4 * step;
      "check":      return step;
      "flush":      return 3 * step;
      default:      return (step / 2) % 3;
    endcase
  endfunction

  task automatic abort_in_phase(case_block block, string phase, int unsigned step);
    int unsigned     target = step % NumInst;
    int unsigned     offset = phase_offset(phase, step);
    bit              held = phase == "record" && step % 2 == 0;
    longint unsigned accepted = 0;
    longint unsigned done;
    outcome          want;
    bit              all_ok = 1'b1;
    bit              rung = 1'b0;
    string           where;

    note($sformatf(
         "abort_%s: instance %0d, offset %0d%s", phase, target, offset, held ? ", ring full" : ""));
    prepare(block);
    for (int i = 0; i < NumInst; i++) begin
      desc_ar_cycle[Slot][i]   = 0;
      desc_data_cycle[Slot][i] = 0;
      run_read_cycle[Slot][i]  = 0;
    end
    mem_save(Slot);
    if (held) reg_write(target, RegCplCons, cpl_cons[target] - (32'd1 << CplRingLog2));
    for (int i = 0; i < NumInst; i++) mark_times[Slot][i].delete();

    block_active[Slot] = 1'b1;
    block_start[Slot]  = cycle;
    fork
      begin
        doorbell(target, phase == "fetch");
        rung = 1'b1;
        wait_phase(phase, target, step);
        wait_cycles(offset);
        if (!irq_i[target]) abort_now(target, accepted);
        if (held) begin
          wait_cycles(8 * offset);
          reg_write(target, RegCplCons, cpl_cons[target]);
        end
      end
      begin
        fork
          if (target != 0) doorbell(0);
          if (target != 1) doorbell(1);
          if (target != 2) doorbell(2);
          if (target != 3) doorbell(3);
        join
        wait (rung);
        doorbell_cycle[Slot] = cycle;
        fork
          feed_all(block);
          collect_all();
        join
      end
    join

    // the phase in which CTRL was taken, as far as the ports show it
    done = done_at(target);
    if (accepted == 0) where = "after the completion";
    else if (desc_ar_cycle[Slot][target] == 0 || accepted < desc_ar_cycle[Slot][target])
      where = "before the descriptor read";
    else if (desc_data_cycle[Slot][target] == 0 || accepted <= desc_data_cycle[Slot][target])
      where = "during the descriptor read";
    else if (run_read_cycle[Slot][target] == 0 || accepted < run_read_cycle[Slot][target])
      where = "before the first read of the job";
    else if (done == 0 || accepted <= done) where = "while marking";
    else if (cpl_aw_cycle[Slot][target] == 0 || accepted < cpl_aw_cycle[Slot][target])
      where = "after DONE, before the record";
    else where = "after the record write";
    note($sformatf(
         "abort_%s: CTRL taken at %0d %s (descriptor %0d, data %0d, first read %0d, DONE %0d, record %0d)",
         phase,
         accepted,
         where,
         desc_ar_cycle[Slot][target],
         desc_data_cycle[Slot][target],
         run_read_cycle[Slot][target],
         done,
         cpl_aw_cycle[Slot][target]
         ));
    if (accepted == 0 && phase != "record")
      fail($sformatf("abort_%s: the job completed before the CTRL write", phase));

    // A CTRL abort after DONE is ignored. Before it the job ends with
    // HOST_ABORT, except that one taken before the descriptor read may find
    // no job yet.
    want = case_outcome(block, target);
    if (accepted == 0 || (done != 0 && done + RaceCycles < accepted)) begin
      for (int i = 0; i < NumInst; i++)
      if (abort_msg_cycle[Slot][i] != 0) fail($sformatf("ABORT reached instance %0d after DONE", i));
    end else if ((done != 0 && accepted <= done + RaceCycles) ||
                 desc_ar_cycle[Slot][target] == 0 || accepted < desc_ar_cycle[Slot][target]) begin
      if (records[target].status != StatusOk) want = new(StatusHostAbort);
    end else begin
      want = new(StatusHostAbort);
    end
    check_record(target, current_tag[Slot], want);
    for (int i = 0; i < NumInst; i++) begin
      if (records[i].status != StatusOk) all_ok = 1'b0;
      if (i == target) continue;
      if (records[target].status == StatusOk) check_record(i, current_tag[Slot], case_outcome(block, i));
      else check_record(i, current_tag[Slot], late_outcome(block, i));
    end
    if (records[target].status == StatusHostAbort && abort_msg_cycle[Slot][(target+1)%NumInst] == 0)
      fail($sformatf("instance %0d: HOST_ABORT without an ABORT message", target));
    compare_ok(block);
    finish_block();
    if (!all_ok) mem_restore(Slot);
  endtask

  // Every even block gets the abort, and every odd one runs as the case expects.
  task automatic test_abort_phase(string phase);
    for (int b = 0; b < cases.blocks.size(); b++) begin
      if (b % 2 == 0) abort_in_phase(cases.blocks[b], phase, b / 2);
      else run_block(cases.blocks[b]);
    end
  endtask

  // --------------------------------------------------------------------------
  // A SATB entry handed over after the close
  // --------------------------------------------------------------------------

  localparam int LateQuietCycles = 64;

  // The ring is closed once SATB_CONS has caught up and every instance has
  // been idle for a while, so that termination follows the close. The last
  // buffer is then handed over again, and its references are marked anyway,
  // so the case's outcome holds whether the late entry is read or not.
  task automatic late_satb(case_block block, int unsigned inst, int unsigned delay);
    int unsigned     last = block.satb_addr[inst].size() - 1;
    longint unsigned closed;
    feed_satb(block, inst);
    while (satb_cons[inst] != satb_prod[inst] && !completed[inst]) begin
      reg_read(inst, RegSatbCons, satb_cons[inst], 1'b1);
    end
    for (int quiet = 0; quiet < LateQuietCycles && !completed[inst]; quiet++) begin
      @(posedge clk_i);
      if (!(work_idle[Slot][0] && work_idle[Slot][1] && work_idle[Slot][2] && work_idle[Slot][3]))
        quiet = -1;
    end
    reg_write(inst, RegSatbCtrl, 32'h1, 1'b1);
    satb_closed[Slot][inst] = 1'b1;
    closed = cycle;
    wait_cycles(delay);
    if (completed[inst]) fail("satb_after_close: the job completed before the late entry");
    hand_over(inst, block.satb_addr[inst][last], block.satb_count[inst][last]);
    note($sformatf("satb_after_close: instance %0d closed at %0d, entry %0d handed over at %0d",
                   inst, closed, satb_prod[inst] - 1, cycle));
  endtask

  task automatic test_satb_after_close(case_block block);
    int unsigned target = chosen("fault_inst");
    int unsigned delay;
    if (!$value$plusargs("late_cycles=%d", delay)) delay = 0;
    if (block.satb_addr[target].size() == 0)
      fail($sformatf("satb_after_close: instance %0d has no SATB buffer", target));
    note($sformatf("satb_after_close: instance %0d, %0d cycles after the close", target, delay));
    prepare(block);
    start_block('1);
    fork
      if (target == 0) late_satb(block, 0, delay);
      else host_instance(block, 0);
      if (target == 1) late_satb(block, 1, delay);
      else host_instance(block, 1);
      if (target == 2) late_satb(block, 2, delay);
      else host_instance(block, 2);
      if (target == 3) late_satb(block, 3, delay);
      else host_instance(block, 3);
      collect_all();
    join
    for (int i = 0; i < NumInst; i++) check_record(i, current_tag[Slot], case_outcome(block, i));
    foreach (block.checks[k]) void'(mem_compare(Slot, check_path(block.checks[k])));
    finish_block();
  endtask

  // --------------------------------------------------------------------------
  // CTRL abort around the cycle of DONE
  // --------------------------------------------------------------------------

  localparam int AbortDoneFirst = -6;
  localparam int AbortDoneLast = 10;

  // One run of the block with every doorbell and close written at once, so
  // that under fixed timing each run repeats the last. The CTRL write starts
  // at the given cycle after the doorbells, or never when it is zero.
  task automatic run_timed(case_block block, int unsigned target, longint unsigned abort_at,
                           output longint unsigned accepted);
    if (block.satb_addr[0].size() + block.satb_addr[1].size() + block.satb_addr[2].size() +
        block.satb_addr[3].size() != 0 || block.mut_ops[target].size() != 0)
      fail("abort_done: a case without SATB buffers or mutator is needed");
    accepted = 0;
    prepare(block);
    for (int i = 0; i < NumInst; i++) mark_times[Slot][i].delete();
    start_block('1, 1'b1);
    fork
      for (int i = 0; i < NumInst; i++) begin
        fork
          automatic int unsigned inst = i;
          begin
            reg_write(inst, RegSatbCtrl, 32'h1, 1'b1);
            satb_closed[Slot][inst] = 1'b1;
          end
        join_none
      end
      if (abort_at != 0) begin
        while (cycle < doorbell_cycle[Slot] + abort_at && !irq_i[target]) @(posedge clk_i);
        if (!irq_i[target]) abort_now(target, accepted);
      end
      collect_all();
    join
    wait fork;
  endtask

  task automatic test_abort_done(case_block block);
    int unsigned     target = chosen("abort_inst");
    longint unsigned accepted;
    longint unsigned after;
    longint          lag = 1;
    longint unsigned done;
    longint          offset;
    outcome          want;
    bit              all_ok;
    if (target == 0) fail("abort_done: instance 0 declares termination, give 1, 2 or 3");

    run_timed(block, target, 0, accepted);
    for (int i = 0; i < NumInst; i++) check_record(i, current_tag[Slot], case_outcome(block, i));
    foreach (block.checks[k]) void'(mem_compare(Slot, check_path(block.checks[k])));
    if (done_at(target) == 0) fail("abort_done: no DONE seen at the instance");
    after = done_at(target) - doorbell_cycle[Slot];
    note($sformatf("abort_done: instance %0d took DONE %0d cycles after the doorbells", target,
                   after));
    finish_block();

    for (int step = AbortDoneFirst; step <= AbortDoneLast; step++) begin
      run_timed(block, target, longint'(after) + step - lag, accepted);
      done   = done_at(target);
      offset = longint'(accepted) - longint'(done);
      if (accepted != 0 && done != 0) lag += offset - longint'(step);
      note($sformatf("abort_done: step %0d, CTRL taken at %0d, DONE at %0d (offset %0d), status %02h",
                     step, accepted, done, offset, records[target].status));
      if (accepted == 0) fail("abort_done: the job completed before the CTRL write");

      // Within the race either status may win. Well before DONE the CTRL
      // abort decides, and well after it the abort is ignored.
      all_ok = 1'b1;
      want   = case_outcome(block, target);
      if (done != 0 && done + RaceCycles < accepted) begin
        for (int i = 0; i < NumInst; i++)
        if (abort_msg_cycle[Slot][i] != 0) fail($sformatf("ABORT reached instance %0d after DONE", i));
      end else if (done == 0 || accepted + RaceCycles < done || records[target].status != StatusOk) begin
        want = new(StatusHostAbort);
      end
      check_record(target, current_tag[Slot], want);
      for (int i = 0; i < NumInst; i++) begin
        if (records[i].status != StatusOk) all_ok = 1'b0;
        if (i == target) continue;
        if (records[target].status == StatusOk) check_record(i, current_tag[Slot], case_outcome(block, i));
        else check_record(i, current_tag[Slot], late_outcome(block, i));
      end
      if (records[target].status == StatusHostAbort) check_abort_reached(target, "abort_done");
      compare_ok(block);
      finish_block();
      if (!all_ok) mem_restore(Slot);
    end
  endtask

  // --------------------------------------------------------------------------
  // Read faults on one range
  // --------------------------------------------------------------------------

  // Requests already on their way when the abort arrives may still show.
  localparam int unsigned StopCycles = 16;

  // Reads of the range passed over before the faulted one, at most
  function automatic int unsigned read_fault_skips(mem_range_e rng);
    case (rng)
      RngRoot, RngSatbRing: return 3;
      RngBitmap, RngLive:   return 60;
      default:              return 40;
    endcase
  endfunction

  // The earliest of the instance's own fault, CTRL and the ABORT it sends on.
  // An ABORT can wait in the ingress buffer behind REFs for other instances,
  // so its arrival does not yet mean that the instance has taken it.
  function automatic longint unsigned abort_start(int unsigned inst, longint unsigned cause);
    longint unsigned start = cause;
    longint unsigned sent = abort_msg_cycle[Slot][(inst+1)%NumInst];
    if (sent != 0 && (start == 0 || sent < start)) start = sent;
    if (host_abort_cycle[Slot][inst] != 0 && (start == 0 || host_abort_cycle[Slot][inst] < start))
      start = host_abort_cycle[Slot][inst];
    return start;
  endfunction

  // No new read or write but the record once the abort has reached the instance
  function automatic void check_abort_stop(int unsigned inst, longint unsigned start);
    if (start == 0) return;
    note($sformatf(
         "instance %0d: abort at %0d, last request at %0d", inst, start, request_cycle[Slot][inst]));
    if (request_cycle[Slot][inst] <= start + StopCycles) return;
    fail($sformatf(
         "instance %0d: request issued at cycle %0d, %0d cycles after the abort at %0d",
         inst,
         request_cycle[Slot][inst],
         request_cycle[Slot][inst] - start,
         start
         ));
  endfunction

  function automatic void clear_requests();
    for (int i = 0; i < NumInst; i++) request_cycle[Slot][i] = 0;
  endfunction

  function automatic void disarm_read_fault();
    read_fault_kind[Slot] = InjectNone;
    read_fault_inst[Slot] = -1;
  endfunction

  // SLVERR or DECERR (rfault) or poison (rpoison) on one read of a range, on
  // whichever instance reaches it
  task automatic test_read_fault(case_block block, mem_range_e rng, bit poison);
    outcome      want;
    int          target;
    int unsigned skip_max = read_fault_skips(rng);
    void'($value$plusargs("fault_skip=%d", skip_max));
    read_fault_kind[Slot]  = poison ? InjectPoison : $urandom_range(1, 0) ? InjectSlvErr : InjectDecErr;
    read_fault_range[Slot] = rng;
    read_fault_skip[Slot]  = $urandom_range(skip_max, 0);
    read_fault_inst[Slot]  = -1;
    read_fault_cycle[Slot] = 0;
    read_fault_beat_addr[Slot].delete();
    prepare(block);
    clear_requests();
    start_block('1);
    fork
      feed_all(block);
      collect_all();
    join
    target = read_fault_inst[Slot];
    if (target < 0) begin
      fail($sformatf("read fault: no %s read was faulted", rng.name()));
    end else begin
      note($sformatf(
           "read fault: instance %0d, read %012h, first faulted beat taken at %0d",
           target,
           read_fault_addr[Slot],
           read_fault_cycle[Slot]
           ));
      if (read_fault_cycle[Slot] == 0) fail("read fault: the faulted beat was never delivered");
      for (int i = 0; i < NumInst; i++) begin
        if (i == target) begin
          want = new(poison ? StatusPoison : StatusAxiError);
          want.faults.push_back(64'(read_fault_addr[Slot]));
          foreach (read_fault_beat_addr[Slot][k]) want.faults.push_back(64'(read_fault_beat_addr[Slot][k]));
        end else begin
          want = new(StatusRemoteAbort);
          if (abort_msg_cycle[Slot][i] == 0)
            fail($sformatf("ABORT from instance %0d did not reach instance %0d", target, i));
        end
        check_record(i, current_tag[Slot], want);
        check_abort_stop(i, abort_start(i, i == target ? read_fault_cycle[Slot] : 0));
      end
    end
    disarm_read_fault();
    finish_block();
    mem_restore(Slot);
  endtask

  // --------------------------------------------------------------------------
  // Short resets of one instance between jobs
  // --------------------------------------------------------------------------

  localparam int unsigned LinkFallCycles = 32;

  // The pulse starts an eighth of a period after a falling edge. A width of
  // zero ends it an eighth later, before any rising edge, and a width of N
  // holds it for N periods, so exactly N rising edges see it.
  task automatic reset_pulse(int unsigned inst, int unsigned width);
    realtime period;
    realtime fell;
    if (Slot != 0) $fatal(1, "only host 0 drives the instance resets");
    measure_period(period);
    @(negedge clk_i);
    #(period / 8);
    in_reset[inst] = 1'b1;
    reset_q[inst]  = 1'b0;
    fell           = $realtime;
    if (width == 0) #(period / 8);
    else #(period * width);
    reset_q[inst]  = 1'b1;
    in_reset[inst] = 1'b0;
    note($sformatf("instance %0d: reset low from time %0.0f to %0.0f, clock period %0.0f", inst,
                   fell, $realtime, period));
    reset_taken(inst);
  endtask

  // Each link of the instance must go down at one end or the other.
  task automatic wait_links_fall(int unsigned target, longint unsigned since);
    int unsigned upstream = (target + NumInst - 1) % NumInst;
    int unsigned waited = 0;
    bit          egress_fell = 1'b0;
    bit          ingress_fell = 1'b0;
    while (!(egress_fell && ingress_fell) && waited < LinkFallCycles) begin
      @(posedge clk_i);
      egress_fell  = sender_down_cycle[target] >= since || receiver_down_cycle[target] >= since;
      ingress_fell = sender_down_cycle[upstream] >= since || receiver_down_cycle[upstream] >= since;
      waited++;
    end
    if (!egress_fell)
      fail($sformatf("instance %0d: egress link not down within %0d cycles of its reset", target,
                     LinkFallCycles));
    if (!ingress_fell)
      fail($sformatf("instance %0d: ingress link not down within %0d cycles of its reset",
                     target, LinkFallCycles));
  endtask

  localparam int unsigned PulseAccessLimit = 32;
  localparam int unsigned PulseReads = 4;
  localparam int unsigned PulseWrites = 2;

  // The access of each direction that reset_pulse_access is waiting on, and
  // the cycle it started at. A transfer taken just before the internal reset
  // is asserted is never answered, and the driver would wait for it with
  // rst_ni high, so the bound below ends the run instead.
  string           pulse_access_name [2] = '{"", ""};
  longint unsigned pulse_access_start[2];
  longint unsigned pulse_rise_cycle;

  always @(posedge clk_i) begin : p_pulse_access_bound
    for (int d = 0; d < 2; d++)
    if (pulse_access_name[d] != "" && cycle - pulse_access_start[d] > PulseAccessLimit)
      $fatal(1, "reset_pulse_access: %s never answered, started at edge %0d after rst_ni rose and waiting for %0d cycles",
             pulse_access_name[d], pulse_access_start[d] - pulse_rise_cycle + 1, PulseAccessLimit);
  end

  // At the first rising edge after a short reset pulse, as an interconnect
  // that left reset with rst_ni would, the host starts a write of SOFT_CLOCK_LO
  // and a read of ID, with a write of SOFT_CLOCK_HI and a read of INSTANCE in
  // the management page right behind them. Once both writes are answered, both
  // soft clock words are read back. Every access must be answered OKAY with
  // the right data within PulseAccessLimit cycles.
  task automatic access_after_pulse(int unsigned inst);
    logic [ 1:0] write_page [PulseWrites];
    logic [11:0] write_addr [PulseWrites];
    logic [31:0] write_data [PulseWrites];
    string       write_name [PulseWrites];
    logic [ 1:0] read_page  [PulseReads];
    logic [11:0] read_addr  [PulseReads];
    logic [31:0] read_expect[PulseReads];
    string       read_name  [PulseReads];
    logic [31:0] data;
    bit          writes_done = 1'b0;
    int          first_aw = -1;
    int          first_w = -1;
    int          first_ar = -1;

    for (int k = 0; k < PulseWrites; k++) begin
      write_page[k] = Page;
      write_addr[k] = k == 0 ? RegSoftClockLo : RegSoftClockHi;
      write_name[k] = k == 0 ? "write of SOFT_CLOCK_LO" : "write of SOFT_CLOCK_HI";
      do write_data[k] = $urandom; while (write_data[k] == '0);
    end
    read_page   = '{Page, PageMgmt, Page, Page};
    read_addr   = '{RegId, RegInstance, RegSoftClockLo, RegSoftClockHi};
    read_expect = '{BlockId, 32'(inst), write_data[0], write_data[1]};
    read_name   = '{
        "read of ID",
        "read of the management INSTANCE",
        "read back of SOFT_CLOCK_LO",
        "read back of SOFT_CLOCK_HI"
    };

    @(posedge clk_i);
    pulse_rise_cycle = cycle;
    if (port[inst].write_busy || port[inst].read_busy)
      $fatal(1, "reset_pulse_access: register port of instance %0d busy after the pulse", inst);
    fork
      begin
        for (int k = 0; k < PulseWrites; k++) begin
          pulse_access_name[0]  = write_name[k];
          pulse_access_start[0] = cycle;
          page_write(inst, write_page[k], write_addr[k], write_data[k], 1'b1);
          note($sformatf("reset_pulse_access: %s answered at edge %0d after rst_ni rose",
                         write_name[k], cycle - pulse_rise_cycle + 1));
        end
        pulse_access_name[0] = "";
        writes_done = 1'b1;
      end
      begin
        for (int k = 0; k < PulseReads; k++) begin
          if (k == 2) wait (writes_done);
          pulse_access_name[1]  = read_name[k];
          pulse_access_start[1] = cycle;
          page_read(inst, read_page[k], read_addr[k], data, 1'b1);
          note($sformatf("reset_pulse_access: %s answered %08h at edge %0d after rst_ni rose",
                         read_name[k], data, cycle - pulse_rise_cycle + 1));
          if ((read_addr[k] == RegInstance ? data & 32'h3 : data) !== read_expect[k])
            fail($sformatf("reset_pulse_access: instance %0d %s gave %08h, expected %08h", inst,
                           read_name[k], data, read_expect[k]));
        end
        pulse_access_name[1] = "";
      end
      begin
        // the first edge after the rise starts both accesses
        @(posedge clk_i);
        if (port[inst].awvalid !== 1'b1 || port[inst].wvalid !== 1'b1 ||
            port[inst].arvalid !== 1'b1)
          $fatal(1, "reset_pulse_access: the first write and read not started at the first edge after the pulse");
        while (first_aw < 0 || first_w < 0 || first_ar < 0) begin
          if (first_aw < 0 && port[inst].awvalid && port[inst].awready)
            first_aw = int'(cycle - pulse_rise_cycle + 1);
          if (first_w < 0 && port[inst].wvalid && port[inst].wready)
            first_w = int'(cycle - pulse_rise_cycle + 1);
          if (first_ar < 0 && port[inst].arvalid && port[inst].arready)
            first_ar = int'(cycle - pulse_rise_cycle + 1);
          @(posedge clk_i);
        end
        note($sformatf("reset_pulse_access: first AW, W and AR transfers at edges %0d, %0d and %0d after rst_ni rose",
                       first_aw, first_w, first_ar));
      end
    join
  endtask

  // The first block runs, one instance gets a short reset pulse, and once the
  // host has programmed it as after any reset the next block must complete as
  // the case expects on all four. The pulse is held for +reset_width periods,
  // by default none in reset_between_edges and reset_pulse_access and one in
  // reset_short.
  task automatic test_reset_short(case_block first_block, case_block next_block, string kind);
    int unsigned     target = chosen("reset_inst");
    int unsigned     width = kind == "reset_short" ? 1 : 0;
    longint unsigned since;
    outcome          want;
    if (kind != "reset_between_edges") void'($value$plusargs("reset_width=%d", width));
    run_block(first_block);
    note($sformatf("%s: instance %0d, reset width %0d", kind, target, width));
    since = cycle;
    reset_pulse(target, width);
    fork
      if (kind == "reset_pulse_access") access_after_pulse(target);
      wait_links_fall(target, since);
    join
    wait_cycles($urandom_range(20, 4));
    seq[target] = seq[(target+1)%NumInst];
    ring_ranges(Slot, target);
    configure(target, 1'b0);
    wait_cycles(64);
    check_links(1'b1);

    note($sformatf("job block from case line %0d, tag %02h", next_block.line_number, seq[0][7:0]));
    prepare(next_block);
    reg_write(target, RegJobCons, seq[target]);
    reg_write(target, RegJobProd, seq[target]);
    reg_expect(target, RegJobProd, '1, seq[target], "JOB_PROD");
    start_block('1);
    fork
      feed_all(next_block);
      collect_all();
    join
    for (int i = 0; i < NumInst; i++) begin
      want = case_outcome(next_block, i);
      check_record(i, current_tag[Slot], want);
    end
    foreach (next_block.checks[k]) void'(mem_compare(Slot, check_path(next_block.checks[k])));
    finish_block();
  endtask

  // --------------------------------------------------------------------------
  // A second low of the reset late in its release
  // --------------------------------------------------------------------------

  localparam int unsigned LateHoldMin = 3;
  localparam int unsigned LateHoldMax = 6;
  localparam int unsigned LateFallEdge = 3;
  localparam int unsigned LateActEdge = ResetReleaseEdges + 1;
  localparam int unsigned LateWatchLimit = 64;
  localparam int unsigned LateTailEdges = 4;

  // Changes of rst_ni in reset_late_low, for the edge watch
  realtime     late_fall_time;
  realtime     late_rise_time;
  realtime     late_fall2_time;
  realtime     late_rise2_time;
  bit          late_rose;
  bit          late_fell2;
  bit          late_rose2;
  int unsigned late_valid_edges;

  function automatic int unsigned edges_between(realtime edges[$], realtime from, realtime to);
    int unsigned count = 0;
    foreach (edges[k]) if (edges[k] > from && edges[k] < to) count++;
    return count;
  endfunction

  function automatic bit edge_at(realtime edges[$], realtime at);
    foreach (edges[k]) if (edges[k] == at) return 1'b1;
    return 1'b0;
  endfunction

  // rst_ni falls just after an edge, is held for a few edges and rises between
  // edges. It falls again between the third and fourth edges after the rise,
  // where the release at the fourth edge can no longer be stopped. A width of
  // zero ends the second low before the fourth edge, and a width of N holds it
  // for N periods, so exactly N rising edges see it.
  task automatic late_low(int unsigned inst, int unsigned width);
    int unsigned hold = $urandom_range(LateHoldMax, LateHoldMin);
    int unsigned rise_pct = $urandom_range(80, 20);
    int unsigned fall_pct = $urandom_range(60, 20);
    int unsigned low_pct = $urandom_range(90 - fall_pct, 5);
    realtime     period;
    measure_period(period);

    // first low
    hold_reset(inst);
    late_fall_time = $realtime;
    wait_cycles(hold);
    #(period * rise_pct / 100.0);
    reset_q[inst]  = 1'b1;
    in_reset[inst] = 1'b0;
    late_rose      = 1'b1;
    late_rise_time = $realtime;

    // second low
    wait_cycles(LateFallEdge);
    #(period * fall_pct / 100.0);
    in_reset[inst]   = 1'b1;
    reset_q[inst]    = 1'b0;
    late_fell2       = 1'b1;
    late_fall2_time  = $realtime;
    late_valid_edges = reset_valid_edges[inst];
    if (width == 0) #(period * low_pct / 100.0);
    else #(period * width);
    reset_q[inst]   = 1'b1;
    in_reset[inst]  = 1'b0;
    late_rose2      = 1'b1;
    late_rise2_time = $realtime;
    reset_taken(inst);
    note($sformatf(
         "reset_late_low: instance %0d low from %0.0f to %0.0f and from %0.0f to %0.0f, clock period %0.0f",
         inst,
         late_fall_time,
         late_rise_time,
         late_fall2_time,
         late_rise2_time,
         period
         ));
  endtask

  // Logs both links of the reset instance at every rising edge from the first
  // rise until a few edges after both are up again. The ring outputs of the
  // instance must hold their reset values at every edge up to the fifth after
  // the second rise, except the third after the second fall, which samples the
  // first levels of the one-cycle release. The edges that place each change
  // of rst_ni are confirmed as they pass, and so is a neighbour's job still
  // open at that release.
  task automatic watch_late_low(int unsigned inst, int unsigned width);
    int unsigned upstream = (inst + NumInst - 1) % NumInst;
    int unsigned downstream = (inst + 1) % NumInst;
    realtime     edges[$];
    int unsigned after_rise = 0;
    int unsigned after_fall = 0;
    int unsigned after_release = 0;
    int unsigned count;
    bit          links_up = 1'b0;
    int unsigned up_edge = 0;
    bit          downstream_fell = 1'b0;
    bit          flicker_edge;
    string       place;
    string       up_high = "";
    string       downstream_high = "";
    string       own_high = "";
    logic [4:0]  outputs;

    while (!links_up || after_release < up_edge + LateTailEdges) begin
      @(posedge clk_i);
      edges.push_back($realtime);
      if (late_rose) after_rise++;
      if (late_fell2) after_fall++;
      if (late_rose2) after_release++;
      if (after_rise == 0) continue;

      // stimulus
      if (after_rise == 1) begin
        count = edges_between(edges, late_fall_time, late_rise_time);
        if (count == 0 || edge_at(edges, late_rise_time))
          $fatal(1, "reset_late_low: the first low of instance %0d was seen by %0d edges%s", inst,
                 count, edge_at(edges, late_rise_time) ? " and rose at an edge" : "");
      end
      if (after_fall == 1) begin
        count = edges_between(edges, late_rise_time, late_fall2_time);
        if (count != LateFallEdge || edge_at(edges, late_fall2_time))
          $fatal(1, "reset_late_low: rst_ni of instance %0d fell again %0d edges after the rise%s, not between the third and fourth",
                 inst, count, edge_at(edges, late_fall2_time) ? " at an edge" : "");
      end
      if (after_release == 1) begin
        count = edges_between(edges, late_fall2_time, late_rise2_time);
        if (count != width || edge_at(edges, late_rise2_time))
          $fatal(1, "reset_late_low: the second low of instance %0d was seen by %0d edges%s, expected %0d",
                 inst, count, edge_at(edges, late_rise2_time) ? " and rose at an edge" : "", width);
      end

      place = $sformatf("edge %0d after the rise", after_rise);
      if (late_fell2) place = {place, $sformatf(", %0d after the second fall", after_fall)};
      if (late_rose2) place = {place, $sformatf(", %0d after the second rise", after_release)};
      note($sformatf(
           "reset_late_low: %s, rst_ni %b: egress up %b valid %b link_up %b credit %b, ingress up %b valid %b link_up %b credit %b",
           place,
           reset_q[inst],
           ring_out_up_now[inst],
           ring_out_valid_now[inst],
           ring_in_link_up_now[downstream],
           ring_in_credit_now[downstream],
           ring_out_up_now[upstream],
           ring_out_valid_now[upstream],
           ring_in_link_up_now[inst],
           ring_in_credit_now[inst]
           ));

      // reset values of the ring outputs
      flicker_edge = late_fell2 && after_fall == ResetLinkEdges;
      outputs = {
        ring_out_up_now[inst],
        ring_out_valid_now[inst],
        ring_in_link_up_now[inst],
        ring_in_credit_now[inst]
      };
      if (!late_rose2 || after_release <= LateActEdge) begin
        if (ring_out_up_now[inst] !== 1'b0) up_high = {up_high, $sformatf(" %0d", after_rise)};
        if (ring_in_link_up_now[downstream] !== 1'b0)
          downstream_high = {downstream_high, $sformatf(" %0d", after_rise)};
        if (ring_in_link_up_now[inst] !== 1'b0)
          own_high = {own_high, $sformatf(" %0d", after_rise)};
        if (!flicker_edge && outputs !== '0)
          fail($sformatf(
               "reset_late_low: instance %0d ring outputs up, valid, link_up and credit %b at %s, expected reset values",
               inst,
               outputs,
               place
               ));
        if (flicker_edge) begin
          note($sformatf(
               "reset_late_low: job of instance %0d %s, of instance %0d %s",
               upstream,
               cpl_aw_first[Slot][upstream] == 0 ? "open" : "recorded",
               downstream,
               cpl_aw_first[Slot][downstream] == 0 ? "open" : "recorded"
               ));
          if (cpl_aw_first[Slot][upstream] != 0 && cpl_aw_first[Slot][downstream] != 0)
            $fatal(1, "reset_late_low: both neighbours of instance %0d had written their records before the one-cycle release",
                   inst);
        end
      end
      if (!links_up && late_fell2 && after_fall > ResetLinkEdges &&
          ring_in_link_up_now[downstream] === 1'b0)
        downstream_fell = 1'b1;

      // reset valid check armed at every edge from the second fall to the
      // fourth after the second rise
      if (late_rose2 && after_release == LateActEdge) begin
        count = reset_valid_edges[inst] - late_valid_edges;
        if (count != width + ResetReleaseEdges)
          fail($sformatf(
               "reset_late_low: reset valid check of instance %0d armed at %0d edges from the second fall, expected %0d",
               inst,
               count,
               width + ResetReleaseEdges
               ));
      end

      // both links up again at both ends, and staying up
      if (links_up && !(ring_out_up_now[inst] === 1'b1 && ring_in_link_up_now[downstream] === 1'b1 &&
                        ring_out_up_now[upstream] === 1'b1 && ring_in_link_up_now[inst] === 1'b1))
        fail($sformatf("reset_late_low: a link of instance %0d fell again at %s", inst, place));
      if (!links_up && late_rose2 && after_release > LateActEdge) begin
        links_up = ring_out_up_now[inst] === 1'b1 && ring_in_link_up_now[downstream] === 1'b1 &&
            ring_out_up_now[upstream] === 1'b1 && ring_in_link_up_now[inst] === 1'b1;
        if (links_up) up_edge = after_release;
      end
      if (!links_up && late_rose2 && after_release >= LateWatchLimit) begin
        fail($sformatf("reset_late_low: links of instance %0d not up %0d edges after the second rise",
                       inst, LateWatchLimit));
        break;
      end
    end

    if (!downstream_fell)
      fail($sformatf(
           "reset_late_low: instance %0d kept link_up high from the fourth edge after the second fall until the links came up",
           downstream));
    note($sformatf(
         "reset_late_low: sampled high up to the fifth edge after the second rise: instance %0d up at edges%s, instance %0d link_up at edges%s, instance %0d link_up at edges%s (edges after the first rise)",
         inst,
         up_high == "" ? " none" : up_high,
         downstream,
         downstream_high == "" ? " none" : downstream_high,
         inst,
         own_high == "" ? " none" : own_high
         ));
    if (links_up)
      note($sformatf("reset_late_low: both links of instance %0d up at edge %0d after the second rise",
                     inst, up_edge));
  endtask

  // One instance is reset mid-job for a few edges, and rst_ni falls again
  // between the third and fourth edges after it rises, so the neighbours see
  // the one-cycle release while their jobs still run. The others complete as
  // in reset_mid, and once the instance is programmed again the next block
  // runs on all four.
  task automatic test_reset_late_low(case_block block);
    int unsigned        target = chosen("reset_inst");
    int unsigned        width = 0;
    logic [NumInst-1:0] others = ~(NumInst'(1) << target);
    longint unsigned    reset_at;
    void'($value$plusargs("reset_width=%d", width));
    note($sformatf("reset_late_low: instance %0d, second low width %0d", target, width));
    prepare(block);
    start_block('1);
    feed_all(block);
    wait_mid_job(block);

    late_rose  = 1'b0;
    late_fell2 = 1'b0;
    late_rose2 = 1'b0;
    fork
      late_low(target, width);
      watch_late_low(target, width);
      begin
        wait (in_reset[target]);
        wait_links_down(target);
      end
    join
    reset_at = reset_last_run[target];

    wait_cycles(64);
    expect_ending(others, "64 cycles after the links came up again");
    fork
      if (others[0]) abort_command(0);
      if (others[1]) abort_command(1);
      if (others[2]) abort_command(2);
      if (others[3]) abort_command(3);
    join
    finish_reset(block, target, reset_at, 1'b0);
  endtask

  // --------------------------------------------------------------------------
  // CTRL aborts while the other slot's writes are outstanding
  // --------------------------------------------------------------------------

  localparam int unsigned OtherWritesOpen = 7;

  // Every block of the slot gets a CTRL abort on +abort_inst once that
  // instance holds seven writes of the other slot and none of this one, at
  // once on even blocks and 200 to 400 cycles later on odd ones. The record
  // must then meet the abort bound, whatever the other slot's writes wait for.
  task automatic abort_during_writes(case_block block, int unsigned step);
    int unsigned     target = chosen("abort_inst");
    int unsigned     delay = step % 2 == 0 ? $urandom_range(20, 0) : $urandom_range(400, 200);
    longint unsigned seen = 0;
    longint unsigned accepted = 0;
    longint unsigned done;
    outcome          want;
    bit              all_ok = 1'b1;

    note($sformatf("abort_other_writes: block %0d, instance %0d, delay %0d", step, target, delay));
    prepare(block);
    mem_save(Slot);
    for (int i = 0; i < NumInst; i++) mark_times[Slot][i].delete();
    start_block('1);
    fork
      feed_all(block);
      collect_all();
      begin
        while (cpl_aw_cycle[Slot][target] == 0 &&
               !(go_seen[Slot][target] && marks[Slot][target] != 0 &&
                 writes_open[Other][target] >= OtherWritesOpen && writes_open[Slot][target] == 0))
          @(posedge clk_i);
        if (cpl_aw_cycle[Slot][target] == 0) begin
          seen = cycle;
          wait_cycles(delay);
        end
        if (cpl_aw_cycle[Slot][target] == 0) abort_now(target, accepted);
      end
    join

    done = done_at(target);
    note($sformatf(
         "abort_other_writes: %0d writes of slot %0d open at %0d, CTRL taken at %0d, DONE %0d, record %0d",
         OtherWritesOpen,
         Other,
         seen,
         accepted,
         done,
         cpl_aw_cycle[Slot][target]
         ));
    if (seen == 0)
      fail($sformatf("abort_other_writes: never %0d writes of slot %0d open without one of slot %0d",
                     OtherWritesOpen, Other, Slot));
    else if (accepted == 0) fail("abort_other_writes: the job completed before the CTRL write");

    want = case_outcome(block, target);
    if (accepted == 0 || (done != 0 && done + RaceCycles < accepted)) begin
      for (int i = 0; i < NumInst; i++)
      if (abort_msg_cycle[Slot][i] != 0) fail($sformatf("ABORT reached instance %0d after DONE", i));
    end else if (done != 0 && accepted <= done + RaceCycles) begin
      if (records[target].status != StatusOk) want = new(StatusHostAbort);
    end else begin
      want = new(StatusHostAbort);
    end
    check_record(target, current_tag[Slot], want);
    for (int i = 0; i < NumInst; i++) begin
      if (records[i].status != StatusOk) all_ok = 1'b0;
      if (i == target) continue;
      if (records[target].status == StatusOk) check_record(i, current_tag[Slot], case_outcome(block, i));
      else check_record(i, current_tag[Slot], late_outcome(block, i));
    end
    compare_ok(block);
    finish_block();
    if (!all_ok) mem_restore(Slot);
  endtask

  // --------------------------------------------------------------------------
  // Main program
  // --------------------------------------------------------------------------

  // Tests that differ only in their arguments share one call of their task,
  // because Verilator builds a copy of a task for every call.
  function automatic mem_range_e fault_range(string name);
    case (name)
      "rfault_root", "rpoison_root": return RngRoot;
      "rfault_satb", "rpoison_satb": return RngSatbBuf;
      "rfault_satb_ring", "rpoison_satb_ring": return RngSatbRing;
      "rfault_bitmap", "rpoison_bitmap", "wfault_bitmap_mark", "wfault_bitmap_flush":
      return RngBitmap;
      "rfault_spill", "rpoison_spill", "wfault_spill": return RngSpill;
      "rfault_live", "rpoison_live", "wfault_live_mark", "wfault_live_flush": return RngLive;
      "wfault_disc_mark", "wfault_disc_flush": return RngDisc;
      default: $fatal(1, "no fault range for test %s", name);
    endcase
    return RngLive;
  endfunction

  function automatic write_phase_e fault_phase(string name);
    return name inside {"wfault_bitmap_flush", "wfault_live_flush", "wfault_disc_flush"} ?
        PhaseDone : PhaseMark;
  endfunction

  initial begin
    int unsigned     first;
    longint unsigned limit;
    port[0] = lite[0];
    port[1] = lite[1];
    port[2] = lite[2];
    port[3] = lite[3];
    for (int i = 0; i < NumInst; i++) satb_lock[i] = new(1);

    if (!$value$plusargs(Slot == 0 ? "test=%s" : "slot1_test=%s", test)) test = "backpressure";
    measure       = $test$plusargs(Slot == 0 ? "measure" : "slot1_measure");
    targets       = !$value$plusargs(Slot == 0 ? "measure=%s" : "slot1_measure=%s", measure_mode) ||
        measure_mode != "report";
    if (measure) measuring = 1'b1;
    if (measure || $test$plusargs("fixed_timing")) fixed_latency = 1'b1;
    interleave    = $test$plusargs("interleave");
    trace_memory  = $test$plusargs("trace_memory");
    trace_ring    = $test$plusargs("trace_ring");
    if ($value$plusargs("watchdog=%d", limit)) watchdog_cycles = limit;
    if (!$value$plusargs("disc_dump=%s", dump_path)) dump_path = "";
    heap_fault_kind[Slot] = InjectNone;
    heap_fault_inst[Slot] = -1;
    first           = 0;

    // Host 0 takes the case folder itself and host 1 its slot1 folder, which
    // a case for slot 0 alone does not have.
    cases           = new;
    disarm_write_fault();
    disarm_read_fault();
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case=<folder> given");
    if (Slot != 0) case_dir = {case_dir, "/slot1"};
    if (mem_load({case_dir, "/mem.hex"})) begin
      if (!cases.load(case_dir, Slot)) $fatal(1, "cannot read %s/case.txt", case_dir);
    end else if (Slot == 0) begin
      $fatal(1, "cannot read %s/mem.hex", case_dir);
    end
    note($sformatf("slot %0d case %s: %0d job blocks, test %s", Slot, case_dir,
                   cases.blocks.size(), test));
    slot_win_base  = cases.blocks.size() != 0 ? cases.blocks[0].slot_base : WindowBase[Slot];
    slot_win_limit = cases.blocks.size() != 0 ? cases.blocks[0].slot_limit : WindowLimit[Slot];
    if (cases.blocks.size() == 0 && test != "backpressure")
      $fatal(1, "slot %0d: test %s without a job", Slot, test);

    power_up();
    mem_save(Slot);
    case (test)
      "backpressure": ;
      "reset_mid", "reset_mid_cycle", "reset_valid_axi", "reset_valid_lite":
      test_reset_mid(cases.blocks[0], test);
      "reset_held": test_reset_held(cases.blocks[0]);
      "reset_token": test_reset_token(cases.blocks[0]);
      "abort_busy_ctrl", "abort_busy_rfault", "abort_busy_dual", "abort_busy_dual_mixed":
      test_abort_busy(cases.blocks[0], test.substr(11, test.len() - 1));
      "abort_spill": test_abort_spill(cases.blocks[0]);
      "abort_spill_both": test_abort_spill_both(cases.blocks[0]);
      "abort_reload_ctrl", "abort_reload_rfault": begin
        if (cases.blocks.size() < 2) $fatal(1, "%s needs two job blocks", test);
        test_abort_busy(cases.blocks[0], test.substr(13, test.len() - 1), 1'b1);
        first = 1;
      end
      "slverr_desc", "poison_desc", "bad_desc": test_descriptor(cases.blocks[0], test);
      "slverr_heap", "poison_heap":
      test_heap_fault(cases.blocks[0], test == "poison_heap" ? InjectPoison : InjectSlvErr);
      "reset_first_cycle": begin
        test_reset_first_cycle(cases.blocks[0]);
        first = 1;
      end
      "wfault_bitmap_mark", "wfault_live_mark", "wfault_spill", "wfault_bitmap_flush",
          "wfault_live_flush", "wfault_disc_mark", "wfault_disc_flush":
      test_write_fault(cases.blocks[0], fault_range(test), fault_phase(test));
      "wfault_record": test_record_fault(cases.blocks[0]);
      "rfault_root", "rfault_satb", "rfault_satb_ring", "rfault_bitmap", "rfault_spill",
          "rfault_live", "rpoison_root", "rpoison_satb", "rpoison_satb_ring", "rpoison_bitmap",
          "rpoison_spill", "rpoison_live":
      test_read_fault(cases.blocks[0], fault_range(test), test.substr(0, 6) == "rpoison");
      "abort_after_done": test_abort_after_done(cases.blocks[0]);
      "abort_done": begin
        test_abort_done(cases.blocks[0]);
        first = 1;
      end
      "satb_after_close": begin
        test_satb_after_close(cases.blocks[0]);
        first = 1;
      end
      "abort_msg_after_done": test_abort_msg_after_done(cases.blocks[0]);
      "abort_fetch", "abort_fetch_data", "abort_check", "abort_flush", "abort_record": begin
        test_abort_phase(test.substr(6, test.len() - 1));
        first = cases.blocks.size();
      end
      "reset_follow": begin
        if (cases.blocks.size() < 2) $fatal(1, "reset_follow needs two job blocks");
        test_reset_follow(cases.blocks[0]);
        first = 1;
      end
      "abort_other_go": begin
        test_abort_other_go(cases.blocks[0]);
        first = 1;
      end
      "reset_indices": begin
        if (cases.blocks.size() < 2) $fatal(1, "reset_indices needs two job blocks");
        test_reset_indices(cases.blocks[0], cases.blocks[1]);
        first = 2;
      end
      "reset_late_low": test_reset_late_low(cases.blocks[0]);
      "reset_between_edges", "reset_short", "reset_pulse_access": begin
        if (cases.blocks.size() < 2) $fatal(1, "%s needs two job blocks", test);
        test_reset_short(cases.blocks[0], cases.blocks[1], test);
        first = 2;
      end
      "abort_other_writes": begin
        for (int b = 0; b < cases.blocks.size(); b++) abort_during_writes(cases.blocks[b], b);
        first = cases.blocks.size();
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    for (int b = first; b < cases.blocks.size(); b++) begin
      for (repeat_index = 0; repeat_index < cases.blocks[b].repeats; repeat_index++)
        run_block(cases.blocks[b]);
      repeat_index = 0;
    end

    wait_cycles(16);
    if (abort_latency_seen[Slot])
      $display("MEASURE %sabort_latency %0d", Prefix, abort_latency_worst[Slot]);
    host_finished[Slot] = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Work count after each record
  // --------------------------------------------------------------------------

  // The interrupt rises after the record's response, when the job has ended,
  // aborted or not, so the slot's work count must read zero soon after.
  localparam int unsigned IdleAfterIrq = 8;

  logic        [NumInst-1:0] irq_q = '0;
  bit                        idle_due     [NumInst];
  int unsigned               idle_waited  [NumInst];

  always @(posedge clk_i) begin : p_idle_after_irq
    for (int i = 0; i < NumInst; i++) begin
      if (irq_i[i] === 1'b1 && irq_q[i] !== 1'b1) begin
        idle_due[i]    = 1'b1;
        idle_waited[i] = 0;
      end
      if (idle_due[i] && !in_reset[i]) begin
        if (work_idle[Slot][i]) idle_due[i] = 1'b0;
        else if (idle_waited[i] >= IdleAfterIrq) begin
          fail($sformatf("slot %0d instance %0d: work not idle %0d cycles after the interrupt",
                         Slot, i, IdleAfterIrq));
          idle_due[i] = 1'b0;
        end else idle_waited[i]++;
      end
      if (in_reset[i]) idle_due[i] = 1'b0;
    end
    irq_q <= irq_i;
  end

  // --------------------------------------------------------------------------
  // Watchdogs
  // --------------------------------------------------------------------------

  always @(posedge clk_i) begin
    if (block_active[Slot] && cycle - block_start[Slot] > watchdog_cycles) begin
      for (int i = 0; i < NumInst; i++)
      note($sformatf(
           "slot %0d instance %0d: marks %0d reads open %0d idle %0d closed %0d",
           Slot,
           i,
           marks[Slot][i],
           reads_open[Slot][i],
           work_idle[Slot][i],
           satb_closed[Slot][i]
           ));
      for (int i = 0; i < NumInst; i++)
      note($sformatf(
           "link %0d: credits %0d, REFs to %0d sent %0d arrived %0d",
           i,
           link_credits[Slot][i],
           i,
           refs_sent[Slot][i],
           refs_arrived[Slot][i]
           ));
    end
    if (block_active[Slot] && cycle - block_start[Slot] > watchdog_cycles)
      $fatal(1, "watchdog: job block running for %0d cycles, irq %b", cycle - block_start[Slot], irq_i);
    if (!block_active[Slot] && !host_finished[Slot] &&
        cycle - host_progress > longint'(ProgressLimit))
      $fatal(1, "watchdog: no register access completed for %0d cycles", ProgressLimit);
  end

endmodule
