// ============================================================================
// sbg_host.sv : host model, job rings and directed tests
// ============================================================================

module sbg_host
  import sbg_pkg::*;
  import sbg_tb_pkg::*;
(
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
  localparam int unsigned DescReservedBit = 49;
  localparam int unsigned LinkCredits = 8;
  localparam int unsigned ProgressLimit = 200_000;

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
  bit                                   completed    [NumInst];
  cpl_record_t                          records      [NumInst];

  logic                   [NumInst-1:0] reset_q = '0;
  assign rst_no = reset_q;

  // Expected outcome of one completion record
  class outcome;
    logic [ 7:0] statuses[$];
    bit          counts;
    logic [31:0] objects;
    logic [63:0] bytes;
    logic [31:0] bad_min;
    logic [31:0] bad_max;
    logic [63:0] faults  [$];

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

  task automatic reg_write(int unsigned inst, logic [11:0] addr, logic [31:0] data,
                           bit immediate = 0);
    int resp;
    port[inst].write(addr, data, 4'hF, resp, immediate);
    if (resp != 0 && !(resp < 0 && in_reset[inst]))
      fail($sformatf("instance %0d: register write %03h response %0d", inst, addr, resp));
    host_progress = cycle;
  endtask

  task automatic reg_read(int unsigned inst, logic [11:0] addr, output logic [31:0] data,
                          input bit immediate = 0);
    int resp;
    port[inst].read(addr, data, resp, immediate);
    if (resp != 0 && !(resp < 0 && in_reset[inst]))
      fail($sformatf("instance %0d: register read %03h response %0d", inst, addr, resp));
    host_progress = cycle;
  endtask

  task automatic reg_expect(int unsigned inst, logic [11:0] addr, logic [31:0] mask,
                            logic [31:0] value, string name);
    logic [31:0] data;
    reg_read(inst, addr, data);
    if ((data & mask) !== (value & mask))
      fail($sformatf(
           "instance %0d: %s reads %08h, expected %08h (mask %08h)", inst, name, data, value, mask
           ));
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk_i);
  endtask

  // --------------------------------------------------------------------------
  // Reset and ring set-up
  // --------------------------------------------------------------------------

  task automatic hold_reset(int unsigned inst);
    @(posedge clk_i);
    in_reset[inst] = 1'b1;
    reset_q[inst] <= 1'b0;
  endtask

  // Takes effect at the current edge, so the caller may start an access at once.
  task automatic release_reset(int unsigned inst);
    @(posedge clk_i);
    reset_q[inst] <= 1'b1;
    in_reset[inst] = 1'b0;
    seq[inst]      = 32'h0;
    cpl_cons[inst] = 32'h0;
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
    base = job_ring(inst);
    reg_write(inst, RegJobBaseLo, base[31:0]);
    reg_write(inst, RegJobBaseHi, {16'h0, base[47:32]});
    reg_write(inst, RegJobSize, JobRingLog2);
    base = cpl_ring(inst);
    reg_write(inst, RegCplBaseLo, base[31:0]);
    reg_write(inst, RegCplBaseHi, {16'h0, base[47:32]});
    reg_write(inst, RegCplSize, CplRingLog2);
    reg_write(inst, RegCplCons, cpl_cons[inst]);
    base = satb_ring(inst);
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
    reg_expect(inst, RegJobBaseLo, '1, {job_ring(inst) [31:6], 6'h0}, "JOB_BASE_LO");
  endtask

  task automatic configure_all();
    fork
      configure(0, 1'b1);
      configure(1, 1'b1);
      configure(2, 1'b1);
      configure(3, 1'b1);
    join
  endtask

  // Releases every instance in a random order, a few cycles apart.
  task automatic power_up();
    int unsigned order[$];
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
    for (int i = 0; i < NumInst; i++) ring_ranges(i);
    configure_all();
  endtask

  // --------------------------------------------------------------------------
  // One job block
  // --------------------------------------------------------------------------

  function automatic bit desc_rejected(case_block block, int unsigned inst);
    return block.has_expect[inst] && block.status[inst] inside {StatusBadDesc, StatusDescFault};
  endfunction

  task automatic prepare(case_block block, int bad_inst = -1);
    addr_t slot;
    bit    new_window;
    foreach (block.zero_base[k]) mem_zero(block.zero_base[k], block.zero_bytes[k]);
    foreach (block.poke_addr[k]) mem_write_word(block.poke_addr[k], block.poke_word[k]);
    foreach (block.inject_addr[k]) begin
      injections[{block.inject_addr[k][47:5], 5'b00000}] = block.inject_kind[k];
    end

    new_window = !win_valid || block.win_base != win_base || block.win_bytes != win_bytes;
    win_base   = block.win_base;
    win_bytes  = block.win_bytes;
    win_valid  = 1'b1;

    for (int i = 0; i < NumInst; i++) begin
      if (!block.has_desc[i])
        fail($sformatf("case line %0d: no descriptor for instance %0d", block.line_number, i));
      slot = job_slot(i, seq[i]);
      for (int w = 0; w < 8; w++) mem_write_word(slot + addr_t'(8 * w), block.desc[i][w]);
      if (i == bad_inst || desc_rejected(block, i)) ring_ranges(i);
      else job_ranges(i, block.desc[i], win_base, win_bytes);
      cpl_base[i]  = cpl_writes[i];
      completed[i] = 1'b0;
    end

    fork
      prepare_satb(0, new_window);
      prepare_satb(1, new_window);
      prepare_satb(2, new_window);
      prepare_satb(3, new_window);
    join
    clear_events();
    current_tag = seq[0][7:0];
  endtask

  task automatic prepare_satb(int unsigned inst, bit new_window);
    if (new_window) set_window(inst);
    reg_write(inst, RegSatbCtrl, 32'h0);
    reg_write(inst, RegSatbProd, 32'h0);
    satb_closed[inst] = 1'b0;
  endtask

  function automatic addr_t desc_addr(int unsigned inst);
    return job_slot(inst, seq[inst]);
  endfunction

  task automatic doorbell(int unsigned inst, bit immediate = 0);
    if (restore_cons[inst]) begin
      reg_write(inst, RegJobCons, seq[inst], immediate);
      restore_cons[inst] = 1'b0;
    end
    reg_write(inst, RegJobProd, seq[inst] + 1, immediate);
  endtask

  task automatic start_block(logic [NumInst-1:0] mask, bit immediate = 0);
    block_active = 1'b1;
    block_start  = cycle;
    fork
      if (mask[0]) doorbell(0, immediate);
      if (mask[1]) doorbell(1, immediate);
      if (mask[2]) doorbell(2, immediate);
      if (mask[3]) doorbell(3, immediate);
    join
    doorbell_cycle = cycle;
  endtask

  // SATB buffers after the doorbells, then the close
  task automatic feed_satb(case_block block, int unsigned inst);
    addr_t        entry;
    logic  [31:0] consumed = 0;
    for (int k = 0; k < block.satb_addr[inst].size(); k++) begin
      wait_cycles($urandom_range(120, 0));
      while (k - consumed >= (1 << SatbRingLog2) && !completed[inst]) begin
        reg_read(inst, RegSatbCons, consumed);
        wait_cycles(16);
      end
      if (completed[inst]) break;
      entry = satb_slot(inst, k);
      mem_write_word(entry, {16'h0, block.satb_addr[inst][k]});
      mem_write_word(entry + 8, {32'h0, block.satb_count[inst][k]});
      reg_write(inst, RegSatbProd, k + 1);
    end
    wait_cycles($urandom_range(80, 0));
    reg_write(inst, RegSatbCtrl, 32'h1);
    satb_closed[inst] = 1'b1;
  endtask

  task automatic feed_all(case_block block);
    fork
      feed_satb(block, 0);
      feed_satb(block, 1);
      feed_satb(block, 2);
      feed_satb(block, 3);
    join
  endtask

  // --------------------------------------------------------------------------
  // Completion
  // --------------------------------------------------------------------------

  task automatic collect(int unsigned inst);
    addr_t       slot;
    cpl_record_t record;
    while (!irq_i[inst]) @(posedge clk_i);
    completed[inst] = 1'b1;
    if (cpl_writes[inst] == cpl_base[inst])
      fail($sformatf("instance %0d: interrupt before the completion record's response", inst));

    slot = cpl_slot(inst, cpl_cons[inst]);
    for (int w = 0; w < 4; w++) record[64*w+:64] = mem_read_word(slot + addr_t'(8 * w));
    records[inst] = record;
    note($sformatf(
         "instance %0d: status %02h tag %02h objects %0d bytes %0d",
         inst,
         record.status,
         record.tag,
         record.objects,
         record.bytes
         ));
    note($sformatf(
         "instance %0d: bad %0d spills %0d fault %016h",
         inst,
         record.bad_refs,
         record.spills,
         record.fault_addr
         ));

    reg_expect(inst, RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS");
    reg_expect(inst, RegCplProd, '1, cpl_cons[inst] + 1, "CPL_PROD");
    reg_expect(inst, RegJobCons, '1, seq[inst] + 1, "JOB_CONS");
    reg_expect(inst, RegStatus, 32'h0000_FF01, {16'h0, record.tag, 8'h0}, "STATUS");
    reg_expect(inst, RegLastStatus, 32'h1FF, {23'h0, record.bitmap_valid, record.status},
               "LAST_STATUS");
    reg_expect(inst, RegCntObjects, '1, record.objects, "CNT_OBJECTS");
    reg_expect(inst, RegCntBytesLo, '1, record.bytes[31:0], "CNT_BYTES_LO");
    reg_expect(inst, RegCntBytesHi, '1, record.bytes[63:32], "CNT_BYTES_HI");
    reg_expect(inst, RegCntSpills, '1, record.spills, "CNT_SPILLS");
    reg_expect(inst, RegCntBadRefs, '1, record.bad_refs, "CNT_BAD_REFS");
    reg_expect(inst, RegFaultLo, '1, record.fault_addr[31:0], "FAULT_LO");
    reg_expect(inst, RegFaultHi, '1, record.fault_addr[63:32], "FAULT_HI");

    // clear the interrupt and free the slot
    reg_write(inst, RegIrqStatus, 32'h1);
    wait_cycles(2);
    if (irq_i[inst]) fail($sformatf("instance %0d: interrupt still high after W1C", inst));
    cpl_cons[inst] = cpl_cons[inst] + 1;
    reg_write(inst, RegCplCons, cpl_cons[inst]);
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
    longint unsigned trigger = 0;
    longint unsigned start;
    string           label = $sformatf("instance %0d tag %02h", inst, tag);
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
    if (want.faults.size() == 0) matched = record.fault_addr == 64'h0;
    foreach (want.faults[k]) if (record.fault_addr == want.faults[k]) matched = 1'b1;
    if (!matched)
      fail($sformatf("%s: fault address %016h, expected %p", label, record.fault_addr, want.faults
           ));

    // abort bound, from the later of the abort and the last response
    if (record.status != StatusOk) begin
      if (host_abort_cycle[inst] != 0) trigger = host_abort_cycle[inst];
      if (abort_msg_cycle[inst] != 0 && (trigger == 0 || abort_msg_cycle[inst] < trigger))
        trigger = abort_msg_cycle[inst];
      start = trigger > cpl_quiet_from[inst] ? trigger : cpl_quiet_from[inst];
      if (cpl_aw_cycle[inst] > start + longint'(AbortBound))
        fail($sformatf(
             "%s: record written %0d cycles after the abort settled (bound %0d)",
             label,
             cpl_aw_cycle[inst] - start,
             AbortBound
             ));
    end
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
    for (int i = 0; i < NumInst; i++) if (cpl_b_cycle[i] > last) last = cpl_b_cycle[i];
    first = doorbell_cycle;
    low   = first + (last - first) / 10;
    high  = first + 9 * (last - first) / 10;
    for (int i = 0; i < NumInst; i++) begin
      count = 0;
      for (int k = 0; k < mark_times[i].size(); k++)
      if (mark_times[i][k] >= low && mark_times[i][k] < high) count++;
      rate = high > low ? 1000.0 * real'(count) / real'(high - low) : 0.0;
      if (rate < lowest) lowest = rate;
      $display("MEASURE throughput %0d %0.1f", i, rate);
    end
    $display("MEASURE throughput min %0.1f", lowest);
    if (terminated) $display("MEASURE term_latency %0d", term_latency);
    if (!targets) return;
    if (lowest < real'(RateTarget))
      fail($sformatf("throughput %0.1f objects per 1000 cycles, target %0d", lowest, RateTarget));
    if (terminated && term_latency > longint'(TermTarget))
      fail($sformatf("termination latency %0d cycles, target %0d", term_latency, TermTarget));
  endtask

  // --------------------------------------------------------------------------
  // Normal run of one block
  // --------------------------------------------------------------------------

  task automatic finish_block();
    block_active = 1'b0;
    injections.delete();
    heap_fault_kind = InjectNone;
  endtask

  task automatic run_block(case_block block);
    outcome want;
    note($sformatf("job block from case line %0d, tag %02h", block.line_number, seq[0][7:0]));
    prepare(block);
    for (int i = 0; i < NumInst; i++) mark_times[i].delete();
    start_block('1);
    fork
      feed_all(block);
      collect_all();
    join
    for (int i = 0; i < NumInst; i++) begin
      want = case_outcome(block, i);
      check_record(i, current_tag, want);
    end
    foreach (block.checks[k]) void'(mem_compare(check_path(block.checks[k])));
    if (measure) report_measurements();
    finish_block();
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
    for (int i = 0; i < NumInst; i++) total += marks[i];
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
      if (expect_up && link_credits[i] != LinkCredits)
        fail($sformatf("link from instance %0d holds %0d credits when idle", i, link_credits[i]));
    end
  endtask

  task automatic abort_command(int unsigned inst, bit immediate = 0);
    reg_write(inst, RegCtrl, 32'h1, immediate);
    host_abort_cycle[inst] = cycle;
  endtask

  // One instance reset mid-job, the others aborted through CTRL
  task automatic test_reset_mid(case_block block);
    int unsigned target = chosen("reset_inst");
    logic [NumInst-1:0] others = ~(NumInst'(1) << target);
    outcome want;
    note($sformatf("reset_mid: instance %0d", target));
    prepare(block);
    start_block('1);
    feed_all(block);
    wait_mid_job(block);

    hold_reset(target);
    wait_cycles($urandom_range(10, 2));
    fork
      if (others[0]) abort_command(0);
      if (others[1]) abort_command(1);
      if (others[2]) abort_command(2);
      if (others[3]) abort_command(3);
    join
    reg_expect((target + 3) % NumInst, RegStatus, StatusEgressUp, 32'h0, "STATUS egress link");
    reg_expect((target + 1) % NumInst, RegStatus, StatusIngressUp, 32'h0, "STATUS ingress link");
    collect_all(others);
    want = new(StatusHostAbort);
    want.statuses.push_back(StatusRemoteAbort);
    for (int i = 0; i < NumInst; i++) if (others[i]) check_record(i, current_tag, want);
    finish_block();

    wait_cycles($urandom_range(40, 1));
    release_reset(target);
    wait_cycles(4);
    seq[target] = seq[(target+1)%NumInst];
    ring_ranges(target);
    configure(target, 1'b0);
    restore_cons[target] = 1'b1;
    wait_cycles(64);
    check_links(1'b1);
    mem_restore();
  endtask

  // Host abort while the spill writes of one instance are in flight
  task automatic test_abort_spill(case_block block);
    int unsigned spills_before[NumInst];
    int          target = -1;
    outcome      want;
    prepare(block);
    for (int i = 0; i < NumInst; i++) spills_before[i] = spill_writes[i];
    start_block('1);
    fork
      feed_all(block);
      begin
        while (target < 0 && irq_i == '0) begin
          @(posedge clk_i);
          for (int i = 0; i < NumInst; i++)
          if (target < 0 && spill_writes[i] != spills_before[i]) target = i;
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
        check_record(i, current_tag, want);
      end
    end
    finish_block();
    mem_restore();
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
      injections[slot]    = kind == "poison_desc" ? InjectPoison : InjectSlvErr;
      injections[slot+32] = injections[slot];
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
      check_record(i, current_tag, want);
    end
    for (int w = 0; w < 8; w++) block.desc[target][w] = saved[w];
    finish_block();
    mem_restore();
  endtask

  // Fault on one heap read
  task automatic test_heap_fault(case_block block, inject_e kind);
    outcome want;
    heap_fault_kind = kind;
    heap_fault_skip = $urandom_range(12, 0);
    heap_fault_inst = -1;
    prepare(block);
    start_block('1);
    fork
      feed_all(block);
      collect_all();
    join
    if (heap_fault_inst < 0) begin
      fail("heap fault: no heap read was faulted");
    end else begin
      for (int i = 0; i < NumInst; i++) begin
        if (i == heap_fault_inst) begin
          want = new(kind == InjectPoison ? StatusPoison : StatusAxiError);
          for (int b = 0; b < heap_fault_beats; b++)
          want.faults.push_back(64'(heap_fault_addr + addr_t'(32 * b)));
        end else begin
          want = new(StatusRemoteAbort);
        end
        check_record(i, current_tag, want);
      end
    end
    finish_block();
    mem_restore();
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
    block_active = 1'b1;
    block_start  = cycle;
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
    doorbell_cycle = cycle;
    fork
      feed_all(block);
      collect_all();
    join
    for (int i = 0; i < NumInst; i++) begin
      want = case_outcome(block, i);
      check_record(i, current_tag, want);
    end
    foreach (block.checks[k]) void'(mem_compare(check_path(block.checks[k])));
    finish_block();
  endtask

  // --------------------------------------------------------------------------
  // Main program
  // --------------------------------------------------------------------------

  initial begin
    int unsigned     first;
    longint unsigned limit;
    port[0] = lite[0];
    port[1] = lite[1];
    port[2] = lite[2];
    port[3] = lite[3];

    if (!$value$plusargs("test=%s", test)) test = "backpressure";
    measure       = $test$plusargs("measure");
    targets       = !$value$plusargs("measure=%s", measure_mode) || measure_mode != "report";
    measuring     = measure;
    fixed_latency = measure;
    interleave    = $test$plusargs("interleave");
    trace_memory  = $test$plusargs("trace_memory");
    trace_ring    = $test$plusargs("trace_ring");
    if ($value$plusargs("watchdog=%d", limit)) watchdog_cycles = limit;
    heap_fault_kind = InjectNone;
    heap_fault_inst = -1;
    first           = 0;

    cases           = new;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case=<folder> given");
    if (!mem_load({case_dir, "/mem.hex"})) $fatal(1, "cannot read %s/mem.hex", case_dir);
    if (!cases.load(case_dir)) $fatal(1, "cannot read %s/case.txt", case_dir);
    if (cases.blocks.size() == 0) $fatal(1, "%s/case.txt holds no job", case_dir);
    note($sformatf("case %s: %0d job blocks, test %s", case_dir, cases.blocks.size(), test));

    power_up();
    mem_save();
    case (test)
      "backpressure": ;
      "reset_mid": test_reset_mid(cases.blocks[0]);
      "abort_spill": test_abort_spill(cases.blocks[0]);
      "slverr_desc", "poison_desc", "bad_desc": test_descriptor(cases.blocks[0], test);
      "slverr_heap": test_heap_fault(cases.blocks[0], InjectSlvErr);
      "poison_heap": test_heap_fault(cases.blocks[0], InjectPoison);
      "reset_first_cycle": begin
        test_reset_first_cycle(cases.blocks[0]);
        first = 1;
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    for (int b = first; b < cases.blocks.size(); b++) run_block(cases.blocks[b]);

    wait_cycles(16);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // --------------------------------------------------------------------------
  // Watchdogs
  // --------------------------------------------------------------------------

  always @(posedge clk_i) begin
    if (block_active && cycle - block_start > watchdog_cycles) begin
      for (int i = 0; i < NumInst; i++)
      note($sformatf(
           "instance %0d: marks %0d reads open %0d idle %0d closed %0d",
           i,
           marks[i],
           reads_open[i],
           work_idle[i],
           satb_closed[i]
           ));
      for (int i = 0; i < NumInst; i++)
      note($sformatf(
           "link %0d: credits %0d, REFs to %0d sent %0d arrived %0d",
           i,
           link_credits[i],
           i,
           refs_sent[i],
           refs_arrived[i]
           ));
    end
    if (block_active && cycle - block_start > watchdog_cycles)
      $fatal(1, "watchdog: job block running for %0d cycles, irq %b", cycle - block_start, irq_i);
    if (!block_active && cycle - host_progress > longint'(ProgressLimit))
      $fatal(1, "watchdog: no register access completed for %0d cycles", ProgressLimit);
  end

endmodule
