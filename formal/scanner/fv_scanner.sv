// ============================================================================
// fv_scanner.sv : scanner reads, read ids and work count harness
// ============================================================================

module fv_scanner
  import sbg_pkg::*;
  import sbg_scanner_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input job_ctx_t             ctx0_i,
    input job_ctx_t             ctx1_i,
    input logic                 abort_i,
    input logic                 load_i,
    input logic                 split_i,
    input logic                 deliver_err_i,
    input logic                 pop_valid_i,
    input stack_entry_t         pop_entry_i,
    input logic                 cont_ready_i,
    input logic                 ref_ready_i,
    input logic                 clear_ready_i,
    input logic                 live_alloc_ready_i,
    input logic                 live_add_ready_i,
    input logic                 rd_req_ready_i,
    input logic                 deliver_i,
    input client_id_t           deliver_id_i,
    input logic         [255:0] deliver_data_i,
    input logic         [  1:0] deliver_desc_i,
    input logic         [  4:0] deliver_length_i,
    input ref_type_e            deliver_type_i,
    input referent_g_t          deliver_referent_i
);

  // ==========================================================================
  // Small configuration
  // ==========================================================================

  localparam sbg_cfg_t FvCfg = '{
      NumInstances: 4,
      NumSlots: 2,
      StackSplitHighMark: 240,
      LiveSplitShare: 8,
      ReadTags: 32,
      MaxWrites: 8,
      ScanIngestTagCap: 22,
      RingDepth: 8,
      EgressDepth: 16,
      BitmapSets: 32,
      BitmapWays: 4,
      Mshrs: 8,
      PoolEntries: 32,
      LiveEntries: 16,
      StackEntries: 512,
      StackHighMark: 496,
      StackLowMark: 16,
      DescEntries: 64,
      ScanLines: 16,
      ScanHeaderReads: 4,
      ScanFillReads: 2,
      ScanSlotReads: 2,
      ChunkSlots: 4,
      WorkWidth: 36
  };

  localparam int unsigned Ids = 64;

  // two job contexts of one shape keep the address arithmetic small, with
  // heaps of 64 KiB placed so that slot 0's device addresses carry into bit
  // 24 and slot 1's lie apart from them
  localparam addr_t FvBase = 48'h0000_00ff_c000;
  localparam addr_t FvBase1 = 48'h0000_0340_0000;
  localparam offset_t FvLimit = 41'h1_0000;
  localparam offset_t FvTams = 41'h0_c000;
  localparam logic [63:0] FvVa = 64'h0000_7fff_ffff_8000;
  localparam int unsigned CountWidth = 8;

  // deep task: one object entry (two for the design cover) in 1 KiB of the
  // heap, and header lines that name two descriptors on different cache
  // indexes, a third on the index of the first, or a misaligned one
`ifdef FV_TWO_ENTRIES
  localparam int unsigned PopLimit = 2;
`else
  localparam int unsigned PopLimit = 1;
