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
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // only the heap bases, limits, TAMS, modes and discovery fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_ctx_t      [    NumSlots-1:0] ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [    NumSlots-1:0] job_load_i,
    input  logic          [    NumSlots-1:0] job_abort_i,
    input  logic                             split_i,
    input  logic                             pop_valid_i,
    input  stack_entry_t                     pop_entry_i,
    output logic                             pop_ready_o,
    output logic                             cont_valid_o,
    output stack_entry_t                     cont_entry_o,
    input  logic                             cont_ready_i,
    output logic                             ref_valid_o,
    output slot_t                            ref_slot_o,
    output ref_t                             ref_o,
    output referent_tag_t                    ref_tag_o,
    input  logic                             ref_ready_i,
    output logic                             clear_valid_o,
    output slot_t                            clear_slot_o,
    output granule_t                         clear_granule_o,
    input  logic                             clear_ready_i,
    output logic                             live_split_o,
    output logic                             live_alloc_valid_o,
    output slot_t                            live_alloc_slot_o,
    output region_t                          live_alloc_region_o,
    input  logic                             live_alloc_ready_i,
    output logic                             live_add_valid_o,
    output slot_t                            live_add_slot_o,
    output region_t                          live_add_region_o,
    output logic          [            35:0] live_add_bytes_o,
    output logic                             live_add_ok_o,
    input  logic                             live_add_ready_i,
    output logic                             rd_req_valid_o,
    output rd_req_t                          rd_req_o,
    input  logic                             rd_req_ready_i,
    input  logic                             rd_rsp_valid_i,
    input  rd_rsp_t                          rd_rsp_i,
    output logic          [NumScanReads-1:0] rd_room_o,
    output addr_t                            rd_fault_addr_o,
    output logic                             bad_valid_o,
    output slot_t                            bad_slot_o,
    output ref_t                             bad_ref_o,
    output work_delta_t   [    NumSlots-1:0] work_inc_o,
    output work_delta_t   [    NumSlots-1:0] work_dec_o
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

  // A slot is dropped from its abort to its next load. Its abort marks every
  // item it has queued as dead wherever the item stands, and a dead item is
  // taken out at the head of its queue, even once its slot has loaded again.
  // So the other slot's items move on in order, the abort never waits on
  // them, and every read id and line a dead item holds is given back.
  slot_set_t                      kill;
  slot_set_t                      dead_q;
  slot_set_t                      compressed;
  logic      [NumSlots-1:0][63:0] soft_clock;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= '0;
    end else begin
      dead_q <= (dead_q | job_abort_i) & ~job_load_i;
    end
  end

  assign kill = job_abort_i | dead_q;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      compressed[s] = ctx_i[s].compressed;
      soft_clock[s] = ctx_i[s].soft_clock;
    end
  end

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
    slot_t     slot;
    logic      continuation;
    cont_idx_t chunk_idx;
    granule_t  granule;
    seq_t      seq;
  } header_keep_t;

  logic         [          HeaderReads-1:0] header_busy_q;
  logic         [          HeaderReads-1:0] header_free;
  logic         [          HeaderReads-1:0] header_stored_free;
  logic         [          HeaderReads-1:0] header_cancel;
  logic         [            SlotReads-1:0] slot_cancel;
  header_keep_t                             header_keep_q      [HeaderReads];
  logic         [            ContReads-1:0] chunk_busy_q;
  logic         [            ContReads-1:0] chunk_free;
  chunk_t                                   chunk_q            [  ContReads];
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

  // --------------------------------------------------------------------------
  // Objects of each slot between pop and live add
  // --------------------------------------------------------------------------

  // A slot at its live-byte share allocates only over an idle entry of its
  // own, and an entry stays pinned from its allocation to its add. Objects
  // finish out of order, so with every entry it may take pinned, the
  // allocation at the head could wait on adds held behind a younger add that
  // waits on it. The scanner therefore keeps the objects between pop and add
  // at or below the entries that their slots may take: Entries for both
  // slots together, and Share for each slot while split. The live-byte unit
  // enters its split only once each slot is within its share, because a slot
  // may hold more objects than its share when the split rises.
  localparam int unsigned ObjectShare = Cfg.LiveSplitShare;
  localparam int unsigned ObjectLimit = Cfg.LiveEntries;
  localparam int unsigned ObjectWidth = $clog2(ObjectLimit + 1);

  typedef logic [ObjectWidth-1:0] object_count_t;
  typedef logic [ObjectWidth:0] object_total_t;

  object_count_t [NumSlots-1:0] object_count_q;
  object_count_t [NumSlots-1:0] object_next;
  object_total_t                object_total_next;
  logic          [NumSlots-1:0] object_room_q;
  logic          [NumSlots-1:0] object_pop;
  logic          [NumSlots-1:0] object_add;
  logic                         objects_in_share;
  logic                         live_split_q;

  for (genvar s = 0; s < NumSlots; s++) begin : g_objects
    assign object_pop[s]  = pop_take && (pop_entry_i.kind == EntryObject)
                            && (pop_entry_i.slot == slot_t'(s));
    assign object_add[s] = live_add_valid_o && live_add_ready_i && (live_add_slot_o == slot_t'(s));
    assign object_next[s] = kill[s] ? '0 : object_count_q[s] + object_count_t'(object_pop[s])
                                           - object_count_t'(object_add[s]);
  end

  assign object_total_next = object_total_t'(object_next[0])
                           + object_total_t'(object_next[NumSlots-1]);
  assign objects_in_share  = (object_next[0] <= object_count_t'(ObjectShare))
                           && (object_next[NumSlots-1] <= object_count_t'(ObjectShare));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      object_count_q <= '0;
      object_room_q  <= '1;
      live_split_q   <= 1'b0;
    end else begin
      object_count_q <= object_next;
      for (int s = 0; s < NumSlots; s++) begin
        object_room_q[s] <= (object_total_next < object_total_t'(ObjectLimit))
                            && (!split_i || (object_next[s] < object_count_t'(ObjectShare)));
      end
      live_split_q <= split_i && (live_split_q || objects_in_share);
    end
  end

  assign live_split_o = live_split_q && split_i;

  // An entry of an aborting slot is taken and dropped at once.
  logic pop_room_q;
  logic pop_drop;

  assign header_free = header_stored_free | header_cancel;
  assign pop_drop = kill[pop_entry_i.slot];
  assign pop_ready_o = (pop_room_q && ((pop_entry_i.kind != EntryObject)
                                       || object_room_q[pop_entry_i.slot])) || pop_drop;
  assign pop_take = pop_valid_i && pop_ready_o && !pop_drop;

  // room is a flop, so it leaves room for the pop taken in this cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_room_q <= 1'b0;
    end else begin
      pop_room_q <= (header_idle >= 2) && (chunk_idle >= 2) && (header_req_count == '0)
                 && (alloc_count <= ($clog2(AllocDepth + 1))'(AllocDepth - 2));
    end
  end

  // object entries popped and live-byte allocations taken, modulo 2^SeqWidth
  seq_t pop_seq_q;
  seq_t alloc_seq_q;

  // both slots' objects are numbered together, and a dropped allocation
  // counts as taken
  logic alloc_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_seq_q   <= '0;
      alloc_seq_q <= '0;
    end else begin
      pop_seq_q   <= pop_seq_q + seq_t'(pop_take && (pop_entry_i.kind == EntryObject));
      alloc_seq_q <= alloc_seq_q + seq_t'(live_alloc_valid_o && live_alloc_ready_i || alloc_drop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_busy_q <= '0;
      chunk_busy_q  <= '0;
    end else begin
      header_busy_q <= (header_busy_q & ~header_free) | ((HeaderReads)'(pop_take) << header_pick);
      chunk_busy_q  <= (chunk_busy_q & ~chunk_free)
                     | ((ContReads)'(pop_take && (pop_entry_i.kind == EntryContinuation))
                        << chunk_pick);
    end
  end

  // A header line can wait in the store behind the other slot's objects for
  // longer than an abort lasts, so the abort marks every header read of its
  // slot. A marked header is dropped even once the slot has loaded again.
  logic [    HeaderReads-1:0] header_stale_q;
  logic [2**ReadIdxWidth-1:0] stale_padded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_stale_q <= '0;
    end else begin
      for (int i = 0; i < HeaderReads; i++) begin
        if (kill[header_keep_q[i].slot]) begin
          header_stale_q[i] <= 1'b1;
        end
      end
      if (pop_take) begin
        header_stale_q[header_pick] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_take) begin
      header_keep_q[header_pick].slot         <= pop_entry_i.slot;
      header_keep_q[header_pick].continuation <= (pop_entry_i.kind == EntryContinuation);
      header_keep_q[header_pick].chunk_idx    <= chunk_pick;
      header_keep_q[header_pick].granule      <= pop_entry_i.granule;
      header_keep_q[header_pick].seq          <= pop_seq_q;
    end
    if (pop_take && (pop_entry_i.kind == EntryContinuation)) begin
      chunk_q[chunk_pick] <= pop_entry_i.chunk;
    end
  end


  region_t alloc_head;
  slot_t   alloc_slot;

  sbg_scanner_queue #(
      .T    (region_t),
      .Depth(AllocDepth)
  ) u_alloc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill),
      .in_valid_i (pop_take && (pop_entry_i.kind == EntryObject)),
      .in_slot_i  (pop_entry_i.slot),
      .in_live_i  (1'b1),
      .in_data_i  (pop_entry_i.granule[GranuleWidth-1-:RegionWidth]),
      .in_ready_o (unused_ready_1),
      .out_valid_o(live_alloc_valid_o),
      .out_dead_o (alloc_drop),
      .out_slot_o (alloc_slot),
      .out_data_o (alloc_head),
      .out_ready_i(live_alloc_ready_i),
      .count_o    (alloc_count)
  );

  assign live_alloc_slot_o   = alloc_slot;
  assign live_alloc_region_o = alloc_head;

  // ==========================================================================
  // Read request queues, one per rank
  // ==========================================================================

  // Each queue keeps only what varies within its rank. The kind, the line
  // flag and the zero low address bits are put back at the pick.
  // A queued read of an aborted slot goes on to the output queue, which
  // drops it there and gives its read id back.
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
  slot_t       header_req_slot;
  logic        header_req_dead;
  logic        header_req_valid;
  logic        header_req_take;

  assign header_req_in = '{addr: pop_entry_i.granule[GranuleWidth-1:2], index: header_pick};

  sbg_scanner_queue #(
      .T       (header_req_t),
      .Depth   (ReqDepth),
      .DropDead(1'b0)
  ) u_header_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill),
      .in_valid_i (pop_take),
      .in_slot_i  (pop_entry_i.slot),
      .in_live_i  (1'b1),
      .in_data_i  (header_req_in),
      .in_ready_o (header_req_ready),
      .out_valid_o(header_req_valid),
      .out_dead_o (header_req_dead),
      .out_slot_o (header_req_slot),
      .out_data_o (header_req),
      .out_ready_i(header_req_take),
      .count_o    (header_req_count)
  );

  // descriptor fills and list lines share one rank, one id kept for fills
  logic      [          FillReads-1:0] fill_busy_q;
  logic      [          ListReads-1:0] fill_list_q;
  list_rec_t                           list_rec_q         [ListReads];
  fill_idx_t                           list_pick;
  logic                                list_id_free;
  fill_idx_t                           fill_pick;
  logic      [$clog2(FillReads+1)-1:0] fill_idle;
  fill_req_t                           fill_req_in;
  slot_t                               fill_req_in_slot;
  fill_req_t                           fill_req_head;
  slot_t                               fill_req_head_slot;
  logic                                fill_req_dead;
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

  sbg_scanner_queue #(
      .T       (fill_req_t),
      .Depth   (ReqDepth),
      .DropDead(1'b0)
  ) u_fill_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill),
      .in_valid_i (fill_req_push),
      .in_slot_i  (fill_req_in_slot),
      .in_live_i  (1'b1),
      .in_data_i  (fill_req_in),
      .in_ready_o (fill_req_ready),
      .out_valid_o(fill_req_valid),
      .out_dead_o (fill_req_dead),
      .out_slot_o (fill_req_head_slot),
      .out_data_o (fill_req_head),
      .out_ready_i(fill_req_take),
      .count_o    (fill_req_count)
  );

  slot_req_t                          slot_req_in;
  slot_t                              slot_req_in_slot;
  slot_req_t                          slot_req_head;
  slot_t                              slot_req_head_slot;
  logic                               slot_req_dead;
  logic                               slot_req_push;
  logic                               slot_req_ready;
  logic                               slot_req_valid;
  logic                               slot_req_take;
  logic      [$clog2(ReqDepth+1)-1:0] slot_req_count;

  sbg_scanner_queue #(
      .T       (slot_req_t),
      .Depth   (ReqDepth),
      .DropDead(1'b0)
  ) u_slot_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill),
      .in_valid_i (slot_req_push),
      .in_slot_i  (slot_req_in_slot),
      .in_live_i  (1'b1),
      .in_data_i  (slot_req_in),
      .in_ready_o (slot_req_ready),
      .out_valid_o(slot_req_valid),
      .out_dead_o (slot_req_dead),
      .out_slot_o (slot_req_head_slot),
      .out_data_o (slot_req_head),
      .out_ready_i(slot_req_take),
      .count_o    (slot_req_count)
  );

  // ==========================================================================
  // Translation to device addresses
  // ==========================================================================

  // Every scanner read is in the heap class, so the class is not queued. The
  // heap base is a multiple of 64, so bits 4:0 of every address are zero and
  // are not kept.
  localparam int unsigned DevWidth = AddrWidth - 5;
  localparam int unsigned PickWidth = LineAddrWidth + 1;
  localparam int unsigned LowWidth = (DevWidth + 1) / 2;
  localparam int unsigned HighWidth = DevWidth - LowWidth;
  localparam int unsigned HighLsb = LowWidth + 5;
  localparam int unsigned HighOffsetWidth = PickWidth - LowWidth;

  typedef logic [DevWidth-1:0] dev_addr_t;
  typedef logic [HighWidth-1:0] high_addr_t;

  typedef struct packed {
    dev_addr_t  addr;
    logic       line;
    client_id_t id;
  } out_req_t;

  scan_req_t                           pick;
  logic                                pick_valid;
  logic                                pick_live;
  logic                                advance;
  logic                                issue_valid_q;
  logic                                issue_live_q;
  slot_t                               issue_slot_q;
  logic       [         PickWidth-1:0] issue_offset_q;
  logic       [          LowWidth-2:0] issue_base_q;
  logic                                issue_line_q;
  client_id_t                          issue_id_q;
  logic       [            LowWidth:0] issue_low;
  logic                                sum_valid_q;
  logic                                sum_live_q;
  slot_t                               sum_slot_q;
  logic       [            LowWidth:0] sum_low_q;
  logic       [   HighOffsetWidth-1:0] sum_offset_q;
  high_addr_t                          sum_base_q;
  logic                                sum_line_q;
  client_id_t                          sum_id_q;
  out_req_t                            out_in;
  out_req_t                            out_head;
  slot_t                               out_slot;
  logic                                out_valid;
  logic                                out_drop;
  logic       [$clog2(OutDepth+1)-1:0] out_count;

  // later ranks go first, so they never wait behind the reads that caused them
  always_comb begin
    slot_req_take = 1'b0;
    fill_req_take = 1'b0;
    header_req_take = 1'b0;
    pick = '{
        slot: header_req_slot,
        addr: line_addr_t'(header_req.addr),
        half: 1'b0,
        line: 1'b1,
        id: read_id(ScanReadHeader, header_req.index)
    };
    pick_live = !header_req_dead;
    if (slot_req_valid) begin
      pick = '{
          slot: slot_req_head_slot,
          addr: slot_req_head.addr,
          half: 1'b0,
          line: 1'b1,
          id: read_id(ScanReadSlot, read_idx_t'(slot_req_head.index))
      };
      pick_live = !slot_req_dead;
      slot_req_take = advance;
    end else if (fill_req_valid) begin
      pick = '{
          slot: fill_req_head_slot,
          addr: fill_req_head.addr,
          half: fill_req_head.half,
          line: fill_req_head.line,
          id: read_id(ScanReadFill, read_idx_t'(fill_req_head.index))
      };
      pick_live = !fill_req_dead;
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

  // both address stages count against the output queue's room
  flight_t out_ahead;

  assign out_ahead = flight_t'(out_count) + flight_t'(issue_valid_q) + flight_t'(sum_valid_q);
  assign flight_ahead = flight_q + out_ahead;
  assign advance      = pick_valid && (flight_ahead < flight_t'(Cfg.ScanIngestTagCap))
                     && (out_ahead < flight_t'(OutDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + flight_t'(rd_req_valid_o && rd_req_ready_i)
                - flight_t'(rd_rsp_valid_i && rd_rsp_i.last);
    end
  end

  // ---- address stage 1, low half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      sum_valid_q   <= 1'b0;
    end else begin
      issue_valid_q <= advance;
      sum_valid_q   <= issue_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      issue_live_q   <= pick_live;
      issue_slot_q   <= pick.slot;
      issue_offset_q <= {pick.addr, pick.half};
      issue_base_q   <= ctx_i[pick.slot].heap_pa_base[6+:LowWidth-1];
      issue_line_q   <= pick.line;
      issue_id_q     <= pick.id;
    end
  end

  assign issue_low = {1'b0, issue_base_q, 1'b0} + {1'b0, issue_offset_q[LowWidth-1:0]};

  // ---- address stage 2, high half and carry
  always_ff @(posedge clk_i) begin
    if (issue_valid_q) begin
      sum_live_q   <= issue_live_q && !kill[issue_slot_q];
      sum_slot_q   <= issue_slot_q;
      sum_low_q    <= issue_low;
      sum_offset_q <= issue_offset_q[PickWidth-1:LowWidth];
      sum_base_q   <= ctx_i[issue_slot_q].heap_pa_base[AddrWidth-1:HighLsb];
      sum_line_q   <= issue_line_q;
      sum_id_q     <= issue_id_q;
    end
  end

  assign out_in = '{
          addr: {
            sum_base_q + high_addr_t'(sum_offset_q) + high_addr_t'(sum_low_q[LowWidth]),
            sum_low_q[LowWidth-1:0]
          },
          line: sum_line_q,
          id: sum_id_q
      };

  // A read of an aborted slot is dropped here, before it is issued, and its
  // read id is given back.
  sbg_scanner_queue #(
      .T    (out_req_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill),
      .in_valid_i (sum_valid_q),
      .in_slot_i  (sum_slot_q),
      .in_live_i  (sum_live_q),
      .in_data_i  (out_in),
      .in_ready_o (unused_ready_2),
      .out_valid_o(out_valid),
      .out_dead_o (out_drop),
      .out_slot_o (out_slot),
      .out_data_o (out_head),
      .out_ready_i(rd_req_ready_i),
      .count_o    (out_count)
  );

  scan_read_e out_kind;
  read_idx_t  out_idx;
  logic       fill_cancel;

  assign rd_req_valid_o = out_valid;
  assign out_kind       = scan_read_e'(out_head.id[ScanKindLsb+:2]);
  assign out_idx        = read_idx_t'(out_head.id);
  assign fill_cancel    = out_drop && (out_kind == ScanReadFill);

  always_comb begin
    header_cancel = '0;
    slot_cancel   = '0;
    if (out_drop && (out_kind == ScanReadHeader)) begin
      header_cancel[out_idx] = 1'b1;
    end
    if (out_drop && (out_kind == ScanReadSlot)) begin
      slot_cancel[slot_idx_t'(out_idx)] = 1'b1;
    end
  end

  always_comb begin
    rd_req_o      = '0;
    rd_req_o.slot = out_slot;
    rd_req_o.rng  = RngHeap;
    rd_req_o.addr = {out_head.addr, 5'd0};
    rd_req_o.line = out_head.line;
    rd_req_o.id   = out_head.id;
  end

  // ==========================================================================
  // Line storage and extractor
  // ==========================================================================

  logic                           gen_valid;
  slot_job_t                      gen_job;
  logic                           gen_ready;
  logic                           fill_rsp_valid;
  logic                           fill_rsp_ok;
  read_idx_t                      fill_rsp_idx;
  logic                           list_drop;
  read_idx_t                      list_drop_idx;
  read_idx_t                      rsp_idx;
  offset_t                        fill_offset;
  logic                           hdr_valid;
  line_slot_t                     hdr_line;
  read_idx_t                      hdr_id;
  desc_ref_t                      hdr_desc;
  logic           [         31:0] hdr_length;
  logic                           hdr_ready;
  logic                           list_line_valid;
  logic                           list_line_dead;
  line_slot_t                     list_line;
  read_idx_t                      list_line_id;
  logic                           list_line_ready;
  logic                           list_read;
  line_slot_t                     list_read_line;
  logic           [          1:0] list_read_granule;
  logic                           list_read_grant;
  logic           [        127:0] list_data;
  logic                           obj_release;
  line_slot_t                     obj_release_line;
  read_idx_t                      obj_release_id;
  logic                           list_release;
  line_slot_t                     list_release_line;
  logic                           wake_valid;
  line_slot_t                     wake_line;
  logic                           wake_taken;
  logic                           hdr_woken;
  logic                           hjob_valid;
  slot_t                          hjob_slot;
  word_mask_t                     hjob_mask;
  line_referent_t                 hjob_referent;
  granule_t                       hjob_holder;
  read_idx_t                      slot_job_id;
  line_addr_t                     slot_job_line;
  logic           [          2:0] hjob_free;
  logic           [SlotReads-1:0] slot_free;
  logic           [SlotReads-1:0] slot_stored_free;
  slot_t                          ref_slot;
  logic           [          1:0] rsp_pos;
  header_keep_t                   hdr_keep;
  logic                           slot_done;
  logic                           store_busy;
  logic                           slot_issue;
  slot_idx_t                      slot_pick;
  word_mask_t                     issue_mask;
  line_referent_t                 issue_referent;

  // The records are padded with zeros to every value of a read index, so no
  // read passes the end of the array. Those ids never occur.
  header_keep_t                   keep_padded       [2**ReadIdxWidth];

  always_comb begin
    for (int i = 0; i < 2 ** ReadIdxWidth; i++) begin
      keep_padded[i]  = (i < HeaderReads) ? header_keep_q[i] : '0;
      stale_padded[i] = (i < HeaderReads) ? header_stale_q[i] : 1'b0;
    end
  end

  assign rsp_idx  = read_idx_t'(rd_rsp_i.id);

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
      .kill_i               (kill),
      .compressed_i         (compressed),
      .soft_clock_i         (soft_clock),
      .rsp_valid_i          (rd_rsp_valid_i),
      .rsp_i                (rd_rsp_i),
      .fill_is_list_i       (fill_list_q),
      .room_o               (rd_room_o),
      .header_pos_i         (rsp_pos),
      .slot_issue_i         (slot_issue),
      .slot_issue_idx_i     (read_idx_t'(slot_pick)),
      .slot_issue_mask_i    (issue_mask),
      .slot_issue_referent_i(issue_referent),
      .slot_job_id_o        (slot_job_id),
      .slot_job_line_i      (slot_job_line),
      .fill_valid_o         (fill_rsp_valid),
      .fill_ok_o            (fill_rsp_ok),
      .fill_idx_o           (fill_rsp_idx),
      .list_drop_o          (list_drop),
      .list_drop_idx_o      (list_drop_idx),
      .header_valid_o       (hdr_valid),
      .header_line_o        (hdr_line),
      .header_id_o          (hdr_id),
      .header_desc_o        (hdr_desc),
      .header_length_o      (hdr_length),
      .header_ready_i       (hdr_ready),
      .wake_valid_i         (wake_valid),
      .wake_line_i          (wake_line),
      .wake_taken_o         (wake_taken),
      .header_woken_o       (hdr_woken),
      .list_valid_o         (list_line_valid),
      .list_dead_o          (list_line_dead),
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
      .list_release_i       (list_release),
      .list_release_line_i  (list_release_line),
      .job_valid_i          (hjob_valid),
      .job_slot_i           (hjob_slot),
      .job_line_i           (obj_release_line),
      .job_mask_i           (hjob_mask),
      .job_referent_i       (hjob_referent),
      .job_holder_i         (hjob_holder),
      .job_free_o           (hjob_free),
      .header_free_o        (header_stored_free),
      .slot_free_o          (slot_stored_free),
      .ref_valid_o          (ref_valid_o),
      .ref_slot_o           (ref_slot),
      .ref_o                (ref_o),
      .ref_tag_o            (ref_tag_o),
      .ref_ready_i          (ref_ready_i),
      .slot_done_o          (slot_done),
      .busy_o               (store_busy)
  );

  assign slot_free  = slot_stored_free | slot_cancel;
  assign ref_slot_o = ref_slot;

  // ==========================================================================
  // Lookup, checks and dispatch
  // ==========================================================================

  logic               verdict_valid;
  slot_t              verdict_slot;
  granule_t           verdict_granule;
  logic        [15:0] verdict_granules;
  seq_t               verdict_seq;
  logic               verdict_ok;
  logic               verdict_ready;
  logic        [ 2:0] range_free;
  logic        [ 2:0] list_free;
  logic               fill_req;
  slot_t              fill_req_slot;
  offset_t            fill_req_offset;
  logic               fill_grant;
  logic               range_push;
  range_t             range;
  logic               list_push;
  list_start_t        list_start;
  logic        [ 1:0] obj_inc;
  logic               obj_dec;
  slot_t              obj_slot;
  logic               obj_busy;

  always_comb begin
    header_rec.slot         = hdr_keep.slot;
    header_rec.continuation = hdr_keep.continuation;
    header_rec.granule      = hdr_keep.granule;
    header_rec.seq          = hdr_keep.seq;
    header_rec.stale        = stale_padded[hdr_id];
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
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .kill_i            (kill),
      .load_i            (job_load_i),
      .split_i           (split_i),
      .ctx_i             (ctx_i),
      .header_valid_i    (hdr_valid),
      .header_line_i     (hdr_line),
      .header_id_i       (hdr_id),
      .header_rec_i      (header_rec),
      .header_desc_i     (hdr_desc),
      .header_length_i   (hdr_length),
      .header_ready_o    (hdr_ready),
      .verdict_valid_i   (verdict_valid),
      .verdict_slot_i    (verdict_slot),
      .verdict_granule_i (verdict_granule),
      .verdict_granules_i(verdict_granules),
      .verdict_seq_i     (verdict_seq),
      .verdict_ok_i      (verdict_ok),
      .verdict_ready_o   (verdict_ready),
      .range_free_i      (range_free),
      .list_free_i       (list_free),
      .job_free_i        (hjob_free),
      .fill_req_o        (fill_req),
      .fill_req_slot_o   (fill_req_slot),
      .fill_req_offset_o (fill_req_offset),
      .fill_grant_i      (fill_grant),
      .fill_grant_idx_i  (fill_pick),
      .fill_cancel_i     (fill_cancel),
      .fill_cancel_idx_i (fill_idx_t'(out_idx)),
      .fill_valid_i      (fill_rsp_valid),
      .fill_ok_i         (fill_rsp_ok),
      .fault_idx_i       (fill_idx_t'(rsp_idx)),
      .fault_offset_o    (fill_offset),
      .fill_idx_i        (fill_idx_t'(fill_rsp_idx)),
      .fill_rsp_i        (rd_rsp_i),
      .release_o         (obj_release),
      .release_line_o    (obj_release_line),
      .release_id_o      (obj_release_id),
      .wake_valid_o      (wake_valid),
      .wake_line_o       (wake_line),
      .wake_taken_i      (wake_taken),
      .header_woken_i    (hdr_woken),
      .job_push_o        (hjob_valid),
      .job_mask_o        (hjob_mask),
      .job_referent_o    (hjob_referent),
      .job_holder_o      (hjob_holder),
      .range_push_o      (range_push),
      .range_o           (range),
      .list_push_o       (list_push),
      .list_o            (list_start),
      .work_inc_o        (obj_inc),
      .work_dec_o        (obj_dec),
      .work_slot_o       (obj_slot),
      .clear_valid_o     (clear_valid_o),
      .clear_slot_o      (clear_slot_o),
      .clear_granule_o   (clear_granule_o),
      .clear_ready_i     (clear_ready_i),
      .live_add_valid_o  (live_add_valid_o),
      .live_add_slot_o   (live_add_slot_o),
      .live_add_region_o (live_add_region_o),
      .live_add_bytes_o  (live_add_bytes_o),
      .live_add_ok_o     (live_add_ok_o),
      .live_add_ready_i  (live_add_ready_i),
      .alloc_seq_i       (alloc_seq_q),
      .alloc_pending_i   (3'(alloc_count)),
      .bad_valid_o       (bad_valid_o),
      .bad_slot_o        (bad_slot_o),
      .bad_ref_o         (bad_ref_o),
      .busy_o            (obj_busy)
  );

  assign hjob_slot = obj_slot;

  // ==========================================================================
  // Line generator
  // ==========================================================================

  logic  range_done;
  slot_t range_slot;
  logic  cont_done;
  slot_t cont_slot;
  logic  gen_busy;

  sbg_scanner_gen u_gen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (kill),
      .compressed_i(compressed),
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
      .range_slot_o(range_slot),
      .cont_done_o (cont_done),
      .cont_slot_o (cont_slot),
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
  logic      list_counted;
  slot_t     list_slot;
  logic      list_busy;

  sbg_scanner_list #(
      .ListReads(ListReads)
  ) u_list (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .kill_i            (kill),
      .ctx_i             (ctx_i),
      .line_valid_i      (list_line_valid),
      .line_dead_i       (list_line_dead),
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
      .verdict_slot_o    (verdict_slot),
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
      .counted_o         (list_counted),
      .slot_o            (list_slot),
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

  // the queue keeps the slot, the start's top field, on its own
  typedef logic [$bits(list_start_t)-2:0] list_rest_t;

  list_rest_t list_rest;
  slot_t      list_head_slot;
  logic       unused_list_dead;

  sbg_scanner_queue #(
      .T    (list_rest_t),
      .Depth(2)
  ) u_list_start (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill),
      .in_valid_i (list_push),
      .in_slot_i  (list_start.slot),
      .in_live_i  (1'b1),
      .in_data_i  (list_rest_t'(list_start)),
      .in_ready_o (unused_ready_3),
      .out_valid_o(list_head_valid),
      .out_dead_o (unused_list_dead),
      .out_slot_o (list_head_slot),
      .out_data_o (list_rest),
      .out_ready_i(list_issue),
      .count_o    (list_count)
  );

  assign list_head = list_start_t'({list_head_slot, list_rest});
  assign list_free = 3'(2) - 3'(list_count);

  // one push a cycle: the next list line, then a fill, then a new list
  assign next_ready = fill_req_ready;
  assign fill_grant = fill_req && fill_req_ready && (fill_idle != '0) && !next_valid;
  assign list_issue = list_head_valid && fill_req_ready && (fill_idle >= 2)
                   && list_id_free && !next_valid && !fill_grant;
  assign fill_req_push = next_ready && next_valid || fill_grant || list_issue;

  always_comb begin
    if (next_valid) begin
      fill_req_in_slot = next_rec.slot;
      fill_req_in = '{addr: next_rec.line, half: 1'b0, line: 1'b1, index: fill_idx_t'(next_id)};
    end else if (fill_grant) begin
      fill_req_in_slot = fill_req_slot;
      fill_req_in = '{
          addr: fill_req_offset[OffsetWidth-1:6],
          half: fill_req_offset[5],
          line: 1'b0,
          index: fill_pick
      };
    end else begin
      fill_req_in_slot = list_head.slot;
      fill_req_in = '{addr: list_head.line, half: 1'b0, line: 1'b1, index: list_pick};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
      if (list_drop) begin
        fill_busy_q[fill_idx_t'(list_drop_idx)] <= 1'b0;
      end
      if (fill_cancel) begin
        fill_busy_q[fill_idx_t'(out_idx)] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (list_issue) begin
      list_rec_q[list_idx_t'(list_pick)] <= '{
          slot: list_head.slot,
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
  assign count_room = (obj_inc != 2'd2) && slot_any && slot_req_ready;
  assign take_walk = walk_valid;
  assign job = take_walk ? walk_job : gen_job;
  assign walk_ready = count_room;
  assign gen_ready = !take_walk && count_room;

  assign slot_issue = (walk_valid || gen_valid) && count_room;
  assign issue_mask = job.mask;
  assign issue_referent = job.referent;
  assign slot_req_push = slot_issue;
  assign slot_req_in = '{addr: job.line, index: slot_pick};
  assign slot_req_in_slot = job.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
    end else begin
      slot_busy_q <= (slot_busy_q & ~slot_free) | ((SlotReads)'(slot_issue) << slot_pick);
    end
  end

  // the line of each slot read, for its fault address and the holder of a
  // referent in it
  line_addr_t slot_line_q[SlotReads];

  always_ff @(posedge clk_i) begin
    if (slot_issue) begin
      slot_line_q[slot_pick] <= job.line;
    end
  end

  // ==========================================================================
  // Work events
  // ==========================================================================

  // Removals may lag by a few cycles without harm, so they are collected
  // per slot and given out at most three a cycle. Adds are never delayed.
  // Nothing of an aborting slot is counted. Its adds are already held back
  // where they arise, so only the removals are gated here, to keep the abort
  // off the path from the list walker to the adds.
  owed_t [NumSlots-1:0] owed_q;
  owed_t [NumSlots-1:0] owed_new;
  owed_t [NumSlots-1:0] owed_out;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      owed_new[s] = owed_t'(slot_done && (ref_slot == slot_t'(s)))
                  + owed_t'(range_done && (range_slot == slot_t'(s)))
                  + owed_t'(cont_done && (cont_slot == slot_t'(s)))
                  + owed_t'(obj_dec && (obj_slot == slot_t'(s)))
                  + owed_t'(list_done && list_counted && (list_slot == slot_t'(s)));
      owed_out[s] = (owed_q[s] > owed_t'(3)) ? owed_t'(3) : owed_q[s];
      work_inc_o[s] = ((obj_slot == slot_t'(s)) ? work_delta_t'(obj_inc) : '0)
                    + work_delta_t'(cont_done && (cont_slot == slot_t'(s)))
                    + work_delta_t'(slot_issue && (job.slot == slot_t'(s)));
      work_dec_o[s] = kill[s] ? '0 : work_delta_t'(owed_out[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        owed_q[s] <= kill[s] ? '0 : owed_q[s] - owed_out[s] + owed_new[s];
      end
    end
  end

  // ==========================================================================
  // Fault address
  // ==========================================================================

  // The heap offset of a read is found from its id and added to the base of
  // the read's slot in two registered stages, the low half in the cycle of
  // the beat and the high half with its carry in the next. The output is
  // loaded in every cycle and is valid two cycles after the first faulted
  // beat, the cycle in which the memory unit takes it. Every read and heap
  // base is aligned to 32 bytes or more, so the low address bits are left out
  // of the sums.
  localparam int unsigned FaultHighWidth = OffsetWidth - HighLsb;

  offset_t                         fault_offset;
  scan_read_e                      rsp_kind;
  line_addr_t                      slot_line_padded[2**SlotWidth];
  logic       [        LowWidth:0] fault_low;
  logic       [        LowWidth:0] fault_low_q;
  logic       [FaultHighWidth-1:0] fault_offset_q;
  slot_t                           fault_slot_q;
  high_addr_t                      fault_high;
  dev_addr_t                       fault_addr_q;

  assign rsp_kind = scan_read_e'(rd_rsp_i.id[ScanKindLsb+:2]);

  always_comb begin
    for (int i = 0; i < 2 ** SlotWidth; i++) begin
      slot_line_padded[i] = (i < SlotReads) ? slot_line_q[i] : '0;
    end
    case (rsp_kind)
      ScanReadHeader: begin
        fault_offset = line_offset(line_addr_t'(keep_padded[rsp_idx].granule >> 2));
      end
      ScanReadFill: begin
        fault_offset = fill_offset;
        for (int i = 0; i < ListReads; i++) begin
          if ((rsp_idx == read_idx_t'(i)) && fill_list_q[i]) begin
            fault_offset = line_offset(list_rec_q[i].line);
          end
        end
      end
      default: begin
        fault_offset = line_offset(slot_line_padded[slot_idx_t'(rsp_idx)]);
      end
    endcase
  end

  assign slot_job_line = slot_line_padded[slot_idx_t'(slot_job_id)];

  // ---- stage 1, low half
  assign fault_low = {1'b0, ctx_i[rd_rsp_i.slot].heap_pa_base[HighLsb-1:6], 1'b0}
                   + {1'b0, fault_offset[HighLsb-1:5]};

  always_ff @(posedge clk_i) begin
    fault_low_q    <= fault_low;
    fault_offset_q <= fault_offset[OffsetWidth-1:HighLsb];
    fault_slot_q   <= rd_rsp_i.slot;
  end

  // ---- stage 2, high half and carry
  assign fault_high = ctx_i[fault_slot_q].heap_pa_base[AddrWidth-1:HighLsb]
                    + high_addr_t'(fault_offset_q) + high_addr_t'(fault_low_q[LowWidth]);

  always_ff @(posedge clk_i) begin
    fault_addr_q <= {fault_high, fault_low_q[LowWidth-1:0]};
  end

  assign rd_fault_addr_o = {fault_addr_q, 5'd0};

  logic unused_bits;
  assign unused_bits = ^{pop_entry_i.reserved, header_req_ready, store_busy, obj_busy,
                         unused_ready_1, unused_ready_2, unused_ready_3,
                         gen_busy, list_busy, slot_req_count, fill_req_count,
                         list_line_id[ReadIdxWidth-1:ListWidth], fill_rsp_idx,
                         fill_req_offset[4:0], list_drop_idx,
                         unused_list_dead, fault_offset[4:0], slot_job_id[ReadIdxWidth-1:SlotWidth]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_header_id_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill != '0))
                   hdr_valid |-> ({1'b0, hdr_id} < (ReadIdxWidth + 1)'(HeaderReads)));

  a_read_in_heap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o |-> ((rd_req_o.addr >= ctx_i[rd_req_o.slot].heap_pa_base)
                                       && ({1'b0, rd_req_o.addr}
                                           < {1'b0, ctx_i[rd_req_o.slot].heap_pa_base}
                                             + (AddrWidth + 1)'(ctx_i[rd_req_o.slot].heap_limit))));

  a_read_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill != '0))
                   rd_req_valid_o |-> (rd_req_o.line ? (rd_req_o.addr[5:0] == '0)
                                                     : (rd_req_o.addr[4:0] == '0)));

  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill != '0))
                   (rd_req_valid_o && !rd_req_ready_i) |=> (rd_req_valid_o && $stable(
      rd_req_o
  )));

  a_alloc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill != '0))
                   (live_alloc_valid_o && !live_alloc_ready_i)
                   |=> (live_alloc_valid_o && $stable(
      live_alloc_region_o
  )));

  a_header_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill != '0))
                   pop_take |-> !header_busy_q[header_pick]);

  a_header_req_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill != '0)) pop_take |-> header_req_ready);

  a_slot_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill != '0))
                   slot_issue |-> !slot_busy_q[slot_pick]);

  a_freed_ids_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill != '0))
                   ((header_free & ~header_busy_q) == '0) && ((slot_free & ~slot_busy_q) == '0));

  a_object_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (object_total_t'(object_count_q[0]) + object_total_t'(object_count_q[NumSlots-1]))
                   <= object_total_t'(ObjectLimit));

  // while the live-byte unit is split, no slot holds more than its share
  a_object_share :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   live_split_o |-> ((object_count_q[0] <= object_count_t'(ObjectShare))
                                     && (object_count_q[NumSlots-1] <= object_count_t'(ObjectShare))));

  a_live_split_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_split_o |-> split_i);

  // every live add belongs to an object counted at its pop
  a_object_add_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   live_add_valid_o |-> (object_count_q[live_add_slot_o] != '0));

  a_owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill != '0))
                   (owed_q[0] <= owed_t'(8)) && (owed_q[NumSlots-1] <= owed_t'(8)));

  a_fill_id_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill != '0))
                   fill_rsp_valid |-> fill_busy_q[fill_idx_t'(fill_rsp_idx)]);

  a_fill_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill != '0))
                   fill_grant |-> !fill_busy_q[fill_pick]);

  a_list_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill != '0))
                   list_issue |-> !fill_busy_q[list_pick]);

  // nothing of an aborting slot leaves the scanner or is counted
  a_killed_ref :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_valid_o |-> !kill[ref_slot_o]);

  a_killed_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_valid_o |-> !kill[clear_slot_o]);

  a_killed_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   live_alloc_valid_o |-> !kill[live_alloc_slot_o]);

  a_killed_add :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   live_add_valid_o |-> !kill[live_add_slot_o]);

  a_killed_cont :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cont_valid_o |-> !kill[cont_entry_o.slot]);

  a_killed_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_valid_o |-> !kill[rd_req_o.slot]);

  for (genvar g = 0; g < NumSlots; g++) begin : g_slot_asserts
    a_killed_work :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     kill[g] |-> ((work_inc_o[g] == '0) && (work_dec_o[g] == '0)));
  end

  // a read goes out under the slot of the record that caused it
  a_header_read_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rd_req_valid_o && (out_kind == ScanReadHeader))
                   |-> (keep_padded[out_idx].slot == rd_req_o.slot));

  a_list_read_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rd_req_valid_o && (out_kind == ScanReadFill) && (out_idx < read_idx_t'(ListReads))
                    && fill_list_q[list_idx_t'(out_idx)])
                   |-> (list_rec_q[list_idx_t'(out_idx)].slot == rd_req_o.slot));

  a_lookup_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hdr_ready |-> (header_rec.slot == u_store.line_owner_q[hdr_line]));

  // no referent is tagged in a job that does not discover
  a_tag_discover :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (ref_valid_o && ref_tag_o.valid) |-> ctx_i[ref_slot_o].discover);

  // a referent of a header line is tagged with the granule popped for that line
  a_tag_header_holder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (u_store.ex_emit && u_store.ref_in.tag.valid && u_store.ex_job_q.header)
                   |-> (u_store.ref_in.tag.holder == keep_padded[u_store.ex_id].granule));
`endif

endmodule
