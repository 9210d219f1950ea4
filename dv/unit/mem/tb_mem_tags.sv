// ============================================================================
// tb_mem_tags.sv : memory request unit with every read tag taken
// ============================================================================

module tb_mem_tags;
  import sbg_pkg::*;

  localparam sbg_cfg_t Cfg = SbgDefaultCfg;
  localparam int unsigned Watchdog = 20000;
  localparam int unsigned HoldCycles = 200;
  localparam addr_t RangeBase = 48'h0000_4000_0000;
  localparam int unsigned RangeShift = 20;

  // Reads each client asks for. The scanner and ingest ask for one more
  // than their cap, and the mark-bit client's last read is asked for only
  // once the pool is full, so both wait while it stays full.
  localparam int unsigned Reads[NumRdClients] = '{2, 11, 12, 5, 2, 2};
  localparam mem_range_e Range[NumRdClients] = '{
      RngJobRing,
      RngRoot,
      RngHeap,
      RngBitmap,
      RngSpill,
      RngLive
  };
  localparam int unsigned MaxReads = 12;
  localparam int unsigned TotalReads = 34;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  mem_range_t  [NumSlots-1:0][NumRanges-1:0] ranges;
  logic        [  NumRdClients-1:0]           rd_req_valid;
  mem_rd_req_t [  NumRdClients-1:0]           rd_req;
  logic        [  NumRdClients-1:0]           rd_req_ready;
  logic        [  NumRdClients-1:0]           rd_rsp_valid;
  mem_rd_rsp_t                                rd_rsp;
  logic        [  NumWrClients-1:0]           wr_req_ready;
  logic        [      NumSlots-1:0]           rd_idle_slot;
  logic        [      NumSlots-1:0]           wr_idle_slot;
  logic                                       fault_valid;
  mem_fault_t                                 fault;

  logic                                       arvalid;
  logic                                       arready;
  logic        [        AxiIdWidth-1:0]       arid;
  addr_t                                      araddr;
  logic        [                   7:0]       arlen;
  logic                                       rvalid;
  logic                                       rready;
  logic        [        AxiIdWidth-1:0]       rid;
  logic        [         DataWidth-1:0]       rdata;
  logic                                       rlast;

  sbg_mem #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ranges_i       (ranges),
      .job_load_i     ('0),
      .job_abort_i    ('0),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_i       (rd_req),
      .rd_req_ready_o (rd_req_ready),
      .rd_rsp_valid_o (rd_rsp_valid),
      .rd_rsp_o       (rd_rsp),
      .rd_room_i      ('1),
      .rd_fault_addr_i('0),
      .wr_req_valid_i ('0),
      .wr_req_i       ('0),
      .wr_req_ready_o (wr_req_ready),
      .rd_idle_o      (rd_idle_slot),
      .wr_idle_o      (wr_idle_slot),
      .fault_valid_o  (fault_valid),
      .fault_o        (fault),
      .m_axi_awvalid_o(),
      .m_axi_awready_i(1'b1),
      .m_axi_awid_o   (),
      .m_axi_awaddr_o (),
      .m_axi_awlen_o  (),
      .m_axi_awsize_o (),
      .m_axi_awburst_o(),
      .m_axi_awcache_o(),
      .m_axi_awprot_o (),
      .m_axi_wvalid_o (),
      .m_axi_wready_i (1'b1),
      .m_axi_wdata_o  (),
      .m_axi_wstrb_o  (),
      .m_axi_wlast_o  (),
      .m_axi_bvalid_i (1'b0),
      .m_axi_bready_o (),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  ('0),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (),
      .m_axi_arburst_o(),
      .m_axi_arcache_o(),
      .m_axi_arprot_o (),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (2'b00),
      .m_axi_rlast_i  (rlast),
      .m_axi_ruser_i  (1'b0)
  );

  // ==========================================================================
  // Cover points of the instance, on the memory unit alone
  // ==========================================================================

  sbg_cover_inst #(
      .Cfg(Cfg)
  ) u_cover (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .job_state_i         ('0),
      .job_status_i        (StatusOk),
      .host_abort_i        (1'b0),
      .abort_enter_i       (1'b0),
      .job_load_i          (1'b0),
      .ref_go_i            (1'b0),
      .rd_rsp_valid_i      (rd_rsp_valid),
      .rd_rsp_err_i        (rd_rsp.err),
      .rd_rsp_poison_i     (rd_rsp.poison),
      .fault_valid_i       (fault_valid),
      .fault_i             (fault),
      .ranges_i            (ranges[0]),
      .tags_in_use_i       (u_dut.u_rd.in_use_q),
      .scan_ingest_count_i (32'(u_dut.u_rd.scan_ingest_count_q)),
      .mshr_free_zero_i    (1'b0),
      .pool_free_zero_i    (1'b0),
      .stage2_valid_i      (1'b0),
      .stage2_locked_i     ('0),
      .victim_i            (1'b0),
      .set_dirty_i         ('0),
      .victim_way_i        ('0),
      .hit_in_flight_i     (1'b0),
      .spill_i             (1'b0),
      .fill_i              (1'b0),
      .overflow_i          (1'b0),
      .credit_zero_i       (1'b0),
      .credit_short_i      (1'b0),
      .pass_waiting_i      (1'b0),
      .pass_send_i         (1'b0),
      .own_waiting_i       (1'b0),
      .ring_local_valid_i  (1'b0),
      .filter_local_valid_i(1'b0),
      .desc_fill_request_i (1'b0),
      .desc_fill_pending_i (1'b0),
      .live_alloc_miss_i   (1'b0),
      .live_victim_found_i (1'b0),
      .live_evict_dirty_i  (1'b0),
      .live_add_in_flight_i(1'b0),
      .satb_cfg_i          ('0),
      .satb_cons_i         ('0)
  );

  // ==========================================================================
  // Read clients
  // ==========================================================================

  // Each client asks for its reads in turn, a line each, with ids from 0.
  // Scanner ids carry the slot-read kind, which has a class of its own.
  int unsigned issued   [NumRdClients];
  int unsigned answered [NumRdClients][MaxReads];
  int unsigned errors;
  int unsigned ar_count;
  bit          late_read;
  longint unsigned cycle;

  function automatic client_id_t read_id(int c, int unsigned k);
    client_id_t id;
    id = client_id_t'(k);
    if (c == RdScan) id[ScanKindLsb+:2] = ScanReadSlot;
    return id;
  endfunction

  function automatic addr_t read_addr(int c, int unsigned k);
    return RangeBase + (addr_t'(Range[c]) << RangeShift) + addr_t'(64 * k);
  endfunction

  always_comb begin
    for (int c = 0; c < NumRdClients; c++) begin
      rd_req_valid[c] = rst_n && (issued[c] < Reads[c]) &&
          !((c == RdMark) && (issued[c] == Reads[c] - 1) && !late_read);
      rd_req[c]       = '{slot: 1'b0, rng: Range[c], addr: read_addr(c, issued[c]), line: 1'b1,
                          id: read_id(c, issued[c])};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumRdClients; c++) issued[c] <= 0;
    end else begin
      for (int c = 0; c < NumRdClients; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) issued[c] <= issued[c] + 1;
      end
    end
  end

  // every line comes back once, both beats, to the client that asked
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumRdClients; c++) begin
        for (int k = 0; k < MaxReads; k++) answered[c][k] <= 0;
      end
    end else begin
      for (int c = 0; c < NumRdClients; c++) begin
        if (rd_rsp_valid[c]) begin
          int unsigned k;
          k = int'(rd_rsp.id[ScanKindLsb-1:0]);
          if ((k >= Reads[c]) || rd_rsp.err || rd_rsp.poison || (rd_rsp.slot != 1'b0) ||
              (rd_rsp.data != beat_data(read_addr(c, k) + (rd_rsp.beat ? 32 : 0)))) begin
            $error("client %0d: bad beat %0d of id %0h", c, rd_rsp.beat, rd_rsp.id);
            errors++;
          end else if (rd_rsp.last) begin
            answered[c][k] <= answered[c][k] + 1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Memory: takes every read, answers only when released
  // ==========================================================================

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    addr_t                 addr;
    logic [7:0]            len;
  } read_t;

  read_t held[$];
  read_t current;
  logic  busy;
  logic [7:0] beat_q;
  bit    release_reads;

  function automatic logic [DataWidth-1:0] beat_data(addr_t addr);
    return {8{addr[31:0] ^ 32'h5A5A_0000}};
  endfunction

  assign arready = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy   <= 1'b0;
      beat_q <= '0;
      rvalid <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        held.push_back('{id: arid, addr: araddr, len: arlen});
      end
      if (rvalid && rready) begin
        if (rlast) begin
          rvalid <= 1'b0;
          busy   <= 1'b0;
        end else begin
          beat_q <= beat_q + 8'd1;
          rdata  <= beat_data(current.addr + addr_t'(32 * (int'(beat_q) + 1)));
          rlast  <= (beat_q + 8'd1) == current.len;
        end
      end else if (!busy && release_reads && (held.size() != 0)) begin
        int pick;
        pick = $urandom_range(0, held.size() - 1);
        current <= held[pick];
        rid     <= held[pick].id;
        rdata   <= beat_data(held[pick].addr);
        rlast   <= held[pick].len == 8'd0;
        rvalid  <= 1'b1;
        beat_q  <= '0;
        busy    <= 1'b1;
        held.delete(pick);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_count <= 0;
    end else if (arvalid && arready) begin
      ar_count <= ar_count + 1;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired");
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  function automatic int unsigned tags_in_use();
    return $countones(u_dut.u_rd.in_use_q);
  endfunction

  initial begin
    errors = 0;
    cycle = 0;
    release_reads = 1'b0;
    late_read = 1'b0;
    ranges = '0;
    for (int s = 0; s < NumSlots; s++) begin
      for (int r = 0; r < NumRanges; r++) begin
        ranges[s][r].base  = RangeBase + (addr_t'(r) << RangeShift);
        ranges[s][r].limit = {1'b0, RangeBase + (addr_t'(r + 1) << RangeShift)};
      end
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // fill the pool, then hold it full
    while ((tags_in_use() != Cfg.ReadTags) && (cycle < 2000)) @(posedge clk);
    if (tags_in_use() != Cfg.ReadTags) begin
      $error("pool reached %0d of %0d tags", tags_in_use(), Cfg.ReadTags);
      errors++;
    end
    late_read = 1'b1;
    repeat (HoldCycles) @(posedge clk);
    if (ar_count != Cfg.ReadTags) begin
      $error("%0d reads sent with %0d tags", ar_count, Cfg.ReadTags);
      errors++;
    end
    if ((u_dut.u_rd.scan_ingest_count_q != Cfg.ScanIngestTagCap) ||
        (issued[RdScan] + issued[RdIngest] != Cfg.ScanIngestTagCap)) begin
      $error("scanner and ingest hold %0d tags and sent %0d reads, cap %0d",
             u_dut.u_rd.scan_ingest_count_q, issued[RdScan] + issued[RdIngest],
             Cfg.ScanIngestTagCap);
      errors++;
    end
    if (issued[RdMark] != Reads[RdMark] - 1) begin
      $error("the mark-bit read asked for with the pool full was taken");
      errors++;
    end
    $display("pool full: %0d tags, %0d reads sent, scanner and ingest %0d", tags_in_use(),
             ar_count, u_dut.u_rd.scan_ingest_count_q);

    // answer everything, the waiting reads included
    release_reads = 1'b1;
    while (((ar_count != TotalReads) || (held.size() != 0) || busy || (tags_in_use() != 0)) &&
           (cycle < Watchdog - 100))
      @(posedge clk);
    repeat (20) @(posedge clk);
    for (int c = 0; c < NumRdClients; c++) begin
      for (int k = 0; k < Reads[c]; k++) begin
        if (answered[c][k] != 1) begin
          $error("client %0d read %0d answered %0d times", c, k, answered[c][k]);
          errors++;
        end
      end
    end
    if (tags_in_use() != 0 || !rd_idle_slot[0]) begin
      $error("%0d tags left in use after every answer", tags_in_use());
      errors++;
    end
    $display("%0d reads answered in %0d cycles", ar_count, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
