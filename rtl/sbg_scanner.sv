// ============================================================================
// sbg_scanner.sv : object scanner with a window of objects in flight
// ============================================================================

module sbg_scanner
  import sbg_pkg::*;
  import sbg_scanner_pkg::*;
#(
    parameter sbg_cfg_t Cfg      = SbgDefaultCfg,
    parameter type      rd_req_t = mem_rd_req_t,
    parameter type      rd_rsp_t = mem_rd_rsp_t
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // only the heap bases, limit, TAMS and mode are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_ctx_t            ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                job_load_i,
    input  logic                job_abort_i,
    input  logic                pop_valid_i,
    input  stack_entry_t        pop_entry_i,
    output logic                pop_ready_o,
    output logic                cont_valid_o,
    output stack_entry_t        cont_entry_o,
    input  logic                cont_ready_i,
    output logic                ref_valid_o,
    output ref_t                ref_o,
    input  logic                ref_ready_i,
    output logic                clear_valid_o,
    output granule_t            clear_granule_o,
    input  logic                clear_ready_i,
    output logic                live_alloc_valid_o,
    output region_t             live_alloc_region_o,
    input  logic                live_alloc_ready_i,
    output logic                live_add_valid_o,
    output region_t             live_add_region_o,
    output logic         [35:0] live_add_bytes_o,
    output logic                live_add_ok_o,
    input  logic                live_add_ready_i,
    output logic                rd_req_valid_o,
    output rd_req_t             rd_req_o,
    input  logic                rd_req_ready_i,
    input  logic                rd_rsp_valid_i,
    input  rd_rsp_t             rd_rsp_i,
    output logic                rd_rsp_ready_o,
    output logic                bad_valid_o,
    output ref_t                bad_ref_o,
    output work_delta_t         work_inc_o,
    output work_delta_t         work_dec_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned Slots = Cfg.ScanObjects;
  localparam int unsigned SlotWidth = $clog2(Slots);
  // up to sixteen lines, all in the macro
  localparam int unsigned MacroLines = (Slots > 16) ? 16 : Slots;
  localparam int unsigned LineEntries = MacroLines;
  localparam int unsigned LineReserve = (LineEntries > 4) ? 2 : 1;
  localparam int unsigned LineWidth = $clog2(LineEntries);
  localparam int unsigned DescFills = 4;
  localparam int unsigned FillWidth = $clog2(DescFills);
  localparam int unsigned ListBuffers = 2;
  localparam int unsigned AddDepth = 2;

  // read ids: line buffer entries, then descriptor fills, then list lines
  localparam int unsigned FillIdBase = LineEntries;
  localparam int unsigned ListIdBase = FillIdBase + DescFills;

  localparam int unsigned CountWidth = 7;
  localparam int unsigned ChunkLog2 = $clog2(Cfg.ChunkSlots);
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;

  logic    flush;
  logic    compressed;
  logic [1:0] slot_log2;

  assign flush      = job_abort_i || job_load_i;
  assign compressed = ctx_i.compressed;
  assign slot_log2  = compressed ? 2'd2 : 2'd3;

  // signals used ahead of their units
  logic                header_ok;
  offset_t             s1_object_offset;
  logic                list_line_ready;
  slot_t               list_line_slot;
  mask_t               list_line_mask;
  offset_t             object_offset;
  slot_t               cont_out_slot;

  // ==========================================================================
  // Window
  // ==========================================================================

  state_e              state_q          [Slots];
  object_t             object_q         [Slots];
  word1_t              word1_q          [Slots];
  extent_t             extent_q         [Slots];
  cursor_t             cursor_q         [Slots];
  count_t              outstanding_q    [Slots];
  logic    [Slots-1:0] busy_q;
  logic    [Slots-1:0] cont_pending_q;
  logic    [Slots-1:0] alloc_pending_q;
  logic    [Slots-1:0] free_slots;
  logic    [Slots-1:0] want;
  logic    [Slots-1:0] grant;
  slot_t               pop_slot;
  slot_t               grant_slot;
  logic                grant_any;

  always_comb begin
    pop_slot   = '0;
    grant_slot = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      free_slots[i] = (state_q[i] == StFree);
      want[i]       = !busy_q[i] && !(state_q[i] inside {StFree, StHeaderWait, StDescWait,
                                                         StListWait})
                      && ((state_q[i] != StHeader) || header_ok)
                      && ((state_q[i] != StDrain)
                          || ((outstanding_q[i] == '0) && !cont_pending_q[i]
                              && !alloc_pending_q[i]));
      if (free_slots[i]) begin
        pop_slot = slot_t'(i);
      end
      if (grant[i]) begin
        grant_slot = slot_t'(i);
      end
    end
  end

  assign grant_any = (want != '0) && !flush;

  sbg_rr_arb #(
      .N(Slots)
  ) u_step_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (want),
      .ack_i (grant_any),
      .gnt_o (grant)
  );

  // ==========================================================================
  // Pop and live-byte allocation
  // ==========================================================================

  logic pop_take;
  logic alloc_in_ready;
  logic alloc_out_valid;
  slot_t alloc_out_slot;
  region_t alloc_out_region;

  typedef struct packed {
    region_t region;
    slot_t   slot;
  } alloc_item_t;

  alloc_item_t alloc_out;

  assign pop_ready_o = job_abort_i || ((free_slots != '0) && alloc_in_ready && !job_load_i);
  assign pop_take    = pop_valid_i && pop_ready_o && !flush;

  logic [$clog2(2+1)-1:0] unused_alloc_fifo_count;

  sbg_fifo #(
      .T    (alloc_item_t),
      .Depth(2)
  ) u_alloc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush),
      .in_valid_i (pop_take && (pop_entry_i.kind == EntryObject)),
      .in_data_i  ('{region: pop_entry_i.granule[GranuleWidth-1-:RegionWidth], slot: pop_slot}),
      .in_ready_o (alloc_in_ready),
      .out_valid_o(alloc_out_valid),
      .out_data_o (alloc_out),
      .out_ready_i(live_alloc_ready_i),
      .count_o    (unused_alloc_fifo_count)
  );

  assign alloc_out_slot      = alloc_out.slot;
  assign alloc_out_region    = alloc_out.region;
  assign live_alloc_valid_o  = alloc_out_valid;
  assign live_alloc_region_o = alloc_out_region;

  // ==========================================================================
  // Step pipeline, select and read
  // ==========================================================================

  logic                         s1_valid_q;
  slot_t                        s1_slot_q;
  record_t                      s1_record;
  state_e                       s1_state;
  logic       [      LoSplit:0] s1_finish_lo;
  elem_t                        s1_elem_first;
  elem_t                        s1_elem_end;
  logic       [BitmapWidth-1:0] s1_bitmap;

  logic                         s2_valid_q;
  slot_t                        s2_slot_q;
  record_t                      s2_record_q;
  state_e                       s2_state_q;
  split_cmp_t                   s2_limit_cmp_q;
  split_cmp_t                   s2_tams_cmp_q;
  logic       [    LoSplit-1:0] s2_finish_lo_q;
  logic                         s2_finish_carry_q;
  elem_t                        s2_elem_first_q;
  elem_t                        s2_elem_end_q;
  logic       [BitmapWidth-1:0] s2_bitmap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_slot_q  <= '0;
      s2_valid_q <= 1'b0;
      s2_slot_q  <= '0;
      s2_state_q <= StFree;
    end else if (flush) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= grant_any;
      s1_slot_q  <= grant_slot;
      s2_valid_q <= s1_valid_q;
      s2_slot_q  <= s1_slot_q;
      s2_state_q <= s1_state;
    end
  end

  // one read port per field array
  assign s1_record = join_record(
      object_q[s1_slot_q], word1_q[s1_slot_q], extent_q[s1_slot_q], cursor_q[s1_slot_q]
  );
  assign s1_state = state_q[s1_slot_q];
  assign s1_object_offset = offset_t'({s1_record.granule, 4'd0});
  assign s1_finish_lo = {1'b0, s1_object_offset[LoSplit-1:0]} + {1'b0, s1_record.size[LoSplit-1:0]};

  // chunk bounds and slot bitmap, rebuilt from the record
  // the chunk after the last one of a 2^32-element array needs bit 32
  assign s1_elem_first = elem_t'(s1_record.chunk) << ChunkLog2;
  assign s1_elem_end = s1_record.cont_needed ? (elem_t'(s1_record.chunk) + elem_t'(1)) << ChunkLog2
                                             : elem_t'(s1_record.length);
  assign s1_bitmap = BitmapWidth'(s1_record.word1)
                   << ({s1_record.granule[1:0], 2'd0} >> (slot_log2 - 2'd2));

  always_ff @(posedge clk_i) begin
    s2_record_q <= s1_record;
    // word 1 holds the descriptor offset in StLookup and the list offset in StLimit
    s2_limit_cmp_q <= compare_split(
        finish_t'(s1_record.word1[OffsetWidth-1:0]), finish_t'(ctx_i.heap_limit)
    );
    s2_tams_cmp_q <= compare_split(finish_t'(ctx_i.tams), s1_record.finish);
    s2_finish_lo_q <= s1_finish_lo[LoSplit-1:0];
    s2_finish_carry_q <= s1_finish_lo[LoSplit];
    s2_elem_first_q <= s1_elem_first;
    s2_elem_end_q <= s1_elem_end;
    s2_bitmap_q <= s1_bitmap;
  end

  // ==========================================================================
  // Descriptor cache
  // ==========================================================================

  logic                               desc_hit;
  logic [                      127:0] desc_data;
  logic                               desc_retry;
  logic                               desc_pending;
  logic                               fill_req;
  logic                               fill_grant;
  logic [              FillWidth-1:0] fill_id;
  logic                               desc_rsp_valid;
  logic                               wake;
  logic [$clog2(Cfg.DescEntries)-1:0] wake_index;

  sbg_scanner_desc #(
      .rd_rsp_t(rd_rsp_t),
      .Entries (Cfg.DescEntries),
      .Fills   (DescFills)
  ) u_desc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (flush),
      .lookup_i       (s1_valid_q && (s1_state == StLookup)),
      .lookup_offset_i(s1_record.word1[OffsetWidth-1:0]),
      .check_offset_i (s2_record_q.word1[OffsetWidth-1:0]),
      .hit_o          (desc_hit),
      .data_o         (desc_data),
      .retry_o        (desc_retry),
      .pending_o      (desc_pending),
      .fill_req_i     (fill_req),
      .fill_grant_o   (fill_grant),
      .fill_id_o      (fill_id),
      .rsp_valid_i    (desc_rsp_valid),
      .rsp_i          (rd_rsp_i),
      .wake_o         (wake),
      .wake_index_o   (wake_index)
  );


  // ==========================================================================
  // Line buffer and extractor
  // ==========================================================================

  logic               line_ok;
  line_entry_t        line_entry;
  logic               line_alloc;
  logic               line_alloc_header;
  mask_t              line_alloc_mask;
  logic               header_release;
  mask_t              header_release_mask;
  logic               lines_rsp_valid;
  logic               lines_rsp_ready;
  logic               capture_valid;
  slot_t              capture_slot;
  logic        [63:0] capture_word;
  logic        [31:0] capture_length;
  logic               header_done;
  slot_t              header_slot;
  logic               done_valid;
  slot_t              done_slot;

  sbg_scanner_lines #(
      .rd_rsp_t  (rd_rsp_t),
      .Entries   (LineEntries),
      .MacroLines (MacroLines),
      .Reserve   (LineReserve),
      .SlotWidth (SlotWidth)
  ) u_lines (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (flush),
      .compressed_i     (compressed),
      .alloc_line_ok_o  (line_ok),
      .alloc_header_ok_o(header_ok),
      .alloc_entry_o    (line_entry),
      .alloc_i          (line_alloc || list_line_ready),
      .alloc_header_i   (line_alloc_header),
      .alloc_slot_i     (line_alloc ? s2_slot_q : list_line_slot),
      .alloc_mask_i     (line_alloc ? line_alloc_mask : list_line_mask),
      .alloc_pos_i      (s2_record_q.granule[1:0]),
      .release_i        (header_release),
      .release_entry_i  (LineWidth'(s2_record_q.header_entry)),
      .release_mask_i   (header_release_mask),
      .rsp_valid_i      (lines_rsp_valid),
      .rsp_i            (rd_rsp_i),
      .rsp_ready_o      (lines_rsp_ready),
      .capture_valid_o  (capture_valid),
      .capture_slot_o   (capture_slot),
      .capture_word_o   (capture_word),
      .capture_length_o (capture_length),
      .header_done_o    (header_done),
      .header_slot_o    (header_slot),
      .ref_valid_o      (ref_valid_o),
      .ref_o            (ref_o),
      .ref_ready_i      (ref_ready_i),
      .done_valid_o     (done_valid),
      .done_slot_o      (done_slot)
  );

  // ==========================================================================
  // Offset list walker
  // ==========================================================================

  logic       list_start;
  logic       list_start_ready;
  logic       list_req_valid;
  offset_t    list_req_offset;
  client_id_t list_req_id;
  logic       list_req_ready;
  logic       list_rsp_valid;
  logic       list_line_valid;
  offset_t    list_line_offset;
  logic       list_done;
  slot_t      list_done_slot;
  mask_t      list_done_mask;

  sbg_scanner_list #(
      .rd_rsp_t (rd_rsp_t),
      .Buffers  (ListBuffers),
      .IdBase   (ListIdBase),
      .SlotWidth(SlotWidth)
  ) u_list (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (flush),
      .compressed_i  (compressed),
      .heap_limit_i  (ctx_i.heap_limit),
      .start_i       (list_start),
      .start_slot_i  (s2_slot_q),
      .start_list_i  (s2_record_q.word1[OffsetWidth-1:0]),
      .start_object_i(object_offset),
      .start_size_i  (s2_record_q.size),
      .start_ready_o (list_start_ready),
      .req_valid_o   (list_req_valid),
      .req_offset_o  (list_req_offset),
      .req_id_o      (list_req_id),
      .req_ready_i   (list_req_ready && !list_line_valid),
      .rsp_valid_i   (list_rsp_valid),
      .rsp_i         (rd_rsp_i),
      .line_valid_o  (list_line_valid),
      .line_offset_o (list_line_offset),
      .line_mask_o   (list_line_mask),
      .line_slot_o   (list_line_slot),
      .line_ready_i  (list_line_ready),
      .done_o        (list_done),
      .done_slot_o   (list_done_slot),
      .done_mask_o   (list_done_mask)
  );

  // ==========================================================================
  // Read requests and responses
  // ==========================================================================

  logic       step_req_valid;
  offset_t    step_req_offset;
  logic       step_req_line;
  client_id_t step_req_id;
  logic       step_req_ready;
  logic       list_issue;

  sbg_scanner_req #(
      .rd_req_t(rd_req_t)
  ) u_req (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (flush),
      .heap_pa_base_i(ctx_i.heap_pa_base),
      .step_valid_i  (step_req_valid),
      .step_offset_i (step_req_offset),
      .step_line_i   (step_req_line),
      .step_id_i     (step_req_id),
      .step_ready_o  (step_req_ready),
      .list_valid_i  (list_issue),
      .list_offset_i (list_line_valid ? list_line_offset : list_req_offset),
      .list_id_i     (list_line_valid ? client_id_t'(line_entry) : list_req_id),
      .list_ready_o  (list_req_ready),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_o      (rd_req_o),
      .rd_req_ready_i(rd_req_ready_i)
  );

  // slot lines found by the walker take a line entry; list lines have their own
  assign list_line_ready = list_line_valid && list_req_ready && line_ok && !line_alloc;
  assign list_issue      = list_line_ready || (!list_line_valid && list_req_valid);

  always_comb begin
    lines_rsp_valid = 1'b0;
    desc_rsp_valid  = 1'b0;
    list_rsp_valid  = 1'b0;
    if (rd_rsp_valid_i) begin
      if (rd_rsp_i.id < client_id_t'(FillIdBase)) begin
        lines_rsp_valid = 1'b1;
      end else if (rd_rsp_i.id < client_id_t'(ListIdBase)) begin
        desc_rsp_valid = 1'b1;
      end else begin
        list_rsp_valid = 1'b1;
      end
    end
  end

  assign rd_rsp_ready_o = lines_rsp_valid ? lines_rsp_ready : 1'b1;

  // ==========================================================================
  // Step pipeline, execute
  // ==========================================================================

  record_t next;
  state_e  next_state;
  logic    step_write;
  logic    cont_push;
  logic    cont_in_ready;
  logic    clear_push;
  logic    clear_in_ready;
  logic    add_push;
  logic    add_in_ready;
  logic    add_ok;
  logic    bad_push;
  logic    cont_retire;
  logic    outstanding_inc;
  logic    header_job_q;

  assign object_offset = offset_t'({s2_record_q.granule, 4'd0});
  assign step_write    = s2_valid_q && !flush;

  sbg_scanner_step #(
      .ChunkLog2 (ChunkLog2),
      .FillIdBase(FillIdBase),
      .LineWidth (LineWidth),
      .FillWidth (FillWidth)
  ) u_step (
      .valid_i              (s2_valid_q),
      .state_i              (s2_state_q),
      .record_i             (s2_record_q),
      .limit_cmp_i          (s2_limit_cmp_q),
      .tams_cmp_i           (s2_tams_cmp_q),
      .finish_lo_i          (s2_finish_lo_q),
      .finish_carry_i       (s2_finish_carry_q),
      .elem_first_i         (s2_elem_first_q),
      .elem_end_i           (s2_elem_end_q),
      .bitmap_i             (s2_bitmap_q),
      .object_offset_i      (object_offset),
      .compressed_i         (compressed),
      .slot_log2_i          (slot_log2),
      .header_ok_i          (header_ok),
      .line_ok_i            (line_ok),
      .line_entry_i         (line_entry),
      .step_req_ready_i     (step_req_ready),
      .desc_hit_i           (desc_hit),
      .desc_data_i          (desc_data),
      .desc_retry_i         (desc_retry),
      .desc_pending_i       (desc_pending),
      .fill_grant_i         (fill_grant),
      .fill_id_i            (fill_id),
      .cont_in_ready_i      (cont_in_ready),
      .clear_in_ready_i     (clear_in_ready),
      .add_in_ready_i       (add_in_ready),
      .alloc_pending_i      (alloc_pending_q[s2_slot_q]),
      .list_start_ready_i   (list_start_ready && !header_job_q),
      .header_job_mask_i    (list_done_mask),
      .next_o               (next),
      .next_state_o         (next_state),
      .step_req_valid_o     (step_req_valid),
      .step_req_offset_o    (step_req_offset),
      .step_req_line_o      (step_req_line),
      .step_req_id_o        (step_req_id),
      .line_alloc_o         (line_alloc),
      .line_alloc_header_o  (line_alloc_header),
      .line_alloc_mask_o    (line_alloc_mask),
      .header_release_o     (header_release),
      .header_release_mask_o(header_release_mask),
      .fill_req_o           (fill_req),
      .cont_push_o          (cont_push),
      .clear_push_o         (clear_push),
      .add_push_o           (add_push),
      .add_ok_o             (add_ok),
      .bad_push_o           (bad_push),
      .cont_retire_o        (cont_retire),
      .list_start_o         (list_start),
      .outstanding_inc_o    (outstanding_inc)
  );

  // The walker keeps the header line mask of its last list until the next
  // start, so a new list waits until that object has taken the mask.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_job_q <= 1'b0;
    end else if (flush) begin
      header_job_q <= 1'b0;
    end else if (list_done && (state_q[list_done_slot] == StListWait)) begin
      header_job_q <= 1'b1;
    end else if (step_write && (s2_state_q == StHeaderJob)) begin
      header_job_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Window state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Slots; i++) begin
        state_q[i]       <= StFree;
        outstanding_q[i] <= '0;
      end
      busy_q          <= '0;
      cont_pending_q  <= '0;
      alloc_pending_q <= '0;
    end else if (flush) begin
      for (int i = 0; i < Slots; i++) begin
        state_q[i]       <= StFree;
        outstanding_q[i] <= '0;
      end
      busy_q          <= '0;
      cont_pending_q  <= '0;
      alloc_pending_q <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        outstanding_q[i] <= outstanding_q[i]
                          + count_t'(step_write && outstanding_inc && (s2_slot_q == slot_t'(i)))
                          + count_t'(list_line_ready && (list_line_slot == slot_t'(i)))
                          - count_t'(done_valid && (done_slot == slot_t'(i)));
        if (pop_take && (pop_slot == slot_t'(i))) begin
          state_q[i] <= StHeader;
        end
        // events only move an entry in the state that expects them
        if (header_done && (header_slot == slot_t'(i)) && (state_q[i] == StHeaderWait)) begin
          state_q[i] <= (object_q[i].entry == EntryObject) ? StLookup : StSize;
        end
        if (wake && (state_q[i] == StDescWait) && (word1_q[i][4+:$clog2(
                Cfg.DescEntries
            )] == wake_index)) begin
          state_q[i] <= StLookup;
        end
        if (list_done && (list_done_slot == slot_t'(i)) && (state_q[i] == StListWait)) begin
          state_q[i] <= StHeaderJob;
        end
      end
      if (step_write) begin
        state_q[s2_slot_q] <= next_state;
        busy_q[s2_slot_q]  <= 1'b0;
      end
      if (grant_any) begin
        busy_q[grant_slot] <= 1'b1;
      end
      if (pop_take && (pop_entry_i.kind == EntryObject)) begin
        alloc_pending_q[pop_slot] <= 1'b1;
      end
      if (live_alloc_valid_o && live_alloc_ready_i) begin
        alloc_pending_q[alloc_out_slot] <= 1'b0;
      end
      if (cont_push) begin
        cont_pending_q[s2_slot_q] <= 1'b1;
      end
      if (cont_valid_o && cont_ready_i) begin
        cont_pending_q[cont_out_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_take) begin
      object_q[pop_slot]         <= '0;
      object_q[pop_slot].entry   <= pop_entry_i.kind;
      object_q[pop_slot].granule <= pop_entry_i.granule;
      object_q[pop_slot].chunk   <= pop_entry_i.chunk;
      object_q[pop_slot].kind    <= (pop_entry_i.kind == EntryObject) ? KindInstance : KindRefArray;
      word1_q[pop_slot]          <= '0;
      extent_q[pop_slot]         <= '0;
      cursor_q[pop_slot]         <= '0;
    end
    if (capture_valid && (state_q[capture_slot] == StHeaderWait)) begin
      word1_q[capture_slot]         <= word1_t'(capture_word[HeaderDescMsb:HeaderDescLsb]);
      object_q[capture_slot].length <= capture_length;
    end
    if (step_write) begin
      object_q[s2_slot_q] <= object_of(next);
      word1_q[s2_slot_q]  <= next.word1;
      extent_q[s2_slot_q] <= extent_of(next);
      cursor_q[s2_slot_q] <= cursor_of(next);
    end
  end

  // ==========================================================================
  // Continuations
  // ==========================================================================

  typedef struct packed {
    stack_entry_t entry;
    slot_t        slot;
  } cont_item_t;

  cont_item_t cont_in;
  cont_item_t cont_out;

  always_comb begin
    cont_in.entry         = '0;
    cont_in.entry.kind    = EntryContinuation;
    cont_in.entry.chunk   = s2_record_q.chunk + 1'b1;
    cont_in.entry.granule = s2_record_q.granule;
    cont_in.slot          = s2_slot_q;
  end

  logic [$clog2(2+1)-1:0] unused_cont_fifo_count;

  sbg_fifo #(
      .T    (cont_item_t),
      .Depth(2)
  ) u_cont_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush),
      .in_valid_i (cont_push && step_write),
      .in_data_i  (cont_in),
      .in_ready_o (cont_in_ready),
      .out_valid_o(cont_valid_o),
      .out_data_o (cont_out),
      .out_ready_i(cont_ready_i),
      .count_o    (unused_cont_fifo_count)
  );

  assign cont_entry_o  = cont_out.entry;
  assign cont_out_slot = cont_out.slot;

  // ==========================================================================
  // Clears and live-byte adds
  // ==========================================================================

  typedef struct packed {
    region_t region;
    bytes_t  bytes;
    logic    ok;
  } add_item_t;

  add_item_t add_out;

  logic [$clog2(2+1)-1:0] unused_clear_fifo_count;

  sbg_fifo #(
      .T    (granule_t),
      .Depth(2)
  ) u_clear_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush),
      .in_valid_i (clear_push && step_write),
      .in_data_i  (s2_record_q.granule),
      .in_ready_o (clear_in_ready),
      .out_valid_o(clear_valid_o),
      .out_data_o (clear_granule_o),
      .out_ready_i(clear_ready_i),
      .count_o    (unused_clear_fifo_count)
  );

  logic [$clog2(AddDepth+1)-1:0] unused_add_fifo_count;

  sbg_fifo #(
      .T    (add_item_t),
      .Depth(AddDepth)
  ) u_add_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(flush),
      .in_valid_i(add_push && step_write),
      .in_data_i(
      '{
          region: s2_record_q.granule[GranuleWidth-1-:RegionWidth],
          bytes: add_ok ? s2_record_q.size : '0,
          ok: add_ok
      }
      ),
      .in_ready_o(add_in_ready),
      .out_valid_o(live_add_valid_o),
      .out_data_o(add_out),
      .out_ready_i(live_add_ready_i),
      .count_o(unused_add_fifo_count)
  );

  assign live_add_region_o = add_out.region;
  assign live_add_bytes_o  = add_out.bytes;
  assign live_add_ok_o     = add_out.ok;

  // ==========================================================================
  // Bad references, rebuilt in the job's format
  // ==========================================================================

  localparam int unsigned HalfWidth = 32;

  // the object offset is registered before the first add to keep the adder off
  // the step pipeline's fanout
  logic                    bad1_valid_q;
  offset_t                 bad1_offset_q;
  logic                    bad2_valid_q;
  logic    [HalfWidth-1:0] bad2_lo_q;
  logic                    bad2_carry_q;
  offset_t                 bad2_offset_q;
  logic    [  HalfWidth:0] bad_lo_sum;

  assign bad_lo_sum = {1'b0, bad1_offset_q[HalfWidth-1:0]}
                    + {1'b0, ctx_i.heap_va_base[HalfWidth-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad1_valid_q <= 1'b0;
      bad2_valid_q <= 1'b0;
      bad_valid_o  <= 1'b0;
    end else begin
      bad1_valid_q <= bad_push && step_write;
      bad2_valid_q <= bad1_valid_q && !flush;
      bad_valid_o  <= bad2_valid_q && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q && (s2_state_q == StBad)) begin
      bad1_offset_q <= object_offset;
    end
    if (bad1_valid_q) begin
      bad2_lo_q     <= bad_lo_sum[HalfWidth-1:0];
      bad2_carry_q  <= bad_lo_sum[HalfWidth];
      bad2_offset_q <= bad1_offset_q;
    end
    if (bad2_valid_q) begin
      if (compressed) begin
        bad_ref_o <= ref_t'(bad2_offset_q) >> 3;
      end else begin
        bad_ref_o <= {
          ctx_i.heap_va_base[63:HalfWidth]
                      + HalfWidth'(bad2_offset_q[OffsetWidth-1:HalfWidth])
                      + HalfWidth'(bad2_carry_q),
          bad2_lo_q
        };
      end
    end
  end

  // ==========================================================================
  // Work events
  // ==========================================================================

  assign work_inc_o = work_delta_t'(cont_valid_o && cont_ready_i && !flush);
  assign work_dec_o = work_delta_t'(cont_retire && step_write);

  logic unused_bits;
  assign unused_bits = ^{pop_entry_i.reserved, s1_object_offset[OffsetWidth-1:LoSplit],
                         capture_word[63:HeaderDescMsb+1]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // one live add per live allocation
  logic [7:0] live_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_open_q <= '0;
    end else if (flush) begin
      live_open_q <= '0;
    end else begin
      live_open_q <= live_open_q + 8'(live_alloc_valid_o && live_alloc_ready_i)
                   - 8'(live_add_valid_o && live_add_ready_i);
    end
  end

  // continuations popped and not yet retired, against the window
  logic [7:0] cont_open_q;
  logic [7:0] cont_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cont_open_q <= '0;
    end else if (flush) begin
      cont_open_q <= '0;
    end else begin
      cont_open_q <= cont_open_q + 8'(pop_take && (pop_entry_i.kind == EntryContinuation))
                   - 8'(work_dec_o);
    end
  end

  always_comb begin
    cont_held = '0;
    for (int i = 0; i < Slots; i++) begin
      cont_held = cont_held + 8'((state_q[i] != StFree)
                                 && (object_q[i].entry == EntryContinuation));
    end
  end

  a_cont_balance :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush) cont_open_q == cont_held);

  a_live_balance :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   !(live_add_valid_o && live_add_ready_i && (live_open_q == '0)));

  a_live_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   live_open_q <= 8'(Slots + AddDepth));

  a_read_in_heap :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   rd_req_valid_o |-> ((rd_req_o.addr >= ctx_i.heap_pa_base)
                                       && (rd_req_o.addr < ctx_i.heap_pa_base
                                           + addr_t'(ctx_i.heap_limit))));

  a_read_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   rd_req_valid_o |-> (rd_req_o.id < client_id_t'(ListIdBase + ListBuffers)));

  a_cont_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   (cont_valid_o && !cont_ready_i) |=> (cont_valid_o && $stable(
      cont_entry_o
  )));

  a_add_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   (live_add_valid_o && !live_add_ready_i)
                   |=> (live_add_valid_o && $stable(
      add_out
  )));

  a_alloc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   (live_alloc_valid_o && !live_alloc_ready_i)
                   |=> (live_alloc_valid_o && $stable(
      live_alloc_region_o
  )));

  a_clear_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   (clear_valid_o && !clear_ready_i)
                   |=> (clear_valid_o && $stable(
      clear_granule_o
  )));

  a_header_job_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   (list_start && step_write) |-> !header_job_q);

  a_step_not_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   s2_valid_q |-> (state_q[s2_slot_q] != StFree));

  a_retire_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   (step_write && (add_push && add_ok || cont_retire))
                   |-> ((outstanding_q[s2_slot_q] == '0) && !cont_pending_q[s2_slot_q]
                        && !alloc_pending_q[s2_slot_q]));
`endif

endmodule
