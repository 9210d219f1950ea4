// ============================================================================
// sbg_filter.sv : reference decoding, checks and owner selection
// ============================================================================

module sbg_filter
  import sbg_pkg::*;
#(
    // sizes of this unit are fixed by the reference format
    /* verilator lint_off UNUSEDPARAM */
    parameter sbg_cfg_t Cfg = SbgDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  inst_t       instance_id_i,
    // only the heap base, limit, TAMS and mode are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_ctx_t    ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        job_load_i,
    input  logic        job_abort_i,
    input  logic        ingest_valid_i,
    input  ref_t        ingest_ref_i,
    output logic        ingest_ready_o,
    input  logic        scan_valid_i,
    input  ref_t        scan_ref_i,
    output logic        scan_ready_o,
    output logic        local_valid_o,
    output granule_t    local_granule_o,
    input  logic        local_ready_i,
    output logic        remote_valid_o,
    output inst_t       remote_dst_o,
    output granule_t    remote_granule_o,
    input  logic        remote_ready_i,
    output logic        bad_valid_o,
    output ref_t        bad_ref_o,
    output work_delta_t work_inc_o,
    output work_delta_t work_dec_o
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned HalfWidth = 32;
  localparam int unsigned CmpLoWidth = 21;
  localparam int unsigned CompressLsb = 3;
  localparam int unsigned AlignBits = 4;
  localparam int unsigned RangeLsb = 40;
  localparam int unsigned OwnerLsb = 20;
  localparam int unsigned NumInputs = 2;
  localparam int unsigned InputIngest = 0;
  localparam int unsigned InputScan = 1;

  typedef logic [HalfWidth-1:0] half_t;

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
  // Pipeline control
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Local copy of the job context
  // --------------------------------------------------------------------------

  // The context is static while a job runs. A local copy, loaded every cycle,
  // keeps the wires from the job unit out of the translation stages.
  typedef struct packed {
    logic        compressed;
    logic [63:0] heap_va_base;
    offset_t     heap_limit;
    offset_t     tams;
  } filter_ctx_t;

  filter_ctx_t job_q;

  always_ff @(posedge clk_i) begin
    job_q.compressed   <= ctx_i.compressed;
    job_q.heap_va_base <= ctx_i.heap_va_base;
    job_q.heap_limit   <= ctx_i.heap_limit;
    job_q.tams         <= ctx_i.tams;
  end

  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;

  logic s1_free;
  logic s2_free;
  logic s3_free;
  logic s4_free;
  logic s4_go;

  logic flush;

  assign flush = job_abort_i || job_load_i;

  // ==========================================================================
  // Input arbitration
  // ==========================================================================

  logic [NumInputs-1:0] input_req;
  logic [NumInputs-1:0] input_gnt;
  logic                 accept;
  ref_t                 input_ref;

  assign input_req[InputIngest] = ingest_valid_i;
  assign input_req[InputScan]   = scan_valid_i;

  sbg_rr_arb #(
      .N(NumInputs)
  ) u_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (input_req),
      .ack_i (accept),
      .gnt_o (input_gnt)
  );

  // inputs are taken and discarded while a job aborts
  assign ingest_ready_o = job_abort_i || (s1_free && input_gnt[InputIngest]);
  assign scan_ready_o   = job_abort_i || (s1_free && input_gnt[InputScan]);
  assign accept         = !flush && s1_free && (input_req != '0);

  always_comb begin
    input_ref = input_gnt[InputScan] ? scan_ref_i : ingest_ref_i;
    if (job_q.compressed) begin
      input_ref[63:HalfWidth] = '0;
    end
  end

  // ==========================================================================
  // Stage 1: null test and low half of the translation
  // ==========================================================================

  ref_t  s1_ref_q;
  logic  s1_null;
  logic  s1_borrow;
  half_t s1_diff_lo;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (flush) begin
      s1_valid_q <= 1'b0;
    end else if (s1_free) begin
      s1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_ref_q <= input_ref;
    end
  end

  assign s1_null = (s1_ref_q == '0);
  assign {s1_borrow, s1_diff_lo} = {1'b0, s1_ref_q[HalfWidth-1:0]}
                                 - {1'b0, job_q.heap_va_base[HalfWidth-1:0]};

  // ==========================================================================
  // Stage 2: high half, range and alignment
  // ==========================================================================

  ref_t    s2_ref_q;
  logic    s2_null_q;
  logic    s2_borrow_q;
  half_t   s2_diff_lo_q;
  half_t   s2_diff_hi;
  logic    s2_borrow;
  offset_t s2_offset;
  logic    s2_wild;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (flush) begin
      s2_valid_q <= 1'b0;
    end else if (s2_free) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_free && s1_valid_q) begin
      s2_ref_q     <= s1_ref_q;
      s2_null_q    <= s1_null;
      s2_borrow_q  <= s1_borrow;
      s2_diff_lo_q <= s1_diff_lo;
    end
  end

  assign {s2_borrow, s2_diff_hi} = {1'b0, s2_ref_q[63:HalfWidth]}
                                 - {1'b0, job_q.heap_va_base[63:HalfWidth]}
                                 - {{HalfWidth{1'b0}}, s2_borrow_q};

  always_comb begin
    if (job_q.compressed) begin
      s2_offset = offset_t'({s2_ref_q[HalfWidth-1:0], {CompressLsb{1'b0}}});
      s2_wild   = 1'b0;
    end else begin
      s2_offset = offset_t'({s2_diff_hi, s2_diff_lo_q});
      s2_wild   = s2_borrow || (s2_diff_hi[63-HalfWidth:RangeLsb-HalfWidth] != '0);
    end
    if (s2_offset[AlignBits-1:0] != '0) begin
      s2_wild = 1'b1;
    end
  end

  // ==========================================================================
  // Stage 3: split compares against the limit and TAMS
  // ==========================================================================

  ref_t       s3_ref_q;
  logic       s3_null_q;
  logic       s3_wild_q;
  offset_t    s3_offset_q;
  split_cmp_t s3_limit;
  split_cmp_t s3_tams;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (flush) begin
      s3_valid_q <= 1'b0;
    end else if (s3_free) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_free && s2_valid_q) begin
      s3_ref_q    <= s2_ref_q;
      s3_null_q   <= s2_null_q;
      s3_wild_q   <= s2_wild;
      s3_offset_q <= s2_offset;
    end
  end

  assign s3_limit = compare_split(s3_offset_q, job_q.heap_limit);
  assign s3_tams  = compare_split(s3_offset_q, job_q.tams);

  // ==========================================================================
  // Stage 4: classification and hand-off
  // ==========================================================================

  ref_t       s4_ref_q;
  logic       s4_null_q;
  logic       s4_wild_q;
  granule_t   s4_granule_q;
  split_cmp_t s4_limit_q;
  split_cmp_t s4_tams_q;

  logic       s4_bad;
  logic       s4_drop;
  logic       s4_local;
  logic       s4_remote;
  inst_t      s4_owner;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else if (flush) begin
      s4_valid_q <= 1'b0;
    end else if (s4_free) begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_free && s3_valid_q) begin
      s4_ref_q    <= s3_ref_q;
      s4_null_q   <= s3_null_q;
      s4_wild_q   <= s3_wild_q;
      s4_granule_q <= s3_offset_q[AlignBits+:GranuleWidth];
      s4_limit_q  <= s3_limit;
      s4_tams_q   <= s3_tams;
    end
  end

  assign s4_owner = s4_granule_q[OwnerLsb-AlignBits+:InstWidth];
  assign s4_bad = !s4_null_q && (s4_wild_q || !below(s4_limit_q));
  assign s4_drop = s4_null_q || s4_bad || !below(s4_tams_q);
  assign s4_local = !s4_drop && (s4_owner == instance_id_i);
  assign s4_remote = !s4_drop && (s4_owner != instance_id_i);

  assign local_valid_o = s4_valid_q && s4_local && !job_abort_i;
  assign local_granule_o = s4_granule_q;
  assign remote_valid_o = s4_valid_q && s4_remote && !job_abort_i;
  assign remote_dst_o = s4_owner;
  assign remote_granule_o = s4_granule_q;
  assign bad_valid_o = s4_valid_q && s4_bad && !job_abort_i;
  assign bad_ref_o = s4_ref_q;

  // ==========================================================================
  // Stall chain
  // ==========================================================================

  assign s4_go   = s4_valid_q && (s4_drop
                               || (s4_local && local_ready_i)
                               || (s4_remote && remote_ready_i));
  assign s4_free = !s4_valid_q || s4_go;
  assign s3_free = !s3_valid_q || s4_free;
  assign s2_free = !s2_valid_q || s3_free;
  assign s1_free = !s1_valid_q || s2_free;

  // ==========================================================================
  // Work events
  // ==========================================================================

  assign work_inc_o = work_delta_t'(accept);
  assign work_dec_o = work_delta_t'(!job_abort_i && s4_go && (s4_drop || s4_remote));

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // references accepted and not yet retired, checked against the stages
  logic [2:0] flight_q;
  logic [2:0] occupancy;
  logic       retire;

  assign retire    = (work_dec_o != '0) || (local_valid_o && local_ready_i);
  assign occupancy = 3'(s1_valid_q) + 3'(s2_valid_q) + 3'(s3_valid_q) + 3'(s4_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else if (flush) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + 3'(work_inc_o) - 3'(retire);
    end
  end

  // independent decode of the reference in the last stage
  function automatic logic [2:0] ref_class(ref_t value);
    logic    [64:0] diff;
    offset_t        offset;
    logic           wild;
    diff   = {1'b0, value} - {1'b0, job_q.heap_va_base};
    wild   = 1'b0;
    offset = '0;
    if (job_q.compressed) begin
      offset = offset_t'(value[31:0]) << 3;
    end else begin
      wild   = diff[64] || (diff[63:40] != '0);
      offset = diff[40:0];
    end
    if (value == '0) return 3'd0;
    if (wild || offset >= job_q.heap_limit || offset[3:0] != '0) return 3'd1;
    if (offset >= job_q.tams) return 3'd2;
    return (offset[21:20] == instance_id_i) ? 3'd3 : 3'd4;
  endfunction

  logic [2:0] s4_class;
  assign s4_class = s4_null_q ? 3'd0 : s4_bad ? 3'd1 : s4_drop ? 3'd2 : s4_local ? 3'd3 : 3'd4;

  a_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s4_valid_q |-> (s4_class == ref_class(
      s4_ref_q
  )));

  a_balance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flight_q == occupancy);

  a_one_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {local_valid_o, remote_valid_o, bad_valid_o}
  ));

  a_local_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   (local_valid_o && !local_ready_i)
                   |=> (job_abort_i || (local_valid_o && $stable(
      local_granule_o
  ))));

  a_remote_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   (remote_valid_o && !remote_ready_i)
                   |=> (job_abort_i || (remote_valid_o && $stable(
      remote_granule_o
  ) && $stable(
      remote_dst_o
  ))));

  a_ingest_no_loss :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (ingest_valid_i && ingest_ready_o) |-> (accept || flush));

  a_scan_no_loss :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (scan_valid_i && scan_ready_o) |-> (accept || flush));

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_abort_i)
                   !(ingest_ready_o && ingest_valid_i && scan_ready_o && scan_valid_i));
`endif

endmodule
