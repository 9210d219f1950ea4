// ============================================================================
// sbg_job.sv : job, register and completion unit
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
/* verilator lint_off UNUSEDPARAM */  // Cfg is carried for the common parameter list
/* verilator lint_off UNUSEDSIGNAL */  // prot and response id carry nothing here
module sbg_job
  import sbg_pkg::*;
#(
    parameter sbg_cfg_t Cfg      = SbgDefaultCfg,
    parameter type      rd_req_t = mem_rd_req_t,
    parameter type      rd_rsp_t = mem_rd_rsp_t,
    parameter type      wr_req_t = mem_wr_req_t
) (
    input logic  clk_i,
    input logic  rst_ni,
    input inst_t instance_id_i,
    input logic  egress_up_i,
    input logic  ingress_up_i,

    // register port
    input  logic                     s_axil_awvalid_i,
    output logic                     s_axil_awready_o,
    input  logic [LiteAddrWidth-1:0] s_axil_awaddr_i,
    input  logic [              2:0] s_axil_awprot_i,
    input  logic                     s_axil_wvalid_i,
    output logic                     s_axil_wready_o,
    input  logic [LiteDataWidth-1:0] s_axil_wdata_i,
    input  logic [              3:0] s_axil_wstrb_i,
    output logic                     s_axil_bvalid_o,
    input  logic                     s_axil_bready_i,
    output logic [              1:0] s_axil_bresp_o,
    input  logic                     s_axil_arvalid_i,
    output logic                     s_axil_arready_o,
    input  logic [LiteAddrWidth-1:0] s_axil_araddr_i,
    input  logic [              2:0] s_axil_arprot_i,
    output logic                     s_axil_rvalid_o,
    input  logic                     s_axil_rready_i,
    output logic [LiteDataWidth-1:0] s_axil_rdata_o,
    output logic [              1:0] s_axil_rresp_o,

    // job contexts, one per slot
    output job_ctx_t   [NumSlots-1:0]                ctx_o,
    output mem_range_t [NumSlots-1:0][NumRanges-1:0] ranges_o,
    output satb_cfg_t  [NumSlots-1:0]                satb_cfg_o,
    input  logic       [NumSlots-1:0][         31:0] satb_cons_i,
    output logic       [NumSlots-1:0]                job_load_o,
    output logic       [NumSlots-1:0]                job_active_o,
    output logic       [NumSlots-1:0]                job_abort_o,
    output logic       [NumSlots-1:0]                mem_abort_o,
    output logic       [NumSlots-1:0]                job_flush_o,
    output logic                                     split_o,
    input  logic       [NumSlots-1:0]                go_i,

    // memory client
    output logic                      rd_req_valid_o,
    output rd_req_t                   rd_req_o,
    input  logic                      rd_req_ready_i,
    input  logic                      rd_rsp_valid_i,
    input  rd_rsp_t                   rd_rsp_i,
    output logic                      rd_room_o,
    output addr_t                     rd_fault_addr_o,
    output logic                      wr_req_valid_o,
    output wr_req_t                   wr_req_o,
    input  logic                      wr_req_ready_i,
    input  logic       [NumSlots-1:0] mem_rd_idle_i,
    input  logic       [NumSlots-1:0] mem_wr_idle_i,
    input  logic       [NumSlots-1:0] mark_wb_idle_i,
    input  logic       [NumSlots-1:0] mark_mshr_idle_i,
    input  logic       [NumSlots-1:0] live_wb_idle_i,
    input  logic                      mem_fault_valid_i,
    input  mem_fault_t                mem_fault_i,

    // termination and abort
    input  logic [NumSlots-1:0] term_done_i,
    input  logic [NumSlots-1:0] term_abort_i,
    input  logic [NumSlots-1:0] abort_drained_i,
    output logic [NumSlots-1:0] abort_req_o,
    input  logic [NumSlots-1:0] mark_flush_done_i,
    input  logic [NumSlots-1:0] live_flush_done_i,
    input  logic [NumSlots-1:0] list_flush_done_i,

    // events, each with its slot
    input logic                 filter_bad_valid_i,
    input slot_t                filter_bad_slot_i,
    input ref_t                 filter_bad_ref_i,
    input logic                 scan_bad_valid_i,
    input slot_t                scan_bad_slot_i,
    input ref_t                 scan_bad_ref_i,
    input logic                 live_stat_valid_i,
    input slot_t                live_stat_slot_i,
    input logic  [        35:0] live_stat_bytes_i,
    input logic  [NumSlots-1:0] stack_spill_i,
    input logic  [NumSlots-1:0] stack_overflow_i,
    input logic                 satb_fault_valid_i,
    input slot_t                satb_fault_slot_i,
    input addr_t                satb_fault_addr_i,

    output logic [NumSlots-1:0] irq_o
);
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Constants and states
  // --------------------------------------------------------------------------

  localparam int unsigned LineShift = $clog2(LineBytes);
  localparam int unsigned JobWidth = AddrWidth - LineShift;
  localparam int unsigned WinWidth = AddrWidth - WinAlignLog2;
  localparam int unsigned DescWords = 8;
  localparam int unsigned BeatWords = DataWidth / 64;
  localparam int unsigned SlotWidth = 15;

  typedef logic [AddrWidth:LineShift] line_end_t;

  // One sequencer fetches and checks descriptors for both slots in turn.
  typedef enum logic [2:0] {
    SqIdle,
    SqRing,
    SqFetch,
    SqData,
    SqCheck,
    SqWindow
  } seq_state_e;

  seq_state_e                                        seq_q;
  slot_t                                             seq_slot_q;

  // --------------------------------------------------------------------------
  // Register port
  // --------------------------------------------------------------------------

  logic       [     NumSlots-1:0]                    page_write;
  logic       [             11:0]                    write_offset;
  logic       [LiteDataWidth-1:0]                    write_data;
  logic       [              3:0]                    write_strb;
  logic       [             11:0]                    read_offset;
  logic       [     NumSlots-1:0][LiteDataWidth-1:0] page_read;
  logic       [     NumSlots-1:0][     WinWidth-1:0] win_base;
  logic       [     NumSlots-1:0][     WinWidth-1:0] win_limit;

  sbg_job_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .instance_id_i   (instance_id_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .page_write_o    (page_write),
      .write_offset_o  (write_offset),
      .write_data_o    (write_data),
      .write_strb_o    (write_strb),
      .read_offset_o   (read_offset),
      .page_read_i     (page_read),
      .win_base_o      (win_base),
      .win_limit_o     (win_limit)
  );

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------

  logic        [NumSlots-1:0]                              fetch_want;
  logic        [NumSlots-1:0][AddrWidth-1:LineShift]       job_ring_base;
  logic        [NumSlots-1:0][        SlotWidth-1:0]       job_slot;
  logic        [NumSlots-1:0][                  7:0][63:0] slot_desc;
  addr_t       [NumSlots-1:0]                              slot_disc_base;
  logic        [NumSlots-1:0][                 15:0]       slot_disc_blocks;
  logic        [NumSlots-1:0]                              satb_win_empty;
  logic        [NumSlots-1:0]                              grant;
  logic        [NumSlots-1:0]                              seq_here;
  logic        [NumSlots-1:0]                              marking;
  logic        [NumSlots-1:0]                              record_valid;
  addr_t       [NumSlots-1:0]                              record_addr;
  cpl_record_t [NumSlots-1:0]                              record;
  logic        [NumSlots-1:0]                              record_ready;
  addr_t                                                   desc_addr;
  logic                                                    fetch_fire;
  logic                                                    beat_write;
  logic                                                    check_enter;
  logic                                                    load;
  logic                                                    reject;
  job_status_e                                             reject_status;
  logic                                                    reject_record;
  logic        [ AddrWidth:0]                              heap_end;
  logic        [ AddrWidth:0]                              bitmap_end;
  logic        [ AddrWidth:0]                              live_end;
  logic        [ AddrWidth:0]                              spill_end;
  logic        [ AddrWidth:0]                              root_end;
  logic        [ AddrWidth:0]                              disc_end;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    assign seq_here[slot] = (seq_slot_q == slot_t'(slot));

    sbg_job_slot u_slot (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .egress_up_i       (egress_up_i),
        .ingress_up_i      (ingress_up_i),
        .page_write_i      (page_write[slot]),
        .write_offset_i    (write_offset),
        .write_data_i      (write_data),
        .write_strb_i      (write_strb),
        .read_offset_i     (read_offset),
        .page_read_o       (page_read[slot]),
        .fetch_want_o      (fetch_want[slot]),
        .job_ring_base_o   (job_ring_base[slot]),
        .job_slot_o        (job_slot[slot]),
        .desc_addr_i       (desc_addr),
        .grant_i           (grant[slot]),
        .fetch_fire_i      (fetch_fire && seq_here[slot]),
        .beat_write_i      (beat_write && seq_here[slot]),
        .beat_index_i      (rd_rsp_i.beat),
        .beat_data_i       (rd_rsp_i.data),
        .check_i           (check_enter && seq_here[slot]),
        .load_i            (load && seq_here[slot]),
        .reject_i          (reject && seq_here[slot]),
        .reject_status_i   (reject_status),
        .reject_record_i   (reject_record),
        .heap_end_i        (line_end_t'(heap_end[AddrWidth:LineShift])),
        .bitmap_end_i      (line_end_t'(bitmap_end[AddrWidth:LineShift])),
        .live_end_i        (line_end_t'(live_end[AddrWidth:LineShift])),
        .spill_end_i       (line_end_t'(spill_end[AddrWidth:LineShift])),
        .root_end_i        (line_end_t'(root_end[AddrWidth:LineShift])),
        .disc_end_i        (line_end_t'(disc_end[AddrWidth:LineShift])),
        .desc_o            (slot_desc[slot]),
        .disc_base_o       (slot_disc_base[slot]),
        .disc_blocks_o     (slot_disc_blocks[slot]),
        .satb_win_empty_o  (satb_win_empty[slot]),
        .ctx_o             (ctx_o[slot]),
        .ranges_o          (ranges_o[slot]),
        .satb_cfg_o        (satb_cfg_o[slot]),
        .satb_cons_i       (satb_cons_i[slot]),
        .job_load_o        (job_load_o[slot]),
        .job_active_o      (job_active_o[slot]),
        .job_abort_o       (job_abort_o[slot]),
        .mem_abort_o       (mem_abort_o[slot]),
        .job_flush_o       (job_flush_o[slot]),
        .abort_req_o       (abort_req_o[slot]),
        .go_i              (go_i[slot]),
        .marking_o         (marking[slot]),
        .record_valid_o    (record_valid[slot]),
        .record_addr_o     (record_addr[slot]),
        .record_o          (record[slot]),
        .record_ready_i    (record_ready[slot]),
        .mem_rd_idle_i     (mem_rd_idle_i[slot]),
        .mem_wr_idle_i     (mem_wr_idle_i[slot]),
        .mark_wb_idle_i    (mark_wb_idle_i[slot]),
        .mark_mshr_idle_i  (mark_mshr_idle_i[slot]),
        .live_wb_idle_i    (live_wb_idle_i[slot]),
        .mark_flush_done_i (mark_flush_done_i[slot]),
        .live_flush_done_i (live_flush_done_i[slot]),
        .list_flush_done_i (list_flush_done_i[slot]),
        .fault_valid_i     (mem_fault_valid_i && (mem_fault_i.slot == slot_t'(slot))),
        .fault_i           (mem_fault_i),
        .term_done_i       (term_done_i[slot]),
        .term_abort_i      (term_abort_i[slot]),
        .abort_drained_i   (abort_drained_i[slot]),
        .filter_bad_valid_i(filter_bad_valid_i && (filter_bad_slot_i == slot_t'(slot))),
        .filter_bad_ref_i  (filter_bad_ref_i),
        .scan_bad_valid_i  (scan_bad_valid_i && (scan_bad_slot_i == slot_t'(slot))),
        .scan_bad_ref_i    (scan_bad_ref_i),
        .live_stat_valid_i (live_stat_valid_i && (live_stat_slot_i == slot_t'(slot))),
        .live_stat_bytes_i (live_stat_bytes_i),
        .stack_spill_i     (stack_spill_i[slot]),
        .stack_overflow_i  (stack_overflow_i[slot]),
        .satb_fault_valid_i(satb_fault_valid_i && (satb_fault_slot_i == slot_t'(slot))),
        .satb_fault_addr_i (satb_fault_addr_i),
        .irq_o             (irq_o[slot])
    );
  end

  // --------------------------------------------------------------------------
  // Slot choice
  // --------------------------------------------------------------------------

  // Round robin between the slots that want a fetch: the slot served last
  // waits while the other one wants a turn.
  slot_t last_slot_q;
  slot_t pick;

  assign pick = fetch_want[!last_slot_q] ? !last_slot_q : last_slot_q;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_grant
    assign grant[slot] = (seq_q == SqIdle) && fetch_want[slot] && (pick == slot_t'(slot));
  end

  // --------------------------------------------------------------------------
  // Descriptor address
  // --------------------------------------------------------------------------

  // The chosen slot's ring base and slot index hold still from the grant to
  // the end of the check, and the read waits for the window check of the
  // rings, so the two-cycle sum has settled before it is used.
  /* verilator lint_off UNUSEDSIGNAL */  // a slot address never carries past 2^48
  logic [JobWidth:0] desc_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  sbg_job_add #(
      .Width    (JobWidth),
      .LowWidth (SlotWidth),
      .HighFlops(1'b0)
  ) u_desc_addr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (job_ring_base[seq_slot_q]),
      .b_i    (JobWidth'(job_slot[seq_slot_q])),
      .carry_i(1'b0),
      .sum_o  (desc_sum)
  );

  assign desc_addr = {desc_sum[JobWidth-1:0], LineShift'(0)};

  // --------------------------------------------------------------------------
  // Descriptor beats
  // --------------------------------------------------------------------------

  logic  [DescWords-1:0][63:0] desc;
  addr_t                       disc_base;
  logic  [         15:0]       disc_blocks;
  logic                        fetch_fault_q;
  logic                        fields_ok_q;
  logic                        beat_fields_ok;
  logic                        beat_fault;
  logic                        last_beat;
  logic                        check_start_q;
  logic                        check_done;
  logic                        check_ok;

  // The discovery registers of the chosen slot hold still from its grant to
  // its completion, so they settle in the shared check like the descriptor.
  assign desc        = slot_desc[seq_slot_q];
  assign disc_base   = slot_disc_base[seq_slot_q];
  assign disc_blocks = slot_disc_blocks[seq_slot_q];

  assign beat_write  = (seq_q == SqData) && rd_rsp_valid_i;
  assign beat_fault  = rd_rsp_i.err || rd_rsp_i.poison;
  assign last_beat   = beat_write && rd_rsp_i.last;

  // Reserved bits and alignments are tested as each beat arrives, and the
  // slots store neither. Beat 0 arrives first, so the compressed flag that
  // the root alignment of beat 1 needs is already in the slot's descriptor.
  logic [BeatWords-1:0][63:0] beat_words;
  /* verilator lint_off UNUSEDSIGNAL */  // only reserved and alignment bits are tested
  logic [         63:0]       heap_va_word;
  logic [         63:0]       heap_pa_word;
  logic [         63:0]       limit_word;
  logic [         63:0]       tams_word;
  logic [         63:0]       bitmap_word;
  logic [         63:0]       live_word;
  logic [         63:0]       spill_word;
  logic [         63:0]       root_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       beat0_ok;
  logic                       beat1_ok;

  assign beat_words = rd_rsp_i.data;
  assign heap_va_word = beat_words[DescWordHeapVa%BeatWords];
  assign heap_pa_word = beat_words[DescWordHeapPa%BeatWords];
  assign limit_word = beat_words[DescWordLimit%BeatWords];
  assign tams_word = beat_words[DescWordTams%BeatWords];
  assign bitmap_word = beat_words[DescWordBitmap%BeatWords];
  assign live_word = beat_words[DescWordLive%BeatWords];
  assign spill_word = beat_words[DescWordSpill%BeatWords];
  assign root_word = beat_words[DescWordRoot%BeatWords];

  assign beat0_ok = (heap_va_word[3:0] == '0)
                    && (heap_pa_word[5:0] == '0)
                    && (heap_pa_word[63:DescFlagDiscover+1] == '0)
                    && (limit_word[5:0] == '0)
                    && (limit_word[63:OffsetWidth] == '0)
                    && (tams_word[3:0] == '0)
                    && (tams_word[63:OffsetWidth] == '0);
  assign beat1_ok = (bitmap_word[5:0] == '0)
                    && (bitmap_word[63:AddrWidth] == '0)
                    && (live_word[5:0] == '0)
                    && (live_word[63:AddrWidth] == '0)
                    && (spill_word[5:0] == '0)
                    && (root_word[1:0] == '0)
                    && (desc[DescWordHeapPa][DescFlagCompressed] || !root_word[2]);
  assign beat_fields_ok = rd_rsp_i.beat ? beat1_ok : beat0_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_fault_q <= 1'b0;
      fields_ok_q   <= 1'b1;
      check_start_q <= 1'b0;
    end else begin
      if (seq_q == SqIdle) begin
        fetch_fault_q <= 1'b0;
        fields_ok_q   <= 1'b1;
      end else if (beat_write) begin
        fetch_fault_q <= fetch_fault_q || beat_fault;
        fields_ok_q   <= fields_ok_q && beat_fields_ok;
      end

      // the descriptor register is written at the end of the last beat, so
      // the check starts one cycle later
      check_start_q <= check_enter;
    end
  end

  // --------------------------------------------------------------------------
  // Descriptor check
  // --------------------------------------------------------------------------

  sbg_job_check u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .desc_i       (desc),
      .disc_base_i  (disc_base),
      .disc_blocks_i(disc_blocks),
      .reserved_ok_i(fields_ok_q),
      .start_i      (check_start_q),
      .done_o       (check_done),
      .ok_o         (check_ok),
      .heap_end_o   (heap_end),
      .bitmap_end_o (bitmap_end),
      .live_end_o   (live_end),
      .spill_end_o  (spill_end),
      .root_end_o   (root_end),
      .disc_end_o   (disc_end)
  );

  // --------------------------------------------------------------------------
  // Window check
  // --------------------------------------------------------------------------

  logic                 window_start;
  logic                 window_busy;
  logic                 window_done;
  logic [NumRanges-1:0] window_ok;

  assign window_start = (|grant) || ((seq_q == SqCheck) && check_done && check_ok);

  sbg_job_window u_window (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (window_start),
      .rings_i         (seq_q == SqIdle),
      .desc_i          (desc),
      .heap_end_i      (heap_end),
      .bitmap_end_i    (bitmap_end),
      .live_end_i      (live_end),
      .spill_end_i     (spill_end),
      .root_end_i      (root_end),
      .disc_base_i     (disc_base),
      .disc_end_i      (disc_end),
      .slot_ranges_i   (ranges_o[seq_slot_q]),
      .satb_buf_empty_i(satb_win_empty[seq_slot_q]),
      .win_base_i      (win_base[seq_slot_q]),
      .win_limit_i     (win_limit[seq_slot_q]),
      .busy_o          (window_busy),
      .done_o          (window_done),
      .ok_o            (window_ok)
  );

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------

  logic rings_ok;

  assign rings_ok    = window_ok[RngJobRing] && window_ok[RngCplRing];
  assign fetch_fire  = rd_req_valid_o && rd_req_ready_i;
  assign check_enter = last_beat && !(fetch_fault_q || beat_fault);
  assign load        = (seq_q == SqWindow) && window_done && (&window_ok);

  // A job whose completion ring lies outside the window ends without a record.
  always_comb begin
    reject        = 1'b0;
    reject_status = StatusOk;
    reject_record = 1'b1;
    unique case (seq_q)
      SqRing: begin
        reject        = window_done && !rings_ok;
        reject_status = StatusWindow;
        reject_record = window_ok[RngCplRing];
      end
      SqData: begin
        reject        = last_beat && (fetch_fault_q || beat_fault);
        reject_status = StatusDescFault;
      end
      SqCheck: begin
        reject        = check_done && !check_ok;
        reject_status = StatusBadDesc;
      end
      SqWindow: begin
        reject        = window_done && !(&window_ok);
        reject_status = StatusWindow;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q       <= SqIdle;
      seq_slot_q  <= '0;
      last_slot_q <= '0;
    end else begin
      unique case (seq_q)
        SqIdle: begin
          if (|grant) begin
            seq_q       <= SqRing;
            seq_slot_q  <= pick;
            last_slot_q <= pick;
          end
        end
        SqRing: begin
          if (window_done) seq_q <= rings_ok ? SqFetch : SqIdle;
        end
        SqFetch:  if (fetch_fire) seq_q <= SqData;
        SqData: begin
          if (reject) seq_q <= SqIdle;
          else if (check_enter) seq_q <= SqCheck;
        end
        SqCheck: begin
          if (check_done) seq_q <= check_ok ? SqWindow : SqIdle;
        end
        SqWindow: if (window_done) seq_q <= SqIdle;
        default:  seq_q <= SqIdle;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Descriptor read
  // --------------------------------------------------------------------------

  // The read's address is kept for the memory unit's fault report, which
  // comes a cycle after the first faulted beat.
  addr_t fault_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_addr_q <= '0;
    end else if (fetch_fire) begin
      fault_addr_q <= desc_addr;
    end
  end

  always_comb begin
    rd_req_o      = '0;
    rd_req_o.slot = seq_slot_q;
    rd_req_o.rng  = RngJobRing;
    rd_req_o.addr = desc_addr;
    rd_req_o.line = 1'b1;
    rd_req_o.id   = '0;
  end

  // Every beat is taken at once, so faulted beats and beats of an aborting
  // slot never wait for room.
  assign rd_req_valid_o  = (seq_q == SqFetch);
  assign rd_room_o       = 1'b1;
  assign rd_fault_addr_o = fault_addr_q;

  // --------------------------------------------------------------------------
  // Completion records
  // --------------------------------------------------------------------------

  // A record offered and not yet taken keeps the port, so the request holds
  // still. Otherwise the slots take turns.
  logic  hold_q;
  slot_t held_q;
  slot_t turn_q;
  slot_t wr_slot;

  assign wr_slot = hold_q ? held_q : (record_valid[turn_q] ? turn_q : !turn_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      held_q <= '0;
      turn_q <= '0;
    end else begin
      hold_q <= wr_req_valid_o && !wr_req_ready_i;
      held_q <= wr_slot;
      if (wr_req_valid_o && wr_req_ready_i) begin
        turn_q <= !wr_slot;
      end
    end
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_record_ready
    assign record_ready[slot] = wr_req_ready_i && (wr_slot == slot_t'(slot));
  end

  always_comb begin
    wr_req_o      = '0;
    wr_req_o.slot = wr_slot;
    wr_req_o.rng  = RngCplRing;
    wr_req_o.addr = record_addr[wr_slot];
    wr_req_o.line = 1'b0;
    wr_req_o.data = {{DataWidth{1'b0}}, record[wr_slot]};
    wr_req_o.strb = {{StrbWidth{1'b0}}, {StrbWidth{1'b1}}};
  end

  assign wr_req_valid_o = record_valid[wr_slot];

  // --------------------------------------------------------------------------
  // Split
  // --------------------------------------------------------------------------

  logic split_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_q <= 1'b0;
    end else begin
      split_q <= &marking;
    end
  end

  assign split_o = split_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  typedef logic [AddrWidth:0] limit_t;

  a_rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rd_req_valid_o && !rd_req_ready_i) |=> (rd_req_valid_o && $stable(
      rd_req_o
  )));

  a_wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (wr_req_valid_o && !wr_req_ready_i) |=> (wr_req_valid_o && $stable(
      wr_req_o
  )));

  a_rd_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o |-> (rd_req_o.rng == RngJobRing)
                   && (rd_req_o.addr >= ranges_o[rd_req_o.slot][RngJobRing].base)
                   && ((limit_t'(rd_req_o.addr) + limit_t'(LineBytes))
                       <= ranges_o[rd_req_o.slot][RngJobRing].limit));

  a_wr_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req_valid_o |-> (wr_req_o.rng == RngCplRing)
                   && (wr_req_o.addr >= ranges_o[wr_req_o.slot][RngCplRing].base)
                   && ((limit_t'(wr_req_o.addr) + limit_t'(32))
                       <= ranges_o[wr_req_o.slot][RngCplRing].limit));

  // the read goes out only once the rings have passed the window check
  a_rd_after_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_valid_o |-> rings_ok);

  a_one_sequence :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  a_response_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_write |-> (rd_rsp_i.slot == seq_slot_q));

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_valid_i |-> (seq_q == SqData));

  a_window_idle_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_start |-> !window_busy);

  // split falls with either slot's abort
  a_split_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      job_abort_o[0]
  ) || $rose(
      job_abort_o[1]
  ) |-> !split_o);
`endif

endmodule
