// ============================================================================
// sbg_scanner.sv : object scanner working on lines
// ============================================================================

module sbg_scanner
  import sbg_pkg::*;
  import sbg_scanner_pkg::*;
#(
    parameter sbg_cfg_t Cfg      = SbgDefaultCfg,
    parameter type      rd_req_t = mem_rd_req_t,
    parameter type      rd_rsp_t = mem_rd_rsp_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // only the heap bases, limit, TAMS and mode are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_ctx_t                        ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            job_load_i,
    input  logic                            job_abort_i,
    input  logic                            pop_valid_i,
    input  stack_entry_t                    pop_entry_i,
    output logic                            pop_ready_o,
    output logic                            cont_valid_o,
    output stack_entry_t                    cont_entry_o,
    input  logic                            cont_ready_i,
    output logic                            ref_valid_o,
    output ref_t                            ref_o,
    input  logic                            ref_ready_i,
    output logic                            clear_valid_o,
    output granule_t                        clear_granule_o,
    input  logic                            clear_ready_i,
    output logic                            live_alloc_valid_o,
    output region_t                         live_alloc_region_o,
    input  logic                            live_alloc_ready_i,
    output logic                            live_add_valid_o,
    output region_t                         live_add_region_o,
    output logic         [            35:0] live_add_bytes_o,
    output logic                            live_add_ok_o,
    input  logic                            live_add_ready_i,
    output logic                            rd_req_valid_o,
    output rd_req_t                         rd_req_o,
    input  logic                            rd_req_ready_i,
    input  logic                            rd_rsp_valid_i,
    input  rd_rsp_t                         rd_rsp_i,
    output logic         [NumScanReads-1:0] rd_room_o,
    output logic                            bad_valid_o,
    output ref_t                            bad_ref_o,
    output work_delta_t                     work_inc_o,
    output work_delta_t                     work_dec_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned HeaderReads = Cfg.ScanHeaderReads;
  localparam int unsigned FillReads = Cfg.ScanFillReads;
  localparam int unsigned SlotReads = Cfg.ScanSlotReads;
  localparam int unsigned ListReads = 2;
  // A read id holds its line until the line leaves storage, so no kind gets
  // more lines than it has read ids. Header lines take what is left.
  localparam int unsigned ListLines = ListReads;
  localparam int unsigned SlotLines = SlotReads;
  localparam int unsigned LinesLeft = Cfg.ScanLines - ListLines - SlotLines;
  localparam int unsigned HeaderLines = (HeaderReads < LinesLeft) ? HeaderReads : LinesLeft;
  localparam int unsigned FillWidth = $clog2(FillReads);
  localparam int unsigned SlotWidth = $clog2(SlotReads);
  localparam int unsigned ListWidth = $clog2(ListReads);
  localparam int unsigned ReqDepth = 2;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned AllocDepth = 4;
  localparam int unsigned OwedWidth = 4;
  localparam int unsigned ContReads = 4;
  localparam int unsigned Parks = 2;

  typedef logic [FillWidth-1:0] fill_idx_t;
  typedef logic [SlotWidth-1:0] slot_idx_t;
  typedef logic [ListWidth-1:0] list_idx_t;
  typedef logic [OwedWidth-1:0] owed_t;

  logic flush;
  assign flush = job_abort_i || job_load_i;

  logic unused_ready_1;
  logic unused_ready_2;
  logic unused_ready_3;


  // ==========================================================================
  // Pop, header read ids and live-byte allocation
  // ==========================================================================

  // Only ContReads chunks are kept, so a continuation also takes a chunk
  // place, given back with its header read id.
  localparam int unsigned ContWidth = $clog2(ContReads);

  typedef logic [ContWidth-1:0] cont_idx_t;

  typedef struct packed {
    logic      continuation;
    cont_idx_t chunk_idx;
    granule_t  granule;
    seq_t      seq;
  } header_keep_t;

  logic         [          HeaderReads-1:0] header_busy_q;
  logic         [          HeaderReads-1:0] header_free;
  header_keep_t                             header_keep_q    [HeaderReads];
  logic         [            ContReads-1:0] chunk_busy_q;
  logic         [            ContReads-1:0] chunk_free;
  chunk_t                                   chunk_q          [  ContReads];
  read_idx_t                                header_pick;
  cont_idx_t                                chunk_pick;
  logic         [$clog2(HeaderReads+1)-1:0] header_idle;
  logic         [  $clog2(ContReads+1)-1:0] chunk_idle;
  header_rec_t                              header_rec;
  logic                                     pop_take;
  logic                                     header_req_ready;
  logic         [   $clog2(ReqDepth+1)-1:0] header_req_count;
  logic         [ $clog2(AllocDepth+1)-1:0] alloc_count;

  always_comb begin
    header_pick = '0;
    header_idle = '0;
    for (int i = HeaderReads - 1; i >= 0; i--) begin
      if (!header_busy_q[i]) begin
        header_pick = read_idx_t'(i);
      end
      header_idle = header_idle + ($clog2(HeaderReads + 1))'(!header_busy_q[i]);
    end
    chunk_pick = '0;
    chunk_idle = '0;
    for (int i = ContReads - 1; i >= 0; i--) begin
      if (!chunk_busy_q[i]) begin
        chunk_pick = cont_idx_t'(i);
      end
      chunk_idle = chunk_idle + ($clog2(ContReads + 1))'(!chunk_busy_q[i]);
    end
    chunk_free = '0;
    for (int i = 0; i < HeaderReads; i++) begin
      if (header_free[i] && header_keep_q[i].continuation) begin
        chunk_free[header_keep_q[i].chunk_idx] = 1'b1;
      end
    end
  end

  assign pop_take = pop_valid_i && pop_ready_o && !flush;

  // ready is a flop, so it leaves room for the pop taken in this cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_ready_o <= 1'b0;
    end else begin
      pop_ready_o <= job_abort_i
                  || (!job_load_i && (header_idle >= 2) && (chunk_idle >= 2)
                      && (header_req_count == '0)
                      && (alloc_count <= ($clog2(AllocDepth + 1))'(AllocDepth - 2)));
    end
  end

  // object entries popped and live-byte allocations taken, modulo 2^SeqWidth
  seq_t pop_seq_q;
  seq_t alloc_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_seq_q   <= '0;
      alloc_seq_q <= '0;
    end else if (flush) begin
      pop_seq_q   <= '0;
      alloc_seq_q <= '0;
    end else begin
      pop_seq_q   <= pop_seq_q + seq_t'(pop_take && (pop_entry_i.kind == EntryObject));
      alloc_seq_q <= alloc_seq_q + seq_t'(live_alloc_valid_o && live_alloc_ready_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_busy_q <= '0;
      chunk_busy_q  <= '0;
    end else if (flush) begin
      header_busy_q <= '0;
      chunk_busy_q  <= '0;
    end else begin
      header_busy_q <= (header_busy_q & ~header_free) | ((HeaderReads)'(pop_take) << header_pick);
      chunk_busy_q  <= (chunk_busy_q & ~chunk_free)
                     | ((ContReads)'(pop_take && (pop_entry_i.kind == EntryContinuation))
                        << chunk_pick);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_take) begin
      header_keep_q[header_pick].continuation <= (pop_entry_i.kind == EntryContinuation);
      header_keep_q[header_pick].chunk_idx    <= chunk_pick;
      header_keep_q[header_pick].granule      <= pop_entry_i.granule;
      header_keep_q[header_pick].seq          <= pop_seq_q;
    end
    if (pop_take && (pop_entry_i.kind == EntryContinuation)) begin
      chunk_q[chunk_pick] <= pop_entry_i.chunk;
    end
  end


  sbg_fifo #(
      .T    (region_t),
      .Depth(AllocDepth)
  ) u_alloc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush),
      .in_valid_i (pop_take && (pop_entry_i.kind == EntryObject)),
      .in_data_i  (pop_entry_i.granule[GranuleWidth-1-:RegionWidth]),
      .in_ready_o (unused_ready_1),
      .out_valid_o(live_alloc_valid_o),
      .out_data_o (live_alloc_region_o),
      .out_ready_i(live_alloc_ready_i),
      .count_o    (alloc_count)
  );

  // ==========================================================================
  // Read request queues, one per rank
  // ==========================================================================

  // Each queue keeps only what varies within its rank. The kind, the line
  // flag and the zero low address bits are put back at the pick.
  typedef struct packed {
    logic [GranuleWidth-3:0] addr;
    read_idx_t               index;
  } header_req_t;

  typedef struct packed {
    line_addr_t addr;
    logic       half;
    logic       line;
    fill_idx_t  index;
  } fill_req_t;

  typedef struct packed {
    line_addr_t addr;
    slot_idx_t  index;
  } slot_req_t;

  header_req_t header_req_in;
  header_req_t header_req;
  logic        header_req_valid;
  logic        header_req_take;

  assign header_req_in = '{addr: pop_entry_i.granule[GranuleWidth-1:2], index: header_pick};

  sbg_fifo #(
      .T    (header_req_t),
      .Depth(ReqDepth)
  ) u_header_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush),
      .in_valid_i (pop_take),
      .in_data_i  (header_req_in),
      .in_ready_o (header_req_ready),
      .out_valid_o(header_req_valid),
      .out_data_o (header_req),
      .out_ready_i(header_req_take),
      .count_o    (header_req_count)
  );

  // descriptor fills and list lines share one rank, one id kept for fills
  logic      [          FillReads-1:0] fill_busy_q;
  logic      [          ListReads-1:0] fill_list_q;
  list_rec_t                           list_rec_q     [ListReads];
  fill_idx_t                           list_pick;
  logic                                list_id_free;
  fill_idx_t                           fill_pick;
  logic      [$clog2(FillReads+1)-1:0] fill_idle;
  fill_req_t                           fill_req_in;
  fill_req_t                           fill_req_head;
  logic                                fill_req_push;
  logic                                fill_req_ready;
  logic                                fill_req_valid;
  logic                                fill_req_take;
  logic      [ $clog2(ReqDepth+1)-1:0] fill_req_count;

  always_comb begin
    fill_pick = '0;
    fill_idle = '0;
    for (int i = FillReads - 1; i >= 0; i--) begin
      if (!fill_busy_q[i]) begin
        fill_pick = fill_idx_t'(i);
      end
      fill_idle = fill_idle + ($clog2(FillReads + 1))'(!fill_busy_q[i]);
    end
    list_pick    = '0;
    list_id_free = 1'b0;
    for (int i = ListReads - 1; i >= 0; i--) begin
      if (!fill_busy_q[i]) begin
        list_pick    = fill_idx_t'(i);
        list_id_free = 1'b1;
      end
    end
  end

  sbg_fifo #(
      .T    (fill_req_t),
      .Depth(ReqDepth)
  ) u_fill_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush),
      .in_valid_i (fill_req_push),
      .in_data_i  (fill_req_in),
      .in_ready_o (fill_req_ready),
      .out_valid_o(fill_req_valid),
      .out_data_o (fill_req_head),
      .out_ready_i(fill_req_take),
      .count_o    (fill_req_count)
  );

  slot_req_t                          slot_req_in;
  slot_req_t                          slot_req_head;
  logic                               slot_req_push;
  logic                               slot_req_ready;
  logic                               slot_req_valid;
  logic                               slot_req_take;
  logic      [$clog2(ReqDepth+1)-1:0] slot_req_count;

  sbg_fifo #(
      .T    (slot_req_t),
      .Depth(ReqDepth)
  ) u_slot_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush),
      .in_valid_i (slot_req_push),
      .in_data_i  (slot_req_in),
      .in_ready_o (slot_req_ready),
      .out_valid_o(slot_req_valid),
      .out_data_o (slot_req_head),
      .out_ready_i(slot_req_take),
      .count_o    (slot_req_count)
  );

  // ==========================================================================
  // Translation to device addresses
  // ==========================================================================

  localparam int unsigned LoWidth = 24;
  localparam int unsigned HiWidth = AddrWidth - LoWidth;

  // every scanner read is in the heap class, so the class is not queued
  typedef struct packed {
    addr_t      addr;
    logic       line;
    client_id_t id;
  } out_req_t;

  scan_req_t                            pick;
  logic       [OffsetWidth-LoWidth-1:0] pick_high;
  logic                                 pick_valid;
  logic                                 advance;
  logic                                 low_valid_q;
  logic       [            LoWidth-1:0] low_sum_q;
  logic                                 low_carry_q;
  logic       [OffsetWidth-LoWidth-1:0] low_high_q;
  logic                                 low_line_q;
  client_id_t                           low_id_q;
  logic       [              LoWidth:0] low_sum;
  offset_t                              pick_addr;
  out_req_t                             out_in;
  out_req_t                             out_head;
  logic       [ $clog2(OutDepth+1)-1:0] out_count;

  // later ranks go first, so they never wait behind the reads that caused them
  always_comb begin
    slot_req_take = 1'b0;
    fill_req_take = 1'b0;
    header_req_take = 1'b0;
    pick = '{
        addr: line_addr_t'(header_req.addr),
        half: 1'b0,
        line: 1'b1,
        id: read_id(ScanReadHeader, header_req.index)
    };
    if (slot_req_valid) begin
      pick = '{
          addr: slot_req_head.addr,
          half: 1'b0,
          line: 1'b1,
          id: read_id(ScanReadSlot, read_idx_t'(slot_req_head.index))
      };
      slot_req_take = advance;
    end else if (fill_req_valid) begin
      pick = '{
          addr: fill_req_head.addr,
          half: fill_req_head.half,
          line: fill_req_head.line,
          id: read_id(ScanReadFill, read_idx_t'(fill_req_head.index))
      };
      fill_req_take = advance;
    end else begin
      header_req_take = advance;
    end
  end

  assign pick_valid = slot_req_valid || fill_req_valid || header_req_valid;
  // Reads in flight, with those in translation and in the output queue, stay
  // within the tags that the scanner shares with ingest. Later ranks are
  // picked first, so the ids kept for them also keep them a tag.
  localparam int unsigned FlightWidth = $clog2(Cfg.ScanIngestTagCap + 1) + 1;

  typedef logic [FlightWidth-1:0] flight_t;

  flight_t flight_q;
  flight_t flight_ahead;

  assign flight_ahead = flight_q + flight_t'(out_count) + flight_t'(low_valid_q);
  assign advance      = pick_valid && !flush && (flight_ahead < flight_t'(Cfg.ScanIngestTagCap))
                     && ((flight_t'(out_count) + flight_t'(low_valid_q)) < flight_t'(OutDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else if (flush) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + flight_t'(rd_req_valid_o && rd_req_ready_i)
                - flight_t'(rd_rsp_valid_i && rd_rsp_i.last);
    end
  end
  assign pick_addr = {pick.addr, pick.half, 5'd0};
  assign pick_high = pick_addr[OffsetWidth-1:LoWidth];
  assign low_sum   = {1'b0, pick_addr[LoWidth-1:0]} + {1'b0, ctx_i.heap_pa_base[LoWidth-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
    end else begin
      low_valid_q <= advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      low_sum_q   <= low_sum[LoWidth-1:0];
      low_carry_q <= low_sum[LoWidth];
      low_high_q  <= pick_high;
      low_line_q  <= pick.line;
      low_id_q    <= pick.id;
    end
  end

  always_comb begin
    out_in = '0;
    out_in.addr = {
      HiWidth'(low_high_q) + ctx_i.heap_pa_base[AddrWidth-1:LoWidth] + HiWidth'(low_carry_q),
      low_sum_q
    };
    out_in.line = low_line_q;
    out_in.id = low_id_q;
  end

  sbg_fifo #(
      .T    (out_req_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush),
      .in_valid_i (low_valid_q && !flush),
      .in_data_i  (out_in),
      .in_ready_o (unused_ready_2),
      .out_valid_o(rd_req_valid_o),
      .out_data_o (out_head),
      .out_ready_i(rd_req_ready_i),
      .count_o    (out_count)
  );

  always_comb begin
    rd_req_o      = '0;
    rd_req_o.rng  = RngHeap;
    rd_req_o.addr = out_head.addr;
    rd_req_o.line = out_head.line;
    rd_req_o.id   = out_head.id;
  end

  // ==========================================================================
  // Line storage and extractor
  // ==========================================================================

  logic                         gen_valid;
  slot_job_t                    gen_job;
  logic                         gen_ready;
  logic                         fill_rsp_valid;
  read_idx_t                    fill_rsp_idx;
  logic                         hdr_valid;
  line_slot_t                   hdr_line;
  read_idx_t                    hdr_id;
  desc_ref_t                    hdr_desc;
  logic         [         31:0] hdr_length;
  logic                         hdr_ready;
  logic                         list_line_valid;
  line_slot_t                   list_line;
  read_idx_t                    list_line_id;
  logic                         list_line_ready;
  logic                         list_read;
  line_slot_t                   list_read_line;
  logic         [          1:0] list_read_granule;
  logic                         list_read_grant;
  logic         [        127:0] list_data;
  logic                         obj_release;
  line_slot_t                   obj_release_line;
  read_idx_t                    obj_release_id;
  logic                         list_release;
  line_slot_t                   list_release_line;
  logic                         park_release;
  line_slot_t                   park_release_line;
  read_idx_t                    park_release_id;
  logic                         hjob_valid;
  word_mask_t                   hjob_mask;
  logic         [          2:0] hjob_free;
  logic         [SlotReads-1:0] slot_free;
  logic         [          1:0] rsp_pos;
  header_keep_t                 hdr_keep;
  logic                         slot_done;
  logic                         store_busy;
  logic                         slot_issue;
  slot_idx_t                    slot_pick;
  word_mask_t                   issue_mask;

  // The records are padded with zeros to every value of a read index, so no
  // read passes the end of the array. Those ids never occur.
  header_keep_t                 keep_padded       [2**ReadIdxWidth];

  always_comb begin
    for (int i = 0; i < 2 ** ReadIdxWidth; i++) begin
      keep_padded[i] = (i < HeaderReads) ? header_keep_q[i] : '0;
    end
  end

  // the header granule's place in its line, by the id of the beat
  assign rsp_pos  = keep_padded[read_idx_t'(rd_rsp_i.id)].granule[1:0];
  assign hdr_keep = keep_padded[hdr_id];

  sbg_scanner_store #(
      .rd_rsp_t   (rd_rsp_t),
      .HeaderLines(HeaderLines),
      .ListLines  (ListLines),
      .SlotLines  (SlotLines),
      .HeaderReads(HeaderReads),
      .ListReads  (ListReads),
      .SlotReads  (SlotReads)
  ) u_store (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .flush_i              (flush),
      .compressed_i         (ctx_i.compressed),
      .rsp_valid_i          (rd_rsp_valid_i),
      .rsp_i                (rd_rsp_i),
      .fill_is_list_i       (fill_list_q),
      .room_o               (rd_room_o),
      .header_pos_i         (rsp_pos),
      .slot_issue_i         (slot_issue),
      .slot_issue_idx_i     (read_idx_t'(slot_pick)),
      .slot_issue_mask_i    (issue_mask),
      .fill_valid_o         (fill_rsp_valid),
      .fill_idx_o           (fill_rsp_idx),
      .header_valid_o       (hdr_valid),
      .header_line_o        (hdr_line),
      .header_id_o          (hdr_id),
      .header_desc_o        (hdr_desc),
      .header_length_o      (hdr_length),
      .header_ready_i       (hdr_ready),
      .list_valid_o         (list_line_valid),
      .list_line_o          (list_line),
      .list_id_o            (list_line_id),
      .list_ready_i         (list_line_ready),
      .list_read_i          (list_read),
      .list_read_line_i     (list_read_line),
      .list_read_granule_i  (list_read_granule),
      .list_read_grant_o    (list_read_grant),
      .list_data_o          (list_data),
      .header_release_i     (obj_release),
      .header_release_line_i(obj_release_line),
      .header_release_id_i  (obj_release_id),
      .park_release_i       (park_release),
      .park_release_line_i  (park_release_line),
      .park_release_id_i    (park_release_id),
      .list_release_i       (list_release),
      .list_release_line_i  (list_release_line),
      .job_valid_i          (hjob_valid),
      .job_line_i           (obj_release_line),
      .job_mask_i           (hjob_mask),
      .job_free_o           (hjob_free),
      .header_free_o        (header_free),
      .slot_free_o          (slot_free),
      .ref_valid_o          (ref_valid_o),
      .ref_o                (ref_o),
      .ref_ready_i          (ref_ready_i),
      .slot_done_o          (slot_done),
      .busy_o               (store_busy)
  );

  // ==========================================================================
  // Lookup, checks and dispatch
  // ==========================================================================

  logic               verdict_valid;
  granule_t           verdict_granule;
  logic        [15:0] verdict_granules;
  seq_t               verdict_seq;
  logic               verdict_ok;
  logic               verdict_ready;
  logic        [ 2:0] range_free;
  logic        [ 2:0] list_free;
  logic               fill_req;
  offset_t            fill_req_offset;
  logic               fill_grant;
  logic               range_push;
  range_t             range;
  logic               list_push;
  list_start_t        list_start;
  logic        [ 1:0] obj_inc;
  logic               obj_dec;
  logic               obj_busy;

  always_comb begin
    header_rec.continuation = hdr_keep.continuation;
    header_rec.granule      = hdr_keep.granule;
    header_rec.seq          = hdr_keep.seq;
    header_rec.chunk        = '0;
    if (hdr_keep.continuation) begin
      header_rec.chunk = chunk_q[hdr_keep.chunk_idx];
    end
  end

  sbg_scanner_object #(
      .rd_rsp_t   (rd_rsp_t),
      .DescEntries(Cfg.DescEntries),
      .FillReads  (FillReads),
      .ChunkSlots (Cfg.ChunkSlots),
      .Parks      (Parks)
  ) u_object (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush),
      .ctx_i              (ctx_i),
      .header_valid_i     (hdr_valid),
      .header_line_i      (hdr_line),
      .header_id_i        (hdr_id),
      .header_rec_i       (header_rec),
      .header_desc_i      (hdr_desc),
      .header_length_i    (hdr_length),
      .header_ready_o     (hdr_ready),
      .verdict_valid_i    (verdict_valid),
      .verdict_granule_i  (verdict_granule),
      .verdict_granules_i (verdict_granules),
      .verdict_seq_i      (verdict_seq),
      .verdict_ok_i       (verdict_ok),
      .verdict_ready_o    (verdict_ready),
      .range_free_i       (range_free),
      .list_free_i        (list_free),
      .job_free_i         (hjob_free),
      .fill_req_o         (fill_req),
      .fill_req_offset_o  (fill_req_offset),
      .fill_grant_i       (fill_grant),
      .fill_grant_idx_i   (fill_pick),
      .fill_valid_i       (fill_rsp_valid),
      .fill_idx_i         (fill_idx_t'(fill_rsp_idx)),
      .fill_rsp_i         (rd_rsp_i),
      .release_o          (obj_release),
      .release_line_o     (obj_release_line),
      .release_id_o       (obj_release_id),
      .park_release_o     (park_release),
      .park_release_line_o(park_release_line),
      .park_release_id_o  (park_release_id),
      .job_push_o         (hjob_valid),
      .job_mask_o         (hjob_mask),
      .range_push_o       (range_push),
      .range_o            (range),
      .list_push_o        (list_push),
      .list_o             (list_start),
      .work_inc_o         (obj_inc),
      .work_dec_o         (obj_dec),
      .clear_valid_o      (clear_valid_o),
      .clear_granule_o    (clear_granule_o),
      .clear_ready_i      (clear_ready_i),
      .live_add_valid_o   (live_add_valid_o),
      .live_add_region_o  (live_add_region_o),
      .live_add_bytes_o   (live_add_bytes_o),
      .live_add_ok_o      (live_add_ok_o),
      .live_add_ready_i   (live_add_ready_i),
      .alloc_seq_i        (alloc_seq_q),
      .alloc_pending_i    (3'(alloc_count)),
      .bad_valid_o        (bad_valid_o),
      .bad_ref_o          (bad_ref_o),
      .busy_o             (obj_busy)
  );

  // ==========================================================================
  // Line generator
  // ==========================================================================

  logic range_done;
  logic cont_done;
  logic gen_busy;

  sbg_scanner_gen u_gen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .compressed_i(ctx_i.compressed),
      .range_push_i(range_push),
      .range_i     (range),
      .range_free_o(range_free),
      .job_valid_o (gen_valid),
      .job_o       (gen_job),
      .job_ready_i (gen_ready),
      .cont_valid_o(cont_valid_o),
      .cont_entry_o(cont_entry_o),
      .cont_ready_i(cont_ready_i),
      .range_done_o(range_done),
      .cont_done_o (cont_done),
      .busy_o      (gen_busy)
  );

  // ==========================================================================
  // Offset list walker
  // ==========================================================================

  logic      walk_valid;
  slot_job_t walk_job;
  logic      walk_ready;
  logic      next_valid;
  list_rec_t next_rec;
  list_idx_t next_id;
  logic      next_ready;
  logic      list_done;
  logic      list_busy;

  sbg_scanner_list #(
      .ListReads(ListReads)
  ) u_list (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .ctx_i             (ctx_i),
      .line_valid_i      (list_line_valid),
      .line_i            (list_line),
      .line_id_i         (list_idx_t'(list_line_id)),
      .line_rec_i        (list_rec_q[list_idx_t'(list_line_id)]),
      .line_ready_o      (list_line_ready),
      .read_o            (list_read),
      .read_line_o       (list_read_line),
      .read_granule_o    (list_read_granule),
      .read_grant_i      (list_read_grant),
      .read_data_i       (list_data),
      .verdict_valid_o   (verdict_valid),
      .verdict_granule_o (verdict_granule),
      .verdict_granules_o(verdict_granules),
      .verdict_seq_o     (verdict_seq),
      .verdict_ok_o      (verdict_ok),
      .verdict_ready_i   (verdict_ready),
      .job_valid_o       (walk_valid),
      .job_o             (walk_job),
      .job_ready_i       (walk_ready),
      .next_valid_o      (next_valid),
      .next_rec_o        (next_rec),
      .next_id_o         (next_id),
      .next_ready_i      (next_ready),
      .release_o         (list_release),
      .release_line_o    (list_release_line),
      .done_o            (list_done),
      .busy_o            (list_busy)
  );

  // ==========================================================================
  // Fill and list read ids
  // ==========================================================================

  // list starts wait in a small queue until an id is free
  list_start_t                   list_head;
  logic                          list_head_valid;
  logic                          list_issue;
  logic        [$clog2(2+1)-1:0] list_count;

  sbg_fifo #(
      .T    (list_start_t),
      .Depth(2)
  ) u_list_start (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush),
      .in_valid_i (list_push),
      .in_data_i  (list_start),
      .in_ready_o (unused_ready_3),
      .out_valid_o(list_head_valid),
      .out_data_o (list_head),
      .out_ready_i(list_issue),
      .count_o    (list_count)
  );

  assign list_free = 3'(2) - 3'(list_count);

  // one push a cycle: the next list line, then a fill, then a new list
  assign next_ready = fill_req_ready && !flush;
  assign fill_grant = fill_req && fill_req_ready && (fill_idle != '0) && !next_valid && !flush;
  assign list_issue = list_head_valid && fill_req_ready && (fill_idle >= 2) && list_id_free
                   && !next_valid
                   && !fill_grant && !flush;
  assign fill_req_push = next_ready && next_valid || fill_grant || list_issue;

  always_comb begin
    if (next_valid) begin
      fill_req_in = '{addr: next_rec.line, half: 1'b0, line: 1'b1, index: fill_idx_t'(next_id)};
    end else if (fill_grant) begin
      fill_req_in = '{
          addr: fill_req_offset[OffsetWidth-1:6],
          half: fill_req_offset[5],
          line: 1'b0,
          index: fill_pick
      };
    end else begin
      fill_req_in = '{addr: list_head.line, half: 1'b0, line: 1'b1, index: list_pick};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_busy_q <= '0;
      fill_list_q <= '0;
    end else if (flush) begin
      fill_busy_q <= '0;
      fill_list_q <= '0;
    end else begin
      if (fill_grant) begin
        fill_busy_q[fill_pick] <= 1'b1;
      end
      if (list_issue) begin
        fill_busy_q[list_pick] <= 1'b1;
      end
      // list lines use only the lowest fill ids
      for (int i = 0; i < ListReads; i++) begin
        if (fill_grant && (fill_pick == fill_idx_t'(i))) begin
          fill_list_q[i] <= 1'b0;
        end
        if (list_issue && (list_pick == fill_idx_t'(i))) begin
          fill_list_q[i] <= 1'b1;
        end
      end
      if (fill_rsp_valid) begin
        fill_busy_q[fill_idx_t'(fill_rsp_idx)] <= 1'b0;
      end
      if (list_done) begin
        fill_busy_q[fill_idx_t'(next_id)] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (list_issue) begin
      list_rec_q[list_idx_t'(list_pick)] <= '{
          first: 1'b1,
          granule: list_head.granule,
          seq: list_head.seq,
          granules: list_head.granules,
          line: list_head.line,
          count: '0
      };
    end
    if (next_valid && next_ready) begin
      list_rec_q[next_id] <= next_rec;
    end
  end

  // ==========================================================================
  // Slot reads, where their work is counted
  // ==========================================================================

  logic      [SlotReads-1:0] slot_busy_q;
  logic                      slot_any;
  logic                      take_walk;
  slot_job_t                 job;
  logic                      count_room;

  always_comb begin
    slot_pick = '0;
    slot_any  = 1'b0;
    for (int i = SlotReads - 1; i >= 0; i--) begin
      if (!slot_busy_q[i]) begin
        slot_pick = slot_idx_t'(i);
        slot_any  = 1'b1;
      end
    end
  end

  // The walker goes first, as it holds a list line. A slot read waits in a
  // cycle in which dispatch adds two items, to keep the adds to three.
  assign count_room = (obj_inc != 2'd2) && slot_any && slot_req_ready && !flush;
  assign take_walk = walk_valid;
  assign job = take_walk ? walk_job : gen_job;
  assign walk_ready = count_room;
  assign gen_ready = !take_walk && count_room;

  assign slot_issue = (walk_valid || gen_valid) && count_room;
  assign issue_mask = job.mask;
  assign slot_req_push = slot_issue;
  assign slot_req_in = '{addr: job.line, index: slot_pick};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
    end else if (flush) begin
      slot_busy_q <= '0;
    end else begin
      slot_busy_q <= (slot_busy_q & ~slot_free) | ((SlotReads)'(slot_issue) << slot_pick);
    end
  end

  // ==========================================================================
  // Work events
  // ==========================================================================

  // Removals may lag by a few cycles without harm, so they are collected
  // here and given out at most three a cycle. Adds are never delayed.
  owed_t owed_q;
  owed_t owed_new;
  owed_t owed_out;

  assign owed_new = owed_t'(slot_done) + owed_t'(range_done) + owed_t'(cont_done)
                  + owed_t'(obj_dec) + owed_t'(list_done);
  assign owed_out = (owed_q > owed_t'(3)) ? owed_t'(3) : owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (flush) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q - owed_out + owed_new;
    end
  end

  assign work_inc_o = flush ? '0 : work_delta_t'(obj_inc) + work_delta_t'(slot_issue)
                                 + work_delta_t'(cont_done);
  assign work_dec_o = flush ? '0 : work_delta_t'(owed_out);

  logic unused_bits;
  assign unused_bits = ^{pop_entry_i.reserved, header_req_ready, store_busy, obj_busy,
                         unused_ready_1, unused_ready_2, unused_ready_3,
                         gen_busy, list_busy, slot_req_count, fill_req_count,
                         list_line_id[ReadIdxWidth-1:ListWidth], fill_rsp_idx,
                         fill_req_offset[4:0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_header_id_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   hdr_valid |-> ({1'b0, hdr_id} < (ReadIdxWidth + 1)'(HeaderReads)));

  a_read_in_heap :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   rd_req_valid_o |-> ((rd_req_o.addr >= ctx_i.heap_pa_base)
                                       && ({1'b0, rd_req_o.addr} < {1'b0, ctx_i.heap_pa_base}
                                           + (AddrWidth + 1)'(ctx_i.heap_limit))));

  a_read_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   rd_req_valid_o |-> (rd_req_o.line ? (rd_req_o.addr[5:0] == '0)
                                                     : (rd_req_o.addr[4:0] == '0)));

  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   (rd_req_valid_o && !rd_req_ready_i) |=> (rd_req_valid_o && $stable(
      rd_req_o
  )));

  a_alloc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   (live_alloc_valid_o && !live_alloc_ready_i)
                   |=> (live_alloc_valid_o && $stable(
      live_alloc_region_o
  )));

  a_header_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   pop_take |-> !header_busy_q[header_pick]);

  a_header_req_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush) pop_take |-> header_req_ready);

  a_slot_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   slot_issue |-> !slot_busy_q[slot_pick]);

  a_freed_ids_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   ((header_free & ~header_busy_q) == '0) && ((slot_free & ~slot_busy_q) == '0));

  a_owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush) owed_q <= owed_t'(8));

  a_fill_id_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   fill_rsp_valid |-> fill_busy_q[fill_idx_t'(fill_rsp_idx)]);

  a_fill_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   fill_grant |-> !fill_busy_q[fill_pick]);

  a_list_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   list_issue |-> !fill_busy_q[list_pick]);
`endif

endmodule
