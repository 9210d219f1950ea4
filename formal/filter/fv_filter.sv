// ============================================================================
// fv_filter.sv : filter decoding and work balance harness
// ============================================================================

module fv_filter
  import sbg_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input inst_t    instance_id_i,
    input job_ctx_t ctx_i,
    input logic     ingest_valid_i,
    input ref_t     ingest_ref_i,
    input logic     scan_valid_i,
    input ref_t     scan_ref_i,
    input logic     local_ready_i,
    input logic     remote_ready_i,
    input logic     watch_i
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

  logic        ingest_ready;
  logic        scan_ready;
  logic        local_valid;
  granule_t    local_granule;
  logic        remote_valid;
  inst_t       remote_dst;
  granule_t    remote_granule;
  logic        bad_valid;
  ref_t        bad_ref;
  work_delta_t work_inc;
  work_delta_t work_dec;

  sbg_filter u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .instance_id_i   (instance_id_i),
      .ctx_i           (ctx_i),
      .job_load_i      (1'b0),
      .job_abort_i     (1'b0),
      .ingest_valid_i  (ingest_valid_i),
      .ingest_ref_i    (ingest_ref_i),
      .ingest_ready_o  (ingest_ready),
      .scan_valid_i    (scan_valid_i),
      .scan_ref_i      (scan_ref_i),
      .scan_ready_o    (scan_ready),
      .local_valid_o   (local_valid),
      .local_granule_o (local_granule),
      .local_ready_i   (local_ready_i),
      .remote_valid_o  (remote_valid),
      .remote_dst_o    (remote_dst),
      .remote_granule_o(remote_granule),
      .remote_ready_i  (remote_ready_i),
      .bad_valid_o     (bad_valid),
      .bad_ref_o       (bad_ref),
      .work_inc_o      (work_inc),
      .work_dec_o      (work_dec)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic     past_valid = 1'b0;
  job_ctx_t ctx_q;
  inst_t    instance_q;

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
  typedef logic [2:0] slot_t;

  logic   ingest_fire;
  logic   scan_fire;
  logic   accept;
  ref_t   accept_ref;
  logic   local_fire;
  logic   remote_fire;
  count_t accepted_q;
  count_t retired_q;
  count_t flight;
  count_t occupancy;

  assign ingest_fire = ingest_valid_i && ingest_ready;
  assign scan_fire = scan_valid_i && scan_ready;
  assign accept = ingest_fire || scan_fire;
  assign accept_ref = scan_fire ? scan_ref_i : ingest_ref_i;
  assign local_fire = local_valid && local_ready_i;
  assign remote_fire = remote_valid && remote_ready_i;
  assign flight = accepted_q - retired_q;
  assign occupancy   = count_t'(u_dut.s1_valid_q) + count_t'(u_dut.s2_valid_q)
                     + count_t'(u_dut.s3_valid_q) + count_t'(u_dut.s4_valid_q)
                     + count_t'(u_dut.u_out.count_q);

  // the stages are a fixed delay line: a shadow of the accepted references
  logic [Stages-1:0] shadow_valid_q;
  ref_t              shadow_ref_q   [Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q     <= '0;
      retired_q      <= '0;
      shadow_valid_q <= '0;
    end else begin
      accepted_q     <= accepted_q + count_t'(accept);
      retired_q      <= retired_q + count_t'(work_dec) + count_t'(local_fire);
      shadow_valid_q <= {shadow_valid_q[Stages-2:0], accept};
    end
  end

  always_ff @(posedge clk_i) begin
    shadow_ref_q[0] <= ctx_i.compressed ? {32'd0, accept_ref[31:0]} : accept_ref;
    for (int i = 1; i < Stages; i++) begin
      shadow_ref_q[i] <= shadow_ref_q[i-1];
    end
  end

  logic [Stages-1:0] stage_valid;
  ref_t              stage_ref   [Stages];

  assign stage_valid  = {u_dut.s4_valid_q, u_dut.s3_valid_q, u_dut.s2_valid_q, u_dut.s1_valid_q};
  assign stage_ref[0] = u_dut.s1_ref_q;
  assign stage_ref[1] = u_dut.s2_ref_q;
  assign stage_ref[2] = u_dut.s3_ref_q;
  assign stage_ref[3] = u_dut.s4_ref_q;

  // ==========================================================================
  // Watched reference in the output queue
  // ==========================================================================

  // A reference chosen by watch_i is followed from the last stage into its
  // queue slot and out of the queue.
  expect_t s4_expect;
  logic    s4_keep;
  logic    out_push;
  logic    armed_q;
  expect_t watched_q;
  slot_t   slot_q;
  slot_t   slot_offset;
  logic    watched_leaves;

  assign s4_expect = decode(u_dut.s4_ref_q, ctx_i, instance_id_i);
  assign s4_keep = s4_expect.kind inside {ClassLocal, ClassRemote};
  assign out_push = u_dut.s4_valid_q && s4_keep;
  assign slot_offset    = (slot_q >= u_dut.u_out.head_q) ? slot_q - u_dut.u_out.head_q
                                                         : slot_q + slot_t'(OutDepth)
                                                           - u_dut.u_out.head_q;
  assign watched_leaves = armed_q && (slot_offset == '0) && (local_fire || remote_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else if (!armed_q && out_push && watch_i) begin
      armed_q   <= 1'b1;
      slot_q    <= u_dut.u_out.tail_q;
      watched_q <= s4_expect;
    end else if (watched_leaves) begin
      armed_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Stage contents against the reference decode
  // ==========================================================================

  logic [64:0] s2_diff;
  logic [64:0] s3_diff;
  logic [40:0] s3_offset;
  logic        s3_wild;

  assign s2_diff = {1'b0, u_dut.s2_ref_q} - {1'b0, ctx_i.heap_va_base};
  assign s3_diff = {1'b0, u_dut.s3_ref_q} - {1'b0, ctx_i.heap_va_base};
  assign s3_offset = ctx_i.compressed ? {6'd0, u_dut.s3_ref_q[31:0], 3'd0} : s3_diff[40:0];
  assign s3_wild   = !ctx_i.compressed && (s3_diff[64] || s3_diff[63:40] != '0)
                     || (s3_offset[3:0] != '0);

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (past_valid && rst_ni) begin

      // work events
      assert (!(ingest_fire && scan_fire));
      assert (work_inc == work_delta_t'(accept));
      assert (work_dec <= work_delta_t'(2));
      assert (!bad_valid || (work_dec != '0));
      assert (!(local_valid && remote_valid));

      // balance: accepted equals retired plus in flight, within the queue
      assert (occupancy == flight);
      assert (count_t'(u_dut.pending_q) == occupancy);
      assert (flight <= count_t'(OutDepth));
      assert (u_dut.room_q == (flight != count_t'(OutDepth)));
      assert (!out_push || (u_dut.u_out.count_q != 3'(OutDepth)));

      // queue pointers
      assert (u_dut.u_out.head_q < slot_t'(OutDepth));
      assert (u_dut.u_out.tail_q < slot_t'(OutDepth));
      assert (u_dut.u_out.count_q <= 3'(OutDepth));
      assert (u_dut.u_out.tail_q ==
              ((32'(u_dut.u_out.head_q) + 32'(u_dut.u_out.count_q)) % OutDepth));

      // the stages hold the accepted references in order
      for (int i = 0; i < Stages; i++) begin
        assert (stage_valid[i] == shadow_valid_q[i]);
        if (stage_valid[i]) begin
          assert (stage_ref[i] == shadow_ref_q[i]);
        end
      end

      if (u_dut.s2_valid_q) begin
        assert (u_dut.s2_null_q == (u_dut.s2_ref_q == '0));
        for (int k = 0; k < 4; k++) begin
          assert (u_dut.s2_diff_q[k] == u_dut.s2_ref_q[k*16+:16] - ctx_i.heap_va_base[k*16+:16]);
          assert (u_dut.s2_borrow_q[k] == (u_dut.s2_ref_q[k*16+:16] < ctx_i.heap_va_base[k*16+:16]));
        end
        assert (u_dut.s2_diff == s2_diff[63:0]);
        assert (u_dut.s2_borrow == (u_dut.s2_ref_q < ctx_i.heap_va_base));
      end
      if (u_dut.s3_valid_q) begin
        assert (u_dut.s3_null_q == (u_dut.s3_ref_q == '0));
        assert (u_dut.s3_wild == s3_wild);
        assert (s3_wild || (u_dut.s3_offset_q == s3_offset));
      end
      if (u_dut.s4_valid_q) begin
        assert (u_dut.s4_null_q == (u_dut.s4_ref_q == '0));
        assert (out_push == (u_dut.s4_valid_q && !u_dut.s4_drop));
        if (s4_expect.kind == ClassBad) begin
          assert (bad_valid && (bad_ref == s4_expect.raw));
        end else begin
          assert (!bad_valid);
        end
        if (s4_keep) begin
          assert (u_dut.s4_granule_q == s4_expect.granule);
        end
      end

      // the watched reference stays in its slot and leaves as decoded
      if (armed_q) begin
        assert (slot_q < slot_t'(OutDepth));
        assert (watched_q.kind inside {ClassLocal, ClassRemote});
        assert (watched_q.owner == watched_q.granule[17:16]);
        assert ((watched_q.kind == ClassLocal) == (watched_q.owner == instance_id_i));
        assert (32'(slot_offset) < 32'(u_dut.u_out.count_q));
        assert (u_dut.u_out.storage_q[slot_q] == watched_q.granule);
        if (slot_offset == '0) begin
          if (watched_q.kind == ClassLocal) begin
            assert (local_valid && (local_granule == watched_q.granule));
          end else begin
            assert (remote_valid && (remote_granule == watched_q.granule)
                    && (remote_dst == watched_q.owner));
          end
        end
      end
    end
  end

endmodule
