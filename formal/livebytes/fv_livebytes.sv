// ============================================================================
// fv_livebytes.sv : live-byte accumulator proof harness
// ============================================================================

module fv_livebytes
  import sbg_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                watch_slot_i,
    input logic [NumSlots-1:0] flush_i,
    input logic                abort_i,
    input logic                split_i,
    input logic                alloc_valid_i,
    input logic                alloc_slot_i,
    input logic [         1:0] alloc_region_i,
    input logic                add_valid_i,
    input logic                add_slot_i,
    input logic [         1:0] add_region_i,
    input logic [        35:0] add_bytes_i,
    input logic                add_watch_i,
    input logic                add_ok_i,
    input logic                rd_req_ready_i,
    input logic                wr_req_ready_i,
    input logic                rsp_start_i,
    input logic                rsp_slot_i,
    input logic                rsp_pick_i
);

  // --------------------------------------------------------------------------
  // Small configuration
  // --------------------------------------------------------------------------

  localparam int unsigned Regions = 4;
  localparam int unsigned Entries = 2;

  localparam sbg_cfg_t FvCfg = '{
      NumInstances: 4,
      NumSlots: NumSlots,
      ReadTags: 32,
      MaxWrites: 8,
      ScanIngestTagCap: 22,
      RingDepth: 6,
      EgressDepth: 4,
      BitmapSets: 32,
      BitmapWays: 4,
      Mshrs: 8,
      PoolEntries: 32,
      LiveEntries: Entries,
      StackEntries: 512,
      StackHighMark: 496,
      StackLowMark: 16,
      StackSplitHighMark: 240,
      LiveSplitShare: Entries / 2,
      DescEntries: 64,
      ScanLines: 16,
      ScanHeaderReads: 13,
      ScanFillReads: 4,
      ScanSlotReads: 8,
      ChunkSlots: 256,
      WorkWidth: 36
  };

  // Regions differ only in their word of the beat, so one checked region
  // stands for all of them. Each slot has its own table, one beat each.
  localparam logic [1:0] Checked = 2'd1;
  localparam addr_t Base0 = 48'h0000_0000_0000;
  localparam addr_t Base1 = 48'h0000_0040_0040;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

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

  // The watched slot runs to its flush. The other slot may abort at any
  // time, and its abort then stays up.
  logic                       watch;
  logic                       other;
  logic                       aborted_q;
  logic        [NumSlots-1:0] job_abort;
  job_ctx_t    [NumSlots-1:0] ctx;
  logic        [        35:0] add_bytes;
  logic                       watched;
  logic                       watch_now;
  logic        [NumSlots-1:0] flush_done;
  logic                       alloc_ready;
  logic                       add_ready;
  logic                       rd_req_valid;
  mem_rd_req_t                rd_req;
  logic                       rd_rsp_valid;
  mem_rd_rsp_t                rd_rsp;
  logic                       rd_room;
  addr_t                      rd_fault_addr;
  logic                       wr_req_valid;
  mem_wr_req_t                wr_req;
  logic        [NumSlots-1:0] wb_idle;
  logic                       stat_valid;
  slot_t                      stat_slot;
  logic        [        35:0] stat_bytes;
  work_delta_t [NumSlots-1:0] work_dec;

  assign watch = watch_slot_i;
  assign other = !watch_slot_i;

  always_comb begin
    ctx              = '0;
    ctx[0].live_base = Base0;
    ctx[1].live_base = Base1;
    job_abort        = '0;
    job_abort[other] = aborted_q || abort_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= 1'b0;
    end else if (abort_i) begin
      aborted_q <= 1'b1;
    end
  end

  sbg_livebytes #(
      .Cfg     (FvCfg),
      .rd_req_t(mem_rd_req_t),
      .rd_rsp_t(mem_rd_rsp_t),
      .wr_req_t(mem_wr_req_t)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctx_i          (ctx),
      .job_load_i     ('0),
      .job_abort_i    (job_abort),
      .flush_i        (flush_i),
      .flush_done_o   (flush_done),
      .split_i        (split_i),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_slot_i   (alloc_slot_i),
      .alloc_region_i (region_t'(alloc_region_i)),
      .alloc_ready_o  (alloc_ready),
      .add_valid_i    (add_valid_i),
      .add_slot_i     (add_slot_i),
      .add_region_i   (region_t'(add_region_i)),
      .add_bytes_i    (add_bytes),
      .add_ok_i       (add_ok_i),
      .add_ready_o    (add_ready),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_o       (rd_req),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_rsp_valid_i (rd_rsp_valid),
      .rd_rsp_i       (rd_rsp),
      .rd_room_o      (rd_room),
      .rd_fault_addr_o(rd_fault_addr),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_o       (wr_req),
      .wr_req_ready_i (wr_req_ready_i),
      .wb_idle_o      (wb_idle),
      .stat_valid_o   (stat_valid),
      .stat_slot_o    (stat_slot),
      .stat_bytes_o   (stat_bytes),
      .work_dec_o     (work_dec)
  );

  // --------------------------------------------------------------------------
  // Scanner environment
  // --------------------------------------------------------------------------

  // One add of the watched slot, chosen freely, carries a free byte count
  // and every other add carries zero, so the watched table must end at its
  // start value plus that one count, saturated.
  assign watch_now = add_watch_i && !watched && (add_slot_i == watch);
  assign add_bytes = watch_now ? add_bytes_i : '0;

  logic [         3:0] pins       [NumSlots][Regions];
  logic [NumSlots-1:0] flushed;
  logic                alloc_fire;
  logic                add_fire;

  assign alloc_fire = alloc_valid_i && alloc_ready;
  assign add_fire   = add_valid_i && add_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed <= '0;
      for (int s = 0; s < NumSlots; s++) begin
        for (int r = 0; r < Regions; r++) begin
          pins[s][r] <= '0;
        end
      end
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        for (int r = 0; r < Regions; r++) begin
          pins[s][r] <= pins[s][r]
                        + 4'(alloc_fire && alloc_slot_i == 1'(s) && alloc_region_i == 2'(r))
                        - 4'(add_fire && add_slot_i == 1'(s) && add_region_i == 2'(r));
        end
      end
      flushed <= flushed | flush_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched <= 1'b0;
    end else if (add_fire && watch_now) begin
      watched <= 1'b1;
    end
  end

  logic        alloc_hold_q;
  logic        alloc_slot_q;
  logic [ 1:0] alloc_region_q;
  logic        add_hold_q;
  logic        add_slot_q;
  logic [ 1:0] add_region_q;
  logic        add_watch_q;
  logic        add_ok_q;
  logic [35:0] add_bytes_q;
  logic        watch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_hold_q <= 1'b0;
      add_hold_q   <= 1'b0;
    end else begin
      alloc_hold_q   <= alloc_valid_i && !alloc_ready;
      alloc_slot_q   <= alloc_slot_i;
      alloc_region_q <= alloc_region_i;
      add_hold_q     <= add_valid_i && !add_ready;
      add_slot_q     <= add_slot_i;
      add_region_q   <= add_region_i;
      add_watch_q    <= add_watch_i;
      add_ok_q       <= add_ok_i;
      add_bytes_q    <= add_bytes_i;
    end
  end

  always_ff @(posedge clk_i) begin
    watch_q <= watch_slot_i;
  end

  always_comb begin
    if (past_valid && rst_ni) begin
      assume (watch_slot_i == watch_q);
      // an object size is a whole number of granules
      assume (add_bytes_i[3:0] == '0);
      // an add names a region of its slot with an allocation not yet added
      assume (!add_valid_i || pins[add_slot_i][add_region_i] != '0);
      assume (pins[alloc_slot_i][alloc_region_i] != '1);
      // valid holds with its payload until taken
      if (alloc_hold_q)
        assume (alloc_valid_i && alloc_slot_i == alloc_slot_q && alloc_region_i == alloc_region_q);
      if (add_hold_q)
        assume (add_valid_i && add_slot_i == add_slot_q && add_region_i == add_region_q);
      if (add_hold_q)
        assume (add_watch_i == add_watch_q && add_bytes_i == add_bytes_q && add_ok_i == add_ok_q);
      // the watched slot never aborts, and the other slot sends nothing new
      // once its abort is up
      if (aborted_q) begin
        if (!alloc_hold_q) assume (!alloc_valid_i || alloc_slot_i == watch);
        if (!add_hold_q) assume (!add_valid_i || add_slot_i == watch);
      end
      // a slot flushes once every object of it has been added, and sends
      // nothing after it
      for (int s = 0; s < NumSlots; s++) begin
        if (flush_i[s]) begin
          assume (!flushed[s]);
          assume (!(s == other && (aborted_q || abort_i)));
          for (int r = 0; r < Regions; r++) assume (pins[s][r] == '0);
        end
        if (flush_i[s] || flushed[s]) begin
          assume (!alloc_valid_i || alloc_slot_i != 1'(s));
          assume (!add_valid_i || add_slot_i != 1'(s));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Region tables
  // --------------------------------------------------------------------------

  // Only the checked region's word of each table is kept, and the other
  // words of the beat read as zero. Each starts with a free value, and a read
  // takes its data when it is accepted, so a read that overtakes a queued
  // write-back sees old data. Reads are held per slot and entry, as an
  // aborted slot's read may still be out when the other slot reuses its
  // entry.
  logic [31:0] table_word  [NumSlots];
  logic        out_valid   [NumSlots] [Entries];
  logic [31:0] out_word    [NumSlots] [Entries];
  logic        rsp_valid_q;
  logic        rsp_slot_q;
  logic        rsp_id_q;
  logic [31:0] rsp_word_q;

  always_ff @(posedge clk_i) begin
    if (rst_ni && wr_req_valid && wr_req_ready_i && wr_req.strb[4*Checked+:4] == 4'hF) begin
      table_word[wr_req.slot] <= wr_req.data[32*Checked+:32];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSlots; s++) begin
        for (int i = 0; i < Entries; i++) begin
          out_valid[s][i] <= 1'b0;
        end
      end
      rsp_valid_q <= 1'b0;
      rsp_slot_q  <= 1'b0;
      rsp_id_q    <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready_i) begin
        out_valid[rd_req.slot][rd_req.id[0]] <= 1'b1;
        out_word[rd_req.slot][rd_req.id[0]]  <= table_word[rd_req.slot];
      end
      rsp_valid_q <= 1'b0;
      if (rsp_start_i && out_valid[rsp_slot_i][rsp_pick_i] && !rsp_valid_q) begin
        rsp_valid_q                       <= 1'b1;
        rsp_slot_q                        <= rsp_slot_i;
        rsp_id_q                          <= rsp_pick_i;
        rsp_word_q                        <= out_word[rsp_slot_i][rsp_pick_i];
        out_valid[rsp_slot_i][rsp_pick_i] <= 1'b0;
      end
    end
  end

  always_comb begin
    rd_rsp                      = '0;
    rd_rsp.slot                 = rsp_slot_q;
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
  logic        written_back;
  logic [ 7:0] adds;
  logic [ 7:0] decs;

  assign expected_sum = 37'(expected) + 37'(add_bytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected     <= table_word[watch_slot_i];
      adds         <= '0;
      decs         <= '0;
      written_back <= 1'b0;
    end else begin
      if (wr_req_valid && wr_req_ready_i && wr_req.slot == watch) begin
        written_back <= 1'b1;
      end
      if (add_fire && add_ok_i && add_slot_i == watch && add_region_i == Checked) begin
        expected <= (expected_sum[36:32] != '0) ? '1 : expected_sum[31:0];
      end
      adds <= adds + 8'(add_fire && add_slot_i == watch);
      decs <= decs + 8'(work_dec[watch]);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic [ Entries-1:0] victim_busy;
  logic [NumSlots-1:0] wb_in_pipe;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      victim_busy[i] = u_dut.valid_q[i] &&
                       (u_dut.pins_q[i] != '0 || u_dut.need_read_q[i] || u_dut.reading_q[i] ||
                        u_dut.write_pending_q[i]);
    end
    for (int s = 0; s < NumSlots; s++) begin
      wb_in_pipe[s] = (u_dut.a_valid_q && u_dut.a_write_q && u_dut.a_slot_q == 1'(s))
                   || (u_dut.b_valid_q && u_dut.b_write_q && u_dut.b_slot_q == 1'(s));
    end
    if (past_valid && rst_ni) begin
`ifdef CHECK_TABLE
      // no add lost: the watched table holds the counted add, saturated
      if (flush_done[watch]) assert (table_word[watch] == expected);

      // every write goes to the table of its own slot
      if (wr_req_valid) assert (wr_req.addr == (wr_req.slot ? Base1 : Base0));
      if (rd_req_valid) assert (rd_req.addr == (rd_req.slot ? Base1 : Base0));
`endif

`ifdef CHECK_REACH
      // the bound reaches a flush that writes back the watched add
      cover (flush_done[watch] && watched && written_back);
`endif

`ifdef CHECK_WORK
      // every add of the watched slot retires once, and never before it is
      // taken
      if (flush_done[watch]) assert (32'(decs) + 32'(u_dut.backlog_q[watch]) == 32'(adds));
      assert (32'(decs) <= 32'(adds));
`endif

`ifdef CHECK_EVICT
      // never evict a pinned entry, one whose read is needed or outstanding,
      // or one with its count write still pending
      if (u_dut.alloc_miss_fire) assert (!victim_busy[u_dut.victim_id]);

      // while split, a slot at its share replaces its own entry, and one below
      // it takes a free entry or one of a slot above its share
      if (u_dut.alloc_miss_fire && u_dut.alloc_split) begin
        if (u_dut.owned_q[u_dut.alloc_slot] >= 1) begin
          assert (u_dut.valid_q[u_dut.victim_id]);
          assert (u_dut.slot_q[u_dut.victim_id] == u_dut.alloc_slot);
        end else if (u_dut.valid_q[u_dut.victim_id]) begin
          assert (u_dut.owned_q[u_dut.slot_q[u_dut.victim_id]] > 1);
        end
      end

      // a flush takes only an idle entry of a flushing slot
      if (u_dut.flush_take) begin
        assert (u_dut.flushing_q[u_dut.slot_q[u_dut.flush_id]]);
        assert (!victim_busy[u_dut.flush_id]);
        assert (!u_dut.alloc_miss_fire);
      end

      // no read of a region with its write-back still queued here
      assert (!(u_dut.read_pick && u_dut.writes_pending));

      // a write-back reads its count through the update port only when that
      // port is free, and at most one write-back is in the request pipeline
      if (u_dut.wb_in_valid) begin
        assert (!u_dut.rsp_fire && !u_dut.lookup_add);
        assert (!u_dut.writes_pending);
      end

      // a slot's write-back keeps its idle flag low until it is handed over,
      // and its flush is done only once none is left
      for (int s = 0; s < NumSlots; s++) begin
        if (wb_in_pipe[s] && !job_abort[s]) assert (!wb_idle[s]);
        if (flush_done[s]) assert (!wb_in_pipe[s] && (u_dut.own[s] == '0));
      end

      // an aborted slot holds no entry and sends no request
      if (aborted_q) begin
        assert (u_dut.own[other] == '0);
        assert (!(rd_req_valid && rd_req.slot == other));
        assert (!(wr_req_valid && wr_req.slot == other));
      end
`endif
    end
  end

endmodule
