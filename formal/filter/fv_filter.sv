// ============================================================================
// fv_filter.sv : filter decoding, list and work balance harness
// ============================================================================

module fv_filter
  import sbg_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input inst_t                        instance_id_i,
    input job_ctx_t      [NumSlots-1:0] ctx_i,
    input logic          [NumSlots-1:0] job_load_i,
    input logic          [NumSlots-1:0] job_abort_i,
    input logic                         ingest_valid_i,
    input slot_t                        ingest_slot_i,
    input ref_t                         ingest_ref_i,
    input logic                         scan_valid_i,
    input slot_t                        scan_slot_i,
    input ref_t                         scan_ref_i,
    input referent_tag_t                scan_tag_i,
    input logic                         local_ready_i,
    input logic                         remote_ready_i,
    input logic                         list_ready_i,
    input logic                         watch_i
);

  // ==========================================================================
  // Reference decode
  // ==========================================================================

  typedef enum logic [2:0] {
    ClassNull,
    ClassBad,
    ClassTams,
    ClassLocal,
    ClassRemote
  } class_e;

  typedef struct packed {
    class_e   kind;
    granule_t granule;
    inst_t    owner;
    ref_t     raw;
  } expect_t;

  // written from the marking rules, sharing nothing with the design
  function automatic expect_t decode(ref_t value, job_ctx_t ctx, inst_t self);
    expect_t        result;
    logic    [63:0] offset;
    logic           bad;
    result.raw = ctx.compressed ? {32'd0, value[31:0]} : value;
    if (ctx.compressed) begin
      offset = {29'd0, value[31:0], 3'd0};
      bad    = 1'b0;
    end else begin
      offset = value - ctx.heap_va_base;
      bad    = (value < ctx.heap_va_base) || (offset >= 64'h100_0000_0000);
    end
    bad = bad || (offset >= {23'd0, ctx.heap_limit}) || (offset % 16 != 0);
    result.granule = offset[39:4];
    result.owner = offset[21:20];
    if (result.raw == 64'd0) begin
      result.kind = ClassNull;
    end else if (bad) begin
      result.kind = ClassBad;
    end else if (offset >= {23'd0, ctx.tams}) begin
      result.kind = ClassTams;
    end else if (result.owner == self) begin
      result.kind = ClassLocal;
    end else begin
      result.kind = ClassRemote;
    end
    return result;
  endfunction

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                       ingest_ready;
  logic                       scan_ready;
  logic                       local_valid;
  slot_t                      local_slot;
  granule_t                   local_granule;
  logic                       remote_valid;
  slot_t                      remote_slot;
  inst_t                      remote_dst;
  granule_t                   remote_granule;
  logic                       bad_valid;
  slot_t                      bad_slot;
  ref_t                       bad_ref;
  logic                       list_valid;
  list_entry_t                list_entry;
  disc_count_t [NumSlots-1:0] list_count;
  work_delta_t [NumSlots-1:0] work_inc;
  work_delta_t [NumSlots-1:0] work_dec;

  sbg_filter u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .instance_id_i   (instance_id_i),
      .ctx_i           (ctx_i),
      .job_load_i      (job_load_i),
      .job_abort_i     (job_abort_i),
      .ingest_valid_i  (ingest_valid_i),
      .ingest_slot_i   (ingest_slot_i),
      .ingest_ref_i    (ingest_ref_i),
      .ingest_ready_o  (ingest_ready),
      .scan_valid_i    (scan_valid_i),
      .scan_slot_i     (scan_slot_i),
      .scan_ref_i      (scan_ref_i),
      .scan_tag_i      (scan_tag_i),
      .scan_ready_o    (scan_ready),
      .local_valid_o   (local_valid),
      .local_slot_o    (local_slot),
      .local_granule_o (local_granule),
      .local_ready_i   (local_ready_i),
      .remote_valid_o  (remote_valid),
      .remote_slot_o   (remote_slot),
      .remote_dst_o    (remote_dst),
      .remote_granule_o(remote_granule),
      .remote_ready_i  (remote_ready_i),
      .bad_valid_o     (bad_valid),
      .bad_slot_o      (bad_slot),
      .bad_ref_o       (bad_ref),
      .list_valid_o    (list_valid),
      .list_entry_o    (list_entry),
      .list_ready_i    (list_ready_i),
      .list_count_o    (list_count),
      .work_inc_o      (work_inc),
      .work_dec_o      (work_dec)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // a load kills a slot's references as an abort does
  logic [NumSlots-1:0] kill;

  assign kill = job_abort_i | job_load_i;

  logic                    past_valid = 1'b0;
  job_ctx_t [NumSlots-1:0] ctx_q;
  inst_t                   instance_q;

  always_ff @(posedge clk_i) begin
    past_valid <= 1'b1;
    ctx_q      <= ctx_i;
    instance_q <= instance_id_i;
  end

  // the context and strap hold for the whole job
  always_comb begin
    if (!past_valid) begin
      assume (!rst_ni);
    end else begin
      assume (ctx_i == ctx_q);
      assume (instance_id_i == instance_q);
    end
  end

  // ==========================================================================
  // Accepted references
  // ==========================================================================

  localparam int unsigned Stages = 4;
  localparam int unsigned OutDepth = 6;
  localparam int unsigned CountWidth = 4;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [2:0] place_t;

  // an input of an aborting slot is taken and discarded, and one of a
  // loading slot is not taken
  logic                  ingest_fire;
  logic                  scan_fire;
  logic                  ingest_take;
  logic                  scan_take;
  logic                  accept;
  ref_t                  accept_ref;
  slot_t                 accept_slot;
  logic                  local_fire;
  logic                  remote_fire;
  count_t [NumSlots-1:0] flight_q;
  count_t [NumSlots-1:0] live_occupancy;
  count_t                occupancy;

  assign ingest_fire = ingest_valid_i && ingest_ready;
  assign scan_fire = scan_valid_i && scan_ready;
  assign ingest_take = ingest_fire && !kill[ingest_slot_i];
  assign scan_take = scan_fire && !kill[scan_slot_i];
  assign accept = ingest_take || scan_take;
  assign accept_ref = scan_take ? scan_ref_i : ingest_ref_i;
  assign accept_slot = scan_take ? scan_slot_i : ingest_slot_i;
  assign local_fire = local_valid && local_ready_i;
  assign remote_fire = remote_valid && remote_ready_i;
  assign occupancy   = count_t'(u_dut.s1_valid_q) + count_t'(u_dut.s2_valid_q)
                     + count_t'(u_dut.s3_valid_q) + count_t'(u_dut.s4_valid_q)
                     + count_t'(u_dut.out_count_q);

  // the stages are a fixed delay line: a shadow of the accepted references
  logic  [Stages-1:0] shadow_valid_q;
  logic  [Stages-1:0] shadow_live_q;
  ref_t               shadow_ref_q   [Stages];
  slot_t              shadow_slot_q  [Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q       <= '0;
      shadow_valid_q <= '0;
      shadow_live_q  <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (kill[s]) begin
          flight_q[s] <= '0;
        end else begin
          flight_q[s] <= flight_q[s] + count_t'(accept && (accept_slot == slot_t'(s)))
                       - count_t'(work_dec[s]) - count_t'(local_fire && (local_slot == slot_t'(s)));
        end
      end
      shadow_valid_q   <= {shadow_valid_q[Stages-2:0], accept};
      shadow_live_q[0] <= accept;
      for (int i = 1; i < Stages; i++) begin
        shadow_live_q[i] <= shadow_live_q[i-1] && !kill[shadow_slot_q[i-1]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    shadow_ref_q[0]  <= ctx_i[accept_slot].compressed ? {32'd0, accept_ref[31:0]} : accept_ref;
    shadow_slot_q[0] <= accept_slot;
    for (int i = 1; i < Stages; i++) begin
      shadow_ref_q[i]  <= shadow_ref_q[i-1];
      shadow_slot_q[i] <= shadow_slot_q[i-1];
    end
  end

  logic  [Stages-1:0] stage_valid;
  logic  [Stages-1:0] stage_live;
  ref_t               stage_ref   [Stages];
  slot_t              stage_slot  [Stages];

  assign stage_valid   = {u_dut.s4_valid_q, u_dut.s3_valid_q, u_dut.s2_valid_q, u_dut.s1_valid_q};
  assign stage_live    = {u_dut.s4_live_q, u_dut.s3_live_q, u_dut.s2_live_q, u_dut.s1_live_q};
  assign stage_ref[0]  = u_dut.s1_ref_q;
  assign stage_ref[1]  = u_dut.s2_ref_q;
  assign stage_ref[2]  = u_dut.s3_ref_q;
  assign stage_ref[3]  = u_dut.s4_ref_q;
  assign stage_slot[0] = u_dut.s1_slot_q;
  assign stage_slot[1] = u_dut.s2_slot_q;
  assign stage_slot[2] = u_dut.s3_slot_q;
  assign stage_slot[3] = u_dut.s4_slot_q;

  // live references of each slot in the stages and the queue
  place_t queue_offset[OutDepth];

  always_comb begin
    for (int i = 0; i < OutDepth; i++) begin
      queue_offset[i] = (place_t'(i) >= u_dut.out_head_q) ? place_t'(i) - u_dut.out_head_q
                                                          : place_t'(i) + place_t'(OutDepth)
                                                            - u_dut.out_head_q;
    end
    for (int s = 0; s < NumSlots; s++) begin
      live_occupancy[s] = '0;
      for (int i = 0; i < Stages; i++) begin
        if (stage_valid[i] && stage_live[i] && (stage_slot[i] == slot_t'(s))) begin
          live_occupancy[s] = live_occupancy[s] + count_t'(1);
        end
      end
      for (int i = 0; i < OutDepth; i++) begin
        if ((32'(queue_offset[i]) < 32'(u_dut.out_count_q)) && u_dut.out_live_q[i] &&
            (u_dut.out_slot_q[i] == slot_t'(s))) begin
          live_occupancy[s] = live_occupancy[s] + count_t'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Tags and the list model
  // ==========================================================================

  // The tag is followed through the stages as the reference is. The model
  // counts the entries and overflows of each slot and list from the decode,
  // and the entries the list writer takes.
  typedef logic [31:0] room_t;

  expect_t s4_expect;
  logic    s4_keep;
  logic    out_push;

  assign s4_expect = decode(u_dut.s4_ref_q, ctx_i[u_dut.s4_slot_q], instance_id_i);
  assign s4_keep   = s4_expect.kind inside {ClassLocal, ClassRemote};
  assign out_push  = u_dut.s4_valid_q && u_dut.s4_live_q && !kill[u_dut.s4_slot_q] && s4_keep;

  logic           [  Stages-1:0]               shadow_tagged_q;
  ref_list_e                                   shadow_list_q     [Stages];
  granule_t                                    shadow_holder_q   [Stages];

  room_t          [NumSlots-1:0]               room;
  list_index_t    [NumSlots-1:0][NumLists-1:0] model_entries_q;
  list_overflow_t [NumSlots-1:0][NumLists-1:0] model_overflows_q;
  list_index_t    [NumSlots-1:0][NumLists-1:0] model_taken_q;
  logic           [NumSlots-1:0]               aborted_q;
  logic                                        started_q;

  logic                                        s4_candidate;
  slot_t                                       s4_slot;
  ref_list_e                                   s4_list;
  logic                                        s4_room;
  logic                                        expect_entry;
  logic                                        expect_overflow;
  logic                                        list_fire;

  always_ff @(posedge clk_i) begin
    shadow_tagged_q[0] <= scan_take && scan_tag_i.valid && ctx_i[scan_slot_i].discover;
    shadow_list_q[0]   <= scan_tag_i.list;
    shadow_holder_q[0] <= scan_tag_i.holder;
    for (int i = 1; i < Stages; i++) begin
      shadow_tagged_q[i] <= shadow_tagged_q[i-1];
      shadow_list_q[i]   <= shadow_list_q[i-1];
      shadow_holder_q[i] <= shadow_holder_q[i-1];
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      room[s] = room_t'(ctx_i[s].disc_blocks) * 32'd8;
    end
  end

  assign s4_slot = u_dut.s4_slot_q;
  assign s4_list = shadow_list_q[Stages-1];
  assign s4_candidate = out_push && shadow_tagged_q[Stages-1];
  assign s4_room = room_t'(model_entries_q[s4_slot][s4_list]) < room[s4_slot];
  assign expect_entry = s4_candidate && s4_room;
  assign expect_overflow = s4_candidate && !s4_room;
  assign list_fire = list_valid && list_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_entries_q   <= '0;
      model_overflows_q <= '0;
      model_taken_q     <= '0;
      aborted_q         <= '0;
      started_q         <= 1'b0;
    end else begin
      started_q <= 1'b1;
      for (int s = 0; s < NumSlots; s++) begin
        if (job_load_i[s]) begin
          model_entries_q[s]   <= '0;
          model_overflows_q[s] <= '0;
          model_taken_q[s]     <= '0;
          aborted_q[s]         <= 1'b0;
        end else begin
          if (job_abort_i[s]) begin
            aborted_q[s] <= 1'b1;
          end
          for (int l = 0; l < NumLists; l++) begin
            if (expect_entry && (s4_slot == slot_t'(s)) && (s4_list == ref_list_e'(l))) begin
              model_entries_q[s][l] <= model_entries_q[s][l] + list_index_t'(1);
            end
            if (expect_overflow && (s4_slot == slot_t'(s)) && (s4_list == ref_list_e'(l)) &&
                (model_overflows_q[s][l] != '1)) begin
              model_overflows_q[s][l] <= model_overflows_q[s][l] + list_overflow_t'(1);
            end
            if (list_fire && (list_entry.slot == slot_t'(s)) &&
                (list_entry.list == ref_list_e'(l))) begin
              model_taken_q[s][l] <= model_taken_q[s][l] + list_index_t'(1);
            end
          end
        end
      end
    end
  end

  // live list entries of each slot and list in the queue, and the rank of
  // each place among those of its own slot and list
  list_index_t [NumSlots-1:0][NumLists-1:0] waiting;
  list_index_t [OutDepth-1:0]               rank;
  logic        [OutDepth-1:0]               queued_entry;

  always_comb begin
    for (int i = 0; i < OutDepth; i++) begin
      queued_entry[i] = (32'(queue_offset[i]) < 32'(u_dut.out_count_q)) && u_dut.out_live_q[i] &&
                        u_dut.out_entry_q[i];
    end
    for (int s = 0; s < NumSlots; s++) begin
      for (int l = 0; l < NumLists; l++) begin
        waiting[s][l] = '0;
        for (int i = 0; i < OutDepth; i++) begin
          if (queued_entry[i] && (u_dut.out_slot_q[i] == slot_t'(s)) &&
              (u_dut.out_list_q[i] == ref_list_e'(l))) begin
            waiting[s][l] = waiting[s][l] + list_index_t'(1);
          end
        end
      end
    end
    for (int i = 0; i < OutDepth; i++) begin
      rank[i] = '0;
      for (int j = 0; j < OutDepth; j++) begin
        if (queued_entry[j] && (queue_offset[j] < queue_offset[i]) &&
            (u_dut.out_slot_q[j] == u_dut.out_slot_q[i]) &&
            (u_dut.out_list_q[j] == u_dut.out_list_q[i])) begin
          rank[i] = rank[i] + list_index_t'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Watched reference in the output queue
  // ==========================================================================

  // A reference chosen by watch_i is followed from the last stage into its
  // queue place and out of the queue, unless its slot aborts.
  logic    armed_q;
  expect_t watched_q;
  slot_t   watched_slot_q;
  logic    watched_entry_q;
  list_entry_t watched_list_q;
  place_t  place_q;
  place_t  place_offset;
  logic    watched_leaves;

  assign place_offset   = (place_q >= u_dut.out_head_q) ? place_q - u_dut.out_head_q
                                                        : place_q + place_t'(OutDepth)
                                                          - u_dut.out_head_q;
  assign watched_leaves = armed_q && (place_offset == '0) && u_dut.out_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else if (!armed_q && out_push && watch_i) begin
      armed_q <= 1'b1;
      place_q <= u_dut.out_tail_q;
      watched_q <= s4_expect;
      watched_slot_q <= u_dut.s4_slot_q;
      watched_entry_q <= expect_entry;
      watched_list_q <= '{
          slot: u_dut.s4_slot_q,
          list: s4_list,
          index: model_entries_q[s4_slot][s4_list],
          holder: shadow_holder_q[Stages-1]
      };
    end else if (watched_leaves || kill[watched_slot_q]) begin
      armed_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Stage contents against the reference decode
  // ==========================================================================

  job_ctx_t        s2_ctx;
  job_ctx_t        s3_ctx;
  logic     [64:0] s2_diff;
  logic     [64:0] s3_diff;
  logic     [40:0] s3_offset;
  logic            s3_wild;

  assign s2_ctx = ctx_i[u_dut.s2_slot_q];
  assign s3_ctx = ctx_i[u_dut.s3_slot_q];
  assign s2_diff = {1'b0, u_dut.s2_ref_q} - {1'b0, s2_ctx.heap_va_base};
  assign s3_diff = {1'b0, u_dut.s3_ref_q} - {1'b0, s3_ctx.heap_va_base};
  assign s3_offset = s3_ctx.compressed ? {6'd0, u_dut.s3_ref_q[31:0], 3'd0} : s3_diff[40:0];
  assign s3_wild   = !s3_ctx.compressed && (s3_diff[64] || s3_diff[63:40] != '0)
                     || (s3_offset[3:0] != '0);

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (past_valid && rst_ni) begin

      // work events
      assert (!(ingest_take && scan_take));
      for (int s = 0; s < NumSlots; s++) begin
        assert (work_inc[s] == work_delta_t'(accept && (accept_slot == slot_t'(s))));
        assert (work_dec[s] <= work_delta_t'(2));
        if (kill[s]) begin
          assert (work_dec[s] == '0);
        end
      end
      assert (!bad_valid || (work_dec[bad_slot] != '0));
      assert (!(local_valid && remote_valid));

      // a killed slot shows no output
      assert (!(local_valid && kill[local_slot]));
      assert (!(remote_valid && kill[remote_slot]));
      assert (!(bad_valid && kill[bad_slot]));

      // balance per slot: accepted equals retired plus live in flight
      for (int s = 0; s < NumSlots; s++) begin
        assert (live_occupancy[s] == flight_q[s]);
      end
      assert (count_t'(u_dut.pending_q) == occupancy);
      assert (occupancy <= count_t'(OutDepth));
      assert (u_dut.room_q == (occupancy != count_t'(OutDepth)));
      assert (!out_push || (u_dut.out_count_q != 3'(OutDepth)));

      // queue pointers
      assert (u_dut.out_head_q < place_t'(OutDepth));
      assert (u_dut.out_tail_q < place_t'(OutDepth));
      assert (u_dut.out_count_q <= 3'(OutDepth));
      assert (u_dut.out_tail_q == ((32'(u_dut.out_head_q) + 32'(u_dut.out_count_q)) % OutDepth));

      // the stages hold the accepted references in order, with their slots
      for (int i = 0; i < Stages; i++) begin
        assert (stage_valid[i] == shadow_valid_q[i]);
        if (stage_valid[i]) begin
          assert (stage_ref[i] == shadow_ref_q[i]);
          assert (stage_slot[i] == shadow_slot_q[i]);
          assert (stage_live[i] == shadow_live_q[i]);
        end
      end

      if (u_dut.s2_valid_q) begin
        assert (u_dut.s2_null_q == (u_dut.s2_ref_q == '0));
        assert (u_dut.s2_compressed_q == s2_ctx.compressed);
        for (int k = 0; k < 4; k++) begin
          assert (u_dut.s2_diff_q[k] == u_dut.s2_ref_q[k*16+:16] - s2_ctx.heap_va_base[k*16+:16]);
          assert (u_dut.s2_borrow_q[k] == (u_dut.s2_ref_q[k*16+:16] < s2_ctx.heap_va_base[k*16+:16]));
        end
        assert (u_dut.s2_diff == s2_diff[63:0]);
        assert (u_dut.s2_borrow == (u_dut.s2_ref_q < s2_ctx.heap_va_base));
      end
      if (u_dut.s1_valid_q) begin
        assert (u_dut.s1_base_q == ctx_i[u_dut.s1_slot_q].heap_va_base);
        assert (u_dut.s1_compressed_q == ctx_i[u_dut.s1_slot_q].compressed);
      end
      if (u_dut.s3_valid_q) begin
        assert (u_dut.s3_null_q == (u_dut.s3_ref_q == '0));
        assert (u_dut.s3_wild == s3_wild);
        assert (s3_wild || (u_dut.s3_offset_q == s3_offset));
        assert (u_dut.s3_limit_q == s3_ctx.heap_limit);
        assert (u_dut.s3_tams_q == s3_ctx.tams);
      end
      if (u_dut.s4_valid_q) begin
        assert (u_dut.s4_null_q == (u_dut.s4_ref_q == '0));
        assert (out_push == u_dut.s4_push);
        if ((s4_expect.kind == ClassBad) && u_dut.s4_live_q && !kill[u_dut.s4_slot_q]) begin
          assert (bad_valid && (bad_ref == s4_expect.raw) && (bad_slot == u_dut.s4_slot_q));
        end else begin
          assert (!bad_valid);
        end
        if (s4_keep) begin
          assert (u_dut.s4_granule_q == s4_expect.granule);
        end
      end

      // tags in the stages
      for (int i = 0; i < Stages; i++) begin
        if (stage_valid[i]) begin
          assert (u_dut.u_list.tagged_q[i] == shadow_tagged_q[i]);
          if (shadow_tagged_q[i]) begin
            assert (u_dut.u_list.list_q[i] == shadow_list_q[i]);
            assert (u_dut.u_list.holder_q[i] == shadow_holder_q[i]);
          end
        end
      end

      // the decision: listed exactly while the list has room, else one overflow
      assert (u_dut.s4_entry == expect_entry);
      assert (u_dut.u_list.overflow == expect_overflow);
      if (expect_entry) begin
        assert (u_dut.s4_index == model_entries_q[s4_slot][s4_list]);
        assert (u_dut.s4_list == s4_list);
        assert (u_dut.s4_holder == shadow_holder_q[Stages-1]);
        assert (room_t'(u_dut.s4_index) < room[s4_slot]);
      end
      if (u_dut.u_list.overflow) begin
        assert (room_t'(model_entries_q[s4_slot][s4_list]) == room[s4_slot]);
      end

      // counts per slot and list
      for (int s = 0; s < NumSlots; s++) begin
        for (int l = 0; l < NumLists; l++) begin
          assert (list_count[s].entries[l] == model_entries_q[s][l]);
          assert (list_count[s].overflows[l] == model_overflows_q[s][l]);
          assert (room_t'(model_entries_q[s][l]) <= room[s]);
          if (started_q) begin
            assert (u_dut.u_list.full_q[s][l] == (room_t'(model_entries_q[s][l]) == room[s]));
          end
          if (!aborted_q[s]) begin
            assert (model_entries_q[s][l] == model_taken_q[s][l] + waiting[s][l]);
          end
        end
      end

      // list entries in the queue: below the count, consecutive from the
      // next index the list writer takes
      for (int i = 0; i < OutDepth; i++) begin
        if (queued_entry[i]) begin
          assert (u_dut.out_index_q[i] < model_entries_q[u_dut.out_slot_q[i]][u_dut.out_list_q[i]]);
          if (!aborted_q[u_dut.out_slot_q[i]]) begin
            assert (u_dut.out_index_q[i] ==
                    model_taken_q[u_dut.out_slot_q[i]][u_dut.out_list_q[i]] + rank[i]);
          end
        end
      end

      // list output: inside the room, in index order, never a reference
      assert (!(list_valid && kill[list_entry.slot]));
      assert ((2'(local_valid) + 2'(remote_valid) + 2'(list_valid)) <= 2'd1);
      if (list_valid) begin
        assert (room_t'(list_entry.index) < room[list_entry.slot]);
        if (!aborted_q[list_entry.slot]) begin
          assert (list_entry.index == model_taken_q[list_entry.slot][list_entry.list]);
        end
      end
      if (local_valid || remote_valid) begin
        assert (!u_dut.out_entry);
      end

      // the watched reference stays in its place and leaves as decoded
      if (armed_q) begin
        assert (place_q < place_t'(OutDepth));
        assert (watched_q.kind inside {ClassLocal, ClassRemote});
        assert (watched_q.owner == watched_q.granule[17:16]);
        assert ((watched_q.kind == ClassLocal) == (watched_q.owner == instance_id_i));
        assert (32'(place_offset) < 32'(u_dut.out_count_q));
        assert (u_dut.out_slot_q[place_q] == watched_slot_q);
        assert (u_dut.out_live_q[place_q]);
        assert (u_dut.out_entry_q[place_q] == watched_entry_q);
        assert (watched_list_q.slot == watched_slot_q);
        if (watched_entry_q) begin
          assert (u_dut.out_granule_q[place_q] == watched_list_q.holder);
          assert (u_dut.out_list_q[place_q] == watched_list_q.list);
          assert (u_dut.out_index_q[place_q] == watched_list_q.index);
        end else begin
          assert (u_dut.out_granule_q[place_q] == watched_q.granule);
        end
        if ((place_offset == '0) && !kill[watched_slot_q]) begin
          if (watched_entry_q) begin
            assert (list_valid && (list_entry == watched_list_q));
            assert (!local_valid && !remote_valid);
          end else if (watched_q.kind == ClassLocal) begin
            assert (local_valid && (local_granule == watched_q.granule)
                    && (local_slot == watched_slot_q));
          end else begin
            assert (remote_valid && (remote_granule == watched_q.granule)
                    && (remote_dst == watched_q.owner) && (remote_slot == watched_slot_q));
          end
        end
      end
    end
  end

endmodule
