// ============================================================================
// fv_ingest.sv : ingest read ranges and reference order
// ============================================================================

module fv_ingest
  import sbg_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  load_i,
    input logic                  abort_i,
    input addr_t                 root_base_i,
    input logic  [         15:0] root_count_i,
    input logic                  compressed_i,
    input addr_t                 ring_base_i,
    input logic  [          4:0] ring_log2_i,
    input logic  [         31:0] prod_i,
    input logic                  closed_i,
    input addr_t                 window_base_i,
    input logic  [  AddrWidth:0] window_limit_i,
    input logic                  req_ready_i,
    input logic                  rsp_go_i,
    input logic  [          2:0] rsp_id_i,
    input logic  [DataWidth-1:0] entry_data_i,
    input logic  [DataWidth-1:0] line_data_i,
    input logic                  ref_ready_i
);

  // ==========================================================================
  // Reset and job
  // ==========================================================================

  localparam int unsigned MaxRoots = 6;
  localparam int unsigned Ids = 3;

  typedef logic [AddrWidth:0] limit_t;

  logic past_valid = 1'b0;

  always_ff @(posedge clk_i) past_valid <= 1'b1;

  always_comb begin
    if (!past_valid) assume (!rst_ni);
  end

  logic             active_q;
  logic             abort_q;
  addr_t            root_base_q;
  logic      [15:0] root_count_q;
  logic             compressed_q;
  job_ctx_t         ctx;
  satb_cfg_t        satb_cfg;
  addr_t            ring_base_q;
  logic      [ 4:0] ring_log2_q;
  addr_t            window_base_q;
  limit_t           window_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      abort_q        <= 1'b0;
      root_base_q    <= '0;
      root_count_q   <= '0;
      compressed_q   <= 1'b0;
      ring_base_q    <= '0;
      ring_log2_q    <= '0;
      window_base_q  <= '0;
      window_limit_q <= '0;
    end else begin
      ring_base_q    <= ring_base_i;
      ring_log2_q    <= ring_log2_i;
      window_base_q  <= window_base_i;
      window_limit_q <= window_limit_i;
      if (load_i) begin
        active_q     <= 1'b1;
        abort_q      <= 1'b0;
        root_base_q  <= root_base_i;
        root_count_q <= root_count_i;
        compressed_q <= compressed_i;
      end else if (abort_i && active_q) begin
        abort_q <= 1'b1;
      end
    end
  end

  // a descriptor check has passed: aligned and small, and the ring and
  // window stay put through the job; the order proof runs the roots alone
  always_comb begin
