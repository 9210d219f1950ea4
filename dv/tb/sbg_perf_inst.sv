// ============================================================================
// sbg_perf_inst.sv : occupancy and event counts of one instance
// ============================================================================

module sbg_perf_inst
  import sbg_pkg::*;
  import sbg_tb_pkg::*;
#(
    parameter sbg_cfg_t    Cfg      = SbgDefaultCfg,
    parameter int unsigned Instance = 0,
    // the job whose middle 80% is measured, with both slots' work counted
    parameter int unsigned Slot     = 0
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [Cfg.ReadTags-1:0] tags_in_use_i,
    input logic [            31:0] scan_ingest_tags_i,
    input logic [            31:0] mshrs_free_i,
    input logic                    miss_alloc_i,
    input logic                    spill_i,
    input logic                    fill_i,
    input logic                    mark_i,
    input logic                    local_valid_i,
    input logic                    local_ready_i,
    input logic                    ring_valid_i,
    input logic                    ring_ready_i,
    input logic                    pop_valid_i,
    input logic                    pop_ready_i
);

  localparam int unsigned SamplePeriod = 128;

  typedef enum int unsigned {
    CntCycles,
    CntTags,
    CntTagsFull,
    CntScanIngest,
    CntMshrs,
    CntMshrsFull,
    CntMisses,
    CntSpills,
    CntFills,
    CntMarks,
    CntRequests,
    CntLocalStall,
    CntRingStall,
    CntPopWait,
    NumCounts
  } count_e;

  // --------------------------------------------------------------------------
  // Running totals and their samples
  // --------------------------------------------------------------------------

  longint unsigned totals                [NumCounts];
  longint unsigned history               [NumCounts] [$];
  longint unsigned sample_cycle          [        $];
  longint unsigned reported_doorbell = 0;

  initial foreach (totals[k]) totals[k] = 0;

  always @(posedge clk_i) begin : p_count
    int unsigned busy;
    if (measuring && rst_ni) begin
      busy = Cfg.Mshrs - int'(mshrs_free_i);
      totals[CntCycles]++;
      totals[CntTags] += $countones(tags_in_use_i);
      totals[CntTagsFull] += (tags_in_use_i == '1);
      totals[CntScanIngest] += scan_ingest_tags_i;
      totals[CntMshrs] += busy;
      totals[CntMshrsFull] += (busy == Cfg.Mshrs);
      totals[CntMisses] += miss_alloc_i;
      totals[CntSpills] += spill_i;
      totals[CntFills] += fill_i;
      totals[CntMarks] += mark_i;
      totals[CntRequests] += (local_valid_i && local_ready_i) + (ring_valid_i && ring_ready_i);
      totals[CntLocalStall] += local_valid_i && !local_ready_i;
      totals[CntRingStall] += ring_valid_i && !ring_ready_i;
      totals[CntPopWait] += pop_ready_i && !pop_valid_i;
    end

    if (measuring && cycle % SamplePeriod == 0) begin
      sample_cycle.push_back(cycle);
      for (int k = 0; k < NumCounts; k++) history[k].push_back(totals[k]);
    end

    if (measuring && job_finished()) begin
      reported_doorbell = doorbell_cycle[Slot];
      report();
    end
  end

  function automatic bit job_finished();
    if (doorbell_cycle[Slot] == 0 || doorbell_cycle[Slot] == reported_doorbell) return 1'b0;
    for (int i = 0; i < NumInst; i++) if (cpl_b_cycle[Slot][i] < doorbell_cycle[Slot]) return 1'b0;
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Report over the middle 80% of the job
  // --------------------------------------------------------------------------

  // nearest sample to a cycle
  function automatic int sample_at(longint unsigned at);
    longint unsigned index;
    if (sample_cycle.size() == 0 || at <= sample_cycle[0]) return 0;
    index = (at - sample_cycle[0] + SamplePeriod / 2) / SamplePeriod;
    if (index >= longint'(sample_cycle.size())) return sample_cycle.size() - 1;
    return int'(index);
  endfunction

  function automatic real share(count_e name, int low, int high, longint unsigned per);
    if (per == 0) return 0.0;
    return real'(history[name][high] - history[name][low]) / real'(per);
  endfunction

  task automatic report();
    longint unsigned last = 0;
    longint unsigned first = doorbell_cycle[Slot];
    int              low;
    int              high;
    longint unsigned cycles;
    longint unsigned objects;
    real             tags;
    real             tags_full;
    real             scan_ingest;
    real             mshrs;
    real             mshrs_full;
    real             requests;
    real             misses;
    real             local_stall;
    real             ring_stall;
    real             pop_wait;

    for (int i = 0; i < NumInst; i++) if (cpl_b_cycle[Slot][i] > last) last = cpl_b_cycle[Slot][i];
    low         = sample_at(first + (last - first) / 10);
    high        = sample_at(first + 9 * (last - first) / 10);
    cycles      = history[CntCycles][high] - history[CntCycles][low];
    objects     = history[CntMarks][high] - history[CntMarks][low];
    tags        = share(CntTags, low, high, cycles);
    tags_full   = 100.0 * share(CntTagsFull, low, high, cycles);
    scan_ingest = share(CntScanIngest, low, high, cycles);
    mshrs       = share(CntMshrs, low, high, cycles);
    mshrs_full  = 100.0 * share(CntMshrsFull, low, high, cycles);
    requests    = share(CntRequests, low, high, objects);
    misses      = share(CntMisses, low, high, objects);
    local_stall = 100.0 * share(CntLocalStall, low, high, cycles);
    ring_stall  = 100.0 * share(CntRingStall, low, high, cycles);
    pop_wait    = 100.0 * share(CntPopWait, low, high, cycles);

    $display("MEASURE window %0d %0d cycles %0d objects", Instance, cycles, objects);
    $display("MEASURE read_tags %0d %0.1f", Instance, tags);
    $display("MEASURE read_tags_all_busy_pct %0d %0.1f", Instance, tags_full);
    $display("MEASURE scan_ingest_tags %0d %0.1f", Instance, scan_ingest);
    $display("MEASURE mshrs_busy %0d %0.2f", Instance, mshrs);
    $display("MEASURE mshrs_all_busy_pct %0d %0.1f", Instance, mshrs_full);
    $display("MEASURE mark_requests_per_object %0d %0.2f", Instance, requests);
    $display("MEASURE bitmap_misses_per_object %0d %0.2f", Instance, misses);
    $display("MEASURE stack_spills %0d %0d", Instance,
             history[CntSpills][high] - history[CntSpills][low]);
    $display("MEASURE stack_fills %0d %0d", Instance,
             history[CntFills][high] - history[CntFills][low]);
    $display("MEASURE local_stall_pct %0d %0.1f", Instance, local_stall);
    $display("MEASURE ring_stall_pct %0d %0.1f", Instance, ring_stall);
    $display("MEASURE pop_wait_pct %0d %0.1f", Instance, pop_wait);
  endtask

endmodule
