// ============================================================================
// fv_livebytes.sv : live-byte accumulator proof harness
// ============================================================================

module fv_livebytes
  import sbg_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        flush_i,
    input logic        alloc_valid_i,
    input logic [ 1:0] alloc_region_i,
    input logic        add_valid_i,
    input logic [ 1:0] add_region_i,
    input logic [35:0] add_bytes_i,
    input logic        add_watch_i,
    input logic        add_ok_i,
    input logic        rd_req_ready_i,
    input logic        wr_req_ready_i,
    input logic        rsp_start_i,
    input logic        rsp_pick_i
);

  // --------------------------------------------------------------------------
  // Small configuration
  // --------------------------------------------------------------------------

  localparam int unsigned Regions = 4;
  localparam int unsigned Entries = 2;

  localparam sbg_cfg_t FvCfg = '{
      NumInstances: 4,
      ReadTags: 32,
      MaxWrites: 8,
      ScanIngestTagCap: 22,
      RingDepth: 8,
      EgressDepth: 16,
      BitmapSets: 32,
      BitmapWays: 4,
      Mshrs: 8,
      PoolEntries: 32,
      LiveEntries: Entries,
      StackEntries: 512,
      StackHighMark: 496,
      StackLowMark: 16,
      DescEntries: 64,
      ScanLines: 16,
      ScanHeaderReads: 13,
      ScanFillReads: 4,
      ScanSlotReads: 8,
      ChunkSlots: 256,
      WorkWidth: 36
  };

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  // Regions differ only in their word of the beat, so one checked region
  // stands for all of them.
  localparam logic [1:0] Checked = 2'd1;

  logic past_valid = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    if (!past_valid)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------

  job_ctx_t           ctx;
  logic        [35:0] add_bytes;
  logic               watched;
  logic               watch_now;
  logic               flush_done;
  logic               alloc_ready;
  logic               add_ready;
  logic               rd_req_valid;
  mem_rd_req_t        rd_req;
  logic               rd_rsp_valid;
  mem_rd_rsp_t        rd_rsp;
  logic               rd_room;
  logic               wr_req_valid;
  mem_wr_req_t        wr_req;
  logic               stat_valid;
  logic        [35:0] stat_bytes;
  work_delta_t        work_dec;

  always_comb begin
    ctx           = '0;
    ctx.live_base = '0;
  end

  sbg_livebytes #(
      .Cfg     (FvCfg),
      .rd_req_t(mem_rd_req_t),
      .rd_rsp_t(mem_rd_rsp_t),
      .wr_req_t(mem_wr_req_t)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctx_i         (ctx),
      .job_load_i    (1'b0),
      .job_abort_i   (1'b0),
      .flush_i       (flush_i),
      .flush_done_o  (flush_done),
      .alloc_valid_i (alloc_valid_i),
      .alloc_region_i(region_t'(alloc_region_i)),
      .alloc_ready_o (alloc_ready),
      .add_valid_i   (add_valid_i),
      .add_region_i  (region_t'(add_region_i)),
      .add_bytes_i   (add_bytes),
      .add_ok_i      (add_ok_i),
      .add_ready_o   (add_ready),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_o      (rd_req),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_rsp_valid_i(rd_rsp_valid),
      .rd_rsp_i      (rd_rsp),
      .rd_room_o     (rd_room),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_o      (wr_req),
      .wr_req_ready_i(wr_req_ready_i),
      .stat_valid_o  (stat_valid),
      .stat_bytes_o  (stat_bytes),
      .work_dec_o    (work_dec)
  );

  // --------------------------------------------------------------------------
  // Scanner environment
  // --------------------------------------------------------------------------

  // One add, chosen freely, carries a free byte count and every other add
  // carries zero, so the table must end at the start value plus that one
  // count, saturated. Sums of several adds in other orders are left to
  // simulation.
  assign watch_now = add_watch_i && !watched;
  assign add_bytes = watch_now ? add_bytes_i : '0;

  logic [3:0] pins       [Regions];
  logic       flushed;
  logic       alloc_fire;
  logic       add_fire;

  assign alloc_fire = alloc_valid_i && alloc_ready;
  assign add_fire   = add_valid_i && add_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed <= 1'b0;
      for (int r = 0; r < Regions; r++) begin
        pins[r] <= '0;
      end
    end else begin
      for (int r = 0; r < Regions; r++) begin
        pins[r] <= pins[r] + 4'(alloc_fire && alloc_region_i == 2'(r)) -
                   4'(add_fire && add_region_i == 2'(r));
      end
      if (flush_i) begin
        flushed <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched <= 1'b0;
    end else if (add_valid_i && add_ready && watch_now) begin
      watched <= 1'b1;
    end
  end

  logic        alloc_hold_q;
  logic [ 1:0] alloc_region_q;
  logic        add_hold_q;
  logic [ 1:0] add_region_q;
  logic        add_watch_q;
  logic [35:0] add_bytes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_hold_q <= 1'b0;
      add_hold_q   <= 1'b0;
    end else begin
      alloc_hold_q   <= alloc_valid_i && !alloc_ready;
      alloc_region_q <= alloc_region_i;
      add_hold_q     <= add_valid_i && !add_ready;
      add_region_q   <= add_region_i;
      add_watch_q    <= add_watch_i;
      add_bytes_q    <= add_bytes_i;
    end
  end

  always_comb begin
    if (past_valid && rst_ni) begin
      // an object size is a whole number of granules
      assume (add_bytes_i[3:0] == '0);
      // an add names a region with an allocation not yet added
      assume (!add_valid_i || pins[add_region_i] != '0);
      assume (pins[alloc_region_i] != '1);
      // valid holds with its payload until taken
      if (alloc_hold_q) assume (alloc_valid_i && alloc_region_i == alloc_region_q);
      if (add_hold_q) assume (add_valid_i && add_region_i == add_region_q);
      if (add_hold_q) assume (add_watch_i == add_watch_q && add_bytes_i == add_bytes_q);
      // flush once every object has been added, and nothing after it
      if (flush_i) begin
        assume (!flushed);
        for (int r = 0; r < Regions; r++) assume (pins[r] == '0);
      end
      if (flush_i || flushed) assume (!alloc_valid_i && !add_valid_i);
    end
  end

  // --------------------------------------------------------------------------
  // Region table
  // --------------------------------------------------------------------------

  // Only the checked region's word is kept, and the other words of the beat
  // read as zero. It starts with a free value, and a read takes its data when
  // it is accepted, so a read that overtakes a queued write-back sees old data.
  logic [31:0] table_word;
  logic        out_valid   [Entries];
  logic [31:0] out_word    [Entries];
  logic        rsp_valid_q;
  logic        rsp_id_q;
  logic [31:0] rsp_word_q;

  always_ff @(posedge clk_i) begin
    if (rst_ni && wr_req_valid && wr_req_ready_i && wr_req.strb[4*Checked+:4] == 4'hF) begin
      table_word <= wr_req.data[32*Checked+:32];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Entries; i++) begin
        out_valid[i] <= 1'b0;
      end
      rsp_valid_q <= 1'b0;
      rsp_id_q    <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready_i) begin
        out_valid[rd_req.id[0]] <= 1'b1;
        out_word[rd_req.id[0]]  <= table_word;
      end
      rsp_valid_q <= 1'b0;
      if (rsp_start_i && out_valid[rsp_pick_i] && !rsp_valid_q) begin
        rsp_valid_q           <= 1'b1;
        rsp_id_q              <= rsp_pick_i;
        rsp_word_q            <= out_word[rsp_pick_i];
        out_valid[rsp_pick_i] <= 1'b0;
      end
    end
  end

  always_comb begin
    rd_rsp                      = '0;
    rd_rsp.id                   = client_id_t'(rsp_id_q);
    rd_rsp.last                 = 1'b1;
    rd_rsp.data[32*Checked+:32] = rsp_word_q;
    rd_rsp_valid                = rsp_valid_q;
  end

  // --------------------------------------------------------------------------
  // Expected count and work
  // --------------------------------------------------------------------------

  logic [31:0] expected;
  logic [36:0] expected_sum;
  logic [ 7:0] ok_adds;
  logic [ 7:0] decs;

  assign expected_sum = 37'(expected) + 37'(add_bytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected <= table_word;
      ok_adds  <= '0;
      decs     <= '0;
    end else begin
      if (add_fire && add_ok_i && add_region_i == Checked) begin
        expected <= (expected_sum[36:32] != '0) ? '1 : expected_sum[31:0];
      end
      ok_adds <= ok_adds + 8'(add_fire);
      decs    <= decs + 8'(work_dec);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic [Entries-1:0] victim_busy;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      victim_busy[i] = u_dut.valid_q[i] &&
                       (u_dut.pins_q[i] != '0 || u_dut.need_read_q[i] || u_dut.reading_q[i] ||
                        u_dut.write_pending_q[i]);
    end
    if (past_valid && rst_ni) begin
`ifdef CHECK_TABLE
      // no add lost: the table holds the counted add, saturated
      if (flush_done) assert (table_word == expected);
`endif

`ifdef CHECK_WORK
      // every add retires once, and never before it is taken
      if (flush_done) assert (32'(decs) + 32'(u_dut.backlog_q) == 32'(ok_adds));
      assert (32'(decs) <= 32'(ok_adds));
`endif

`ifdef CHECK_EVICT
      // never evict a pinned entry, one whose read is needed or outstanding,
      // or one with its count write still pending
      if (u_dut.alloc_miss_fire) assert (!victim_busy[u_dut.victim_id]);

      // no read of a region with its write-back still queued here
      assert (!(u_dut.read_pick && u_dut.writes_pending));

      // a write-back reads its count through the update port only when that
      // port is free, and at most one write-back is in the request pipeline
      if (u_dut.wb_in_valid) begin
        assert (!u_dut.rsp_fire && !u_dut.lookup_add);
        assert (!u_dut.writes_pending);
      end
`endif
    end
  end

endmodule
