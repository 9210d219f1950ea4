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
  // Watched reference
  // ==========================================================================

  localparam int unsigned CountWidth = 5;
  localparam int unsigned MaxFlight = 4;

  typedef logic [CountWidth-1:0] count_t;

  logic    ingest_fire;
  logic    scan_fire;
  logic    accept;
  ref_t    accept_ref;
  logic    local_fire;
  logic    remote_fire;
  logic    retire;
  count_t  accepted_q;
  count_t  retired_q;
  count_t  flight;
  logic    armed_q;
  logic    checked_q;
  count_t  target_q;
  expect_t watched_q;

  assign ingest_fire = ingest_valid_i && ingest_ready;
  assign scan_fire   = scan_valid_i && scan_ready;
  assign accept      = ingest_fire || scan_fire;
  assign accept_ref  = scan_fire ? scan_ref_i : ingest_ref_i;
  assign local_fire  = local_valid && local_ready_i;
  assign remote_fire = remote_valid && remote_ready_i;
  assign retire      = (work_dec != '0) || local_fire;
  assign flight      = accepted_q - retired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      retired_q  <= '0;
      armed_q    <= 1'b0;
      checked_q  <= 1'b0;
      target_q   <= '0;
    end else begin
      accepted_q <= accepted_q + count_t'(accept);
      retired_q  <= retired_q + count_t'(retire);
      if (accept && watch_i && !armed_q) begin
        armed_q   <= 1'b1;
        target_q  <= accepted_q;
        watched_q <= decode(accept_ref, ctx_i, instance_id_i);
      end
      if (armed_q && retire && (retired_q == target_q)) begin
        checked_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Stage contents against the reference decode
  // ==========================================================================

  // The stage checks make the end-to-end property inductive: every valid
  // stage holds a reference whose partial results match the reference decode.
  logic    [64:0] s2_diff;
  logic    [64:0] s3_diff;
  logic    [64:0] s4_diff;
  expect_t        s3_expect;
  expect_t        s4_expect;
  logic    [40:0] s3_offset;

  assign s2_diff   = {1'b0, u_dut.s2_ref_q} - {1'b0, ctx_i.heap_va_base};
  assign s3_diff   = {1'b0, u_dut.s3_ref_q} - {1'b0, ctx_i.heap_va_base};
  assign s4_diff   = {1'b0, u_dut.s4_ref_q} - {1'b0, ctx_i.heap_va_base};
  assign s3_expect = decode(u_dut.s3_ref_q, ctx_i, instance_id_i);
  assign s4_expect = decode(u_dut.s4_ref_q, ctx_i, instance_id_i);
  assign s3_offset = ctx_i.compressed ? {6'd0, u_dut.s3_ref_q[31:0], 3'd0} : s3_diff[40:0];

  // position of each stage counted from the output
  logic [2:0] position[4];

  always_comb begin
    position[3] = 3'd0;
    position[2] = 3'(u_dut.s4_valid_q);
    position[1] = position[2] + 3'(u_dut.s3_valid_q);
    position[0] = position[1] + 3'(u_dut.s2_valid_q);
  end

  logic [3:0] stage_valid;
  ref_t       stage_ref   [4];

  assign stage_valid  = {u_dut.s4_valid_q, u_dut.s3_valid_q, u_dut.s2_valid_q, u_dut.s1_valid_q};
  assign stage_ref[0] = u_dut.s1_ref_q;
  assign stage_ref[1] = u_dut.s2_ref_q;
  assign stage_ref[2] = u_dut.s3_ref_q;
  assign stage_ref[3] = u_dut.s4_ref_q;

  logic [2:0] occupancy;
  logic       watched_found;

  always_comb begin
    occupancy     = '0;
    watched_found = 1'b0;
    for (int i = 0; i < 4; i++) begin
      occupancy = occupancy + 3'(stage_valid[i]);
      if (stage_valid[i] && (count_t'(position[i]) == target_q - retired_q)
          && (stage_ref[i] == watched_q.raw)) begin
        watched_found = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic watched_retire;

  assign watched_retire = armed_q && !checked_q && retire && (retired_q == target_q);

  always_comb begin
    if (past_valid && rst_ni) begin

      // work events
      assert (!(ingest_fire && scan_fire));
      assert (work_inc == work_delta_t'(accept));
      assert (work_dec <= work_delta_t'(1));
      assert (!(local_fire && (work_dec != '0)));
      assert (!bad_valid || (work_dec != '0));

      // balance: accepted equals retired plus in flight
      assert (count_t'(occupancy) == flight);
      assert (flight <= count_t'(MaxFlight));

      // stage contents
      for (int i = 0; i < 4; i++) begin
        if (stage_valid[i] && ctx_i.compressed) begin
          assert (stage_ref[i][63:32] == '0);
        end
      end
      if (u_dut.s2_valid_q) begin
        assert (u_dut.s2_null_q == (u_dut.s2_ref_q == '0));
        assert (u_dut.s2_diff_lo_q == s2_diff[31:0]);
        assert (u_dut.s2_borrow_q == (u_dut.s2_ref_q[31:0] < ctx_i.heap_va_base[31:0]));
      end
      if (u_dut.s3_valid_q) begin
        assert (u_dut.s3_null_q == (u_dut.s3_ref_q == '0));
        assert (u_dut.s3_wild_q == (!ctx_i.compressed && (s3_diff[64] || s3_diff[63:40] != '0)
                                    || (s3_offset[3:0] != '0)));
        assert (u_dut.s3_wild_q || (u_dut.s3_offset_q == s3_offset));
      end
      if (u_dut.s4_valid_q) begin
        assert (u_dut.s4_null_q == (u_dut.s4_ref_q == '0));
        case (s4_expect.kind)
          ClassNull, ClassTams: begin
            assert (!local_valid && !remote_valid && !bad_valid);
          end
          ClassBad: begin
            assert (bad_valid && (bad_ref == s4_expect.raw));
          end
          ClassLocal: begin
            assert (local_valid && (local_granule == s4_expect.granule));
          end
          default: begin
            assert (remote_valid && (remote_granule == s4_expect.granule)
                    && (remote_dst == s4_expect.owner));
          end
        endcase
      end

      // the watched reference is in flight, in order, and leaves as decoded
      if (armed_q && !checked_q) begin
        assert (watched_found);
      end
      if (watched_retire) begin
        assert (u_dut.s4_ref_q == watched_q.raw);
      end
    end
  end

endmodule