`endif
  localparam int unsigned DeepFirst = 'h100;
  localparam int unsigned DeepGranules = 64;
  localparam offset_t DescFirst = 41'h0100;
  localparam offset_t DescSecond = 41'h0220;
  localparam offset_t DescAlias = 41'h0300;
  localparam offset_t DescMisaligned = 41'h0108;

  // Each descriptor has one content, in the form that the cache keeps: an
  // instance of 128 bytes with slots in its first and second line in either
  // mode, a reference array, and an instance with an offset list. Only the
  // tag is left free, and the reference type and referent granule of the
  // first, which names a referent in the header line at g = 1 and in a later
  // line at g = 6 in either mode.
  localparam logic [63:0] BitmapFirst = 64'h0000_0000_0100_1014;
  localparam logic [95:0] ContentSecond = {32'h0000_0101, 64'h0};
  localparam logic [95:0] ContentAlias = {32'h0004_0401, 64'h0000_0000_0000_0400};

  typedef logic signed [CountWidth-1:0] count_t;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                            pop_ready;
  logic                            cont_valid;
  stack_entry_t                    cont_entry;
  logic                            ref_valid;
  slot_t                           ref_slot;
  ref_t                            ref_value;
  referent_tag_t                   ref_tag;
  logic                            clear_valid;
  slot_t                           clear_slot;
  granule_t                        clear_granule;
  logic                            live_split;
  logic                            alloc_valid;
  slot_t                           alloc_slot;
  region_t                         alloc_region;
  logic                            add_valid;
  slot_t                           add_slot;
  region_t                         add_region;
  logic         [            35:0] add_bytes;
  logic                            add_ok;
  logic                            rd_req_valid;
  mem_rd_req_t                     rd_req;
  logic                            rd_rsp_valid;
  mem_rd_rsp_t                     rd_rsp;
  logic         [NumScanReads-1:0] rd_room;
  addr_t                           fault_addr;
  logic                            bad_valid;
  slot_t                           bad_slot;
  ref_t                            bad_ref;
  work_delta_t  [    NumSlots-1:0] work_inc;
  work_delta_t  [    NumSlots-1:0] work_dec;
  job_ctx_t     [    NumSlots-1:0] ctx_i;
  logic         [    NumSlots-1:0] job_abort;
  logic         [    NumSlots-1:0] job_load;

  assign ctx_i     = {ctx1_i, ctx0_i};
  assign job_abort = {abort_i, 1'b0};
  assign job_load  = {load_i, 1'b0};

  sbg_scanner #(
      .Cfg(FvCfg)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctx_i              (ctx_i),
      .job_load_i         (job_load),
      .job_abort_i        (job_abort),
      .split_i            (split_i),
      .pop_valid_i        (pop_valid_i),
      .pop_entry_i        (pop_entry_i),
      .pop_ready_o        (pop_ready),
      .cont_valid_o       (cont_valid),
      .cont_entry_o       (cont_entry),
      .cont_ready_i       (cont_ready_i),
      .ref_valid_o        (ref_valid),
      .ref_slot_o         (ref_slot),
      .ref_o              (ref_value),
      .ref_tag_o          (ref_tag),
      .ref_ready_i        (ref_ready_i),
      .clear_valid_o      (clear_valid),
      .clear_slot_o       (clear_slot),
      .clear_granule_o    (clear_granule),
      .clear_ready_i      (clear_ready_i),
      .live_split_o       (live_split),
      .live_alloc_valid_o (alloc_valid),
      .live_alloc_slot_o  (alloc_slot),
      .live_alloc_region_o(alloc_region),
      .live_alloc_ready_i (live_alloc_ready_i),
      .live_add_valid_o   (add_valid),
      .live_add_slot_o    (add_slot),
      .live_add_region_o  (add_region),
      .live_add_bytes_o   (add_bytes),
      .live_add_ok_o      (add_ok),
      .live_add_ready_i   (live_add_ready_i),
      .rd_req_valid_o     (rd_req_valid),
      .rd_req_o           (rd_req),
      .rd_req_ready_i     (rd_req_ready_i),
      .rd_rsp_valid_i     (rd_rsp_valid),
      .rd_rsp_i           (rd_rsp),
      .rd_room_o          (rd_room),
      .rd_fault_addr_o    (fault_addr),
      .bad_valid_o        (bad_valid),
      .bad_slot_o         (bad_slot),
      .bad_ref_o          (bad_ref),
      .work_inc_o         (work_inc),
      .work_dec_o         (work_dec)
  );

  // ==========================================================================
  // Job context and entries
  // ==========================================================================

  // Slot 1 may abort at any time, and its abort then lasts, as the job
  // unit holds it until the next load. That load may follow at once, with
  // the slot's old items still queued, and the new job gets no entries, so
  // whatever slot 1 gives out after its abort came from the old job. Slot 0
  // never aborts.
  logic                    past_valid = 1'b0;
  job_ctx_t [NumSlots-1:0] ctx_q;
  logic                    abort_q;
  logic                    gone_q;
  logic                    gone;

  always_ff @(posedge clk_i) begin
    past_valid <= 1'b1;
    ctx_q      <= ctx_i;
    abort_q    <= abort_i && rst_ni;
    gone_q     <= (gone_q || abort_i) && rst_ni;
  end

  assign gone = abort_i || gone_q;

  logic [NumSlots-1:0][48:0] heap_end;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      heap_end[s] = {1'b0, ctx_i[s].heap_pa_base} + 49'(ctx_i[s].heap_limit);
    end
  end

  always_comb begin
    if (!past_valid) begin
      assume (!rst_ni);
    end else begin
      assume (ctx_i == ctx_q);
    end
    if (abort_q && !load_i) begin
      assume (abort_i);
    end
    if (load_i) begin
      assume (abort_q && !abort_i);
    end
    if (gone && pop_valid_i) begin
      assume (pop_entry_i.slot == 1'b0);
    end
    assume (ctx0_i.heap_pa_base == FvBase);
    assume (ctx1_i.heap_pa_base == FvBase1);
    for (int s = 0; s < NumSlots; s++) begin
      assume (ctx_i[s].heap_limit == FvLimit);
      assume (ctx_i[s].tams == FvTams);
      assume (ctx_i[s].heap_va_base == FvVa);
    end
    assume (pop_entry_i.reserved == '0);
    if (pop_valid_i) begin
      assume (offset_t'({pop_entry_i.granule, 4'd0}) < FvTams);
      assume (pop_entry_i.kind inside {EntryObject, EntryContinuation});
      if (pop_entry_i.kind == EntryObject) begin
        assume (pop_entry_i.chunk == '0);
      end else begin
        assume (pop_entry_i.chunk != '0);
      end
    end
  end

  // ==========================================================================
  // Memory: reads held by id, started only into room
  // ==========================================================================

  // A line starts in a cycle in which its kind has room, its first beat is
  // presented in the next cycle and its second beat in the one after. Only
  // one line is ever between its start and its first beat, and a line starts
  // no earlier than the cycle of the last beat before it. A read may start as
  // early as the cycle in which its request is taken, earlier than any memory,
  // so that the first dispatch falls within the depth. A faulted line, or a
  // line of an aborting slot, starts whether or not its kind has room.
  logic       [Ids-1:0] busy_q;
  logic       [Ids-1:0] waiting_q;
  logic       [Ids-1:0] long_q;
  slot_t      [Ids-1:0] id_slot_q;
  logic                 first_err_q;
  logic                 second_err_q;
  slot_t                first_slot_q;
  slot_t                start_slot;
  logic                 start_free;
  logic                 first_q;
  logic                 first_long_q;
  client_id_t           first_id_q;
  logic                 second_q;
  client_id_t           second_id_q;
  logic                 start;
  logic                 accept;
  logic                 accept_start;
  logic                 start_long;
  scan_read_e           deliver_kind;

  assign accept = rd_req_valid && rd_req_ready_i;
  assign accept_start = accept && (rd_req.id == deliver_id_i);
  assign deliver_kind = scan_read_e'(deliver_id_i[ScanKindLsb+:2]);
  assign start_slot = accept_start ? rd_req.slot : id_slot_q[deliver_id_i];
  assign start_free = deliver_err_i || job_abort[start_slot];
  assign start        = deliver_i && (waiting_q[deliver_id_i] || accept_start)
                     && (deliver_id_i[5:4] != 2'd3) && (rd_room[deliver_kind] || start_free)
                     && !(first_q && first_long_q);
  assign start_long = accept_start ? rd_req.line : long_q[deliver_id_i];

  always_comb begin
    rd_rsp_valid  = first_q || second_q;
    rd_rsp        = '0;
    rd_rsp.data   = deliver_data_i;
    rd_rsp.slot   = second_q ? id_slot_q[second_id_q] : first_slot_q;
    rd_rsp.id     = second_q ? second_id_q : first_id_q;
    rd_rsp.beat   = second_q;
    rd_rsp.last   = second_q || !first_long_q;
    rd_rsp.err    = second_q ? second_err_q : first_err_q;
    rd_rsp.poison = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      waiting_q    <= '0;
      long_q       <= '0;
      first_q      <= 1'b0;
      first_long_q <= 1'b0;
      first_id_q   <= '0;
      first_err_q  <= 1'b0;
      first_slot_q <= '0;
      second_q     <= 1'b0;
      second_id_q  <= '0;
      second_err_q <= 1'b0;
      id_slot_q    <= '0;
    end else begin
      first_q  <= start;
      second_q <= first_q && first_long_q;
      if (first_q) begin
        second_id_q  <= first_id_q;
        second_err_q <= first_err_q;
      end
      if (rd_rsp_valid && rd_rsp.last) begin
        busy_q[rd_rsp.id] <= 1'b0;
      end
      if (accept) begin
        busy_q[rd_req.id]    <= 1'b1;
        waiting_q[rd_req.id] <= 1'b1;
        long_q[rd_req.id]    <= rd_req.line;
        id_slot_q[rd_req.id] <= rd_req.slot;
      end
      if (start) begin
        first_id_q              <= deliver_id_i;
        first_long_q            <= start_long;
        first_err_q             <= deliver_err_i;
        first_slot_q            <= start_slot;
        waiting_q[deliver_id_i] <= 1'b0;
      end
    end
  end

`ifdef FV_DEEP
  // Only the header and length words of a header line and the descriptor
  // words reach a property. A header line carries one of four descriptor
  // words and a short length, and each descriptor has one content, with
  // only its tag left free.
  offset_t        deliver_desc;
  logic    [95:0] desc_content;
  offset_t        desc_lookup;

  assign desc_lookup = offset_t'({u_dut.u_object.s1_obj_q.desc, 4'd0});

  always_comb begin
    case (deliver_desc_i)
      2'd0:    deliver_desc = DescFirst;
      2'd1:    deliver_desc = DescSecond;
      2'd2:    deliver_desc = DescAlias;
      default: deliver_desc = DescMisaligned;
    endcase
    if (desc_lookup == DescFirst) begin
      desc_content = {16'h0008, 8'h00, deliver_referent_i, deliver_type_i, 1'b1, BitmapFirst};
    end else if (desc_lookup == DescSecond) begin
      desc_content = ContentSecond;
    end else begin
      desc_content = ContentAlias;
    end
    assume (deliver_data_i == {59'd0, deliver_length_i, 64'(deliver_desc),
                               59'd0, deliver_length_i, 64'(deliver_desc)});
    if (u_dut.u_object.s1_valid_q) begin
      assume (u_dut.u_object.desc_data[95:0] == desc_content);
    end
  end

  // Every ready is held high and the memory starts a waiting read whenever
  // its kind has room, so the deep bound follows the fastest schedule. The
  // stack offers PopLimit object entries, at free times. The order of the
  // reads and the entries stay free.
  logic [1:0] pops_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pops_q <= '0;
    end else if (pop_valid_i && pop_ready) begin
      pops_q <= pops_q + 2'd1;
    end
  end

  always_comb begin
    assume (!pop_valid_i || (pops_q < 2'(PopLimit)));
    assume (pop_entry_i.kind == EntryObject);
    assume (pop_entry_i.slot == 1'b0);
    assume (!abort_i && !deliver_err_i && !split_i);
    assume (pop_entry_i.granule >= granule_t'(DeepFirst));
    assume (pop_entry_i.granule < granule_t'(DeepFirst + DeepGranules));
    assume (ref_ready_i && cont_ready_i && clear_ready_i && live_add_ready_i);
    assume (live_alloc_ready_i && rd_req_ready_i && deliver_i);
    assume (waiting_q[deliver_id_i] || accept_start || ((waiting_q == '0) && !accept));
  end
`else
  logic unused_deliver;
  assign unused_deliver = ^{deliver_desc_i, deliver_length_i, deliver_type_i, deliver_referent_i};
`endif

  // as the job unit's drain, the load waits for the slot's reads in flight
  always_comb begin
    for (int i = 0; i < Ids; i++) begin
      if (load_i && busy_q[i]) begin
        assume (id_slot_q[i] == 1'b0);
      end
    end
  end

  // ==========================================================================
  // Work count as the termination detector sees it
  // ==========================================================================

  // one count per slot, cleared while the slot aborts
  count_t [NumSlots-1:0] work_q;
  count_t [NumSlots-1:0] work_next;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      work_next[s] = work_q[s]
                   + count_t'(pop_valid_i && pop_ready && (pop_entry_i.slot == slot_t'(s)))
                   + count_t'(work_inc[s]) - count_t'(work_dec[s])
                   - count_t'(add_valid && live_add_ready_i && (add_slot == slot_t'(s)))
                   - count_t'(clear_valid && clear_ready_i && (clear_slot == slot_t'(s)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        work_q[s] <= job_abort[s] ? '0 : work_next[s];
      end
    end
  end

  logic holds;
  assign holds = u_dut.store_busy || u_dut.obj_busy || u_dut.gen_busy || u_dut.list_busy
              || (busy_q != '0) || (u_dut.header_busy_q != '0) || (u_dut.fill_busy_q != '0)
              || (u_dut.slot_busy_q != '0) || u_dut.issue_valid_q || u_dut.sum_valid_q
              || u_dut.pick_valid
              || rd_req_valid || ref_valid || cont_valid || clear_valid || add_valid
              || bad_valid || alloc_valid || u_dut.list_head_valid;

  // ==========================================================================
  // Read ids and their lines
  // ==========================================================================

  localparam int unsigned HeaderIds = FvCfg.ScanHeaderReads;
  localparam int unsigned SlotIds = FvCfg.ScanSlotReads;
  localparam int unsigned FillIds = FvCfg.ScanFillReads;
  // line partitions as the scanner sizes them
  localparam int unsigned ListIds = 2;
  localparam int unsigned LinesLeft = FvCfg.ScanLines - ListIds - SlotIds;
  localparam int unsigned HeaderLines = (HeaderIds < LinesLeft) ? HeaderIds : LinesLeft;

  typedef enum logic [1:0] {
    IdIdle   = 2'd0,
    IdQueued = 2'd1,
    IdFlight = 2'd2,
    IdStored = 2'd3
  } id_state_e;

  slot_t      header_slot_q [HeaderIds];
  slot_t      slot_slot_q   [  SlotIds];
  slot_t      fill_slot_q   [  FillIds];
  id_state_e  header_state_q[HeaderIds];
  logic       header_held_q [HeaderIds];
  logic       header_used_q [HeaderIds];
  logic       header_job_q  [HeaderIds];
  line_slot_t header_line_q [HeaderIds];
  id_state_e  slot_state_q  [  SlotIds];
  logic       slot_held_q   [  SlotIds];
  logic       slot_used_q   [  SlotIds];
  line_slot_t slot_line_q   [  SlotIds];
  logic       fill_held_q   [  FillIds];

  scan_read_e accept_kind;
  read_idx_t  accept_idx;
  scan_read_e beat_kind;
  read_idx_t  beat_idx;
  logic       beat_last;
  logic       beat_first;
  line_slot_t alloc_line;

  assign accept_kind = scan_read_e'(rd_req.id[ScanKindLsb+:2]);
  assign accept_idx  = read_idx_t'(rd_req.id);
  assign beat_kind   = scan_read_e'(rd_rsp.id[ScanKindLsb+:2]);
  assign beat_idx    = read_idx_t'(rd_rsp.id);
  assign beat_last   = rd_rsp_valid && rd_rsp.last;
  assign beat_first  = u_dut.u_store.rsp_line_first;
  assign alloc_line  = u_dut.u_store.alloc_line;

  // scanner events
  logic       header_issue;
  read_idx_t  header_issue_idx;
  logic       lookup;
  read_idx_t  lookup_idx;
  line_slot_t lookup_line;
  logic       dispatch_release;
  read_idx_t  dispatch_idx;
  line_slot_t dispatch_line;
  logic       job_push;
  read_idx_t  job_idx;
  logic       park;
  read_idx_t  park_idx;
  line_slot_t park_line;
  logic       slot_issue;
  read_idx_t  slot_issue_idx;
  logic       extract_take;
  line_slot_t extract_line;
  read_idx_t  extract_idx;
  logic       extract_done;
  logic       extract_header;
  line_slot_t extract_done_line;
  read_idx_t  extract_done_idx;
  logic       fill_issue;
  read_idx_t  fill_issue_idx;
  logic       list_issue;
  read_idx_t  list_issue_idx;
  logic       fill_beat;
  read_idx_t  fill_beat_idx;
  logic       list_done;
  read_idx_t  list_done_idx;

  assign header_issue      = u_dut.pop_take;
  assign header_issue_idx  = u_dut.header_pick;
  assign lookup            = u_dut.u_object.take_header;
  assign lookup_idx        = u_dut.hdr_id;
  assign lookup_line       = u_dut.hdr_line;
  assign dispatch_release  = u_dut.obj_release;
  assign dispatch_idx      = u_dut.obj_release_id;
  assign dispatch_line     = u_dut.obj_release_line;
  assign job_push          = u_dut.hjob_valid;
  assign job_idx           = u_dut.u_object.s5_obj_q.id;
  assign park              = u_dut.u_object.park_push;
  assign park_idx          = u_dut.u_object.s2_obj_q.id;
  assign park_line         = u_dut.u_object.s2_obj_q.line;
  assign slot_issue        = u_dut.slot_issue;
  assign slot_issue_idx    = read_idx_t'(u_dut.slot_pick);
  assign extract_take      = u_dut.u_store.slot_job_take;
  assign extract_line      = u_dut.u_store.slot_job_head;
  assign extract_idx       = u_dut.u_store.line_id_q[u_dut.u_store.slot_job_head];
  assign extract_done      = u_dut.u_store.ex_done;
  assign extract_header    = u_dut.u_store.ex_job_q.header;
  assign extract_done_line = u_dut.u_store.ex_job_q.line;
  assign extract_done_idx  = u_dut.u_store.ex_id;
  assign fill_issue        = u_dut.fill_grant;
  assign fill_issue_idx    = read_idx_t'(u_dut.fill_pick);
  assign list_issue        = u_dut.list_issue;
  assign list_issue_idx    = read_idx_t'(u_dut.list_pick);
  assign fill_beat         = u_dut.fill_rsp_valid;
  assign fill_beat_idx     = u_dut.fill_rsp_idx;
  assign list_done         = u_dut.list_done;
  assign list_done_idx     = u_dut.next_id;

  // reads given back before they are issued, and faulted or aborted lines
  // dropped as their last beat arrives
  logic       cancel;
  scan_read_e cancel_kind;
  read_idx_t  cancel_idx;
  logic       drop;
  scan_read_e drop_kind;
  read_idx_t  drop_idx;

  assign cancel      = u_dut.out_drop;
  assign cancel_kind = u_dut.out_kind;
  assign cancel_idx  = u_dut.out_idx;
  assign drop        = u_dut.u_store.drop_last || (u_dut.fill_rsp_valid && !u_dut.fill_rsp_ok);
  assign drop_kind   = beat_kind;
  assign drop_idx    = beat_idx;

  // header ids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < HeaderIds; i++) begin
        header_state_q[i] <= IdIdle;
        header_held_q[i]  <= 1'b0;
        header_used_q[i]  <= 1'b0;
        header_job_q[i]   <= 1'b0;
        header_line_q[i]  <= '0;
        header_slot_q[i]  <= '0;
      end
    end else begin
      for (int i = 0; i < HeaderIds; i++) begin
        if (header_issue && (header_issue_idx == read_idx_t'(i))) begin
          header_state_q[i] <= IdQueued;
          header_slot_q[i]  <= pop_entry_i.slot;
        end
        if (accept && (accept_kind == ScanReadHeader) && (accept_idx == read_idx_t'(i))) begin
          header_state_q[i] <= IdFlight;
        end
        if (beat_first && (beat_kind == ScanReadHeader) && (beat_idx == read_idx_t'(i))) begin
          header_held_q[i] <= 1'b1;
          header_line_q[i] <= alloc_line;
        end
        if (beat_last && (beat_kind == ScanReadHeader) && (beat_idx == read_idx_t'(i))) begin
          header_state_q[i] <= IdStored;
        end
        if (lookup && (lookup_idx == read_idx_t'(i))) begin
          header_used_q[i] <= 1'b1;
        end
        // a parked object keeps its line and is looked up again once woken
        if (park && (park_idx == read_idx_t'(i))) begin
          header_used_q[i] <= 1'b0;
        end
        if (job_push && (job_idx == read_idx_t'(i))) begin
          header_job_q[i] <= 1'b1;
        end
        if ((dispatch_release && (dispatch_idx == read_idx_t'(i)))
            || (extract_done && extract_header && (extract_done_idx == read_idx_t'(i)))
            || (cancel && (cancel_kind == ScanReadHeader) && (cancel_idx == read_idx_t'(i)))
            || (drop && (drop_kind == ScanReadHeader) && (drop_idx == read_idx_t'(i)))) begin
          header_state_q[i] <= IdIdle;
          header_held_q[i]  <= 1'b0;
          header_used_q[i]  <= 1'b0;
          header_job_q[i]   <= 1'b0;
        end
      end
    end
  end

  // slot ids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < SlotIds; i++) begin
        slot_state_q[i] <= IdIdle;
        slot_held_q[i]  <= 1'b0;
        slot_used_q[i]  <= 1'b0;
        slot_line_q[i]  <= '0;
        slot_slot_q[i]  <= '0;
      end
    end else begin
      for (int i = 0; i < SlotIds; i++) begin
        if (slot_issue && (slot_issue_idx == read_idx_t'(i))) begin
          slot_state_q[i] <= IdQueued;
          slot_slot_q[i]  <= u_dut.job.slot;
        end
        if (accept && (accept_kind == ScanReadSlot) && (accept_idx == read_idx_t'(i))) begin
          slot_state_q[i] <= IdFlight;
        end
        if (beat_first && (beat_kind == ScanReadSlot) && (beat_idx == read_idx_t'(i))) begin
          slot_held_q[i] <= 1'b1;
          slot_line_q[i] <= alloc_line;
        end
        if (beat_last && (beat_kind == ScanReadSlot) && (beat_idx == read_idx_t'(i))) begin
          slot_state_q[i] <= IdStored;
        end
        if (extract_take && (extract_idx == read_idx_t'(i))) begin
          slot_used_q[i] <= 1'b1;
        end
        if ((extract_done && !extract_header && (extract_done_idx == read_idx_t'(i)))
            || (cancel && (cancel_kind == ScanReadSlot) && (cancel_idx == read_idx_t'(i)))
            || (drop && (drop_kind == ScanReadSlot) && (drop_idx == read_idx_t'(i)))) begin
          slot_state_q[i] <= IdIdle;
          slot_held_q[i]  <= 1'b0;
          slot_used_q[i]  <= 1'b0;
        end
      end
    end
  end

  // fill ids, held from the request to the descriptor beat or the end of the list walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < FillIds; i++) begin
        fill_held_q[i] <= 1'b0;
        fill_slot_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < FillIds; i++) begin
        if (fill_issue && (fill_issue_idx == read_idx_t'(i))) begin
          fill_held_q[i] <= 1'b1;
          fill_slot_q[i] <= u_dut.fill_req_slot;
        end
        if (list_issue && (list_issue_idx == read_idx_t'(i))) begin
          fill_held_q[i] <= 1'b1;
          fill_slot_q[i] <= u_dut.list_head.slot;
        end
        if ((fill_beat && (fill_beat_idx == read_idx_t'(i)))
            || (list_done && (list_done_idx == read_idx_t'(i)))
            || (cancel && (cancel_kind == ScanReadFill) && (cancel_idx == read_idx_t'(i)))
            || (drop && (drop_kind == ScanReadFill) && (drop_idx == read_idx_t'(i)))) begin
          fill_held_q[i] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Device address of every read as issued, for the fault address
  // ==========================================================================

  localparam int unsigned Kept = 16;

  addr_t issued_q       [Kept];
  logic  fault_check_q;
  addr_t fault_expect_q;
  logic  fault_late_q;
  addr_t fault_late_expect_q;

  function automatic logic [3:0] kept_index(client_id_t id);
    return {id[ScanKindLsb+:2], id[1:0]};
  endfunction

  always_ff @(posedge clk_i) begin
    if (accept) begin
      issued_q[kept_index(rd_req.id)] <= rd_req.addr;
    end
    fault_expect_q      <= issued_q[kept_index(rd_rsp.id)];
    fault_late_expect_q <= fault_expect_q;
  end

  // A faulted read never retires its work item, because its slot is
  // aborted next, so the count stays above zero after it.
  logic faulted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_check_q <= 1'b0;
      fault_late_q  <= 1'b0;
      faulted_q     <= 1'b0;
    end else begin
      fault_check_q <= rd_rsp_valid && !rd_rsp.beat && rd_rsp.err;
      fault_late_q  <= fault_check_q;
      faulted_q     <= faulted_q || (rd_rsp_valid && rd_rsp.err);
    end
  end

  // ==========================================================================
  // Referents
  // ==========================================================================

  // whether the range being walked has given its referent to a line
  logic referent_given_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      referent_given_q <= 1'b0;
    end else if (u_dut.u_gen.range_load) begin
      referent_given_q <= 1'b0;
    end else if (u_dut.u_gen.job_valid_o && u_dut.u_gen.job_ready_i
                 && u_dut.u_gen.job_o.referent.valid) begin
      referent_given_q <= 1'b1;
    end
  end

`ifdef FV_DEEP
`ifndef FV_TWO_ENTRIES
  // With one object entry, every tagged value belongs to the popped object,
  // and at most one is tagged.
  granule_t popped_q;
  logic     tagged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_q <= '0;
      tagged_q <= 1'b0;
    end else begin
      if (pop_valid_i && pop_ready) begin
        popped_q <= pop_entry_i.granule;
      end
      if (ref_valid && ref_ready_i && ref_tag.valid) begin
        tagged_q <= 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (past_valid && rst_ni && ref_valid && ref_tag.valid) begin
      assert (ref_tag.holder == popped_q);
      assert (!tagged_q);
    end
  end
`endif
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(posedge clk_i) begin
    if (past_valid && rst_ni) begin
      // Each slot's count never goes below zero, and one of them holds while
      // anything is held. With no abort, a count at zero means nothing of its
      // slot is held or owed.
      assert (work_q[0] >= 0);
      assert (gone || (work_q[1] >= 0));
      assert (!holds || (work_q[0] > 0) || (work_q[1] > 0) || gone);
      assert (holds || (u_dut.owed_q != '0) || gone || faulted_q
              || ((work_q[0] == 0) && (work_q[1] == 0)));

      // Nothing of an aborted slot leaves the scanner or is counted after
      // its abort, also once the slot has loaded again, whatever was queued
      // ahead of it.
      assert (!(gone && ref_valid && ref_slot));
      assert (!(gone && clear_valid && clear_slot));
      assert (!(gone && alloc_valid && alloc_slot));
      assert (!(gone && add_valid && add_slot));
      assert (!(gone_q && bad_valid && bad_slot));
      assert (!(gone && cont_valid && cont_entry.slot));
      assert (!(gone && rd_req_valid && rd_req.slot));
      assert (!gone || ((work_inc[1] == '0) && (work_dec[1] == '0)));

      // the fault address, two cycles after the first faulted beat, is that
      // of the faulted read as issued
      if (fault_late_q) begin
        assert (fault_addr == fault_late_expect_q);
      end

      // No referent is tagged in a job that does not discover, and an
      // object's referent goes to its header line or to its range, not both.
      if (u_dut.hjob_valid && u_dut.hjob_referent.valid) begin
        assert (ctx_i[u_dut.hjob_slot].discover);
      end
      if (u_dut.range_push && u_dut.range.referent.valid) begin
        assert (ctx_i[u_dut.range.slot].discover);
        assert (!(u_dut.hjob_valid && u_dut.hjob_referent.valid));
        assert (u_dut.range.referent_line <= referent_line_t'(u_dut.range.lines));
      end

      // A scanned reference object (outcome 0, scan) hands its referent on,
      // and the line given it names the referent's slot.
      if (u_dut.u_object.dispatch && (u_dut.u_object.s5_out_q == 3'd0)
          && u_dut.u_object.s5_referent_q.valid) begin
        assert ((u_dut.hjob_valid && u_dut.hjob_referent.valid)
                || (u_dut.range_push && u_dut.range.referent.valid));
      end
      if (u_dut.hjob_valid && u_dut.hjob_referent.valid) begin
        assert (u_dut.hjob_mask[{u_dut.hjob_referent.word, 2'd0}]);
      end
`ifdef FV_DEEP
      // Past the first dispatch, in the deep model only: no tag leaves in a
      // job that does not discover, the generator hands a range's referent
      // to its line and to that line alone, and the tag follows the clock.
      if (ref_valid && ref_tag.valid) begin
        assert (ctx_i[ref_slot].discover);
      end
      if (u_dut.u_gen.active_q && !u_dut.u_gen.killed && u_dut.u_gen.active_q_range.referent.valid
          && (u_dut.u_gen.referent_left_q == '0)) begin
        assert (u_dut.u_gen.job_valid_o);
        assert (u_dut.u_gen.mask[{u_dut.u_gen.job_o.referent.word, 2'd0}]);
      end

      // a range gives its referent to one line at most
      if (referent_given_q && u_dut.u_gen.job_valid_o) begin
        assert (!u_dut.u_gen.job_o.referent.valid);
      end

      // A soft referent is tagged exactly when its timestamp, the upper half
      // of its granule, is below its slot's clock, and a weak one always.
      if (u_dut.u_store.ex_emit && u_dut.u_store.ex_here_q && (u_dut.u_store.ex_word == 2'd0)) begin
        assert (u_dut.u_store.ref_in.tag.valid
                == ((u_dut.u_store.ex_list_q == ListWeak)
                    || (u_dut.u_store.ex_data_q[64+:64]
                        < ctx_i[u_dut.u_store.ex_job_q.slot].soft_clock)));
      end
      if (u_dut.u_store.ex_emit && u_dut.u_store.ref_in.tag.valid) begin
        assert (u_dut.u_store.ex_here_q && (u_dut.u_store.ex_word == 2'd0));
      end
`endif

      // one beat a cycle, and every stored line finds a free line and buffer room
      assert (!(first_q && second_q));
      if (u_dut.u_store.rsp_line_first) begin
        assert (!rd_rsp.last);
        assert (u_dut.u_store.free_q[u_dut.u_store.alloc_line]);
      end
      if (u_dut.u_store.buffer_push) begin
        assert (u_dut.u_store.buffer_count_q <= 2'd1);
      end

      // a released line is held, and a freed id is busy
      assert ((u_dut.u_store.release_set & u_dut.u_store.free_q) == '0);
      assert ((u_dut.header_free & ~u_dut.header_busy_q) == '0);
      assert ((u_dut.slot_free & ~u_dut.slot_busy_q) == '0);
      assert (u_dut.owed_q <= 4'd8);

      // every read in the heap, aligned, and on an id not in flight
      if (rd_req_valid) begin
`ifndef FV_DEEP
        assert (rd_req.rng == RngHeap);
        assert (rd_req.addr >= ctx_i[rd_req.slot].heap_pa_base);
        assert ({1'b0, rd_req.addr} < heap_end[rd_req.slot]);
        assert (rd_req.line ? (rd_req.addr[5:0] == '0) : (rd_req.addr[4:0] == '0));
`endif
        assert (!busy_q[rd_req.id]);
        assert (rd_req.id[5:4] != 2'd3);
      end

      // the padded selects are read only where they exist
      if (u_dut.hdr_valid) begin
        assert (u_dut.hdr_id < read_idx_t'(HeaderIds));
        assert (u_dut.hdr_line < line_slot_t'(HeaderLines));
      end
      if (u_dut.list_line_valid) begin
        assert (u_dut.list_line_id < read_idx_t'(ListIds));
      end

      // Every read goes out under the slot of the record that caused it, and
      // its stored line, lookup, dispatch and extraction keep that slot.
      if (rd_req_valid && (accept_kind == ScanReadHeader)) begin
        assert (rd_req.slot == header_slot_q[accept_idx]);
      end
      if (rd_req_valid && (accept_kind == ScanReadSlot)) begin
        assert (rd_req.slot == slot_slot_q[accept_idx]);
      end
      if (rd_req_valid && (accept_kind == ScanReadFill)) begin
        assert (rd_req.slot == fill_slot_q[accept_idx]);
      end
      if (lookup) begin
        assert (u_dut.header_rec.slot == header_slot_q[lookup_idx]);
      end
      if (job_push) begin
        assert (u_dut.u_object.s5_obj_q.entry.slot == header_slot_q[job_idx]);
      end
      if (extract_done && extract_header) begin
        assert (u_dut.u_store.ex_job_q.slot == header_slot_q[extract_done_idx]);
      end
      if (extract_done && !extract_header) begin
        assert (u_dut.u_store.ex_job_q.slot == slot_slot_q[extract_done_idx]);
      end
      if (u_dut.list_line_valid && u_dut.list_line_ready) begin
        assert (u_dut.list_rec_q[u_dut.list_line_id[0]].slot == fill_slot_q[u_dut.list_line_id[0]]);
      end
      if (u_dut.next_valid) begin
        assert (u_dut.next_rec.slot == fill_slot_q[u_dut.next_id]);
      end

      // header ids: issued idle, read once, stored, looked up once, released once
      for (int i = 0; i < HeaderIds; i++) begin
        assert (u_dut.header_busy_q[i] == (header_state_q[i] != IdIdle));
        if (header_held_q[i]) begin
          assert (!u_dut.u_store.free_q[header_line_q[i]]);
          assert (u_dut.u_store.line_id_q[header_line_q[i]] == read_idx_t'(i));
          assert (u_dut.u_store.line_owner_q[header_line_q[i]] == header_slot_q[i]);
        end
        if (header_used_q[i]) begin
          assert (header_state_q[i] == IdStored);
        end
      end
      if (header_issue) begin
        assert (header_state_q[header_issue_idx] == IdIdle);
      end
      if (accept && (accept_kind == ScanReadHeader)) begin
        assert (header_state_q[accept_idx] == IdQueued);
      end
      if (beat_first && (beat_kind == ScanReadHeader)) begin
        assert ((header_state_q[beat_idx] == IdFlight) && !header_held_q[beat_idx]);
      end
      if (beat_last && (beat_kind == ScanReadHeader)) begin
        assert ((header_state_q[beat_idx] == IdFlight) && (header_held_q[beat_idx] != drop));
      end
      if (lookup) begin
        assert ((header_state_q[lookup_idx] == IdStored) && !header_used_q[lookup_idx]);
        assert (header_line_q[lookup_idx] == lookup_line);
      end
      if (job_push) begin
        assert (header_used_q[job_idx] && !header_job_q[job_idx]);
        assert (header_line_q[job_idx] == dispatch_line);
      end
      if (dispatch_release) begin
        assert (header_used_q[dispatch_idx] && !header_job_q[dispatch_idx]);
        assert (header_line_q[dispatch_idx] == dispatch_line);
      end
      if (park) begin
        assert (header_used_q[park_idx] && !header_job_q[park_idx]);
        assert (header_line_q[park_idx] == park_line);
      end
      if (extract_done && extract_header) begin
        assert (header_job_q[extract_done_idx]);
        assert (header_line_q[extract_done_idx] == extract_done_line);
      end

      // slot ids: issued idle, read once, stored, extracted once, released once
      for (int i = 0; i < SlotIds; i++) begin
        assert (u_dut.slot_busy_q[i] == (slot_state_q[i] != IdIdle));
        if (slot_held_q[i]) begin
          assert (!u_dut.u_store.free_q[slot_line_q[i]]);
          assert (u_dut.u_store.line_id_q[slot_line_q[i]] == read_idx_t'(i));
          assert (u_dut.u_store.line_owner_q[slot_line_q[i]] == slot_slot_q[i]);
        end
        if (slot_used_q[i]) begin
          assert (slot_state_q[i] == IdStored);
        end
      end
      if (slot_issue) begin
        assert (slot_state_q[slot_issue_idx] == IdIdle);
      end
      if (accept && (accept_kind == ScanReadSlot)) begin
        assert (slot_state_q[accept_idx] == IdQueued);
      end
      if (beat_first && (beat_kind == ScanReadSlot)) begin
        assert ((slot_state_q[beat_idx] == IdFlight) && !slot_held_q[beat_idx]);
      end
      if (beat_last && (beat_kind == ScanReadSlot)) begin
        assert ((slot_state_q[beat_idx] == IdFlight) && (slot_held_q[beat_idx] != drop));
      end
      if (extract_take) begin
        assert ((slot_state_q[extract_idx] == IdStored) && !slot_used_q[extract_idx]);
        assert (slot_line_q[extract_idx] == extract_line);
      end
      if (extract_done && !extract_header) begin
        assert (slot_used_q[extract_done_idx]);
        assert (slot_line_q[extract_done_idx] == extract_done_line);
      end

      // fill ids
      for (int i = 0; i < FillIds; i++) begin
        assert (u_dut.fill_busy_q[i] == fill_held_q[i]);
      end
      if (fill_issue) begin
        assert (!fill_held_q[fill_issue_idx]);
      end
      if (list_issue) begin
        assert (!fill_held_q[list_issue_idx]);
      end
      if (fill_beat) begin
        assert (fill_held_q[fill_beat_idx]);
      end
    end
  end

`ifdef FV_COVER
  // the last beat of a header line, a dispatch, and a slot of a header line and of a slot line
  always @(posedge clk_i) begin
    if (past_valid && rst_ni) begin
      cover (rd_rsp_valid && (rd_rsp.id[5:4] == 2'd0) && rd_rsp.last);
      cover (u_dut.u_object.dispatch);
      cover (u_dut.u_store.ex_emit && u_dut.u_store.ex_job_q.header);
      cover (u_dut.u_store.ex_emit && !u_dut.u_store.ex_job_q.header);
      cover (u_dut.u_store.ex_emit && u_dut.u_store.ref_in.tag.valid && u_dut.u_store.ex_job_q.header);
      cover (u_dut.u_store.ex_emit && u_dut.u_store.ref_in.tag.valid && !u_dut.u_store.ex_job_q.header);
    end
  end
`endif

  logic unused_bits;
  assign unused_bits = ^{cont_entry, ref_value, ref_tag.list, clear_granule, alloc_region, add_region,
                         add_bytes, add_ok, bad_ref, live_alloc_ready_i, ctx_q};

endmodule
