// ============================================================================
// tb_filter.sv : reference filter unit testbench
// ============================================================================

module tb_filter;
  import sbg_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam time ClockPeriod = 2ns;
  localparam int unsigned Watchdog = 400_000;
  localparam int unsigned RefsPerJob = 3_000;
  localparam logic [63:0] OneTiB = 64'h100_0000_0000;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                       clk = 1'b0;
  logic                       rst_n;
  inst_t                      instance_id;
  job_ctx_t    [NumSlots-1:0] ctx;
  logic        [NumSlots-1:0] job_load;
  logic        [NumSlots-1:0] job_abort;
  logic                       ingest_valid;
  slot_t                      ingest_slot;
  ref_t                       ingest_ref;
  logic                       ingest_ready;
  logic                       scan_valid;
  slot_t                      scan_slot;
  ref_t                       scan_ref;
  logic                       scan_ready;
  logic                       local_valid;
  slot_t                      local_slot;
  granule_t                   local_granule;
  logic                       local_ready;
  logic                       remote_valid;
  slot_t                      remote_slot;
  inst_t                      remote_dst;
  granule_t                   remote_granule;
  logic                       remote_ready;
  logic                       bad_valid;
  slot_t                      bad_slot;
  ref_t                       bad_ref;
  work_delta_t [NumSlots-1:0] work_inc;
  work_delta_t [NumSlots-1:0] work_dec;

  always #(ClockPeriod / 2) clk = !clk;

  sbg_filter u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .instance_id_i   (instance_id),
      .ctx_i           (ctx),
      .job_load_i      (job_load),
      .job_abort_i     (job_abort),
      .ingest_valid_i  (ingest_valid),
      .ingest_slot_i   (ingest_slot),
      .ingest_ref_i    (ingest_ref),
      .ingest_ready_o  (ingest_ready),
      .scan_valid_i    (scan_valid),
      .scan_slot_i     (scan_slot),
      .scan_ref_i      (scan_ref),
      .scan_ready_o    (scan_ready),
      .local_valid_o   (local_valid),
      .local_slot_o    (local_slot),
      .local_granule_o (local_granule),
      .local_ready_i   (local_ready),
      .remote_valid_o  (remote_valid),
      .remote_slot_o   (remote_slot),
      .remote_dst_o    (remote_dst),
      .remote_granule_o(remote_granule),
      .remote_ready_i  (remote_ready),
      .bad_valid_o     (bad_valid),
      .bad_slot_o      (bad_slot),
      .bad_ref_o       (bad_ref),
      .work_inc_o      (work_inc),
      .work_dec_o      (work_dec)
  );

  // ==========================================================================
  // Model
  // ==========================================================================

  typedef enum int {
    KindNull,
    KindBad,
    KindTams,
    KindLocal,
    KindRemote
  } kind_e;

  typedef struct {
    kind_e    kind;
    granule_t granule;
    inst_t    owner;
    ref_t     raw;
  } expect_t;

  function automatic expect_t decode(slot_t slot, ref_t value);
    expect_t         result;
    logic     [64:0] diff;
    logic     [63:0] offset;
    logic            bad;
    job_ctx_t        ctx;
    ctx = tb_filter.ctx[slot];
    result.raw = ctx.compressed ? {32'd0, value[31:0]} : value;
    if (ctx.compressed) begin
      offset = {29'd0, value[31:0], 3'd0};
      bad    = 1'b0;
    end else begin
      diff   = {1'b0, value} - {1'b0, ctx.heap_va_base};
      offset = diff[63:0];
      bad    = diff[64] || (offset >= OneTiB);
    end
    bad            = bad || (offset >= 64'(ctx.heap_limit)) || (offset[3:0] != 4'd0);
    result.granule = offset[39:4];
    result.owner   = offset[21:20];
    if (result.raw == '0) result.kind = KindNull;
    else if (bad) result.kind = KindBad;
    else if (offset >= 64'(ctx.tams)) result.kind = KindTams;
    else if (result.owner == instance_id) result.kind = KindLocal;
    else result.kind = KindRemote;
    return result;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int unsigned ingest_rate;
  int unsigned scan_rate;
  int unsigned local_rate;
  int unsigned remote_rate;
  logic        ingest_fired;
  logic        scan_fired;
  logic        both_slots;

  function automatic logic [63:0] pick_offset(job_ctx_t ctx);
    logic [63:0] limit;
    logic [63:0] tams;
    logic [63:0] aligned;
    limit   = 64'(ctx.heap_limit);
    tams    = 64'(ctx.tams);
    aligned = {$urandom, $urandom} % (tams == 0 ? limit : tams);
    aligned[3:0] = 4'd0;
    case ($urandom % 24)
      0: return 64'd0;
      1: return 64'd16;
      2: return tams - 16;
      3: return tams;
      4: return tams + 16;
      5: return limit - 16;
      6: return limit;
      7: return limit + 16;
      8: return OneTiB;
      9: return OneTiB - 16;
      10: return -64'd16;
      11: return -OneTiB;
      12: return OneTiB + aligned;
      13: return aligned | 64'($urandom_range(1, 15));
      14: return {$urandom, $urandom};
      15: return aligned | 64'd8;
      default: return aligned;
    endcase
  endfunction

  function automatic ref_t make_ref(slot_t slot);
    logic [63:0] offset;
    job_ctx_t    ctx;
    ctx    = tb_filter.ctx[slot];
    offset = pick_offset(ctx);
    if (($urandom % 40) == 0) return '0;
    if (ctx.compressed) begin
      case ($urandom % 8)
        0: return {32'd0, $urandom};
        1: return {32'd0, offset[34:3]} | 64'($urandom % 2);
        default: return {32'd0, offset[34:3]};
      endcase
    end
    return ctx.heap_va_base + offset;
  endfunction

  always @(posedge clk) begin
    ingest_fired <= ingest_valid && ingest_ready;
    scan_fired   <= scan_valid && scan_ready;
  end

  // drivers hold valid and payload until the transfer
  always @(negedge clk) begin
    slot_t slot;
    if (!rst_n) begin
      ingest_valid <= 1'b0;
      scan_valid   <= 1'b0;
    end else begin
      if (!ingest_valid || ingest_fired) begin
        slot = both_slots ? slot_t'($urandom % 2) : '0;
        ingest_valid <= ($urandom % 100) < ingest_rate;
        ingest_slot  <= slot;
        ingest_ref   <= make_ref(slot);
      end
      if (!scan_valid || scan_fired) begin
        slot = both_slots ? slot_t'($urandom % 2) : '0;
        scan_valid <= ($urandom % 100) < scan_rate;
        scan_slot  <= slot;
        scan_ref   <= make_ref(slot);
      end
    end
    local_ready  <= ($urandom % 100) < local_rate;
    remote_ready <= ($urandom % 100) < remote_rate;
  end

  // ==========================================================================
  // Checker
  // ==========================================================================

  expect_t     pending   [NumSlots] [$];
  int unsigned seen      [       5];
  int unsigned seen_slot [NumSlots];
  longint      work_count[NumSlots];
  int unsigned errors;
  int unsigned accepted;
  int unsigned cycles;

  // Dropped references leave from the last stage and may pass references that
  // wait in the output queue, so each group of a slot is checked in its own
  // order.
  function automatic logic dropped_kind(kind_e kind);
    return kind inside {KindNull, KindBad, KindTams};
  endfunction

  task automatic retire_check(int slot, kind_e kind, granule_t granule, inst_t owner, ref_t raw);
    expect_t head;
    int      index;
    index = -1;
    for (int i = 0; i < pending[slot].size(); i++) begin
      if (dropped_kind(pending[slot][i].kind) == dropped_kind(kind)) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      $error("slot %0d: retire of kind %s with no such reference in flight", slot, kind.name());
      errors++;
      return;
    end
    head = pending[slot][index];
    pending[slot].delete(index);
    if ((kind == KindNull) ? !(head.kind inside {KindNull, KindTams}) : (head.kind != kind)) begin
      $error("slot %0d: reference %h: kind %s, expected %s", slot, head.raw, kind.name(),
             head.kind.name());
      errors++;
    end else if ((kind == KindBad) && (raw != head.raw)) begin
      $error("slot %0d: bad reference %h, expected %h", slot, raw, head.raw);
      errors++;
    end else if ((kind inside {KindLocal, KindRemote}) && (granule != head.granule)) begin
      $error("slot %0d: reference %h: granule %h, expected %h", slot, head.raw, granule,
             head.granule);
      errors++;
    end else if ((kind == KindRemote) && (owner != head.owner)) begin
      $error("slot %0d: reference %h: owner %0d, expected %0d", slot, head.raw, owner, head.owner);
      errors++;
    end
    seen[head.kind]++;
    seen_slot[slot]++;
  endtask

  always @(posedge clk) begin
    int   drops;
    logic local_fire;
    logic remote_fire;
    cycles++;
    local_fire  = local_valid && local_ready;
    remote_fire = remote_valid && remote_ready;
    for (int s = 0; s < NumSlots; s++) begin
      if (!rst_n) begin
        continue;
      end
      if (job_abort[s] || job_load[s]) begin
        // a killed slot shows no output and no work event
        if ((local_fire && (local_slot == slot_t'(s))) ||
            (remote_fire && (remote_slot == slot_t'(s))) ||
            (bad_valid && (bad_slot == slot_t'(s))) || (work_inc[s] != '0) ||
            (work_dec[s] != '0)) begin
          $error("slot %0d: output or work event while its job is aborted or loaded", s);
          errors++;
        end
        continue;
      end
      drops = int'(work_dec[s]) - int'(remote_fire && (remote_slot == slot_t'(s)));
      if (local_fire && (local_slot == slot_t'(s))) begin
        retire_check(s, KindLocal, local_granule, '0, '0);
      end
      if (remote_fire && (remote_slot == slot_t'(s))) begin
        retire_check(s, KindRemote, remote_granule, remote_dst, '0);
      end
      if (bad_valid && (bad_slot == slot_t'(s))) begin
        retire_check(s, KindBad, '0, '0, bad_ref);
      end else if (drops != 0) begin
        retire_check(s, KindNull, '0, '0, '0);
      end
      if (bad_valid && (bad_slot == slot_t'(s)) && (drops != 1)) begin
        $error("slot %0d: bad reference without its work retire", s);
        errors++;
      end
      if (drops > 1) begin
        $error("slot %0d: %0d references dropped in one cycle", s, drops);
        errors++;
      end
      if (ingest_valid && ingest_ready && (ingest_slot == slot_t'(s))) begin
        pending[s].push_back(decode(ingest_slot, ingest_ref));
        accepted++;
      end
      if (scan_valid && scan_ready && (scan_slot == slot_t'(s))) begin
        pending[s].push_back(decode(scan_slot, scan_ref));
        accepted++;
      end
      work_count[s] += longint'(work_inc[s]) - longint'(work_dec[s]) -
                       longint'(local_fire && (local_slot == slot_t'(s)));
      if (work_count[s] != longint'(pending[s].size())) begin
        $error("slot %0d: work count %0d with %0d in flight", s, work_count[s], pending[s].size());
        errors++;
        work_count[s] = longint'(pending[s].size());
      end
    end
    if (cycles > Watchdog) begin
      $fatal(1, "watchdog expired");
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic load_job(int slot, logic compressed, logic [63:0] base, logic [63:0] limit,
                          logic [63:0] tams);
    @(negedge clk);
    ctx[slot]              = '0;
    ctx[slot].compressed   = compressed;
    ctx[slot].heap_va_base = base;
    ctx[slot].heap_limit   = offset_t'(limit);
    ctx[slot].tams         = offset_t'(tams);
    job_load[slot]         = 1'b1;
    @(negedge clk);
    job_load[slot] = 1'b0;
    pending[slot].delete();
    work_count[slot] = 0;
  endtask

  task automatic wait_refs(int unsigned count);
    int unsigned start;
    start = accepted;
    while (accepted - start < count) @(negedge clk);
  endtask

  task automatic drain();
    ingest_rate = 0;
    scan_rate   = 0;
    local_rate  = 100;
    remote_rate = 100;
    repeat (20) @(negedge clk);
    for (int s = 0; s < NumSlots; s++) begin
      if (pending[s].size() != 0) begin
        $error("slot %0d: %0d references stuck in the filter", s, pending[s].size());
        errors++;
      end
    end
  endtask

  task automatic set_rates(int unsigned in_rate, int unsigned out_rate);
    ingest_rate = in_rate;
    scan_rate   = in_rate;
    local_rate  = out_rate;
    remote_rate = out_rate;
  endtask

  task automatic run_traffic();
    set_rates(100, 100);
    wait_refs(RefsPerJob);
    set_rates(70, 60);
    wait_refs(RefsPerJob);
    set_rates(90, 20);
    ingest_rate = 30;
    wait_refs(RefsPerJob / 2);
    drain();
  endtask

  // one job in slot 0, as a lone job
  task automatic run_job(logic compressed, logic [63:0] base, logic [63:0] limit,
                         logic [63:0] tams);
    both_slots = 1'b0;
    load_job(0, compressed, base, limit, tams);
    run_traffic();
  endtask

  // a boundary case in each slot, references of the two interleaved
  typedef struct {
    logic        compressed;
    logic [63:0] base;
    logic [63:0] limit;
    logic [63:0] tams;
  } heap_t;

  task automatic run_pair(heap_t first, heap_t second);
    both_slots = 1'b0;
    load_job(0, first.compressed, first.base, first.limit, first.tams);
    load_job(1, second.compressed, second.base, second.limit, second.tams);
    both_slots = 1'b1;
    run_traffic();
  endtask

  task automatic full_rate_check();
    int unsigned start;
    set_rates(100, 100);
    repeat (10) @(negedge clk);
    start = accepted;
    repeat (200) @(negedge clk);
    if (accepted - start != 200) begin
      $error("%0d references in 200 cycles at full rate", accepted - start);
      errors++;
    end
  endtask

  // abort one slot in mid-traffic while the other runs on and stays checked
  task automatic abort_one(int slot);
    int unsigned retired;
    both_slots = 1'b1;
    set_rates(90, 40);
    wait_refs(500);
    @(negedge clk);
    job_abort[slot] = 1'b1;
    retired = seen_slot[1-slot];
    repeat (7) begin
      @(negedge clk);
      if ((ingest_valid && (ingest_slot == slot_t'(slot)) && !ingest_ready) ||
          (scan_valid && (scan_slot == slot_t'(slot)) && !scan_ready)) begin
        $error("slot %0d: input not ready during its abort", slot);
        errors++;
      end
    end
    repeat (40) @(negedge clk);
    if (seen_slot[1-slot] == retired) begin
      $error("slot %0d: no retire while slot %0d aborted", 1 - slot, slot);
      errors++;
    end
    job_abort[slot] = 1'b0;
    pending[slot].delete();
    work_count[slot] = 0;
    drain();
  endtask

  heap_t heaps[7];

  initial begin
    rst_n        = 1'b0;
    job_load     = '0;
    job_abort    = '0;
    instance_id  = 2'd1;
    ctx          = '0;
    ingest_valid = 1'b0;
    scan_valid   = 1'b0;
    ingest_slot  = '0;
    scan_slot    = '0;
    both_slots   = 1'b0;
    set_rates(0, 100);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // ---- release 1.0 cases, a lone job in slot 0
    // 1 TiB heap, 64-bit references
    run_job(1'b0, 64'h0000_7f00_0000_0000, OneTiB, OneTiB - 64'h10_0000);
    full_rate_check();
    drain();

    // heap at the top of the host-virtual space
    run_job(1'b0, -OneTiB, OneTiB, 64'h80_0000_0000);

    // small heap with a low base, so many references borrow
    run_job(1'b0, 64'h0000_0000_0010_0000, 64'h400_0000, 64'h300_0010);

    // TAMS equal to the limit
    run_job(1'b0, 64'h0000_1234_5678_9ab0, 64'h800_0000, 64'h800_0000);

    // compressed, 32 GiB and 4 MiB heaps
    run_job(1'b1, 64'h0000_7000_0000_0000, 64'h8_0000_0000, 64'h6_0000_0000);
    run_job(1'b1, 64'h0000_7000_0000_0000, 64'h40_0000, 64'h3f_fff0);
    run_job(1'b1, 64'h0, OneTiB, OneTiB);
    full_rate_check();
    drain();

    // abort in mid-traffic, then a new job
    set_rates(90, 40);
    wait_refs(500);
    @(negedge clk);
    job_abort[0] = 1'b1;
    repeat (7) @(negedge clk);
    if (!ingest_ready || !scan_ready) begin
      $error("inputs not ready during an abort");
      errors++;
    end
    job_abort[0] = 1'b0;
    run_job(1'b0, 64'h0000_0040_0000_0000, OneTiB, 64'h40_0000);

    // reset in mid-traffic, traffic in the first cycle after it
    set_rates(90, 50);
    wait_refs(700);
    @(negedge clk);
    rst_n = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      pending[s].delete();
      work_count[s] = 0;
    end
    repeat (3) @(negedge clk);
    instance_id = 2'd3;
    set_rates(100, 100);
    rst_n = 1'b1;
    @(posedge clk);
    #0.1ns;
    if (!(ingest_valid && ingest_ready) && !(scan_valid && scan_ready)) begin
      $error("no transfer in the first cycle after reset");
      errors++;
    end
    wait_refs(RefsPerJob);
    drain();
    run_job(1'b1, 64'h0000_0001_0000_0000, 64'h1_0000_0000, 64'h8000_0000);

    // ---- two slots with different contexts, interleaved reference by reference
    heaps[0] = '{1'b0, 64'h0000_7f00_0000_0000, OneTiB, OneTiB - 64'h10_0000};
    heaps[1] = '{1'b0, -OneTiB, OneTiB, 64'h80_0000_0000};
    heaps[2] = '{1'b0, 64'h0000_0000_0010_0000, 64'h400_0000, 64'h300_0010};
    heaps[3] = '{1'b0, 64'h0000_1234_5678_9ab0, 64'h800_0000, 64'h800_0000};
    heaps[4] = '{1'b1, 64'h0000_7000_0000_0000, 64'h8_0000_0000, 64'h6_0000_0000};
    heaps[5] = '{1'b1, 64'h0000_7000_0000_0000, 64'h40_0000, 64'h3f_fff0};
    heaps[6] = '{1'b1, 64'h0, OneTiB, OneTiB};
    for (int k = 0; k < 7; k++) begin
      run_pair(heaps[k], heaps[(k+3)%7]);
    end
    run_pair(heaps[4], heaps[0]);
    full_rate_check();
    drain();

    // abort of one slot while the other runs
    run_pair(heaps[2], heaps[5]);
    abort_one(1);
    abort_one(0);
    run_pair(heaps[1], heaps[6]);

    foreach (seen[k]) begin
      if (seen[k] == 0) begin
        $error("no reference of kind %s", kind_e'(k));
        errors++;
      end
    end
    $display("filter: %0d references, null %0d bad %0d tams %0d local %0d remote %0d", accepted,
             seen[KindNull], seen[KindBad], seen[KindTams], seen[KindLocal], seen[KindRemote]);
    $display("filter: slot 0 %0d, slot 1 %0d retired", seen_slot[0], seen_slot[1]);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
