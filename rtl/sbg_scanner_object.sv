// ============================================================================
// sbg_scanner_object.sv : header lookup, object checks and dispatch
// ============================================================================

module sbg_scanner_object
  import sbg_pkg::*;
  import sbg_scanner_pkg::*;
#(
    parameter type         rd_rsp_t    = mem_rd_rsp_t,
    parameter int unsigned DescEntries = 64,
    parameter int unsigned FillReads   = 4,
    parameter int unsigned ChunkSlots  = 256,
    parameter int unsigned Parks       = 2
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input slot_set_t                kill_i,
    input slot_set_t                load_i,
    input logic                     split_i,
    // only the heap limits, TAMS, host-virtual bases and modes are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input job_ctx_t  [NumSlots-1:0] ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // header lines written
    input  logic               header_valid_i,
    input  line_slot_t         header_line_i,
    input  read_idx_t          header_id_i,
    input  header_rec_t        header_rec_i,
    input  desc_ref_t          header_desc_i,
    input  logic        [31:0] header_length_i,
    output logic               header_ready_o,

    // list checks from the walker
    input  logic            verdict_valid_i,
    input  slot_t           verdict_slot_i,
    input  granule_t        verdict_granule_i,
    input  logic     [15:0] verdict_granules_i,
    input  seq_t            verdict_seq_i,
    input  logic            verdict_ok_i,
    output logic            verdict_ready_o,

    // room downstream, from flops
    input logic [2:0] range_free_i,
    input logic [2:0] list_free_i,
    input logic [2:0] job_free_i,

    // descriptor fills
    output logic                            fill_req_o,
    output slot_t                           fill_req_slot_o,
    output offset_t                         fill_req_offset_o,
    input  logic                            fill_grant_i,
    input  logic    [$clog2(FillReads)-1:0] fill_grant_idx_i,
    input  logic                            fill_cancel_i,
    input  logic    [$clog2(FillReads)-1:0] fill_cancel_idx_i,
    input  logic                            fill_valid_i,
    input  logic                            fill_ok_i,
    input  logic    [$clog2(FillReads)-1:0] fill_idx_i,
    input  rd_rsp_t                         fill_rsp_i,
    input  logic    [$clog2(FillReads)-1:0] fault_idx_i,
    output offset_t                         fault_offset_o,

    // dispatch
    output logic                 release_o,
    output line_slot_t           release_line_o,
    output read_idx_t            release_id_o,
    output logic                 wake_valid_o,
    output line_slot_t           wake_line_o,
    input  logic                 wake_taken_i,
    input  logic                 header_woken_i,
    output logic                 job_push_o,
    output word_mask_t           job_mask_o,
    output line_referent_t       job_referent_o,
    output granule_t             job_holder_o,
    output logic                 range_push_o,
    output range_t               range_o,
    output logic                 list_push_o,
    output list_start_t          list_o,
    output logic           [1:0] work_inc_o,
    output logic                 work_dec_o,
    output slot_t                work_slot_o,

    // clears, live adds and bad references
    output logic            clear_valid_o,
    output slot_t           clear_slot_o,
    output granule_t        clear_granule_o,
    input  logic            clear_ready_i,
    output logic            live_add_valid_o,
    output slot_t           live_add_slot_o,
    output region_t         live_add_region_o,
    output logic     [35:0] live_add_bytes_o,
    output logic            live_add_ok_o,
    input  logic            live_add_ready_i,
    input  seq_t            alloc_seq_i,
    input  logic     [ 2:0] alloc_pending_i,
    output logic            bad_valid_o,
    output slot_t           bad_slot_o,
    output ref_t            bad_ref_o,

    output logic busy_o
);

  // ==========================================================================
  // Sizes and fields
  // ==========================================================================

  localparam int unsigned Stages = 5;
  localparam int unsigned ParkWidth = $clog2(Parks);
  localparam int unsigned ChunkLog2 = $clog2(ChunkSlots);
  localparam int unsigned ElemWidth = 33;
  localparam int unsigned IndexWidth = $clog2(DescEntries);
  localparam int unsigned TagLsb = 4 + IndexWidth - 1;
  localparam int unsigned TagBits = OffsetWidth - TagLsb;
  localparam int unsigned AddDepth = 2;
  localparam int unsigned ClearDepth = 2;
  localparam int unsigned HalfWidth = 32;

  localparam int unsigned DescTagLsb = 96;
  localparam int unsigned ChunkShift = ChunkLog2 + 2;

  typedef logic [ElemWidth-1:0] elem_t;

  // descriptor fields that the checks read, the tag compared already
  typedef struct packed {
    logic        code_ok;
    logic [1:0]  kind;
    logic        list;
    logic [1:0]  elem_log2;
    logic [15:0] granules;
    ref_type_e   ref_type;
    referent_g_t referent;
    logic [63:0] word1;
  } desc_fields_t;

  // What the stages after the lookup keep of an object. An array's next
  // chunk goes on in the word-one field, so the chunk is not kept.
  typedef struct packed {
    slot_t    slot;
    logic     continuation;
    granule_t granule;
    seq_t     seq;
    logic     stale;
  } late_entry_t;

  typedef struct packed {
    late_entry_t entry;
    logic        line_valid;
    line_slot_t  line;
    read_idx_t   id;
  } obj_core_t;
  typedef logic [2:0] credit_t;

  // A parked object keeps its header line and read id. Once woken it is
  // read again from its line, so only what asks for its fill is kept.
  typedef struct packed {
    slot_t                  slot;
    logic [OffsetWidth-1:4] desc;
    line_slot_t             line;
  } park_rec_t;

  typedef logic [IndexWidth-1:0] index_t;

  // referent of an object in the lookup stages, placed in its line at dispatch
  typedef struct packed {
    logic        valid;
    ref_list_e   list;
    referent_g_t g;
  } stage_referent_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // cache index of a descriptor under the present rule, as the cache forms it
  function automatic index_t index_of(logic split, slot_t slot, logic [OffsetWidth-1:4] desc);
    if (split) begin
      return {slot, desc[4+:IndexWidth-1]};
    end
    return desc[4+:IndexWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef enum logic [2:0] {
    ParkFree   = 3'd0,
    ParkNeed   = 3'd1,
    ParkWait   = 3'd2,
    ParkReady  = 3'd3,
    ParkStaged = 3'd4
  } park_e;

  slot_set_t compressed;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      compressed[s] = ctx_i[s].compressed;
    end
  end

  // ==========================================================================
  // Input select and admission
  // ==========================================================================

  park_e                     park_state_q   [Parks];
  park_rec_t                 park_obj_q     [Parks];
  logic                      park_ready_any;
  logic      [ParkWidth-1:0] park_ready_idx;
  credit_t                   park_free;
  credit_t                   add_free;
  credit_t                   clear_free;
  credit_t                   in_flight;
  credit_t                   may_park;
  logic                      admit_ok;
  logic                      admit_common;
  logic                      take_verdict;
  logic                      take_header;
  logic                      s0_valid;
  obj_in_t                   s0_obj;
  logic      [   Stages-1:0] stage_valid;

  always_comb begin
    park_ready_any = 1'b0;
    park_ready_idx = '0;
    park_free      = '0;
    for (int p = Parks - 1; p >= 0; p--) begin
      if (park_state_q[p] == ParkReady) begin
        park_ready_any = 1'b1;
        park_ready_idx = ParkWidth'(p);
      end
      park_free = park_free + credit_t'(park_state_q[p] == ParkFree);
    end
    in_flight = '0;
    for (int s = 0; s < Stages; s++) begin
      in_flight = in_flight + credit_t'(stage_valid[s]);
    end
  end

  // Every queue must hold one more item than the objects already in flight,
  // and a woken object gives back its own parking place as it enters. Only
  // the objects in stages 1 and 2 can still park, so the parking table is
  // checked against those alone. A list verdict never parks, so it needs only
  // the live-add and clear queues, because a walker holding a list line could
  // otherwise wait on parked objects whose fills wait for that line's storage.
  assign may_park = credit_t'(stage_valid[0]) + credit_t'(stage_valid[1]);
  assign admit_common = (add_free > in_flight) && (clear_free > in_flight);
  assign admit_ok     = admit_common
                     && ((park_free + credit_t'(header_valid_i && header_woken_i)) > may_park)
                     && (range_free_i > in_flight) && (list_free_i > in_flight)
                     && (job_free_i > in_flight);

  assign take_verdict = admit_common && verdict_valid_i;
  assign take_header = admit_ok && !take_verdict && header_valid_i;
  assign header_ready_o = take_header;
  assign verdict_ready_o = take_verdict;
  assign s0_valid = take_verdict || take_header;

  // a woken object is read again from its line ahead of new header lines
  assign wake_valid_o = park_ready_any;
  assign wake_line_o = park_obj_q[park_ready_idx].line;

  always_comb begin
    s0_obj = '0;
    if (take_verdict) begin
      s0_obj.source        = verdict_ok_i ? ObjListOk : ObjListBad;
      s0_obj.entry.slot    = verdict_slot_i;
      s0_obj.entry.granule = verdict_granule_i;
      s0_obj.length[15:0]  = verdict_granules_i;
      s0_obj.entry.seq     = verdict_seq_i;
    end else begin
      s0_obj.source = ObjHeader;
      s0_obj.entry  = header_rec_i;
      s0_obj.desc   = header_desc_i.offset;
      s0_obj.length = header_length_i;
      s0_obj.line   = header_line_i;
      s0_obj.id     = header_id_i;
    end
  end

  // ==========================================================================
  // Stage 1: descriptor read, offset checks
  // ==========================================================================

  logic                     fill_pending;
  logic                     wake;
  logic    [IndexWidth-1:0] wake_index;
  logic    [ ParkWidth-1:0] need_idx;

  logic                     s1_valid_q;
  logic                     s1_misaligned_q;
  obj_in_t                  s1_obj_q;
  logic                     desc_valid;
  logic                     desc_collide;
  logic    [         127:0] desc_data;

  sbg_scanner_desc #(
      .rd_rsp_t(rd_rsp_t),
      .Entries (DescEntries),
      .Fills   (FillReads)
  ) u_desc (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .load_i             (load_i),
      .split_i            (split_i),
      .lookup_i           (s0_valid && (s0_obj.source == ObjHeader)),
      .lookup_slot_i      (s0_obj.entry.slot),
      .lookup_offset_i    (offset_t'({s0_obj.desc, 4'd0})),
      .lookup_valid_o     (desc_valid),
      .lookup_collide_o   (desc_collide),
      .lookup_data_o      (desc_data),
      .fill_start_i       (fill_grant_i),
      .fill_start_idx_i   (fill_grant_idx_i),
      .fill_start_slot_i  (fill_req_slot_o),
      .fill_start_offset_i(fill_req_offset_o),
      .fill_cancel_i      (fill_cancel_i),
      .fill_cancel_idx_i  (fill_cancel_idx_i),
      .query_slot_i       (fill_req_slot_o),
      .query_offset_i     (fill_req_offset_o),
      .query_pending_o    (fill_pending),
      .fill_valid_i       (fill_valid_i),
      .fill_ok_i          (fill_ok_i),
      .fill_idx_i         (fill_idx_i),
      .fill_rsp_i         (fill_rsp_i),
      .fault_idx_i        (fault_idx_i),
      .fault_offset_o     (fault_offset_o),
      .wake_o             (wake),
      .wake_index_o       (wake_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid;
    end
  end

  // An abort marks the objects in the stages of its slot as stale, so the
  // slot may load again before they reach dispatch.
  always_ff @(posedge clk_i) begin
    if (s0_valid) begin
      s1_obj_q <= s0_obj;
      s1_misaligned_q <= take_header && header_desc_i.misaligned;
      s1_obj_q.entry.stale <= s0_obj.entry.stale || kill_i[s0_obj.entry.slot];
    end
  end

  // ==========================================================================
  // Stage 2: tag compare, descriptor fields and size
  // ==========================================================================

  logic         s2_valid_q;
  obj_in_t      s2_obj_q;
  logic         s2_found_q;
  logic         s2_desc_ok_q;
  desc_fields_t s2_data_q;
  desc_fields_t s1_fields;
  desc_kept_t   desc_kept;

  assign desc_kept = desc_kept_t'(desc_data[64+:32]);

  assign s1_fields = '{
          code_ok: desc_kept.code_ok,
          kind: desc_kept.kind,
          list: desc_kept.offset_list,
          elem_log2: desc_kept.elem_log2,
          granules: desc_kept.granules,
          ref_type: desc_kept.ref_type,
          referent: desc_kept.referent,
          word1: desc_data[63:0]
      };

  // both slots' limits are compared and the slot picks the result
  logic [NumSlots-1:0] s1_in_heap;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      s1_in_heap[s] = ({s1_obj_q.desc, 4'd0} < ctx_i[s].heap_limit);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_obj_q <= s1_obj_q;
      s2_obj_q.entry.stale <= s1_obj_q.entry.stale || kill_i[s1_obj_q.entry.slot];
      s2_found_q <= desc_valid && !desc_collide
                    && (desc_data[DescTagLsb+:TagBits] == s1_obj_q.desc[TagLsb+:TagBits]);
      s2_desc_ok_q <= !s1_misaligned_q && s1_in_heap[s1_obj_q.entry.slot];
      s2_data_q <= s1_fields;
    end
  end

  logic             hit;
  obj_kind_e        kind;
  logic             list_flag;
  logic      [ 1:0] elem_log2;
  logic      [15:0] granules;
  logic      [63:0] word1;
  logic             type_ok;
  size_t            shifted;
  size_t            size;
  elem_t            elem_first;
  elem_t            elem_next;
  elem_t            next_chunk;
  elem_t            length;
  logic             cont_needed;
  elem_t            elem_end;
  logic             chunk_empty;
  logic      [ 1:0] slot_log2;

  assign slot_log2 = compressed[s2_obj_q.entry.slot] ? 2'd2 : 2'd3;

  // reference type of an instance in a discovering job
  logic        discovering;
  logic        is_reference;
  logic        referent_named;
  logic        reference_ok;
  referent_g_t referent_g;

  assign discovering  = ctx_i[s2_obj_q.entry.slot].discover && (kind == KindInstance);
  assign referent_g   = s2_data_q.referent;
  assign is_reference = discovering && (s2_data_q.ref_type inside {RefSoft, RefWeak});

  // The referent slot at byte 16g is bitmap bit 2g, or 4g in the compressed
  // mode, where a g above 15 names no slot of the bitmap.
  always_comb begin
    if (compressed[s2_obj_q.entry.slot]) begin
      referent_named = !referent_g[ReferentWidth-1] && word1[{referent_g[ReferentWidth-2:0], 2'd0}];
    end else begin
      referent_named = word1[{referent_g, 1'b0}];
    end
  end

  assign reference_ok = !discovering
                     || ((s2_data_q.ref_type != RefInvalid)
                         && (!is_reference
                             || (!list_flag && (referent_g != '0)
                                 && (16'(referent_g) < granules) && referent_named)));

  always_comb begin
    hit = s2_found_q;
    kind = obj_kind_e'(s2_data_q.kind);
    list_flag = s2_data_q.list;
    elem_log2 = s2_data_q.elem_log2;
    granules = s2_data_q.granules;
    word1 = s2_data_q.word1;
    type_ok   = s2_data_q.code_ok && (kind != KindInvalid)
             && ((kind != KindInstance) || (granules != '0)) && reference_ok;

    length = elem_t'(s2_obj_q.length);
    shifted = size_t'(s2_obj_q.length) << ((kind == KindPrimArray) ? elem_log2 : slot_log2);
    if (s2_obj_q.source inside {ObjListOk, ObjListBad}) begin
      size = size_t'({s2_obj_q.length[15:0], 4'd0});
    end else if (kind == KindInstance) begin
      size = size_t'({granules, 4'd0});
    end else begin
      size = (shifted + size_t'(31)) & ~size_t'(15);
    end

    // the chunk after the last one of a 2^32-element array needs bit 32
    elem_first  = elem_t'(s2_obj_q.entry.chunk) << ChunkLog2;
    next_chunk  = elem_t'(s2_obj_q.entry.chunk) + elem_t'(1);
    elem_next   = next_chunk << ChunkLog2;
    cont_needed = (kind == KindRefArray) && (length > elem_next);
    elem_end    = cont_needed ? elem_next : length;
    chunk_empty = (kind == KindRefArray) && (length <= elem_first);
  end

  // ==========================================================================
  // Stage 3: object end and slot range from the object start
  // ==========================================================================

  typedef enum logic [2:0] {
    OutScan   = 3'd0,
    OutNone   = 3'd1,
    OutList   = 3'd2,
    OutBad    = 3'd3,
    OutPark   = 3'd4,
    OutAddOk  = 3'd5,
    OutAddBad = 3'd6
  } outcome_e;

  // Sizes, ends and slot offsets are multiples of 16 or 4 bytes, so the
  // registers below start at their lowest bit that can vary.
  logic                              s3_valid_q;
  obj_core_t                         s3_obj_q;
  outcome_e                          s3_out_q;
  logic            [  SizeWidth-1:4] s3_size_q;
  logic            [OffsetWidth-1:4] s3_end_q;
  logic            [   ChunkWidth:0] s3_rel_first_q;
  logic            [  SizeWidth-1:2] s3_rel_end_q;
  logic                              s3_cont_q;
  logic                              s3_bitmap_q;
  logic            [           63:0] s3_word1_q;
  stage_referent_t                   s3_referent_q;

  outcome_e                          s2_out;
  size_t                             bitmap_span;
  size_t                             rel_end;
  offset_t                           s2_object;
  offset_t                           s2_end;

  assign s2_object   = offset_t'({s2_obj_q.entry.granule, 4'd0});
  assign s2_end      = s2_object + offset_t'(size);
  assign bitmap_span = size_t'(64) << slot_log2;

  always_comb begin
    if (kind == KindInstance) begin
      rel_end = (size < bitmap_span) ? size : bitmap_span;
    end else begin
      rel_end = size_t'(ArrayDataOffset) + (size_t'(elem_end) << slot_log2);
    end
  end

  always_comb begin
    if (s2_obj_q.source == ObjListOk) begin
      s2_out = OutAddOk;
    end else if (s2_obj_q.source == ObjListBad) begin
      s2_out = OutAddBad;
    end else if (!s2_desc_ok_q) begin
      s2_out = OutBad;
    end else if (!hit) begin
      s2_out = OutPark;
    end else if (!type_ok) begin
      s2_out = OutBad;
    end else if (kind == KindPrimArray || chunk_empty
                 || (kind == KindInstance && !list_flag && word1 == '0)) begin
      s2_out = OutNone;
    end else if (kind == KindInstance && list_flag) begin
      s2_out = OutList;
    end else begin
      s2_out = OutScan;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && ((s2_out != OutPark) || kill_i[s2_obj_q.entry.slot]
                                   || s2_obj_q.entry.stale);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_obj_q <= '{
          entry: '{
              slot: s2_obj_q.entry.slot,
              continuation: s2_obj_q.entry.continuation,
              granule: s2_obj_q.entry.granule,
              seq: s2_obj_q.entry.seq,
              stale: s2_obj_q.entry.stale || kill_i[s2_obj_q.entry.slot]
          },
          line_valid: (s2_obj_q.source == ObjHeader),
          line: s2_obj_q.line,
          id: s2_obj_q.id
      };
      s3_out_q <= s2_out;
      s3_size_q <= size[SizeWidth-1:4];
      s3_end_q <= s2_end[OffsetWidth-1:4];
      s3_cont_q <= cont_needed;
      s3_bitmap_q <= (kind == KindInstance);
      s3_word1_q <= (kind == KindInstance) ? word1 : 64'(chunk_t'(next_chunk));
      s3_referent_q <= '{
          valid: is_reference,
          list: (s2_data_q.ref_type == RefWeak) ? ListWeak : ListSoft,
          g: referent_g
      };
      s3_rel_end_q <= rel_end[SizeWidth-1:2];
      // the first slot of a chunk, in units of 2^ChunkShift bytes
      if (kind == KindInstance) begin
        s3_rel_first_q <= '0;
      end else if (compressed[s2_obj_q.entry.slot]) begin
        s3_rel_first_q <= {1'b0, s2_obj_q.entry.chunk};
      end else begin
        s3_rel_first_q <= {s2_obj_q.entry.chunk, 1'b0};
      end
    end
  end

  // ==========================================================================
  // Stage 4: top-at-mark-start, list checks, absolute range
  // ==========================================================================

  logic                              s4_valid_q;
  obj_core_t                         s4_obj_q;
  outcome_e                          s4_out_q;
  logic            [  SizeWidth-1:4] s4_size_q;
  logic            [OffsetWidth-1:4] s4_first_q;
  logic            [OffsetWidth-1:2] s4_last_q;
  logic                              s4_cont_q;
  logic                              s4_bitmap_q;
  logic            [           63:0] s4_word1_q;
  stage_referent_t                   s4_referent_q;

  offset_t                           s3_object;
  offset_t                           s3_first;
  offset_t                           s3_last;
  logic                              above_tams;
  logic                              list_ok;
  outcome_e                          s3_out;

  assign s3_object = offset_t'({s3_obj_q.entry.granule, 4'd0});
  assign s3_first  = s3_object + offset_t'({s3_rel_first_q, ChunkShift'(0)})
                   + (s3_bitmap_q ? offset_t'(0) : offset_t'(ArrayDataOffset));
  assign s3_last = s3_object + offset_t'({s3_rel_end_q, 2'd0}) - offset_t'(1);
  logic [NumSlots-1:0] s3_above;
  logic [NumSlots-1:0] s3_list_in_heap;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      s3_above[s]        = {s3_end_q, 4'd0} > ctx_i[s].tams;
      s3_list_in_heap[s] = s3_word1_q[OffsetWidth-1:0] < ctx_i[s].heap_limit;
    end
  end

  assign above_tams = s3_above[s3_obj_q.entry.slot];
  assign list_ok    = (s3_word1_q[63:OffsetWidth] == '0) && (s3_word1_q[5:0] == '0)
                   && s3_list_in_heap[s3_obj_q.entry.slot];

  always_comb begin
    s3_out = s3_out_q;
    if (s3_out_q inside {OutScan, OutNone, OutList} && above_tams) begin
      s3_out = OutBad;
    end else if (s3_out_q == OutList && !list_ok) begin
      s3_out = OutBad;
    end
    // a continuation was checked when its array was popped
    if (s3_obj_q.entry.continuation && s3_out == OutBad) begin
      s3_out = OutNone;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_obj_q <= s3_obj_q;
      s4_obj_q.entry.stale <= s3_obj_q.entry.stale || kill_i[s3_obj_q.entry.slot];
      s4_out_q <= s3_out;
      s4_size_q <= s3_size_q;
      s4_first_q <= s3_first[OffsetWidth-1:4];
      s4_last_q <= s3_last[OffsetWidth-1:2];
      s4_cont_q <= s3_cont_q;
      s4_bitmap_q <= s3_bitmap_q;
      s4_word1_q <= s3_word1_q;
      s4_referent_q <= s3_referent_q;
    end
  end

  // ==========================================================================
  // Stage 5: dispatch
  // ==========================================================================

  logic    s5_valid_q;
  obj_core_t s5_obj_q;
  outcome_e s5_out_q;
  logic [SizeWidth-1:4] s5_size_q;
  logic [OffsetWidth-1:4] s5_first_q;
  logic [OffsetWidth-1:2] s5_last_q;
  logic    s5_cont_q;
  logic    s5_bitmap_q;
  logic [63:0] s5_word1_q;
  stage_referent_t s5_referent_q;
  logic [HalfWidth:0] s5_bad_lo_q;
  word_mask_t s5_head_mask_q;

  // words of the first line that hold slots
  word_mask_t s4_head_mask;
  word_mask_t s4_pattern;
  logic [3:0] s4_word_high;
  logic [1:0] s4_position;
  logic [19:0] s4_bitmap_words;

  assign s4_position = s4_obj_q.entry.granule[1:0];
  assign s4_word_high = (s4_last_q[OffsetWidth-1:6] == s4_first_q[OffsetWidth-1:6])
                      ? s4_last_q[5:2] : 4'd15;

  // the low half of a bad reference's host-virtual address, for dispatch
  logic [HalfWidth-1:0] s4_object;

  assign s4_object = {s4_obj_q.entry.granule[HalfWidth-5:0], 4'd0};

  logic s4_compressed;
  assign s4_compressed = compressed[s4_obj_q.entry.slot];

  always_comb begin
    s4_bitmap_words = '0;
    for (int i = 0; i < 8; i++) begin
      if (s4_compressed) begin
        s4_bitmap_words[2*i]   = s4_word1_q[2*i];
        s4_bitmap_words[2*i+1] = s4_word1_q[2*i+1];
      end else begin
        s4_bitmap_words[2*i] = s4_word1_q[i];
      end
    end
    if (s4_bitmap_q) begin
      s4_pattern = word_mask_t'(s4_bitmap_words << {s4_position, 2'b00});
    end else begin
      s4_pattern = s4_compressed ? 16'hFFFF : 16'h5555;
    end
    for (int w = 0; w < WordsPerLine; w++) begin
      s4_head_mask[w] = s4_pattern[w] && (4'(w) >= {s4_first_q[5:4], 2'd0})
                     && (4'(w) <= s4_word_high);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_obj_q <= s4_obj_q;
      s5_obj_q.entry.stale <= s4_obj_q.entry.stale || kill_i[s4_obj_q.entry.slot];
      s5_out_q <= s4_out_q;
      s5_size_q <= s4_size_q;
      s5_first_q <= s4_first_q;
      s5_last_q <= s4_last_q;
      s5_cont_q <= s4_cont_q;
      s5_bitmap_q <= s4_bitmap_q;
      s5_word1_q <= s4_word1_q;
      s5_referent_q <= s4_referent_q;
      s5_bad_lo_q    <= {1'b0, ctx_i[s4_obj_q.entry.slot].heap_va_base[HalfWidth-1:0]}
                      + {1'b0, s4_object};
      s5_head_mask_q <= s4_head_mask;
    end
  end

  assign stage_valid = {s5_valid_q, s4_valid_q, s3_valid_q, s2_valid_q, s1_valid_q};

  logic       dispatch;
  logic       squash;
  logic       is_object;
  line_addr_t header_addr;
  line_addr_t first_addr;
  logic       header_used;
  logic       more_lines;
  logic       add_push;
  logic       add_ok;
  logic       clear_push;
  logic       park_push;
  offset_t    s5_object;

  // an object of an aborting slot, or of a job aborted since its pop, only
  // gives its line and read id back
  assign dispatch = s5_valid_q && !kill_i[s5_obj_q.entry.slot] && !s5_obj_q.entry.stale;
  assign squash = s5_valid_q && (kill_i[s5_obj_q.entry.slot] || s5_obj_q.entry.stale);
  assign s5_object = offset_t'({s5_obj_q.entry.granule, 4'd0});
  assign is_object = !s5_obj_q.entry.continuation;
  assign header_addr = line_addr_t'(s5_obj_q.entry.granule >> 2);
  assign first_addr = s5_first_q[OffsetWidth-1:6];
  assign header_used = (s5_out_q == OutScan) && s5_obj_q.line_valid && (first_addr == header_addr)
                    && (s5_head_mask_q != '0);
  assign more_lines = !header_used || (s5_last_q[OffsetWidth-1:6] != first_addr);

  // line of the referent from the header line, and its granule there
  logic           [ReferentWidth:0] referent_place;
  logic                             referent_in_header;
  line_referent_t                   referent;

  assign referent_place     = {{(ReferentWidth - 1) {1'b0}}, s5_obj_q.entry.granule[1:0]}
                            + {1'b0, s5_referent_q.g};
  assign referent_in_header = header_used && (referent_place[ReferentWidth:2] == '0);

  always_comb begin
    referent = '{
        valid: s5_referent_q.valid,
        list: s5_referent_q.list,
        word: referent_place[1:0],
        g: s5_referent_q.g
    };
  end

  always_comb begin
    range_o = '0;
    range_o.slot = s5_obj_q.entry.slot;
    range_o.first = header_used ? first_addr + line_addr_t'(1) : first_addr;
    range_o.lines = span_t'(s5_last_q[OffsetWidth-1:6] - range_o.first);
    range_o.word_first = header_used ? 2'd0 : s5_first_q[5:4];
    range_o.word_last = s5_last_q[5:2];
    range_o.use_bitmap = s5_bitmap_q;
    range_o.position = s5_obj_q.entry.granule[1:0];
    range_o.skip = header_used;
    range_o.cont_valid = s5_cont_q;
    range_o.referent = referent;
    range_o.referent.valid = referent.valid && !referent_in_header;
    range_o.referent_line  = referent_line_t'(referent_place[ReferentWidth:2])
                           - referent_line_t'(header_used);
    if (s5_bitmap_q) begin
      range_o.payload.bitmap = s5_word1_q;
    end else begin
      range_o.payload.array.cont = '{
          granule: s5_obj_q.entry.granule[GranuleWidth-1:2],
          next_chunk: s5_word1_q[ChunkWidth-1:0]
      };
    end

    list_o          = '0;
    list_o.slot     = s5_obj_q.entry.slot;
    list_o.granule  = s5_obj_q.entry.granule;
    list_o.seq      = s5_obj_q.entry.seq;
    list_o.granules = s5_size_q[19:4];
    list_o.line     = s5_word1_q[OffsetWidth-1:6];
  end

  // the header line slots go straight to the extractor, the rest to the generator
  assign job_push_o   = dispatch && header_used;
  assign job_mask_o   = s5_head_mask_q;
  assign job_holder_o = s5_obj_q.entry.granule;

  always_comb begin
    job_referent_o       = referent;
    job_referent_o.valid = referent.valid && referent_in_header;
  end
  assign range_push_o = dispatch && (s5_out_q == OutScan) && more_lines;
  assign list_push_o = dispatch && (s5_out_q == OutList);
  assign clear_push = dispatch && (s5_out_q inside {OutBad, OutAddBad});
  // a miss parks from stage 2 and goes no further
  assign park_push = s2_valid_q && !kill_i[s2_obj_q.entry.slot] && !s2_obj_q.entry.stale
                     && (s2_out == OutPark);
  assign add_push     = dispatch && is_object && (s5_out_q inside {OutScan, OutNone, OutBad,
                                                                   OutAddOk, OutAddBad});
  assign add_ok = s5_out_q inside {OutScan, OutNone, OutAddOk};

  assign release_o = (dispatch && !header_used || squash) && s5_obj_q.line_valid;
  assign release_line_o = s5_obj_q.line;
  assign release_id_o = s5_obj_q.id;

  assign work_inc_o = 2'(job_push_o) + 2'(range_push_o || list_push_o || clear_push);
  assign work_dec_o = dispatch && !is_object && (s5_out_q inside {OutScan, OutNone, OutList,
                                                                  OutBad});
  assign work_slot_o = s5_obj_q.entry.slot;

  // ==========================================================================
  // Parked objects
  // ==========================================================================

  logic [ParkWidth-1:0] park_free_idx;
  logic                 need_any;
  logic [ParkWidth-1:0] park_fill_q   [Parks];

  always_comb begin
    park_free_idx = '0;
    need_idx      = '0;
    need_any      = 1'b0;
    for (int p = Parks - 1; p >= 0; p--) begin
      if (park_state_q[p] == ParkFree) begin
        park_free_idx = ParkWidth'(p);
      end
      if ((park_state_q[p] == ParkNeed) && !kill_i[park_obj_q[p].slot]) begin
        need_any = 1'b1;
        need_idx = ParkWidth'(p);
      end
    end
  end

  // A fill is asked for only while no fill of the same index is out. A fill
  // wakes the object that asked for it, whatever the index rule has become,
  // and every object waiting on the index that it wrote.
  assign fill_req_offset_o = {park_obj_q[need_idx].desc, 4'd0};
  assign fill_req_slot_o   = park_obj_q[need_idx].slot;
  assign fill_req_o        = need_any && !fill_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < Parks; p++) begin
        park_state_q[p] <= ParkFree;
        park_fill_q[p]  <= '0;
      end
    end else begin
      for (int p = 0; p < Parks; p++) begin
        if (wake && (park_state_q[p] inside {ParkNeed, ParkWait}) && (index_of(
                split_i, park_obj_q[p].slot, park_obj_q[p].desc
            ) == wake_index)) begin
          park_state_q[p] <= ParkReady;
        end
        if (wake && (park_state_q[p] == ParkWait)
            && (park_fill_q[p] == ParkWidth'(fill_idx_i))) begin
          park_state_q[p] <= ParkReady;
        end
      end
      if (fill_req_o && fill_grant_i) begin
        park_state_q[need_idx] <= ParkWait;
        park_fill_q[need_idx]  <= ParkWidth'(fill_grant_idx_i);
      end
      // An object of an aborted slot is woken at once, so that it gives its
      // line and read id back as it is squashed at dispatch.
      for (int p = 0; p < Parks; p++) begin
        if (kill_i[park_obj_q[p].slot] && (park_state_q[p] inside {ParkNeed, ParkWait})) begin
          park_state_q[p] <= ParkReady;
        end
      end
      if (wake_taken_i) begin
        park_state_q[park_ready_idx] <= ParkStaged;
      end
      for (int p = 0; p < Parks; p++) begin
        if (take_header && header_woken_i && (park_state_q[p] == ParkStaged)) begin
          park_state_q[p] <= ParkFree;
        end
      end
      if (park_push) begin
        park_state_q[park_free_idx] <= ParkNeed;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (park_push) begin
      park_obj_q[park_free_idx] <= '{
          slot: s2_obj_q.entry.slot,
          desc: s2_obj_q.desc,
          line: s2_obj_q.line
      };
    end
  end

  // ==========================================================================
  // Clears, live adds and bad references
  // ==========================================================================

  // the queues keep each item's slot, so an abort marks its items dead
  // wherever they stand
  typedef struct packed {
    region_t              region;
    logic [SizeWidth-1:4] bytes;
    logic                 ok;
    seq_t                 seq;
  } add_item_t;

  add_item_t                            add_out;
  slot_t                                add_slot;
  logic                                 add_valid;
  logic                                 add_head_valid;
  logic                                 add_shown_q;
  logic                                 add_allowed;
  logic                                 add_drop;
  logic                                 unused_ready_1;
  logic                                 unused_ready_2;

  logic      [  $clog2(AddDepth+1)-1:0] add_count;
  logic      [$clog2(ClearDepth+1)-1:0] clear_count;

  sbg_scanner_queue #(
      .T    (add_item_t),
      .Depth(AddDepth)
  ) u_add_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .kill_i(kill_i),
      .in_valid_i(add_push),
      .in_slot_i(s5_obj_q.entry.slot),
      .in_live_i(1'b1),
      .in_data_i(
      '{
          region: s5_obj_q.entry.granule[GranuleWidth-1-:RegionWidth],
          bytes: add_ok ? s5_size_q : '0,
          ok: add_ok,
          seq: s5_obj_q.entry.seq
      }
      ),
      .in_ready_o(unused_ready_1),
      .out_valid_o(add_valid),
      .out_dead_o(add_drop),
      .out_slot_o(add_slot),
      .out_data_o(add_out),
      .out_ready_i(live_add_valid_o && live_add_ready_i),
      .count_o(add_count)
  );

  assign add_head_valid   = add_valid || add_drop;

  // An add waits while the live-byte allocation of its own object is still
  // queued: the queued allocations are the objects numbered from alloc_seq_i
  // on. A number that has wrapped can only delay an add. Once shown it is held.
  assign add_allowed      = (seq_t'(add_out.seq - alloc_seq_i) >= seq_t'(alloc_pending_i));
  assign live_add_valid_o = add_valid && (add_shown_q || add_allowed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_shown_q <= 1'b0;
    end else begin
      add_shown_q <= live_add_valid_o && !live_add_ready_i;
    end
  end

  assign live_add_slot_o   = add_slot;
  assign live_add_region_o = add_out.region;
  assign live_add_bytes_o  = {add_out.bytes, 4'd0};
  assign live_add_ok_o     = add_out.ok;
  assign add_free          = credit_t'(AddDepth) - credit_t'(add_count);

  logic clear_head_valid;
  logic clear_drop;

  sbg_scanner_queue #(
      .T    (granule_t),
      .Depth(ClearDepth)
  ) u_clear_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill_i),
      .in_valid_i (clear_push),
      .in_slot_i  (s5_obj_q.entry.slot),
      .in_live_i  (1'b1),
      .in_data_i  (s5_obj_q.entry.granule),
      .in_ready_o (unused_ready_2),
      .out_valid_o(clear_valid_o),
      .out_dead_o (clear_drop),
      .out_slot_o (clear_slot_o),
      .out_data_o (clear_granule_o),
      .out_ready_i(clear_ready_i),
      .count_o    (clear_count)
  );

  assign clear_head_valid = clear_valid_o || clear_drop;

  assign clear_free       = credit_t'(ClearDepth) - credit_t'(clear_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_valid_o <= 1'b0;
    end else begin
      bad_valid_o <= clear_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_push) begin
      bad_slot_o <= s5_obj_q.entry.slot;
      if (compressed[s5_obj_q.entry.slot]) begin
        bad_ref_o <= ref_t'(s5_object) >> 3;
      end else begin
        bad_ref_o <= {
          ctx_i[s5_obj_q.entry.slot].heap_va_base[63:HalfWidth]
              + HalfWidth'(s5_object[OffsetWidth-1:HalfWidth])
              + HalfWidth'(s5_bad_lo_q[HalfWidth]),
          s5_bad_lo_q[HalfWidth-1:0]
        };
      end
    end
  end

  always_comb begin
    busy_o = (stage_valid != '0) || bad_valid_o || clear_head_valid || add_head_valid;
    for (int p = 0; p < Parks; p++) begin
      busy_o = busy_o || (park_state_q[p] != ParkFree);
    end
  end

  logic unused_bits;
  assign unused_bits = ^{rel_end[1:0], desc_kept.unused_hi, desc_kept.unused_lo, s2_end[3:0], s3_first[3:0], s3_last[1:0],
                         unused_ready_1, unused_ready_2};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_add_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) add_push |-> (add_count < ($bits(
      add_count
  ))'(AddDepth)));

  a_clear_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_push |-> (clear_count < ($bits(
      clear_count
  ))'(ClearDepth)));

  a_park_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   park_push |-> (park_state_q[park_free_idx] == ParkFree));

  a_one_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({take_verdict, take_header}));

  a_range_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   range_push_o |-> ({s5_last_q, 2'd3} >= {s5_first_q, 4'd0})
                                    && ((s5_last_q[OffsetWidth-1:6] - first_addr) < 34));

  // a referent is handed on only in a discovering job, to one place
  a_referent_discover :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((job_push_o && job_referent_o.valid) || (range_push_o && range_o.referent.valid))
                   |-> ctx_i[s5_obj_q.entry.slot].discover);

  a_referent_one_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(job_push_o && job_referent_o.valid && range_push_o && range_o.referent.valid));

  // a scanned reference object hands its referent on
  a_referent_handed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (dispatch && (s5_out_q == OutScan) && s5_referent_q.valid)
                   |-> ((job_push_o && job_referent_o.valid)
                        || (range_push_o && range_o.referent.valid)));

  a_referent_in_header_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (job_push_o && job_referent_o.valid) |-> job_mask_o[{
    job_referent_o.word, 2'd0
  }]);

  a_clear_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill_i != '0))
                   (clear_valid_o && !clear_ready_i) |=> (clear_valid_o && $stable(
      clear_granule_o
  )));

  a_add_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill_i != '0))
                   (live_add_valid_o && !live_add_ready_i) |=> (live_add_valid_o && $stable(
      add_out
  )));
`endif

endmodule
