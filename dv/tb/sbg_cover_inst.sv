// ============================================================================
// sbg_cover_inst.sv : cover points and range check of one instance
// ============================================================================

module sbg_cover_inst
  import sbg_pkg::*;
#(
    parameter sbg_cfg_t Cfg = SbgDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // job sequence
    input logic        [3:0] job_state_i,
    input job_status_e       job_status_i,
    input logic              host_abort_i,
    input logic              abort_enter_i,
    input logic              job_load_i,
    input logic              ref_go_i,

    // memory unit
    input logic       [NumRdClients-1:0] rd_rsp_valid_i,
    input logic                          rd_rsp_err_i,
    input logic                          rd_rsp_poison_i,
    input logic                          fault_valid_i,
    input mem_fault_t                    fault_i,
    input mem_range_t [   NumRanges-1:0] ranges_i,
    input logic       [Cfg.ReadTags-1:0] tags_in_use_i,
    input logic       [            31:0] scan_ingest_count_i,

    // mark-bit unit
    input logic                              mshr_free_zero_i,
    input logic                              pool_free_zero_i,
    input logic                              stage2_valid_i,
    input logic [        Cfg.BitmapWays-1:0] stage2_locked_i,
    input logic                              victim_i,
    input logic [        Cfg.BitmapWays-1:0] set_dirty_i,
    input logic [$clog2(Cfg.BitmapWays)-1:0] victim_way_i,
    input logic                              hit_in_flight_i,

    // stack
    input logic spill_i,
    input logic fill_i,
    input logic overflow_i,

    // ring port
    input logic credit_zero_i,
    input logic credit_short_i,
    input logic pass_waiting_i,
    input logic pass_send_i,
    input logic own_waiting_i,
    input logic ring_local_valid_i,
    input logic filter_local_valid_i,

    // scanner descriptor cache
    input logic desc_fill_request_i,
    input logic desc_fill_pending_i,

    // live-byte unit
    input logic live_alloc_miss_i,
    input logic live_victim_found_i,
    input logic live_evict_dirty_i,
    input logic live_add_in_flight_i,

    // SATB ring
    input satb_cfg_t        satb_cfg_i,
    input logic      [31:0] satb_cons_i
);

  // The order follows the job sequence's own state type, which is local to it.
  typedef enum logic [3:0] {
    StIdle,
    StFetch,
    StFetchData,
    StCheck,
    StRun,
    StFlush,
    StAbort,
    StRecord,
    StRecordWait
  } job_state_e;

  job_state_e state;

  assign state = job_state_e'(job_state_i);

  // --------------------------------------------------------------------------
  // Completion status
  // --------------------------------------------------------------------------

  job_state_e state_q;
  logic       record_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      state_q <= state;
    end
  end

  assign record_first = (state == StRecord) && (state_q != StRecord);

  c_status_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_first && job_status_i == StatusOk);
  c_status_bad_desc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  record_first && job_status_i == StatusBadDesc);
  c_status_desc_fault :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  record_first && job_status_i == StatusDescFault);
  c_status_axi_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  record_first && job_status_i == StatusAxiError);
  c_status_poison :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  record_first && job_status_i == StatusPoison);
  c_status_spill_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  record_first && job_status_i == StatusSpillFull);
  c_status_bad_satb :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  record_first && job_status_i == StatusBadSatb);
  c_status_host_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  record_first && job_status_i == StatusHostAbort);
  c_status_remote_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  record_first && job_status_i == StatusRemoteAbort);

  c_status_window :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_first && job_status_i == StatusWindow);

  // --------------------------------------------------------------------------
  // Read and write faults at each client
  // --------------------------------------------------------------------------

  function automatic logic fault_in(mem_range_e rng);
    return ({1'b0, fault_i.addr} >= {1'b0, ranges_i[rng].base})
        && ({1'b0, fault_i.addr} < ranges_i[rng].limit);
  endfunction

  // A faulty beat can end the job before it reaches its client, so the memory
  // unit's fault report counts too, told apart by range.
  logic read_error;
  logic read_poison;
  logic write_fault;

  assign read_error = fault_valid_i && !fault_i.write
                      && (fault_i.kind inside {FaultSlvErr, FaultDecErr});
  assign read_poison = fault_valid_i && !fault_i.write && (fault_i.kind == FaultPoison);
  assign write_fault = fault_valid_i && fault_i.write;

  // Generate loops would merge their points, so each client has its own label.
  c_read_error_job :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (rd_rsp_valid_i[RdJob] && rd_rsp_err_i) || (read_error && fault_in(
      RngJobRing
  )));
  c_read_poison_job :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (rd_rsp_valid_i[RdJob] && rd_rsp_poison_i)
                  || (read_poison && fault_in(
      RngJobRing
  )));
  c_read_error_ingest :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (rd_rsp_valid_i[RdIngest] && rd_rsp_err_i)
                  || (read_error && (fault_in(
      RngRoot
  ) || fault_in(
      RngSatbRing
  ) || fault_in(
      RngSatbBuf
  ))));
  c_read_poison_ingest :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (rd_rsp_valid_i[RdIngest] && rd_rsp_poison_i)
                  || (read_poison && (fault_in(
      RngRoot
  ) || fault_in(
      RngSatbRing
  ) || fault_in(
      RngSatbBuf
  ))));
  c_read_error_scanner :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (rd_rsp_valid_i[RdScan] && rd_rsp_err_i) || (read_error && fault_in(
      RngHeap
  )));
  c_read_poison_scanner :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (rd_rsp_valid_i[RdScan] && rd_rsp_poison_i)
                  || (read_poison && fault_in(
      RngHeap
  )));
  c_read_error_markbit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (rd_rsp_valid_i[RdMark] && rd_rsp_err_i) || (read_error && fault_in(
      RngBitmap
  )));
  c_read_poison_markbit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (rd_rsp_valid_i[RdMark] && rd_rsp_poison_i)
                  || (read_poison && fault_in(
      RngBitmap
  )));
  c_read_error_stack :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (rd_rsp_valid_i[RdStack] && rd_rsp_err_i) || (read_error && fault_in(
      RngSpill
  )));
  c_read_poison_stack :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (rd_rsp_valid_i[RdStack] && rd_rsp_poison_i)
                  || (read_poison && fault_in(
      RngSpill
  )));
  c_read_error_live :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (rd_rsp_valid_i[RdLive] && rd_rsp_err_i) || (read_error && fault_in(
      RngLive
  )));
  c_read_poison_live :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (rd_rsp_valid_i[RdLive] && rd_rsp_poison_i)
                  || (read_poison && fault_in(
      RngLive
  )));

  c_write_error_bitmap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_fault && fault_in(RngBitmap));
  c_write_error_live :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_fault && fault_in(RngLive));
  c_write_error_spill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_fault && fault_in(RngSpill));
  c_write_error_record :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_fault && fault_in(RngCplRing));
  c_write_error_disc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_fault && fault_in(RngDisc));

  // --------------------------------------------------------------------------
  // Memory unit limits
  // --------------------------------------------------------------------------

  c_tag_pool_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tags_in_use_i == '1);
  c_scan_ingest_cap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  scan_ingest_count_i == Cfg.ScanIngestTagCap);

  // --------------------------------------------------------------------------
  // Mark-bit cache
  // --------------------------------------------------------------------------

  c_mshrs_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mshr_free_zero_i);
  c_pool_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pool_free_zero_i);
  c_all_ways_locked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stage2_valid_i && stage2_locked_i == '1);
  c_dirty_evict_hit_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  victim_i && set_dirty_i[victim_way_i] && hit_in_flight_i);

  // --------------------------------------------------------------------------
  // Stack spill and fill
  // --------------------------------------------------------------------------

  logic spilled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spilled_q <= 1'b0;
    end else if (job_load_i) begin
      spilled_q <= 1'b0;
    end else if (spill_i) begin
      spilled_q <= 1'b1;
    end
  end

  c_spill_high_mark :
  cover property (@(posedge clk_i) disable iff (!rst_ni) spill_i);
  c_fill_low_mark :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_i);
  c_fill_after_spill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_i && spilled_q);
  c_spill_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) overflow_i);

  // --------------------------------------------------------------------------
  // Ring port
  // --------------------------------------------------------------------------

  c_credit_exhausted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) credit_zero_i && pass_waiting_i);
  c_own_short_of_credit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) credit_short_i && own_waiting_i);
  c_pass_with_own_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pass_send_i && own_waiting_i);
  c_ring_and_local_mark :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  ring_local_valid_i && filter_local_valid_i);

  // --------------------------------------------------------------------------
  // Descriptor cache and live-byte entries
  // --------------------------------------------------------------------------

  c_desc_miss_fill_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  desc_fill_request_i && desc_fill_pending_i);
  c_live_evict_add_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  live_alloc_miss_i && live_victim_found_i && live_evict_dirty_i
                  && live_add_in_flight_i);

  // --------------------------------------------------------------------------
  // SATB ring wrap and close
  // --------------------------------------------------------------------------

  logic [31:0] satb_slot_mask;
  logic [31:0] satb_cons_q;
  logic        satb_closed_q;
  logic        satb_wrap;
  logic        satb_close;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      satb_cons_q   <= '0;
      satb_closed_q <= 1'b0;
    end else begin
      satb_cons_q   <= satb_cons_i;
      satb_closed_q <= satb_cfg_i.closed;
    end
  end

  assign satb_slot_mask = (32'd1 << satb_cfg_i.ring_log2) - 32'd1;
  assign satb_wrap = (satb_cons_i != satb_cons_q) && (satb_cons_i != '0)
                     && ((satb_cons_i & satb_slot_mask) == '0);
  assign satb_close = satb_cfg_i.closed && !satb_closed_q;

  c_satb_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) satb_wrap);
  c_satb_close_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  satb_close && (satb_cons_i != satb_cfg_i.prod));
  c_satb_close_drained :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  satb_close && (satb_cons_i == satb_cfg_i.prod));

  // --------------------------------------------------------------------------
  // Abort in each job phase
  // --------------------------------------------------------------------------

  c_abort_fetch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) host_abort_i && state == StFetch);
  c_abort_fetch_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni) host_abort_i && state == StFetchData);
  c_abort_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni) host_abort_i && state == StCheck);
  c_abort_run_before_refs :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  abort_enter_i && state == StRun && !ref_go_i);
  c_abort_run :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  abort_enter_i && state == StRun && ref_go_i);
  // CTRL written in the flush, and the job carries on to its record
  logic abort_in_flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_in_flush_q <= 1'b0;
    end else begin
      abort_in_flush_q <= host_abort_i && (state == StFlush);
    end
  end

  c_abort_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  abort_in_flush_q && state inside {StFlush, StRecord});
  c_abort_record :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  host_abort_i && state inside {StRecord, StRecordWait});

  // --------------------------------------------------------------------------
  // Range guard
  // --------------------------------------------------------------------------

  // The range guard only fires on a design fault, so a case that plants one
  // must name it with +range_fault.
  bit range_fault_case;

  initial range_fault_case = $test$plusargs("range_fault");

  a_no_range_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !range_fault_case |-> !(fault_valid_i && fault_i.kind == FaultRange))
  else $error("range guard fault at %012h, write %0d", fault_i.addr, fault_i.write);

  a_no_range_fault_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !range_fault_case |-> !(record_first && job_status_i == StatusRangeFault))
  else $error("completion record with status RANGE_FAULT");

endmodule
