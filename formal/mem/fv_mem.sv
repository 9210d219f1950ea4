// ============================================================================
// fv_mem.sv : formal harness of the memory request unit
// ============================================================================

module fv_mem
  import sbg_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic        [      NumSlots-1:0] job_load_i,
    input logic        [      NumSlots-1:0] job_abort_i,
    input logic        [  NumRdClients-1:0] rd_req_valid_in,
    input mem_rd_req_t [  NumRdClients-1:0] rd_req_in,
    input logic        [NumRoomClasses-1:0] rd_room_in,
    input addr_t       [  NumRdClients-1:0] rd_fault_addr_i,
    input logic        [NumRoomClasses-1:0] consume_i,
    input logic        [NumRoomClasses-1:0] one_line_i,
    input logic        [  NumWrClients-1:0] wr_req_valid_in,
    input mem_wr_req_t [  NumWrClients-1:0] wr_req_in,
    input logic                             m_axi_awready_i,
    input logic                             m_axi_wready_i,
    input logic                             m_axi_bvalid_i,
    input logic        [    AxiIdWidth-1:0] m_axi_bid_i,
    input logic        [               1:0] m_axi_bresp_i,
    input logic                             m_axi_arready_i,
    input logic                             m_axi_rvalid_i,
    input logic        [    AxiIdWidth-1:0] m_axi_rid_i,
    input logic        [     DataWidth-1:0] m_axi_rdata_i,
    input logic        [               1:0] m_axi_rresp_i,
    input logic                             m_axi_rlast_i,
    input logic                             m_axi_ruser_i,
    input addr_t                            sym_addr_in,
    input logic                             sym_line_i,
    input logic        [               2:0] sym_client_i,
    input client_id_t                       sym_id_in,
    input slot_t                            sym_slot_i
);

  // Four tags and two writes keep the state space small. The properties do
  // not depend on the sizes.
  localparam sbg_cfg_t FvCfg = '{
      NumInstances: 4,
      NumSlots: 2,
      ReadTags: 4,
      MaxWrites: 2,
      ScanIngestTagCap: 2,
      RingDepth: 8,
      EgressDepth: 16,
      BitmapSets: 32,
      BitmapWays: 4,
      Mshrs: 8,
      PoolEntries: 32,
      LiveEntries: 16,
      StackEntries: 512,
      StackHighMark: 496,
      StackLowMark: 16,
      StackSplitHighMark: 240,
      LiveSplitShare: 8,
      DescEntries: 64,
      ScanLines: 16,
      ScanHeaderReads: 13,
      ScanFillReads: 4,
      ScanSlotReads: 8,
      ChunkSlots: 256,
      WorkWidth: 36
  };

  localparam int unsigned SmallBits = 16;
  localparam int unsigned ReadDriven = 3;
  localparam logic [NumWrClients-1:0] WriteDriven = (NumWrClients'(1) << WrJob)
                                                   | (NumWrClients'(1) << WrMark)
                                                   | (NumWrClients'(1) << WrList);
  localparam int unsigned IdBits = 2;
  localparam int unsigned Tags = FvCfg.ReadTags;
  localparam int unsigned CountWidth = 5;

  typedef logic [CountWidth-1:0] count_t;

  mem_range_t  [NumSlots-1:0][NumRanges-1:0] ranges_i;
  mem_rd_req_t [  NumRdClients-1:0] rd_req_i;
  logic        [  NumRdClients-1:0] rd_req_valid_i;
  logic        [  NumWrClients-1:0] wr_req_valid_i;
  mem_wr_req_t [  NumWrClients-1:0] wr_req_i;
  addr_t                            sym_addr_i;
  client_id_t                       sym_id_i;
  logic        [  NumRdClients-1:0] rd_req_ready;
  logic        [NumRoomClasses-1:0] rd_room;
  logic        [  NumRdClients-1:0] rd_rsp_valid;
  mem_rd_rsp_t                      rd_rsp;
  logic        [  NumWrClients-1:0] wr_req_ready;
  logic        [      NumSlots-1:0] rd_idle;
  logic        [      NumSlots-1:0] wr_idle;
  logic                             fault_valid;
  mem_fault_t                       fault;

  logic                             awvalid;
  logic        [    AxiIdWidth-1:0] awid;
  addr_t                            awaddr;
  logic        [               7:0] awlen;
  logic                             wvalid;
  logic                             wlast;
  logic                             bready;
  logic                             arvalid;
  logic        [    AxiIdWidth-1:0] arid;
  addr_t                            araddr;
  logic        [               7:0] arlen;
  logic                             rready;

  sbg_mem #(
      .Cfg(FvCfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ranges_i       (ranges_i),
      .job_load_i     (job_load_i),
      .job_abort_i    (job_abort_i),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_i       (rd_req_i),
      .rd_req_ready_o (rd_req_ready),
      .rd_rsp_valid_o (rd_rsp_valid),
      .rd_rsp_o       (rd_rsp),
      .rd_room_i      (rd_room),
      .rd_fault_addr_i(rd_fault_addr_i),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_i       (wr_req_i),
      .wr_req_ready_o (wr_req_ready),
      .rd_idle_o      (rd_idle),
      .wr_idle_o      (wr_idle),
      .fault_valid_o  (fault_valid),
      .fault_o        (fault),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (),
      .m_axi_awburst_o(),
      .m_axi_awcache_o(),
      .m_axi_awprot_o (),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (),
      .m_axi_wstrb_o  (),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (),
      .m_axi_arburst_o(),
      .m_axi_arcache_o(),
      .m_axi_arprot_o (),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_ruser_i  (m_axi_ruser_i)
  );

  // ==========================================================================
  // Reset and constants
  // ==========================================================================

  logic past_valid = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    if (!past_valid) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  addr_t            sym_addr_q;
  logic             sym_line_q;
  logic       [2:0] sym_client_q;
  client_id_t       sym_id_q;
  slot_t            sym_slot_q;

  always_ff @(posedge clk_i) begin
    sym_addr_q   <= sym_addr_in;
    sym_line_q   <= sym_line_i;
    sym_client_q <= sym_client_i;
    sym_id_q     <= sym_id_in;
    sym_slot_q   <= sym_slot_i;
  end

  always_comb begin
    if (past_valid) begin
      assume (sym_addr_in == sym_addr_q);
      assume (sym_line_i == sym_line_q);
      assume (sym_client_i == sym_client_q);
      assume (sym_id_in == sym_id_q);
      assume (sym_slot_i == sym_slot_q);
    end
    assume (sym_client_i < 3'(ReadDriven));
  end

  // Ranges are constants here, so the solver compares against constants. The
  // range check is proven for any ranges by the guard proof. Each range ends
  // half a line past a line boundary, and a slot 1 range overlaps the slot 0
  // range of its class by half its size.
  function automatic mem_range_t fixed_range(int s, int r);
    mem_range_t range;
    range.base  = (addr_t'(r + 1) << 12) + addr_t'(s * 'h200);
    range.limit = {1'b0, range.base} + 49'h420;
    return range;
  endfunction

  // Request addresses are cut to 16 bits, which covers every range and
  // addresses above and below each one. Three read clients (job, ingest and
  // scanner, so the tag cap is in play) and three write clients (job,
  // mark-bit and list writer) are driven, with ids of two bits.

  // Scanner ids carry the read kind in bits 5:4, so all three scanner
  // classes are in play.
  function automatic client_id_t id_of(logic [2:0] client, client_id_t id);
    client_id_t result;
    result = client_id_t'(id[IdBits-1:0]);
    if (client == 3'(RdScan)) begin
      result[ScanKindLsb+:2] = (id[ScanKindLsb+:2] == 2'd3) ? 2'd2 : id[ScanKindLsb+:2];
    end
    return result;
  endfunction

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      for (int r = 0; r < NumRanges; r++) begin
        ranges_i[s][r] = fixed_range(s, r);
      end
    end
    rd_req_i   = rd_req_in;
    wr_req_i   = wr_req_in;
    sym_addr_i = addr_t'(sym_addr_in[SmallBits-1:0]);
    sym_id_i   = id_of(sym_client_i, sym_id_in);
    for (int c = 0; c < NumRdClients; c++) begin
      rd_req_i[c].addr  = addr_t'(rd_req_in[c].addr[SmallBits-1:0]);
      rd_req_i[c].id    = id_of(3'(c), rd_req_in[c].id);
      rd_req_valid_i[c] = rd_req_valid_in[c] && (c < ReadDriven);
    end
    for (int c = 0; c < NumWrClients; c++) begin
      wr_req_i[c].addr  = addr_t'(wr_req_in[c].addr[SmallBits-1:0]);
      wr_req_valid_i[c] = wr_req_valid_in[c] && WriteDriven[c];
    end
  end

  // Write clients hold a request until it is taken, as every channel does.
  // The write path checks a request while its client still holds it.
  logic        [NumWrClients-1:0] wr_wait_q;
  mem_wr_req_t [NumWrClients-1:0] wr_held_q;

  always_ff @(posedge clk_i) begin
    wr_wait_q <= wr_req_valid_i & ~wr_req_ready & {NumWrClients{rst_ni}};
    wr_held_q <= wr_req_i;
  end

  always_comb begin
    for (int c = 0; c < NumWrClients; c++) begin
      if (past_valid && wr_wait_q[c]) begin
        assume (wr_req_valid_in[c]);
        assume (wr_req_i[c].rng == wr_held_q[c].rng);
        assume (wr_req_i[c].slot == wr_held_q[c].slot);
        assume (wr_req_i[c].addr == wr_held_q[c].addr);
        assume (wr_req_i[c].line == wr_held_q[c].line);
      end
    end
  end

  // The job unit ends a slot's abort only once the slot's reads are idle.
  logic [NumSlots-1:0] job_abort_q;

  always_ff @(posedge clk_i) begin
    job_abort_q <= job_abort_i;
  end

  always_comb begin
    if (past_valid && rst_ni) begin
      assume ((job_abort_q & ~job_abort_i & ~rd_idle) == '0);
    end
  end

  // ==========================================================================
  // Memory model obligations
  // ==========================================================================

  logic   [Tags-1:0]                open_q;
  logic   [Tags-1:0]                open_line_q;
  logic   [Tags-1:0]                open_beat_q;
  logic   [Tags-1:0][SmallBits-1:0] open_addr_q;
  logic                             ar_fire;
  logic                             r_fire;
  logic                             aw_fire;
  logic                             w_end;
  logic                             b_fire;
  logic   [     1:0]                r_tag;
  count_t                           aw_open_q;
  count_t                           w_done_q;

  assign ar_fire = arvalid && m_axi_arready_i;
  assign r_fire  = m_axi_rvalid_i && rready;
  assign aw_fire = awvalid && m_axi_awready_i;
  assign w_end   = wvalid && m_axi_wready_i && wlast;
  assign b_fire  = m_axi_bvalid_i && bready;
  assign r_tag   = m_axi_rid_i[1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= '0;
      open_line_q <= '0;
      open_beat_q <= '0;
      aw_open_q   <= '0;
      w_done_q    <= '0;
    end else begin
      if (ar_fire) begin
        open_q[arid[1:0]]      <= 1'b1;
        open_line_q[arid[1:0]] <= arlen[0];
        open_beat_q[arid[1:0]] <= 1'b0;
        open_addr_q[arid[1:0]] <= araddr[SmallBits-1:0];
      end
      if (r_fire) begin
        open_beat_q[r_tag] <= 1'b1;
        if (m_axi_rlast_i) begin
          open_q[r_tag] <= 1'b0;
        end
      end
      aw_open_q <= aw_open_q + count_t'(aw_fire) - count_t'(b_fire);
      w_done_q  <= w_done_q + count_t'(w_end) - count_t'(b_fire);
    end
  end

  // R only for open tags, in beat order, with the beat address as data; B
  // only after the last W beat
  always_comb begin
    if (m_axi_rvalid_i) begin
      assume (m_axi_rid_i < AxiIdWidth'(Tags));
      assume (open_q[r_tag]);
      assume (m_axi_rlast_i == (open_beat_q[r_tag] == open_line_q[r_tag]));
      assume (m_axi_rdata_i[SmallBits-1:0] ==
              open_addr_q[r_tag] + (open_beat_q[r_tag] ? SmallBits'(32) : SmallBits'(0)));
    end
    if (m_axi_bvalid_i) begin
      assume (w_done_q != '0);
      assume (m_axi_bid_i == '0);
    end
  end

  // ==========================================================================
  // Property 1: no address leaves the range of its request
  // ==========================================================================

  // Every AR or AW of the symbolic address and size is matched by an earlier,
  // distinct request of that address and size inside its own slot's range for
  // its class. A read counts when it is accepted. A write counts when its
  // client first presents it, because a line write is handed over only after
  // its first W beat.
  function automatic logic in_range(slot_t slot, mem_range_e rng, addr_t addr, logic line);
    logic [AddrWidth:0] last_byte;
    last_byte = {1'b0, addr} + (line ? 49'd63 : 49'd31);
    return (rng < mem_range_e'(NumRanges)) && (addr[4:0] == '0) && !(line && addr[5]) &&
           (ranges_i[slot][rng].base <= addr) &&
           (last_byte < ranges_i[slot][rng].limit);
  endfunction

  count_t rd_good_q;
  count_t ar_sym_q;
  count_t wr_good_q;
  count_t aw_sym_q;
  count_t rd_good_add;
  count_t wr_good_add;

  always_comb begin
    rd_good_add = '0;
    for (int c = 0; c < NumRdClients; c++) begin
      if (rd_req_valid_i[c] && rd_req_ready[c] && !job_abort_i[rd_req_i[c].slot] &&
          (rd_req_i[c].addr == sym_addr_i) && (rd_req_i[c].line == sym_line_i) &&
          in_range(
              rd_req_i[c].slot, rd_req_i[c].rng, rd_req_i[c].addr, rd_req_i[c].line
          )) begin
        rd_good_add = rd_good_add + 1'b1;
      end
    end
    wr_good_add = '0;
    for (int c = 0; c < NumWrClients; c++) begin
      if (wr_req_valid_i[c] && !(past_valid && wr_wait_q[c]) && !job_abort_i[wr_req_i[c].slot] &&
          (wr_req_i[c].addr == sym_addr_i) && (wr_req_i[c].line == sym_line_i) &&
          in_range(
              wr_req_i[c].slot, wr_req_i[c].rng, wr_req_i[c].addr, wr_req_i[c].line
          )) begin
        wr_good_add = wr_good_add + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_good_q <= '0;
      ar_sym_q  <= '0;
      wr_good_q <= '0;
      aw_sym_q  <= '0;
    end else begin
      rd_good_q <= rd_good_q + rd_good_add;
      wr_good_q <= wr_good_q + wr_good_add;
      if (ar_fire && (araddr == sym_addr_i) && (arlen[0] == sym_line_i)) begin
        ar_sym_q <= ar_sym_q + 1'b1;
      end
      if (aw_fire && (awaddr == sym_addr_i) && (awlen[0] == sym_line_i)) begin
        aw_sym_q <= aw_sym_q + 1'b1;
      end
    end
  end

`ifdef FV_RANGE
  a_read_in_own_range :
  assert property (@(posedge clk_i)
                   !(rst_ni && past_valid && ar_fire && (araddr == sym_addr_i) &&
                     (arlen[0] == sym_line_i)) || (ar_sym_q < rd_good_q));

  a_write_in_own_range :
  assert property (@(posedge clk_i)
                   !(rst_ni && past_valid && aw_fire && (awaddr == sym_addr_i) &&
                     (awlen[0] == sym_line_i)) || (aw_sym_q < wr_good_q));
`endif

  // ==========================================================================
  // Delivery classes: clients that keep the room rule
  // ==========================================================================

  // Each class is a client buffer of one or two lines, chosen freely at reset
  // and fixed after it, and sized by the delivery rules alone. The line whose
  // first beat arrives now is counted as stored. A two-line class takes lines
  // of either size, so a line may have started in this cycle and one more may
  // start in the next, and room is raised only while that many lines fit. A
  // one-line class takes only 64-byte lines, after which no line starts in
  // the next cycle, so room is raised while one line fits. The client empties
  // a line whenever consume_i allows, and rd_room_in lets it withhold room for
  // any number of cycles.
  logic [NumRoomClasses-1:0]      one_line_q;
  logic [NumRoomClasses-1:0]      first_beat;
  logic [NumRoomClasses-1:0][1:0] stored_q;
  logic [NumRoomClasses-1:0][1:0] stored_next;
  logic [NumRoomClasses-1:0][1:0] client_lines;
  logic [NumRoomClasses-1:0][1:0] room_margin;
  logic [NumRoomClasses-1:0]      room_q;
  logic [NumRoomClasses-1:0]      room_past_q;

  always_ff @(posedge clk_i) begin
    one_line_q <= one_line_i;
  end

  always_comb begin
    if (past_valid) begin
      assume (one_line_i == one_line_q);
    end
    for (int k = 0; k < NumRoomClasses; k++) begin
      client_lines[k] = one_line_i[k] ? 2'd1 : 2'd2;
      room_margin[k]  = one_line_i[k] ? 2'd0 : 2'(room_q[k]);
    end
    for (int c = 0; c < NumRdClients; c++) begin
      if (rd_req_valid_i[c] && one_line_i[room_class(c, rd_req_i[c].id[ScanKindLsb+:2])]) begin
        assume (rd_req_i[c].line);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NumRoomClasses; k++) begin
      first_beat[k] = 1'b0;
    end
    // a faulted line or a line of an aborting slot is dropped, not stored
    for (int c = 0; c < NumRdClients; c++) begin
      if (rd_rsp_valid[c] && !rd_rsp.beat && !rd_rsp.err && !rd_rsp.poison &&
          !job_abort_i[rd_rsp.slot]) begin
        first_beat[room_class(c, rd_rsp.id[ScanKindLsb+:2])] = 1'b1;
      end
    end
    for (int k = 0; k < NumRoomClasses; k++) begin
      stored_next[k] = stored_q[k] + 2'(first_beat[k]) - 2'(consume_i[k] && (stored_q[k] != '0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q    <= '0;
      room_q      <= '0;
      room_past_q <= '0;
    end else begin
      stored_q    <= stored_next;
      room_past_q <= room_q;
      for (int k = 0; k < NumRoomClasses; k++) begin
        room_q[k] <= rd_room_in[k] &&
            (32'(stored_next[k]) + 1 + 32'(room_margin[k]) <= 32'(client_lines[k]));
      end
    end
  end

  assign rd_room = room_q;

  // The beat after a first beat that is not the last: every client, any id
  logic             beat_due_q;
  logic       [2:0] beat_client_q;
  client_id_t       beat_id_q;
  logic       [2:0] rsp_client;

  always_comb begin
    rsp_client = '0;
    for (int c = 0; c < NumRdClients; c++) begin
      if (rd_rsp_valid[c]) begin
        rsp_client = 3'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_due_q <= 1'b0;
    end else begin
      beat_due_q <= (rd_rsp_valid != '0) && !rd_rsp.beat && !rd_rsp.last;
    end
  end

  always_ff @(posedge clk_i) begin
    beat_client_q <= rsp_client;
    beat_id_q     <= rd_rsp.id;
  end

  // ==========================================================================
  // Property 2: tags, responses and outstanding writes
  // ==========================================================================

  // The symbolic client, slot and id has at most one read open. A client
  // never reuses an id in flight within a slot, but the other slot may take
  // the same id at any time, as the live-byte unit does after an abort. The
  // symbolic read's beats are checked for order, length and data.
  count_t sym_open_q;
  logic   sym_accept;
  logic   sym_deliver;
  addr_t  sym_req_addr_q;
  logic   sym_req_line_q;
  logic   sym_beat_q;
  logic   sym_second_due_q;
  addr_t  sym_addr_of_accept;
  logic   sym_line_of_accept;
  slot_t  sym_slot_of_accept;
  slot_t  sym_req_slot_q;

  always_comb begin
    sym_accept = 1'b0;
    for (int c = 0; c < NumRdClients; c++) begin
      if ((3'(c) == sym_client_i) && rd_req_valid_i[c] && rd_req_ready[c] &&
          !job_abort_i[rd_req_i[c].slot] &&
          (rd_req_i[c].slot == sym_slot_i) && (rd_req_i[c].id == sym_id_i)) begin
        sym_accept = 1'b1;
      end
    end
    sym_deliver = rd_rsp_valid[sym_client_i] && (rd_rsp.slot == sym_slot_i) &&
                  (rd_rsp.id == sym_id_i);
  end

  always_comb begin
    if (past_valid && rst_ni && (sym_open_q != '0)) begin
      for (int c = 0; c < NumRdClients; c++) begin
        if (3'(c) == sym_client_i) begin
          assume (!(rd_req_valid_i[c] && (rd_req_i[c].slot == sym_slot_i) &&
                    (rd_req_i[c].id == sym_id_i)));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_open_q       <= '0;
      sym_beat_q       <= 1'b0;
      sym_second_due_q <= 1'b0;
    end else begin
      sym_open_q <= sym_open_q + count_t'(sym_accept) - count_t'(sym_deliver && rd_rsp.last);
      sym_second_due_q <= sym_deliver && !rd_rsp.last;
      if (sym_accept) begin
        sym_beat_q <= 1'b0;
      end else if (sym_deliver) begin
        sym_beat_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sym_accept) begin
      sym_req_addr_q <= sym_addr_of_accept;
      sym_req_line_q <= sym_line_of_accept;
      sym_req_slot_q <= sym_slot_of_accept;
    end
  end

  always_comb begin
    sym_addr_of_accept = '0;
    sym_line_of_accept = 1'b0;
    sym_slot_of_accept = '0;
    for (int c = 0; c < NumRdClients; c++) begin
      if (3'(c) == sym_client_i) begin
        sym_addr_of_accept = rd_req_i[c].addr;
        sym_line_of_accept = rd_req_i[c].line;
        sym_slot_of_accept = rd_req_i[c].slot;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic checking;

  assign checking = rst_ni && past_valid;

`ifdef FV_TAGS
  a_ar_tag_free :
  assert property (@(posedge clk_i) !(checking && arvalid) || !open_q[arid[1:0]]);

  a_ar_id_is_tag :
  assert property (@(posedge clk_i) !(checking && arvalid) || (arid < AxiIdWidth'(Tags)));
`endif

`ifdef FV_RESPONSES
  // the line flags and slot of the first beat, for the second
  logic  beat_err_q;
  logic  beat_poison_q;
  slot_t beat_slot_q;

  always_ff @(posedge clk_i) begin
    beat_err_q    <= rd_rsp.err;
    beat_poison_q <= rd_rsp.poison;
    beat_slot_q   <= rd_rsp.slot;
  end

  logic [NumRoomClasses-1:0] start_without_room;
  logic [NumRoomClasses-1:0] start_past_store;

  always_comb begin
    for (int k = 0; k < NumRoomClasses; k++) begin
      start_without_room[k] = first_beat[k] && !room_past_q[k];
      start_past_store[k]   = first_beat[k] && (stored_q[k] >= client_lines[k]);
    end
  end

  a_rsp_one_client :
  assert property (@(posedge clk_i) !checking || ((rd_rsp_valid & (rd_rsp_valid - 1'b1)) == '0));

  a_rsp_open :
  assert property (@(posedge clk_i) !(checking && sym_deliver) || (sym_open_q == count_t'(1)));

  a_rsp_beat_order :
  assert property (@(posedge clk_i) !(checking && sym_deliver) || (rd_rsp.beat == sym_beat_q));

  a_rsp_last :
  assert property (@(posedge clk_i)
                   !(checking && sym_deliver) || (rd_rsp.last == (rd_rsp.beat == sym_req_line_q)));

  // a read of an aborting slot dropped before issue comes with no data
  a_rsp_data :
  assert property (@(posedge clk_i)
                   !(checking && sym_deliver) || job_abort_i[rd_rsp.slot] ||
                   (rd_rsp.data[SmallBits-1:0] == sym_req_addr_q[SmallBits-1:0] +
                                                  (rd_rsp.beat ? SmallBits'(32) : SmallBits'(0))));

  a_rsp_slot :
  assert property (@(posedge clk_i) !(checking && sym_deliver) || (rd_rsp.slot == sym_req_slot_q));

  a_rsp_second_beat :
  assert property (@(posedge clk_i) !(checking && sym_second_due_q) || (sym_deliver && rd_rsp.beat));

  // a line's beats come on consecutive cycles with the same flags and slot,
  // and no other line is presented between them
  a_line_beats_next :
  assert property (@(posedge clk_i)
                   !(checking && beat_due_q) ||
                   ((rd_rsp_valid == (NumRdClients'(1) << beat_client_q)) && rd_rsp.beat &&
                    rd_rsp.last && (rd_rsp.id == beat_id_q)));

  a_line_flags_kept :
  assert property (@(posedge clk_i)
                   !(checking && beat_due_q) ||
                   ((rd_rsp.err == beat_err_q) && (rd_rsp.poison == beat_poison_q) &&
                    (rd_rsp.slot == beat_slot_q)));

  // a kept line starts only after a cycle with room, and fits its client
  a_start_with_room :
  assert property (@(posedge clk_i) !checking || (start_without_room == '0));

  a_start_fits :
  assert property (@(posedge clk_i) !checking || (start_past_store == '0));
`endif

`ifdef FV_LANES
  // A read that has passed its range check leaves its lane unless a write of
  // its own slot to its line is tracked, whatever the other slot's writes
  // and responses do. The line is compared in the bits of the hold, so a
  // write of the same slot to an aliased line may hold it as well.
  localparam int unsigned TrackEntries = FvCfg.MaxWrites + 1;
  localparam int unsigned HazardBits = 16;

  logic [NumSlots-1:0] own_write;
  logic [NumSlots-1:0] lane_stays;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      own_write[s] = 1'b0;
      for (int e = 0; e < TrackEntries; e++) begin
        if (u_dut.u_wr.track_valid_q[e] && (u_dut.u_wr.track_slot_q[e] == slot_t'(s)) &&
            (u_dut.u_wr.track_addr_q[e][HazardBits:1] ==
             u_dut.u_rd.s2_addr_q[s][HazardBits+5:6])) begin
          own_write[s] = 1'b1;
        end
      end
      lane_stays[s] = u_dut.u_rd.s2_valid_q[s] && !job_abort_i[s] && u_dut.u_rd.range_ok[s] &&
                      u_dut.u_rd.ar_push_ready && !u_dut.u_rd.push;
    end
  end

  // Three cycles into an abort, stage 1, the skid entry and stage 2 of the
  // slot's lane are empty.
  logic [NumSlots-1:0][1:0] abort_age_q;
  logic [NumSlots-1:0]      lane_busy;
  logic [NumSlots-1:0]      lane_aborted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_age_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (!job_abort_i[s]) begin
          abort_age_q[s] <= '0;
        end else if (abort_age_q[s] != 2'd3) begin
          abort_age_q[s] <= abort_age_q[s] + 2'd1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      lane_busy[s]    = u_dut.u_rd.s1_valid_q[s] || u_dut.u_rd.skid_valid_q[s] ||
                        u_dut.u_rd.s2_valid_q[s];
      lane_aborted[s] = abort_age_q[s] == 2'd3;
    end
  end

  a_held_by_own_write :
  assert property (@(posedge clk_i) !checking || ((lane_stays & ~own_write) == '0));

  a_abort_lane_empty :
  assert property (@(posedge clk_i) !checking || ((lane_aborted & lane_busy) == '0));
`endif

`ifdef FV_WRITES
  // The job unit writes only its completion ring class and the other client
  // never does, so an AW outside those windows is a shared write.
  always_comb begin
    if (wr_req_valid_in[WrJob]) begin
      assume (wr_req_in[WrJob].rng == RngCplRing);
    end
    for (int c = 0; c < NumWrClients; c++) begin
      if (c != WrJob && wr_req_valid_in[c]) begin
        assume (wr_req_in[c].rng != RngCplRing);
      end
    end
  end

  localparam int unsigned KindDepth = 4;

  logic [KindDepth-1:0] aw_shared_q;
  logic [          2:0] aw_kinds_q;
  logic                 aw_shared;

  assign aw_shared = awaddr[15:12] != 4'(RngCplRing + 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_shared_q <= '0;
      aw_kinds_q  <= '0;
    end else begin
      unique case ({
        aw_fire, b_fire
      })
        2'b10: begin
          aw_shared_q[aw_kinds_q[1:0]] <= aw_shared;
          aw_kinds_q <= aw_kinds_q + 1'b1;
        end
        2'b01: begin
          aw_shared_q <= aw_shared_q >> 1;
          aw_kinds_q  <= aw_kinds_q - 1'b1;
        end
        2'b11: begin
          aw_shared_q <= (aw_shared_q >> 1) |
                         (KindDepth'(aw_shared) << (aw_kinds_q[1:0] - 2'd1));
        end
        default: begin
        end
      endcase
    end
  end

  a_writes_max :
  assert property (@(posedge clk_i) !checking || (aw_open_q <= count_t'(FvCfg.MaxWrites)));

  a_write_kept_for_job :
  assert property (@(posedge clk_i)
                   !checking || ($countones(aw_shared_q) <= FvCfg.MaxWrites - 1));
`endif

endmodule
