// ============================================================================
// sbg_filter.sv : reference decoding, checks and owner selection
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_filter
  import sbg_pkg::*;
#(
    // sizes of this unit are fixed by the reference format
    /* verilator lint_off UNUSEDPARAM */
    parameter sbg_cfg_t Cfg = SbgDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  inst_t                        instance_id_i,
    // only the heap base, limit, TAMS, mode and discovery fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_ctx_t      [NumSlots-1:0] ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [NumSlots-1:0] job_load_i,
    input  logic          [NumSlots-1:0] job_abort_i,
    input  logic                         ingest_valid_i,
    input  slot_t                        ingest_slot_i,
    input  ref_t                         ingest_ref_i,
    output logic                         ingest_ready_o,
    input  logic                         scan_valid_i,
    input  slot_t                        scan_slot_i,
    input  ref_t                         scan_ref_i,
    input  referent_tag_t                scan_tag_i,
    output logic                         scan_ready_o,
    output logic                         local_valid_o,
    output slot_t                        local_slot_o,
    output granule_t                     local_granule_o,
    input  logic                         local_ready_i,
    output logic                         remote_valid_o,
    output slot_t                        remote_slot_o,
    output inst_t                        remote_dst_o,
    output granule_t                     remote_granule_o,
    input  logic                         remote_ready_i,
    output logic                         bad_valid_o,
    output slot_t                        bad_slot_o,
    output ref_t                         bad_ref_o,
    output logic                         list_valid_o,
    output list_entry_t                  list_entry_o,
    input  logic                         list_ready_i,
    output disc_count_t   [NumSlots-1:0] list_count_o,
    output work_delta_t   [NumSlots-1:0] work_inc_o,
    output work_delta_t   [NumSlots-1:0] work_dec_o
);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned HalfWidth = 32;
  localparam int unsigned ChunkWidth = 16;
  localparam int unsigned Chunks = 64 / ChunkWidth;
  localparam int unsigned CmpLoWidth = 21;
  localparam int unsigned CompressLsb = 3;
  localparam int unsigned AlignBits = 4;
  localparam int unsigned RangeLsb = 40;
  localparam int unsigned OwnerLsb = 20;
  localparam int unsigned OutDepth = 6;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned UpperWidth = 64 - RangeLsb - 1;

  typedef logic [ChunkWidth-1:0] chunk_t;
  typedef logic [OutCountWidth-1:0] out_count_t;
  typedef logic [UpperWidth-1:0] upper_t;

  localparam out_count_t OutFull = out_count_t'(OutDepth);

  // split compare of an offset against one bound
  typedef struct packed {
    logic hi_lt;
    logic hi_eq;
    logic lo_lt;
  } split_cmp_t;

  function automatic split_cmp_t compare_split(offset_t value, offset_t bound);
    split_cmp_t result;
    result.hi_lt = value[OffsetWidth-1:CmpLoWidth] < bound[OffsetWidth-1:CmpLoWidth];
    result.hi_eq = value[OffsetWidth-1:CmpLoWidth] == bound[OffsetWidth-1:CmpLoWidth];
    result.lo_lt = value[CmpLoWidth-1:0] < bound[CmpLoWidth-1:0];
    return result;
  endfunction

  function automatic logic below(split_cmp_t cmp);
    return cmp.hi_lt || (cmp.hi_eq && cmp.lo_lt);
  endfunction

  // ==========================================================================
  // Slot controls
  // ==========================================================================

  // A load or an abort of a slot kills that slot's references where they
  // are. Killed references keep their place and leave without effect, so the
  // admission count never needs more than one decrement a cycle per source.
  logic [NumSlots-1:0] kill;

  assign kill = job_abort_i | job_load_i;

  // ==========================================================================
  // Input admission
  // ==========================================================================

  // The stages never stall. A reference is admitted only while the output
  // queue has a place for it and for every reference already in the stages,
  // so both readys come from flops.
  logic       room_q;
  logic       scan_turn_q;
  logic       scan_turn_d;
  logic       ingest_fire;
  logic       scan_fire;
  logic       accept;
  slot_t      input_slot;
  ref_t       input_ref;
  out_count_t pending_q;
  out_count_t pending_d;
  logic       stage_leave;
  logic       out_pop;

  // inputs of an aborting slot are taken and discarded
  assign ingest_ready_o = job_abort_i[ingest_slot_i] || (room_q && !scan_turn_q);
  assign scan_ready_o   = job_abort_i[scan_slot_i] || (room_q && scan_turn_q);

  assign ingest_fire    = ingest_valid_i && ingest_ready_o;
  assign scan_fire      = scan_valid_i && scan_ready_o;
  assign input_slot     = scan_turn_q ? scan_slot_i : ingest_slot_i;
  assign accept         = (scan_turn_q ? scan_fire : ingest_fire) && !kill[input_slot];

  // alternate while both inputs wait, else serve the one that waits
  always_comb begin
    if (scan_turn_q) begin
      scan_turn_d = !(ingest_valid_i && (scan_fire || !scan_valid_i));
    end else begin
      scan_turn_d = scan_valid_i && (ingest_fire || !ingest_valid_i);
    end
  end

  always_comb begin
    input_ref = scan_turn_q ? scan_ref_i : ingest_ref_i;
    if (ctx_i[input_slot].compressed) begin
      input_ref[63:HalfWidth] = '0;
    end
  end

  always_comb begin
    pending_d = pending_q;
    if (accept) begin
      pending_d = pending_d + out_count_t'(1);
    end
    if (stage_leave) begin
      pending_d = pending_d - out_count_t'(1);
    end
    if (out_pop) begin
      pending_d = pending_d - out_count_t'(1);
    end
  end

  // room out of reset, so a reference can enter in the first cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q      <= 1'b1;
      scan_turn_q <= 1'b0;
      pending_q   <= '0;
    end else begin
      room_q      <= pending_d != OutFull;
      scan_turn_q <= scan_turn_d;
      pending_q   <= pending_d;
    end
  end

  // ==========================================================================
  // Stage valids
  // ==========================================================================

  // valid holds a place in the admission count, live that the slot still
  // wants the reference
  logic  s1_valid_q;
  logic  s2_valid_q;
  logic  s3_valid_q;
  logic  s4_valid_q;
  logic  s1_live_q;
  logic  s2_live_q;
  logic  s3_live_q;
  logic  s4_live_q;

  slot_t s1_slot_q;
  slot_t s2_slot_q;
  slot_t s3_slot_q;
  slot_t s4_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s1_live_q  <= 1'b0;
      s2_live_q  <= 1'b0;
      s3_live_q  <= 1'b0;
      s4_live_q  <= 1'b0;
    end else begin
      s1_valid_q <= accept;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s1_live_q  <= accept;
      s2_live_q  <= s1_live_q && !kill[s1_slot_q];
      s3_live_q  <= s2_live_q && !kill[s2_slot_q];
      s4_live_q  <= s3_live_q && !kill[s3_slot_q];
    end
  end

  always_ff @(posedge clk_i) begin
    s1_slot_q <= input_slot;
    s2_slot_q <= s1_slot_q;
    s3_slot_q <= s2_slot_q;
    s4_slot_q <= s3_slot_q;
  end

  // ==========================================================================
  // Stage 1: null test and the chunks of the translation
  // ==========================================================================

  // The slot's base and mode are picked into the stage 1 registers, so the
  // subtract starts at a flop. The four 16-bit chunks are subtracted side by
  // side, each without the borrow of the chunk below, and stage 2 applies
  // the borrows. A 32-bit subtract in one stage missed the clock once the
  // instance was synthesized whole.
  ref_t                s1_ref_q;
  logic   [      63:0] s1_base_q;
  logic                s1_compressed_q;
  logic                s1_null;
  chunk_t [Chunks-1:0] s1_diff;
  logic   [Chunks-1:0] s1_borrow;

  always_ff @(posedge clk_i) begin
    s1_ref_q        <= input_ref;
    s1_base_q       <= ctx_i[input_slot].heap_va_base;
    s1_compressed_q <= ctx_i[input_slot].compressed;
  end

  assign s1_null = (s1_ref_q == '0);

  always_comb begin
    for (int k = 0; k < Chunks; k++) begin
      {s1_borrow[k], s1_diff[k]} = {1'b0, s1_ref_q[k*ChunkWidth+:ChunkWidth]}
                                 - {1'b0, s1_base_q[k*ChunkWidth+:ChunkWidth]};
    end
  end

  // ==========================================================================
  // Stage 2: borrows between the chunks, and alignment
  // ==========================================================================

  ref_t                 s2_ref_q;
  logic                 s2_null_q;
  logic                 s2_compressed_q;
  chunk_t  [Chunks-1:0] s2_diff_q;
  logic    [Chunks-1:0] s2_borrow_q;
  logic    [  Chunks:0] s2_carry;
  chunk_t  [Chunks-1:0] s2_chunk;
  logic    [      63:0] s2_diff;
  logic                 s2_borrow;
  offset_t              s2_offset;
  logic                 s2_out_low;
  upper_t               s2_upper;
  logic                 s2_misaligned;

  always_ff @(posedge clk_i) begin
    s2_ref_q        <= s1_ref_q;
    s2_null_q       <= s1_null;
    s2_compressed_q <= s1_compressed_q;
    s2_diff_q       <= s1_diff;
    s2_borrow_q     <= s1_borrow;
  end

  // borrow lookahead
  assign s2_carry[0] = 1'b0;

  for (genvar k = 0; k < Chunks; k++) begin : g_chunk
    assign s2_carry[k+1] = s2_borrow_q[k] || (s2_carry[k] && (s2_diff_q[k] == '0));
    assign s2_chunk[k]   = s2_diff_q[k] - chunk_t'(s2_carry[k]);
  end

  assign s2_diff   = s2_chunk;
  assign s2_borrow = s2_carry[Chunks];

  // the test of bits 63:40 waits for stage 3
  always_comb begin
    if (s2_compressed_q) begin
      s2_offset  = offset_t'({s2_ref_q[HalfWidth-1:0], {CompressLsb{1'b0}}});
      s2_out_low = 1'b0;
      s2_upper   = '0;
    end else begin
      s2_offset  = offset_t'(s2_diff);
      s2_out_low = s2_borrow;
      s2_upper   = s2_diff[63:RangeLsb+1];
    end
  end

  assign s2_misaligned = s2_compressed_q ? s2_ref_q[0] : (s2_diff_q[0][AlignBits-1:0] != '0);

  // ==========================================================================
  // Stage 3: range test and split compares against the limit and TAMS
  // ==========================================================================

  // the slot's limit and TAMS are picked into the stage 3 registers
  ref_t       s3_ref_q;
  logic       s3_null_q;
  logic       s3_out_low_q;
  upper_t     s3_upper_q;
  logic       s3_misaligned_q;
  offset_t    s3_offset_q;
  offset_t    s3_limit_q;
  offset_t    s3_tams_q;
  logic       s3_wild;
  split_cmp_t s3_limit;
  split_cmp_t s3_tams;

  always_ff @(posedge clk_i) begin
    s3_ref_q        <= s2_ref_q;
    s3_null_q       <= s2_null_q;
    s3_out_low_q    <= s2_out_low;
    s3_upper_q      <= s2_upper;
    s3_misaligned_q <= s2_misaligned;
    s3_offset_q     <= s2_offset;
    s3_limit_q      <= ctx_i[s2_slot_q].heap_limit;
    s3_tams_q       <= ctx_i[s2_slot_q].tams;
  end

  // bit 40 of the difference is also the top bit of the offset
  assign s3_wild  = s3_out_low_q || (s3_upper_q != '0) || s3_offset_q[RangeLsb] || s3_misaligned_q;
  assign s3_limit = compare_split(s3_offset_q, s3_limit_q);
  assign s3_tams  = compare_split(s3_offset_q, s3_tams_q);

  // ==========================================================================
  // Stage 4: classification
  // ==========================================================================

  ref_t       s4_ref_q;
  logic       s4_null_q;
  logic       s4_wild_q;
  granule_t   s4_granule_q;
  split_cmp_t s4_limit_q;
  split_cmp_t s4_tams_q;
  logic       s4_live;
  logic       s4_bad;
  logic       s4_drop;
  logic       s4_push;
  logic       retire_drop;

  always_ff @(posedge clk_i) begin
    s4_ref_q     <= s3_ref_q;
    s4_null_q    <= s3_null_q;
    s4_wild_q    <= s3_wild;
    s4_granule_q <= s3_offset_q[AlignBits+:GranuleWidth];
    s4_limit_q   <= s3_limit;
    s4_tams_q    <= s3_tams;
  end

  assign s4_live     = s4_live_q && !kill[s4_slot_q];
  assign s4_bad      = !s4_null_q && (s4_wild_q || !below(s4_limit_q));
  assign s4_drop     = s4_null_q || s4_bad || !below(s4_tams_q);
  assign s4_push     = s4_valid_q && s4_live && !s4_drop;
  assign retire_drop = s4_valid_q && s4_live && s4_drop;
  assign stage_leave = s4_valid_q && !s4_push;

  assign bad_valid_o = s4_valid_q && s4_live && s4_bad;
  assign bad_slot_o  = s4_slot_q;
  assign bad_ref_o   = s4_ref_q;

  // ==========================================================================
  // Discovery lists
  // ==========================================================================

  // A tagged candidate with room in its list takes an index and enters the
  // output queue as a list entry in place of its referent, so it keeps the
  // queue place that admission reserved for it.
  logic        s4_tagged;
  logic        s4_entry;
  ref_list_e   s4_list;
  list_index_t s4_index;
  granule_t    s4_holder;

  sbg_filter_list u_list (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ctx_i           (ctx_i),
      .job_load_i      (job_load_i),
      .scan_turn_i     (scan_turn_q),
      .scan_slot_i     (scan_slot_i),
      .scan_tag_i      (scan_tag_i),
      .candidate_i     (s4_push),
      .candidate_slot_i(s4_slot_q),
      .tagged_o        (s4_tagged),
      .entry_o         (s4_entry),
      .entry_list_o    (s4_list),
      .entry_index_o   (s4_index),
      .entry_holder_o  (s4_holder),
      .list_count_o    (list_count_o)
  );

  // ==========================================================================
  // Output queue
  // ==========================================================================

  // The owner is bits 17:16 of the granule, so the queue holds the granule
  // alone and each output tests it at the head. A list entry holds its
  // holder's granule there instead. A killed entry stays in its place and is
  // removed at the head without an output.
  localparam int unsigned PtrWidth = $clog2(OutDepth);

  typedef logic [PtrWidth-1:0] ptr_t;

  localparam ptr_t LastPlace = ptr_t'(OutDepth - 1);

  granule_t                   out_granule_q[OutDepth];
  slot_t                      out_slot_q   [OutDepth];
  ref_list_e                  out_list_q   [OutDepth];
  list_index_t                out_index_q  [OutDepth];
  logic        [OutDepth-1:0] out_entry_q;
  logic        [OutDepth-1:0] out_live_q;
  ptr_t                       out_head_q;
  ptr_t                       out_tail_q;
  out_count_t                 out_count_q;

  logic                       out_valid;
  logic                       out_live;
  granule_t                   out_granule;
  slot_t                      out_slot;
  logic                       out_entry;
  inst_t                      out_owner;
  logic                       out_local;
  logic                       out_ready;

  assign out_valid   = (out_count_q != '0);
  assign out_granule = out_granule_q[out_head_q];
  assign out_slot    = out_slot_q[out_head_q];
  assign out_live    = out_live_q[out_head_q] && !kill[out_slot];
  assign out_entry   = out_entry_q[out_head_q];
  assign out_owner   = out_granule[OwnerLsb-AlignBits+:InstWidth];
  assign out_local   = out_owner == instance_id_i;
  assign out_ready   = out_entry ? list_ready_i : out_local ? local_ready_i : remote_ready_i;
  assign out_pop     = out_valid && (!out_live || out_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_head_q  <= '0;
      out_tail_q  <= '0;
      out_count_q <= '0;
      out_live_q  <= '0;
    end else begin
      for (int i = 0; i < OutDepth; i++) begin
        if (kill[out_slot_q[i]]) begin
          out_live_q[i] <= 1'b0;
        end
      end
      if (s4_push) begin
        out_live_q[out_tail_q] <= 1'b1;
        out_tail_q             <= (out_tail_q == LastPlace) ? '0 : out_tail_q + ptr_t'(1);
      end
      if (out_pop) begin
        out_head_q <= (out_head_q == LastPlace) ? '0 : out_head_q + ptr_t'(1);
      end
      out_count_q <= out_count_q + out_count_t'(s4_push) - out_count_t'(out_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_push) begin
      out_granule_q[out_tail_q] <= s4_entry ? s4_holder : s4_granule_q;
      out_slot_q[out_tail_q]    <= s4_slot_q;
      out_list_q[out_tail_q]    <= s4_list;
      out_index_q[out_tail_q]   <= s4_index;
      out_entry_q[out_tail_q]   <= s4_entry;
    end
  end

  assign local_valid_o       = out_valid && out_live && !out_entry && out_local;
  assign local_slot_o        = out_slot;
  assign local_granule_o     = out_granule;
  assign remote_valid_o      = out_valid && out_live && !out_entry && !out_local;
  assign remote_slot_o       = out_slot;
  assign remote_dst_o        = out_owner;
  assign remote_granule_o    = out_granule;

  assign list_valid_o        = out_valid && out_live && out_entry;
  assign list_entry_o.slot   = out_slot;
  assign list_entry_o.list   = out_list_q[out_head_q];
  assign list_entry_o.index  = out_index_q[out_head_q];
  assign list_entry_o.holder = out_granule;

  // ==========================================================================
  // Work events
  // ==========================================================================

  // A local reference hands its work item to the mark-bit unit. A dropped one
  // retires here, a remote one as it enters the ring egress queue and a list
  // entry as the list writer takes it. The head holds one of the last two, so
  // a slot still retires at most two a cycle.
  logic out_retire;

  assign out_retire = (remote_valid_o && remote_ready_i) || (list_valid_o && list_ready_i);

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      work_inc_o[s] = work_delta_t'(accept && (input_slot == slot_t'(s)));
      work_dec_o[s] = work_delta_t'(retire_drop && (s4_slot_q == slot_t'(s))) +
                      work_delta_t'(out_retire && (out_slot == slot_t'(s)));
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // live references per slot, checked against the stages and the queue
  logic [NumSlots-1:0][3:0] flight_q;
  logic [NumSlots-1:0][3:0] live_count;
  logic [         3:0]      occupancy;
  logic                     local_pop;

  assign local_pop = local_valid_o && local_ready_i;
  assign occupancy = 4'(s1_valid_q) + 4'(s2_valid_q) + 4'(s3_valid_q) + 4'(s4_valid_q)
                   + 4'(out_count_q);

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      live_count[s] = 4'(s1_live_q && (s1_slot_q == slot_t'(s))) +
                      4'(s2_live_q && (s2_slot_q == slot_t'(s))) +
                      4'(s3_live_q && (s3_slot_q == slot_t'(s))) +
                      4'(s4_live_q && (s4_slot_q == slot_t'(s)));
      for (int i = 0; i < OutDepth; i++) begin
        if (((32'(i) + OutDepth - 32'(out_head_q)) % OutDepth < 32'(out_count_q)) && out_live_q[i] &&
            (out_slot_q[i] == slot_t'(s))) begin
          live_count[s] = live_count[s] + 4'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (kill[s]) begin
          flight_q[s] <= 4'(work_inc_o[s]);
        end else begin
          flight_q[s] <= flight_q[s] + 4'(work_inc_o[s]) - 4'(work_dec_o[s]) -
                         4'(local_pop && (local_slot_o == slot_t'(s)));
        end
      end
    end
  end

  // independent decode of the reference in the last stage
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] ref_class(ref_t value, job_ctx_t ctx, inst_t instance_id);
    logic    [64:0] diff;
    offset_t        offset;
    logic           wild;
    diff   = {1'b0, value} - {1'b0, ctx.heap_va_base};
    wild   = 1'b0;
    offset = '0;
    if (ctx.compressed) begin
      offset = offset_t'(value[31:0]) << 3;
    end else begin
      wild   = diff[64] || (diff[63:40] != '0);
      offset = diff[40:0];
    end
    if (value == '0) return 3'd0;
    if (wild || offset >= ctx.heap_limit || offset[3:0] != '0) return 3'd1;
    if (offset >= ctx.tams) return 3'd2;
    return (offset[21:20] == instance_id) ? 3'd3 : 3'd4;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic  [2:0] s4_class;
  inst_t       s4_owner;

  assign s4_owner = s4_granule_q[OwnerLsb-AlignBits+:InstWidth];
  assign s4_class = s4_null_q ? 3'd0 : s4_bad ? 3'd1 : s4_drop ? 3'd2 :
                    (s4_owner == instance_id_i) ? 3'd3 : 3'd4;

  a_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (s4_valid_q && s4_live) |-> (s4_class == ref_class(
      s4_ref_q, ctx_i[s4_slot_q], instance_id_i
  )));

  a_balance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !kill[0] |-> (flight_q[0] == live_count[0]));

  a_balance_slot1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !kill[1] |-> (flight_q[1] == live_count[1]));

  a_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (4'(pending_q) == occupancy) && (pending_q <= OutFull));

  a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) room_q == (pending_q != OutFull));

  a_out_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s4_push |-> (out_count_q != OutFull));

  a_one_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {local_valid_o, remote_valid_o, list_valid_o}
  ));

  a_local_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (local_valid_o && !local_ready_i)
                   |=> (kill[local_slot_o] || (local_valid_o && $stable(
      local_granule_o
  ) && $stable(
      local_slot_o
  ))));

  a_remote_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (remote_valid_o && !remote_ready_i)
                   |=> (kill[remote_slot_o] || (remote_valid_o && $stable(
      remote_granule_o
  ) && $stable(
      remote_dst_o
  ) && $stable(
      remote_slot_o
  ))));

  a_ingest_no_loss :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (ingest_valid_i && ingest_ready_o) |-> (accept || kill[ingest_slot_i]));

  a_scan_no_loss :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (scan_valid_i && scan_ready_o) |-> (accept || kill[scan_slot_i]));

  a_list_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (list_valid_o && !list_ready_i)
                   |=> (kill[list_entry_o.slot] || (list_valid_o && $stable(
      list_entry_o
  ))));

  // list entries given per slot and list: taken by the list writer and
  // waiting in the queue, checked while the slot's job has not aborted
  logic        [NumSlots-1:0]               aborted_q;
  list_index_t [NumSlots-1:0][NumLists-1:0] taken_q;
  list_index_t [NumSlots-1:0][NumLists-1:0] waiting;
  logic                                     list_take;
  logic        [NumSlots-1:0]               entry_room;

  assign list_take = list_valid_o && list_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= '0;
      taken_q   <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (job_load_i[s]) begin
          aborted_q[s] <= 1'b0;
          taken_q[s]   <= '0;
        end else begin
          if (job_abort_i[s]) begin
            aborted_q[s] <= 1'b1;
          end
          if (list_take && (list_entry_o.slot == slot_t'(s))) begin
            taken_q[s][list_entry_o.list] <= taken_q[s][list_entry_o.list] + list_index_t'(1);
          end
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      entry_room[s] = 32'(list_entry_o.index) < 32'({ctx_i[s].disc_blocks, 3'b000});
      for (int l = 0; l < NumLists; l++) begin
        waiting[s][l] = '0;
        for (int i = 0; i < OutDepth; i++) begin
          if (((32'(i) + OutDepth - 32'(out_head_q)) % OutDepth < 32'(out_count_q)) &&
              out_live_q[i] && out_entry_q[i] && (out_slot_q[i] == slot_t'(s)) &&
              (out_list_q[i] == ref_list_e'(l))) begin
            waiting[s][l] = waiting[s][l] + list_index_t'(1);
          end
        end
      end
    end
  end

  a_list_index_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   list_valid_o |-> entry_room[list_entry_o.slot]);

  a_list_index_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (list_valid_o && !aborted_q[list_entry_o.slot])
                   |-> (list_entry_o.index == taken_q[list_entry_o.slot][list_entry_o.list]));

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_check
    for (genvar l = 0; l < NumLists; l++) begin : g_list_check
      a_list_entries :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       (!aborted_q[s] && !kill[s])
                       |-> (list_count_o[s].entries[l] == (taken_q[s][l] + waiting[s][l])));
    end
  end

  a_entry_tagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s4_entry |-> (s4_push && s4_tagged));

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (ingest_fire && scan_fire) |-> (job_abort_i[ingest_slot_i] ||
                   job_abort_i[scan_slot_i]));
`endif

endmodule
