// ============================================================================
// sbg_job_slot.sv : job sequence, context and completion of one slot
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
/* verilator lint_off UNUSEDSIGNAL */  // fault direction and some range bits carry nothing here
module sbg_job_slot
  import sbg_pkg::*;
#(
    localparam int unsigned LineShift = $clog2(LineBytes)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic egress_up_i,
    input logic ingress_up_i,

    // register page
    input  logic        page_write_i,
    input  logic [11:0] write_offset_i,
    input  logic [31:0] write_data_i,
    input  logic [ 3:0] write_strb_i,
    input  logic [11:0] read_offset_i,
    output logic [31:0] page_read_o,

    // shared fetch and check
    output logic                                      fetch_want_o,
    output logic        [AddrWidth-1:LineShift]       job_ring_base_o,
    output logic        [                 14:0]       job_slot_o,
    input  addr_t                                     desc_addr_i,
    input  logic                                      grant_i,
    input  logic                                      fetch_fire_i,
    input  logic                                      beat_write_i,
    input  logic                                      beat_index_i,
    input  logic        [        DataWidth-1:0]       beat_data_i,
    input  logic                                      check_i,
    input  logic                                      load_i,
    input  logic                                      reject_i,
    input  job_status_e                               reject_status_i,
    input  logic                                      reject_record_i,
    input  logic        [  AddrWidth:LineShift]       heap_end_i,
    input  logic        [  AddrWidth:LineShift]       bitmap_end_i,
    input  logic        [  AddrWidth:LineShift]       live_end_i,
    input  logic        [  AddrWidth:LineShift]       spill_end_i,
    input  logic        [  AddrWidth:LineShift]       root_end_i,
    input  logic        [  AddrWidth:LineShift]       disc_end_i,
    output logic        [                  7:0][63:0] desc_o,
    output addr_t                                     disc_base_o,
    output logic        [                 15:0]       disc_blocks_o,
    output logic                                      satb_win_empty_o,

    // job context
    output job_ctx_t                   ctx_o,
    output mem_range_t [NumRanges-1:0] ranges_o,
    output satb_cfg_t                  satb_cfg_o,
    input  logic       [         31:0] satb_cons_i,
    output logic                       job_load_o,
    output logic                       job_active_o,
    output logic                       job_abort_o,
    output logic                       mem_abort_o,
    output logic                       job_flush_o,
    output logic                       abort_req_o,
    input  logic                       go_i,
    output logic                       marking_o,

    // completion record
    output logic        record_valid_o,
    output addr_t       record_addr_o,
    output cpl_record_t record_o,
    input  logic        record_ready_i,

    // drain and faults of this slot
    input logic       mem_rd_idle_i,
    input logic       mem_wr_idle_i,
    input logic       mark_wb_idle_i,
    input logic       mark_mshr_idle_i,
    input logic       live_wb_idle_i,
    input logic       mark_flush_done_i,
    input logic       live_flush_done_i,
    input logic       list_flush_done_i,
    input logic       fault_valid_i,
    input mem_fault_t fault_i,
    input logic       term_done_i,
    input logic       term_abort_i,
    input logic       abort_drained_i,

    // events of this slot
    input logic         filter_bad_valid_i,
    input ref_t         filter_bad_ref_i,
    input logic         scan_bad_valid_i,
    input ref_t         scan_bad_ref_i,
    input logic         live_stat_valid_i,
    input logic  [35:0] live_stat_bytes_i,
    input logic         stack_spill_i,
    input logic         stack_overflow_i,
    input logic         satb_fault_valid_i,
    input addr_t        satb_fault_addr_i,

    output logic irq_o
);
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Constants and states
  // --------------------------------------------------------------------------

  localparam int unsigned SizeWidth = 4;
  localparam int unsigned SlotWidth = 15;
  localparam int unsigned SettleDelay = 3;
  localparam int unsigned DescWords = 8;
  localparam int unsigned BeatWords = DataWidth / 64;
  localparam int unsigned StatusWidth = 4;

  // job slots in 64-byte units, completion slots in 32-byte units
  localparam int unsigned JobShift = 6;
  localparam int unsigned CplShift = 5;
  localparam int unsigned SatbShift = 5;
  localparam int unsigned WinShift = 4;
  localparam int unsigned JobWidth = AddrWidth - JobShift;
  localparam int unsigned CplWidth = AddrWidth - CplShift;
  localparam int unsigned SatbWidth = AddrWidth - SatbShift;
  localparam int unsigned WinWidth = AddrWidth - WinShift;

  // Every status code fits in four bits, so only those are stored.
  typedef logic [StatusWidth-1:0] status_code_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic status_code_t code_of(input job_status_e status);
    return status[StatusWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef logic [AddrWidth:0] limit_t;

  // The order is the one the testbench's cover points decode.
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

  job_state_e          state_q;
  job_state_e          state_d;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */  // the ring bases are line and record aligned
  addr_t               job_base;
  logic         [ 3:0] job_size;
  logic         [31:0] job_prod;
  logic         [31:0] job_cons;
  addr_t               cpl_base;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [ 3:0] cpl_size;
  logic         [31:0] cpl_prod;
  logic         [31:0] cpl_cons;
  satb_cfg_t           satb_cfg;
  /* verilator lint_off UNUSEDSIGNAL */  // bits 3:0 of the window read zero
  addr_t               satb_win_base;
  addr_t               satb_win_size;
  /* verilator lint_on UNUSEDSIGNAL */
  addr_t               disc_base;
  logic         [15:0] disc_blocks;
  logic         [63:0] soft_clock;
  logic                ring_write;
  logic                doorbell;
  logic                host_abort;
  logic                finish;
  logic                no_record_q;
  status_code_t        status_q;
  job_status_e         status;
  job_status_e         finish_status;
  logic                bitmap_valid;
  logic         [31:0] cnt_objects;
  logic         [63:0] cnt_bytes;
  logic         [31:0] cnt_spills;
  logic         [31:0] cnt_bad_refs;
  logic         [63:0] fault_addr;
  job_ctx_t            ctx;
  logic                active_q;
  logic                abort_q;
  logic                aborting;
  logic                cpl_full_q;

  // STATUS shows the abort only while the job is active, so it clears with
  // the completion. The level to the units stays up until the next load.
  assign aborting = abort_q && active_q;

  sbg_job_page u_page (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .write_i              (page_write_i),
      .write_offset_i       (write_offset_i),
      .write_data_i         (write_data_i),
      .write_strb_i         (write_strb_i),
      .read_offset_i        (read_offset_i),
      .read_value_o         (page_read_o),
      .job_idle_i           (state_q == StIdle),
      .config_open_i        (state_q == StIdle),
      .job_active_i         (active_q),
      .job_abort_i          (aborting),
      .cpl_pending_i        (state_q inside {StFlush, StAbort, StRecord, StRecordWait}),
      .tag_i                (ctx.tag),
      .egress_up_i          (egress_up_i),
      .ingress_up_i         (ingress_up_i),
      .cnt_objects_i        (cnt_objects),
      .cnt_bytes_i          (cnt_bytes),
      .cnt_spills_i         (cnt_spills),
      .cnt_bad_refs_i       (cnt_bad_refs),
      .fault_addr_i         (fault_addr),
      .satb_cons_i          (satb_cons_i),
      .finish_i             (finish),
      .finish_record_i      (!no_record_q),
      .finish_status_i      (finish_status),
      .finish_bitmap_valid_i(finish_status == StatusOk),
      .job_base_o           (job_base),
      .job_size_o           (job_size),
      .job_prod_o           (job_prod),
      .job_cons_o           (job_cons),
      .cpl_base_o           (cpl_base),
      .cpl_size_o           (cpl_size),
      .cpl_prod_o           (cpl_prod),
      .cpl_cons_o           (cpl_cons),
      .satb_cfg_o           (satb_cfg),
      .satb_win_base_o      (satb_win_base),
      .satb_win_size_o      (satb_win_size),
      .disc_base_o          (disc_base),
      .disc_blocks_o        (disc_blocks),
      .soft_clock_o         (soft_clock),
      .ring_write_o         (ring_write),
      .doorbell_o           (doorbell),
      .host_abort_o         (host_abort),
      .irq_o                (irq_o)
  );

  assign satb_cfg_o    = satb_cfg;
  assign disc_base_o   = disc_base;
  assign disc_blocks_o = disc_blocks;

  // --------------------------------------------------------------------------
  // Ring sums and slot addresses
  // --------------------------------------------------------------------------

  // The page holds the ring bases and sizes from the fetch to the
  // completion. Their sums settle while idle, and a ring write holds the
  // fetch back for the settle count.
  logic [AddrWidth-1:JobShift] ring_job_base;
  logic [AddrWidth-1:CplShift] ring_cpl_base;
  logic [                 1:0] settle_q;
  logic [       SlotWidth-1:0] cpl_slot;

  assign ring_job_base = job_base[AddrWidth-1:JobShift];
  assign ring_cpl_base = cpl_base[AddrWidth-1:CplShift];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= 2'(SettleDelay);
    end else if (ring_write || finish) begin
      settle_q <= 2'(SettleDelay);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 2'd1;
    end
  end

  function automatic logic [SlotWidth-1:0] slot_of(input logic [SlotWidth-1:0] index,
                                                   input logic [SizeWidth-1:0] size);
    return index & ~({SlotWidth{1'b1}} << size);
  endfunction

  // the descriptor address is summed by the shared sequencer
  assign job_ring_base_o = ring_job_base;
  assign job_slot_o      = slot_of(job_cons[SlotWidth-1:0], job_size);
  assign cpl_slot        = slot_of(cpl_prod[SlotWidth-1:0], cpl_size);

  // Completion slots and ring ends are added in their own units. The ring
  // registers and CPL_PROD move only while idle or at the completion, and
  // the fetch waits for the settle count, so these sums hold still from the
  // fetch to the completion. Each low half spans the added term, so each
  // high half is only an increment of the base.

  /* verilator lint_off UNUSEDSIGNAL */  // a slot address never carries past 2^48
  logic  [ CplWidth:0] cpl_slot_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [ JobWidth:0] job_end_sum;
  logic  [ CplWidth:0] cpl_end_sum;
  addr_t               record_addr;
  logic  [AddrWidth:0] job_ring_end;
  logic  [AddrWidth:0] cpl_ring_end;

  sbg_job_add #(
      .Width    (CplWidth),
      .LowWidth (SlotWidth),
      .HighFlops(1'b0)
  ) u_cpl_slot (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (ring_cpl_base),
      .b_i    (CplWidth'(cpl_slot)),
      .carry_i(1'b0),
      .sum_o  (cpl_slot_sum)
  );

  sbg_job_add #(
      .Width    (JobWidth),
      .LowWidth (SlotWidth + 1),
      .HighFlops(1'b0)
  ) u_job_ring_end (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (ring_job_base),
      .b_i    (JobWidth'(1) << job_size),
      .carry_i(1'b0),
      .sum_o  (job_end_sum)
  );

  sbg_job_add #(
      .Width    (CplWidth),
      .LowWidth (SlotWidth + 1),
      .HighFlops(1'b0)
  ) u_cpl_ring_end (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (ring_cpl_base),
      .b_i    (CplWidth'(1) << cpl_size),
      .carry_i(1'b0),
      .sum_o  (cpl_end_sum)
  );

  assign record_addr  = {cpl_slot_sum[CplWidth-1:0], CplShift'(0)};
  assign job_ring_end = {job_end_sum, JobShift'(0)};
  assign cpl_ring_end = {cpl_end_sum, CplShift'(0)};

  // --------------------------------------------------------------------------
  // SATB ranges
  // --------------------------------------------------------------------------

  // Entries are fetched as aligned 32-byte beats, so the ring range is widened
  // to 32-byte boundaries. In 32-byte units the ring spans 2^(size-1) plus
  // bit 4 of the base, or one unit for a one-entry ring.
  logic [  SatbWidth:0] satb_end_sum;
  logic [SatbWidth-1:0] satb_span;
  logic                 satb_span_carry;
  logic [  AddrWidth:0] satb_ring_end;

  assign satb_span = (satb_cfg.ring_log2 == '0) ? SatbWidth'(1)
                     : SatbWidth'(1) << (satb_cfg.ring_log2 - 5'd1);
  assign satb_span_carry = (satb_cfg.ring_log2 != '0) && satb_cfg.ring_base[4];

  sbg_job_add #(
      .Width    (SatbWidth),
      .LowWidth (SlotWidth),
      .HighFlops(1'b0)
  ) u_satb_ring_end (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (satb_cfg.ring_base[AddrWidth-1:SatbShift]),
      .b_i    (satb_span),
      .carry_i(satb_span_carry),
      .sum_o  (satb_end_sum)
  );

  assign satb_ring_end = {satb_end_sum, SatbShift'(0)};

  // Buffers are read in whole lines, so the window range is widened to line
  // boundaries for the guard. Bits 5:4 of the exact base and end ride in
  // limit bits 3:0, which no line-sized request can tell apart from zero, and
  // the ingest unit takes them back out to check buffers against the exact
  // window. The end is rounded up to a line before it is registered.
  localparam int unsigned WinLineWidth = AddrWidth + 1 - JobShift;

  logic [      WinWidth:0] satb_win_sum;
  logic [WinLineWidth-1:0] satb_win_line_q;
  logic [             1:0] satb_win_edge_q;
  logic [     AddrWidth:0] satb_win_limit;

  sbg_job_add #(
      .Width    (WinWidth),
      .HighFlops(1'b0)
  ) u_satb_win_end (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (satb_win_base[AddrWidth-1:WinShift]),
      .b_i    (satb_win_size[AddrWidth-1:WinShift]),
      .carry_i(1'b0),
      .sum_o  (satb_win_sum)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      satb_win_line_q <= '0;
      satb_win_edge_q <= '0;
    end else begin
      satb_win_line_q <= satb_win_sum[WinWidth:2] + WinLineWidth'(satb_win_sum[1:0] != '0);
      satb_win_edge_q <= satb_win_sum[1:0];
    end
  end

  assign satb_win_limit   = {satb_win_line_q, 2'b00, satb_win_base[5:4], satb_win_edge_q};
  assign satb_win_empty_o = (satb_win_size[AddrWidth-1:WinShift] == '0);

  // --------------------------------------------------------------------------
  // Completion ring space
  // --------------------------------------------------------------------------

  // The producer never runs more than a ring ahead of the consumer, so the
  // ring is full when the two indexes differ and agree in their slot bits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_full_q <= 1'b0;
    end else begin
      cpl_full_q <= (cpl_prod != cpl_cons) &&
          (slot_of(cpl_prod[SlotWidth-1:0] ^ cpl_cons[SlotWidth-1:0], cpl_size) == '0);
    end
  end

  // --------------------------------------------------------------------------
  // Descriptor
  // --------------------------------------------------------------------------

  logic [DescWords-1:0][63:0] desc;

  // Only the bits below the reserved field and above the alignment of each
  // word are stored. The sequencer tests the rest as each beat arrives, and
  // they read as zero here.
  function automatic int unsigned desc_used(input int unsigned word);
    case (word)
      DescWordHeapPa:               return DescFlagDiscover + 1;
      DescWordLimit, DescWordTams:  return OffsetWidth;
      DescWordBitmap, DescWordLive: return AddrWidth;
      default:                      return 64;
    endcase
  endfunction

  function automatic int unsigned desc_low(input int unsigned word);
    case (word)
      DescWordHeapVa, DescWordTams: return 4;
      DescWordRoot:                 return 2;
      default:                      return 6;
    endcase
  endfunction

  // reset, as the context and job ranges are read from it
  for (genvar word = 0; word < DescWords; word++) begin : g_desc
    localparam int unsigned Used = desc_used(word);
    localparam int unsigned Low = desc_low(word);

    logic [Used-1:Low] value_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        value_q <= '0;
      end else if (beat_write_i && (int'(beat_index_i) == word / BeatWords)) begin
        value_q <= beat_data_i[(word%BeatWords)*64+Low+:Used-Low];
      end
    end

    assign desc[word] = 64'({value_q, Low'(0)});
  end

  assign desc_o = desc;

  // range ends, kept in lines once the check has passed
  logic [AddrWidth:LineShift] heap_end_q;
  logic [AddrWidth:LineShift] bitmap_end_q;
  logic [AddrWidth:LineShift] live_end_q;
  logic [AddrWidth:LineShift] spill_end_q;
  logic [AddrWidth:LineShift] root_end_q;
  logic [AddrWidth:LineShift] disc_end_q;

  // A job that does not discover gets an empty discovery range, so the guard
  // refuses every access to it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heap_end_q   <= '0;
      bitmap_end_q <= '0;
      live_end_q   <= '0;
      spill_end_q  <= '0;
      root_end_q   <= '0;
      disc_end_q   <= '0;
    end else if (load_i) begin
      heap_end_q   <= heap_end_i;
      bitmap_end_q <= bitmap_end_i;
      live_end_q   <= live_end_i;
      spill_end_q  <= spill_end_i;
      root_end_q   <= root_end_i;
      disc_end_q   <= desc[DescWordHeapPa][DescFlagDiscover] ? disc_end_i : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Abort causes
  // --------------------------------------------------------------------------

  logic               host_abort_pending_q;
  logic               cause_valid;
  logic               cause_local;
  job_status_e        cause_status;
  logic        [63:0] cause_addr;

  always_comb begin
    cause_valid  = 1'b0;
    cause_local  = 1'b1;
    cause_status = StatusOk;
    cause_addr   = '0;
    if (fault_valid_i) begin
      cause_valid = 1'b1;
      cause_addr  = 64'(fault_i.addr);
      unique case (fault_i.kind)
        FaultPoison: cause_status = StatusPoison;
        FaultRange:  cause_status = StatusRangeFault;
        default:     cause_status = StatusAxiError;
      endcase
    end else if (state_q == StRun) begin
      if (stack_overflow_i) begin
        cause_valid  = 1'b1;
        cause_status = StatusSpillFull;
        cause_addr   = 64'(ctx.spill_base);
      end else if (satb_fault_valid_i) begin
        cause_valid  = 1'b1;
        cause_status = StatusBadSatb;
        cause_addr   = 64'(satb_fault_addr_i);
      end else if (host_abort || host_abort_pending_q) begin
        cause_valid  = 1'b1;
        cause_status = StatusHostAbort;
      end else if (!egress_up_i || !ingress_up_i) begin
        cause_valid  = 1'b1;
        cause_status = StatusLinkDown;
      end else if (term_abort_i) begin
        cause_valid  = 1'b1;
        cause_local  = 1'b0;
        cause_status = StatusRemoteAbort;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Drain conditions
  // --------------------------------------------------------------------------

  // Each condition must hold for two cycles in a row, counted from the cycle
  // after the flush pulse, which covers a unit whose level lags its last
  // accepted request by one cycle. Every input counts this slot's work only.
  logic flush_ready;
  logic flush_ready_q;
  logic drain_ready;
  logic drain_ready_q;
  logic record_wait_q;
  logic record_idle_q;
  logic fail_wait;

  assign flush_ready = mark_flush_done_i && live_flush_done_i && list_flush_done_i
                       && mem_wr_idle_i && mem_rd_idle_i;
  assign drain_ready = mem_rd_idle_i && mem_wr_idle_i && mark_wb_idle_i && live_wb_idle_i
                       && abort_drained_i;

  // A failed descriptor loads no job. Its record, or its end if it writes
  // none, waits until its ABORT has left the termination unit, so that the
  // next failure never finds the two-entry ABORT queue full.
  assign fail_wait = !active_q && !abort_drained_i;

  // --------------------------------------------------------------------------
  // Job state
  // --------------------------------------------------------------------------

  logic go_seen_q;
  logic marking_q;
  logic marking;
  logic flush_q;

  logic abort_enter;
  logic flush_fault;
  logic record_fault;
  logic record_fire;

  assign abort_enter = cause_valid && (state_q == StRun);
  assign record_fire = record_valid_o && record_ready_i;

  // Once DONE is in, no fault sends ABORT. A fault during the flush only
  // marks the job, and the flush and its responses run to the end.
  assign flush_fault = fault_valid_i && (state_q == StFlush) && (status == StatusOk);

  // The record is the slot's only write outstanding while its response is
  // awaited. The fault comes with the response, and the completion waits a
  // second idle cycle so that a fault a cycle late is still counted.
  assign record_fault = fault_valid_i && fault_i.write && (state_q == StRecordWait);
  assign finish = (state_q == StRecordWait) && record_idle_q && mem_wr_idle_i && !fail_wait;

  // Marking runs from the go to the end of the DONE flush, and stops at
  // once on an abort. It is given a cycle ahead for the registered split.
  assign marking = (go_seen_q || go_i)
                   && ((state_d == StRun)
                       || ((state_d == StFlush)
                           && ((state_q == StRun)
                               || (marking_q && !(mark_flush_done_i && live_flush_done_i
                                                  && list_flush_done_i && !flush_q)))));

  // An aborted job's MSHRs may still retire after its record, behind the
  // other slot's write-back, so the next fetch waits for them.
  assign fetch_want_o = (state_q == StIdle) && doorbell && (job_cons != job_prod)
                        && (settle_q == '0) && !ring_write && mark_mshr_idle_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:       if (grant_i) state_d = StFetch;
      StFetch: begin
        if (reject_i) state_d = reject_record_i ? StRecord : StRecordWait;
        else if (fetch_fire_i) state_d = StFetchData;
      end
      StFetchData: begin
        if (reject_i) state_d = StRecord;
        else if (check_i) state_d = StCheck;
      end
      StCheck: begin
        if (load_i) state_d = StRun;
        else if (reject_i) state_d = StRecord;
      end
      StRun: begin
        if (abort_enter) state_d = StAbort;
        else if (term_done_i) state_d = StFlush;
      end
      StFlush:      if (flush_ready && flush_ready_q) state_d = StRecord;
      StAbort:      if (drain_ready && drain_ready_q) state_d = StRecord;
      StRecord:     if (record_fire) state_d = StRecordWait;
      StRecordWait: if (finish) state_d = StIdle;
      default:      state_d = StIdle;
    endcase
  end

  logic abort_req_q;
  logic load_q;
  logic record_valid_q;
  logic count_enable_q;
  logic mem_abort_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q              <= StIdle;
      status_q             <= code_of(StatusOk);
      active_q             <= 1'b0;
      abort_q              <= 1'b0;
      abort_req_q          <= 1'b0;
      flush_q              <= 1'b0;
      load_q               <= 1'b0;
      host_abort_pending_q <= 1'b0;
      flush_ready_q        <= 1'b0;
      drain_ready_q        <= 1'b0;
      record_wait_q        <= 1'b0;
      record_idle_q        <= 1'b0;
      record_valid_q       <= 1'b0;
      count_enable_q       <= 1'b0;
      mem_abort_q          <= 1'b0;
      no_record_q          <= 1'b0;
      go_seen_q            <= 1'b0;
      marking_q            <= 1'b0;
    end else begin
      state_q        <= state_d;
      abort_req_q    <= 1'b0;
      flush_q        <= 1'b0;
      load_q         <= 1'b0;
      flush_ready_q  <= flush_ready && (state_q == StFlush) && !flush_q;
      drain_ready_q  <= drain_ready && (state_q == StAbort);
      record_wait_q  <= (state_q == StRecordWait);
      record_idle_q  <= (state_q == StRecordWait) && record_wait_q && mem_wr_idle_i;

      // Decoded a cycle ahead: the counting states, and the abort drain, which
      // fans out across the memory unit's tag logic.
      count_enable_q <= state_d inside {StRun, StFlush, StAbort};
      mem_abort_q    <= (state_d == StAbort);

      if (state_d inside {StRun, StFlush}) begin
        go_seen_q <= go_seen_q || go_i;
      end else begin
        go_seen_q <= 1'b0;
      end
      marking_q <= marking;

      // held while the ring is full, then offered until taken
      if (record_fire) begin
        record_valid_q <= 1'b0;
      end else if ((state_q == StRecord) && !cpl_full_q && !fail_wait) begin
        record_valid_q <= 1'b1;
      end

      // a host abort during the fetch is kept and applied once the job loads
      if (state_q inside {StFetch, StFetchData, StCheck} && host_abort) begin
        host_abort_pending_q <= 1'b1;
      end else if (state_q inside {StIdle, StRun}) begin
        host_abort_pending_q <= 1'b0;
      end

      if (grant_i && (state_q == StIdle)) begin
        status_q    <= code_of(StatusOk);
        no_record_q <= 1'b0;
      end

      if (load_i) begin
        load_q   <= 1'b1;
        active_q <= 1'b1;
        abort_q  <= 1'b0;
      end

      if (reject_i) begin
        abort_req_q <= 1'b1;
        status_q    <= code_of(reject_status_i);
        no_record_q <= !reject_record_i;
      end

      if (abort_enter) begin
        abort_q     <= 1'b1;
        abort_req_q <= cause_local;
        status_q    <= code_of(cause_status);
      end

      if (flush_fault) begin
        status_q <= code_of(cause_status);
      end

      if (record_fault) begin
        status_q <= code_of(StatusAxiError);
      end

      if ((state_q == StRun) && !abort_enter && term_done_i) begin
        flush_q <= 1'b1;
      end

      if (finish) begin
        active_q <= 1'b0;
      end
    end
  end

  // a record fault in the completion cycle itself still reaches LAST_STATUS
  assign status = job_status_e'(8'(status_q));
  assign finish_status = record_fault ? StatusAxiError : status;

  assign bitmap_valid = (status == StatusOk);
  assign job_load_o = load_q;
  assign job_active_o = active_q;
  assign job_abort_o = abort_q;
  assign marking_o = marking;

  // The memory unit drains only while the abort waits; the completion record
  // and the next descriptor fetch must pass through it afterwards.
  assign mem_abort_o = mem_abort_q;
  assign job_flush_o = flush_q;
  assign abort_req_o = abort_req_q;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  logic        fault_write;
  logic [63:0] fault_write_addr;

  assign fault_write = reject_i || abort_enter || flush_fault || record_fault;
  assign fault_write_addr = reject_i ? 64'(desc_addr_i)
                            : record_fault ? 64'(record_addr) : cause_addr;

  sbg_job_count u_count (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (grant_i && (state_q == StIdle)),
      .enable_i          (count_enable_q),
      .filter_bad_valid_i(filter_bad_valid_i),
      .filter_bad_ref_i  (filter_bad_ref_i),
      .scan_bad_valid_i  (scan_bad_valid_i),
      .scan_bad_ref_i    (scan_bad_ref_i),
      .live_stat_valid_i (live_stat_valid_i),
      .live_stat_bytes_i (live_stat_bytes_i),
      .stack_spill_i     (stack_spill_i),
      .fault_valid_i     (fault_write),
      .fault_addr_i      (fault_write_addr),
      .objects_o         (cnt_objects),
      .bytes_o           (cnt_bytes),
      .spills_o          (cnt_spills),
      .bad_refs_o        (cnt_bad_refs),
      .fault_addr_o      (fault_addr)
  );

  // --------------------------------------------------------------------------
  // Job context and ranges
  // --------------------------------------------------------------------------

  // The context is read straight from the descriptor register, which is
  // written only by this slot's fetch between jobs, and from the discovery
  // registers, which ignore writes from the fetch to the completion. No unit
  // uses the context while no job is active, and none reads the discovery
  // fields of a job that does not discover. JOB_CONS holds the sequence
  // number from the fetch to the completion, so only the tag is kept past
  // it, for STATUS.
  job_tag_t tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (grant_i && (state_q == StIdle)) begin
      tag_q <= job_cons[TagWidth-1:0];
    end
  end

  always_comb begin
    ctx              = '0;
    ctx.tag          = tag_q;
    ctx.seq          = job_cons;
    ctx.compressed   = desc[DescWordHeapPa][DescFlagCompressed];
    ctx.heap_va_base = desc[DescWordHeapVa];
    ctx.heap_pa_base = desc[DescWordHeapPa][AddrWidth-1:0];
    ctx.heap_limit   = desc[DescWordLimit][OffsetWidth-1:0];
    ctx.tams         = desc[DescWordTams][OffsetWidth-1:0];
    ctx.bitmap_base  = desc[DescWordBitmap][AddrWidth-1:0];
    ctx.live_base    = desc[DescWordLive][AddrWidth-1:0];
    ctx.spill_base   = desc[DescWordSpill][AddrWidth-1:0];
    ctx.spill_blocks = desc[DescWordSpill][63:AddrWidth];
    ctx.root_base    = desc[DescWordRoot][AddrWidth-1:0];
    ctx.root_count   = desc[DescWordRoot][63:AddrWidth];
    ctx.discover     = desc[DescWordHeapPa][DescFlagDiscover];
    ctx.disc_base    = disc_base;
    ctx.disc_blocks  = disc_blocks;
    ctx.soft_clock   = soft_clock;
  end

  assign ctx_o = ctx;

  // The job ranges are kept at the alignment of their class. The heap,
  // table and spill bases are lines once the check has passed, and root lines
  // are read whole, so every base drops its low six bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic addr_t line_of(input addr_t addr);
    return {addr[AddrWidth-1:LineShift], LineShift'(0)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic limit_t end_of(input logic [AddrWidth:LineShift] lines);
    return {lines, LineShift'(0)};
  endfunction

  always_comb begin
    ranges_o                    = '0;
    ranges_o[RngHeap].base      = line_of(ctx.heap_pa_base);
    ranges_o[RngHeap].limit     = end_of(heap_end_q);
    ranges_o[RngBitmap].base    = line_of(ctx.bitmap_base);
    ranges_o[RngBitmap].limit   = end_of(bitmap_end_q);
    ranges_o[RngLive].base      = line_of(ctx.live_base);
    ranges_o[RngLive].limit     = end_of(live_end_q);
    ranges_o[RngSpill].base     = line_of(ctx.spill_base);
    ranges_o[RngSpill].limit    = end_of(spill_end_q);
    ranges_o[RngRoot].base      = line_of(ctx.root_base);
    ranges_o[RngRoot].limit     = end_of(root_end_q);
    ranges_o[RngJobRing].base   = {ring_job_base, JobShift'(0)};
    ranges_o[RngJobRing].limit  = job_ring_end;
    ranges_o[RngCplRing].base   = {ring_cpl_base, CplShift'(0)};
    ranges_o[RngCplRing].limit  = cpl_ring_end;
    ranges_o[RngSatbRing].base  = {satb_cfg.ring_base[AddrWidth-1:5], 5'd0};
    ranges_o[RngSatbRing].limit = satb_ring_end;
    ranges_o[RngSatbBuf].base   = line_of(satb_win_base);
    ranges_o[RngSatbBuf].limit  = satb_win_limit;
    ranges_o[RngDisc].base      = line_of(disc_base);
    ranges_o[RngDisc].limit     = end_of(disc_end_q);
  end

  // --------------------------------------------------------------------------
  // Completion record
  // --------------------------------------------------------------------------

  always_comb begin
    record_o              = '0;
    record_o.status       = status;
    record_o.bitmap_valid = bitmap_valid;
    record_o.tag          = ctx.tag;
    record_o.bad_refs     = cnt_bad_refs;
    record_o.objects      = cnt_objects;
    record_o.spills       = cnt_spills;
    record_o.bytes        = cnt_bytes;
    record_o.fault_addr   = fault_addr;
  end

  assign record_valid_o = record_valid_q;
  assign record_addr_o  = record_addr;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_record_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (record_valid_o && !record_ready_i) |=> (record_valid_o && $stable(
      record_addr_o
  ) && $stable(
      record_o
  )));

  a_record_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   record_valid_o |-> (record_addr_o >= ranges_o[RngCplRing].base)
                   && ((limit_t'(record_addr_o) + limit_t'(32)) <= ranges_o[RngCplRing].limit));

  a_record_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   record_valid_o && status == StatusOk && !abort_q
                   |-> mark_flush_done_i && live_flush_done_i && list_flush_done_i
                   && mem_wr_idle_i);

  a_record_after_abort_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   record_valid_o && abort_q
                   |-> mem_rd_idle_i && mem_wr_idle_i && mark_wb_idle_i && live_wb_idle_i);

  a_no_abort_after_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q == StFlush) |=> !abort_req_o && !abort_q
                   && (state_q inside {StFlush, StRecord}));

  a_record_fault_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   record_fault |=> (status == StatusAxiError));

  a_remote_abort_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((state_q == StRun) && term_abort_i) |=> job_abort_o);

  a_link_down_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((state_q == StRun) && !(egress_up_i && ingress_up_i)) |=> job_abort_o);

  a_mem_abort_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mem_abort_o == (abort_q && (state_q == StAbort)));

  a_load_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_load_o |=> !job_load_o);

  a_active_no_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_load_o |-> $past(!active_q));

  a_grant_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> fetch_want_o);

  a_no_record_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) no_record_q |-> !record_valid_o);

  a_disc_empty_unless_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (job_active_o && !ctx.discover) |-> (ranges_o[RngDisc].limit == '0));

  a_abort_ends_with_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish |=> !aborting && !active_q);

  a_no_marking_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == StAbort) |-> !marking_o);
`endif

endmodule