`ifdef ORDER
    assume (prod_i == '0);
`endif
    if (load_i) begin
      assume (root_count_i <= 16'(MaxRoots));
      assume (root_base_i[1:0] == '0 && (compressed_i || !root_base_i[2]));
      assume (root_base_i <= 48'hFFFF_FFFF_FF00);
    end
    assume (ring_base_i[3:0] == '0);
    assume (ring_log2_i <= 5'd15);
    assume (limit_t'(ring_base_i) + (limit_t'(16) << ring_log2_i) <= limit_t'(1) << AddrWidth);
    assume (window_base_i[3:0] == '0 && window_limit_i[3:0] == '0);
    assume (limit_t'(window_base_i) <= window_limit_i);
    assume (window_limit_i <= limit_t'(1) << AddrWidth);
    if (active_q && !load_i) begin
      assume (ring_base_i == ring_base_q);
      assume (ring_log2_i == ring_log2_q);
      assume (window_base_i == window_base_q);
      assume (window_limit_i == window_limit_q);
    end
  end

  always_comb begin
    ctx                = '0;
    ctx.compressed     = load_i ? compressed_i : compressed_q;
    ctx.root_base      = load_i ? root_base_i : root_base_q;
    ctx.root_count     = load_i ? root_count_i : root_count_q;
    satb_cfg           = '0;
    satb_cfg.ring_base = ring_base_i;
    satb_cfg.ring_log2 = ring_log2_i;
    satb_cfg.prod      = prod_i;
    satb_cfg.closed    = closed_i;
  end

  mem_range_t [NumRanges-1:0] ranges;

  always_comb begin
    // widened to lines with the exact edge bits, as the job unit gives it
    ranges = '0;
    ranges[RngSatbBuf].base = {window_base_i[AddrWidth-1:6], 6'd0};
    ranges[RngSatbBuf].limit = ((window_limit_i + limit_t'(63)) & ~limit_t'(63))
                               | limit_t'({window_base_i[5:4], window_limit_i[5:4]});
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  logic               rd_req_valid;
  mem_rd_req_t        rd_req;
  logic               rd_rsp_valid;
  mem_rd_rsp_t        rd_rsp;
  logic               rd_room;
  logic               ref_valid;
  ref_t               ref_value;
  logic               idle;
  logic               fault_valid;
  addr_t              fault_addr;
  logic        [31:0] satb_cons;
  logic               job_abort;

  assign job_abort = abort_q || (abort_i && active_q && !load_i);

  sbg_ingest u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctx_i             (ctx),
      .ranges_i          (ranges),
      .satb_cfg_i        (satb_cfg),
      .satb_cons_o       (satb_cons),
      .job_load_i        (load_i),
      .job_active_i      (active_q || load_i),
      .job_abort_i       (job_abort),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_o          (rd_req),
      .rd_req_ready_i    (req_ready_i),
      .rd_rsp_valid_i    (rd_rsp_valid),
      .rd_rsp_i          (rd_rsp),
      .rd_room_o         (rd_room),
      .ref_valid_o       (ref_valid),
      .ref_o             (ref_value),
      .ref_ready_i       (ref_ready_i),
      .idle_o            (idle),
      .satb_fault_valid_o(fault_valid),
      .satb_fault_addr_o (fault_addr)
  );

  // ==========================================================================
  // Memory
  // ==========================================================================

  // Lines are tagged with their addresses, and entries are free.
  logic  [Ids-1:0] open_q;
  logic  [Ids-1:0] beat_q;
  addr_t           addr_q    [Ids];
  logic  [Ids-1:0] line_q;
  logic            rsp_take;
  addr_t           beat_addr;

  // Each word holds the low ten bits of its own address, which tells every
  // word of a few lines apart and keeps the data mostly constant.
  function automatic logic [DataWidth-1:0] line_data(input addr_t addr, input logic mode);
    logic  [DataWidth-1:0] data;
    addr_t                 word_addr;
    data = '0;
    for (int word = 0; word < 4; word++) begin
      word_addr = addr + addr_t'(word * 8);
      if (mode) begin
        data[word*64+:10]    = word_addr[9:0];
        data[word*64+32+:10] = word_addr[9:0] + 10'd4;
      end else begin
        data[word*64+:10] = word_addr[9:0];
      end
    end
    return data;
  endfunction

  assign rsp_take  = rsp_go_i && (rsp_id_i < 3'(Ids)) && open_q[rsp_id_i] && !job_abort && !load_i;
  assign beat_addr = addr_q[rsp_id_i] + (beat_q[rsp_id_i] ? addr_t'(32) : addr_t'(0));

  always_comb begin
    rd_rsp_valid = rsp_take;
    rd_rsp       = '0;
    rd_rsp.id    = client_id_t'(rsp_id_i);
    rd_rsp.beat  = beat_q[rsp_id_i];
    rd_rsp.last  = !line_q[rsp_id_i] || beat_q[rsp_id_i];
`ifdef ORDER
    rd_rsp.data = line_data(beat_addr, compressed_q);
`else
    rd_rsp.data = (rsp_id_i == 3'(Ids - 1)) ? entry_data_i : line_data_i;
`endif
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      beat_q <= '0;
      line_q <= '0;
      for (int id = 0; id < Ids; id++) addr_q[id] <= '0;
    end else if (load_i || job_abort) begin
      open_q <= '0;
    end else begin
      if (rsp_take) begin
        beat_q[rsp_id_i] <= 1'b1;
        if (rd_rsp.last) open_q[rsp_id_i] <= 1'b0;
      end
      if (rd_req_valid && req_ready_i) begin
        open_q[rd_req.id[2:0]] <= 1'b1;
        beat_q[rd_req.id[2:0]] <= 1'b0;
        line_q[rd_req.id[2:0]] <= rd_req.line;
        addr_q[rd_req.id[2:0]] <= rd_req.addr;
      end
    end
  end

  // ==========================================================================
  // Reference order
  // ==========================================================================

  logic  [15:0] emitted_q;
  ref_t         expect_ref;
  addr_t        expect_addr;

  assign expect_addr = root_base_q + (compressed_q ? addr_t'({emitted_q, 2'b00})
                                                   : addr_t'({emitted_q, 3'b000}));
  assign expect_ref = ref_t'(expect_addr[9:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emitted_q <= '0;
    end else if (load_i) begin
      emitted_q <= '0;
    end else if (ref_valid && ref_ready_i && !job_abort && emitted_q != 16'hFFFF) begin
      emitted_q <= emitted_q + 16'd1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  limit_t root_low;
  limit_t root_high;
  limit_t ring_low;
  limit_t ring_high;
  limit_t window_low;
  limit_t window_high;
  limit_t req_end;

  assign root_low = limit_t'({root_base_q[AddrWidth-1:6], 6'd0});
  assign root_high   = (limit_t'(root_base_q) + (compressed_q ? limit_t'({root_count_q, 2'b00})
                                                              : limit_t'({root_count_q, 3'b000}))
                        + limit_t'(63)) & ~limit_t'(63);
  assign ring_low = limit_t'({ring_base_i[AddrWidth-1:5], 5'd0});
  assign ring_high   = (limit_t'(ring_base_i) + (limit_t'(16) << ring_log2_i) + limit_t'(31))
                       & ~limit_t'(31);
  assign window_low = limit_t'({window_base_i[AddrWidth-1:6], 6'd0});
  assign window_high = (window_limit_i + limit_t'(63)) & ~limit_t'(63);
  assign req_end = limit_t'(rd_req.addr) + (rd_req.line ? limit_t'(64) : limit_t'(32));

  always_comb begin
    if (rst_ni && past_valid) begin
      if (rd_req_valid && !job_abort && !load_i) begin
        assert (active_q);
        if (rd_req.rng == RngRoot) begin
          assert (rd_req.line && limit_t'(rd_req.addr) >= root_low && req_end <= root_high);
        end else if (rd_req.rng == RngSatbRing) begin
          assert (!rd_req.line && limit_t'(rd_req.addr) >= ring_low && req_end <= ring_high);
        end else begin
          assert (rd_req.rng == RngSatbBuf);
          assert (rd_req.line && limit_t'(rd_req.addr) >= window_low && req_end <= window_high);
        end
      end

      // reachability, checked in cover mode
`ifdef ORDER
      cover (idle && active_q && root_count_q == 16'(MaxRoots) && !job_abort);
`else
      cover (rd_req_valid && rd_req.rng == RngSatbBuf && !job_abort);
`endif

`ifdef ORDER
      // the root references leave first, each once and in order
      if (active_q && !job_abort && ref_valid && emitted_q < root_count_q) begin
        assert (ref_value == expect_ref);
      end

      // idle only once every root reference has left
      if (active_q && !job_abort && !load_i && idle) begin
        assert (emitted_q >= root_count_q);
      end
`endif
    end
  end

endmodule
