// ============================================================================
// sbg_mem_wr.sv : write queue, AW/W issue and write tracking
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_mem_wr
  import sbg_pkg::*;
#(
    parameter sbg_cfg_t    Cfg          = SbgDefaultCfg,
    parameter type         wr_req_t     = mem_wr_req_t,
    parameter int unsigned TrackEntries = 12
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input mem_range_t [NumSlots-1:0][NumRanges-1:0] ranges_i,
    input logic       [NumSlots-1:0]                job_abort_i,

    // clients
    input  logic    [NumWrClients-1:0] wr_req_valid_i,
    input  wr_req_t [NumWrClients-1:0] wr_req_i,
    output logic    [NumWrClients-1:0] wr_req_ready_o,

    // writes in flight, for the read-after-write hold
    output logic  [TrackEntries-1:0]                track_valid_o,
    output logic  [TrackEntries-1:0][AddrWidth-7:0] track_line_o,
    output slot_t [TrackEntries-1:0]                track_slot_o,

    // the write at the head, and an older read of its slot and line still
    // queued
    output addr_t head_addr_o,
    output slot_t head_slot_o,
    input  logic  head_wait_i,

    // AXI write channels, bready from the unit's ready flop
    input  logic                   axi_ready_i,
    output logic                   m_axi_awvalid_o,
    input  logic                   m_axi_awready_i,
    output logic  [AxiIdWidth-1:0] m_axi_awid_o,
    output addr_t                  m_axi_awaddr_o,
    output logic  [           7:0] m_axi_awlen_o,
    output logic  [           2:0] m_axi_awsize_o,
    output logic  [           1:0] m_axi_awburst_o,
    output logic  [           3:0] m_axi_awcache_o,
    output logic  [           2:0] m_axi_awprot_o,
    output logic                   m_axi_wvalid_o,
    input  logic                   m_axi_wready_i,
    output logic  [ DataWidth-1:0] m_axi_wdata_o,
    output logic  [ StrbWidth-1:0] m_axi_wstrb_o,
    output logic                   m_axi_wlast_o,
    input  logic                   m_axi_bvalid_i,
    output logic                   m_axi_bready_o,
    input  logic  [AxiIdWidth-1:0] m_axi_bid_i,
    input  logic  [           1:0] m_axi_bresp_i,

    // status and faults
    output logic       [NumSlots-1:0] idle_o,
    output logic                      range_fault_o,
    output slot_t                     range_fault_slot_o,
    output addr_t                     range_fault_addr_o,
    output logic                      resp_fault_o,
    output slot_t                     resp_fault_slot_o,
    output mem_fault_e                resp_fault_kind_o,
    output addr_t                     resp_fault_addr_o
);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned EntryWidth = $clog2(TrackEntries);
  localparam int unsigned CountWidth = $clog2(Cfg.MaxWrites + 1);
  localparam int unsigned ClientWidth = $clog2(NumWrClients);
  localparam int unsigned LineLsb = 6;
  localparam int unsigned BeatLsb = 5;
  localparam int unsigned WordBytes = 4;
  localparam int unsigned WordStrbWidth = StrbWidth / WordBytes;

  // Writes go only to the bitmap, the live-byte table, the spill area, the
  // completion ring and the discovery area. The guard refuses the other
  // classes.
  localparam logic [NumRanges-1:0] WriteClasses = (NumRanges'(1) << RngBitmap) |
                                                  (NumRanges'(1) << RngLive) |
                                                  (NumRanges'(1) << RngSpill) |
                                                  (NumRanges'(1) << RngCplRing) |
                                                  (NumRanges'(1) << RngDisc);

  localparam logic [2:0] BeatSize = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [ClientWidth-1:0] client_t;
  typedef logic [AddrWidth-LineLsb-1:0] line_addr_t;
  typedef logic [AddrWidth-BeatLsb-1:0] beat_addr_t;
  typedef logic [WordStrbWidth-1:0] word_strb_t;

  function automatic word_strb_t word_strobes(logic [StrbWidth-1:0] strb);
    word_strb_t words;
    for (int w = 0; w < WordStrbWidth; w++) begin
      words[w] = strb[w*WordBytes];
    end
    return words;
  endfunction

  function automatic logic [StrbWidth-1:0] byte_strobes(word_strb_t words);
    logic [StrbWidth-1:0] strb;
    for (int w = 0; w < WordStrbWidth; w++) begin
      strb[w*WordBytes+:WordBytes] = {WordBytes{words[w]}};
    end
    return strb;
  endfunction

  localparam count_t MaxOutstanding = count_t'(Cfg.MaxWrites);

  // The job unit's writes may use every write. The other clients together
  // hold one fewer, counted from the pick to the response, so a completion
  // record never waits on another slot's writes.
  localparam count_t MaxShared = count_t'(Cfg.MaxWrites - 1);

  // The payload of the client in a stage is taken by AND-OR over its one-hot
  // grant. An index select over five clients cost about 4,800 more cells in
  // synthesis.
  function automatic wr_req_t held_req(logic [NumWrClients-1:0] onehot,
                                       wr_req_t [NumWrClients-1:0] requests);
    wr_req_t req = '0;
    for (int c = 0; c < NumWrClients; c++) begin
      req = req | (requests[c] & {$bits(wr_req_t){onehot[c]}});
    end
    return req;
  endfunction

  function automatic client_t client_index(logic [NumWrClients-1:0] onehot);
    client_t index = '0;
    for (int i = 0; i < NumWrClients; i++) begin
      if (onehot[i]) begin
        index = index | client_t'(i);
      end
    end
    return index;
  endfunction

  // ==========================================================================
  // Write tracker
  // ==========================================================================

  // Every write is tracked from acceptance until its B response (or its drop),
  // so that a later read of the same line is held.
  logic       [TrackEntries-1:0] track_valid_q;
  beat_addr_t [TrackEntries-1:0] track_addr_q;
  slot_t      [TrackEntries-1:0] track_slot_q;
  logic       [TrackEntries-1:0] track_job_q;
  logic       [TrackEntries-1:0] track_alloc;
  logic       [TrackEntries-1:0] track_free;
  logic                          any_entry;
  entry_t                        free_entry;

  always_comb begin
    any_entry  = 1'b0;
    free_entry = '0;
    for (int i = TrackEntries - 1; i >= 0; i--) begin
      if (!track_valid_q[i]) begin
        any_entry  = 1'b1;
        free_entry = entry_t'(i);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < TrackEntries; i++) begin
      track_line_o[i] = line_addr_t'(track_addr_q[i] >> (LineLsb - BeatLsb));
    end
  end

  assign track_valid_o = track_valid_q;
  assign track_slot_o  = track_slot_q;

  // ==========================================================================
  // Stage 1: pick a client
  // ==========================================================================

  // A request is range checked while its client still holds it, and only
  // its address travels down the check stages. The payload is taken straight
  // into the write buffer when the check passes.
  logic         [NumWrClients-1:0] eligible;
  logic         [NumWrClients-1:0] pick_gnt;
  logic         [NumWrClients-1:0] checking;
  logic         [NumWrClients-1:0] aborting;
  logic                            pick;
  wr_req_t                         pick_req;
  logic                            pick_refused;
  count_t                          shared_count;
  logic                            shared_room;

  logic                            s1_valid_q;
  client_t                         s1_client_q;
  logic         [NumWrClients-1:0] s1_gnt_q;
  slot_t                           s1_slot_q;
  beat_addr_t                      s1_addr_q;
  logic                            s1_line_q;
  logic                            s1_kill;
  logic                            s1_advance;

  logic                            s2_valid_q;
  client_t                         s2_client_q;
  logic         [NumWrClients-1:0] s2_gnt_q;
  slot_t                           s2_slot_q;
  logic                            s2_line_q;
  logic                            s2_kill;
  logic                            s2_leave;

  logic         [NumWrClients-1:0] ready_q;
  logic                            load_q;
  client_t                         load_client_q;
  logic         [NumWrClients-1:0] load_gnt_q;
  slot_t                           load_slot_q;
  logic                            upper_due_q;

  always_comb begin
    checking = ready_q;
    if (s1_valid_q) begin
      checking[s1_client_q] = 1'b1;
    end
    if (s2_valid_q) begin
      checking[s2_client_q] = 1'b1;
    end
    if (load_q || upper_due_q) begin
      checking[load_client_q] = 1'b1;
    end
    for (int c = 0; c < NumWrClients; c++) begin
      aborting[c] = job_abort_i[wr_req_i[c].slot];
    end
  end

  // writes of the shared clients from the pick to the response
  always_comb begin
    shared_count = count_t'(s1_valid_q && (s1_client_q != client_t'(WrJob))) +
                   count_t'(s2_valid_q && (s2_client_q != client_t'(WrJob))) +
                   count_t'(load_q && (load_client_q != client_t'(WrJob)));
    for (int e = 0; e < TrackEntries; e++) begin
      shared_count = shared_count + count_t'(track_valid_q[e] && !track_job_q[e]);
    end
    shared_room = shared_count < MaxShared;
  end

  always_comb begin
    for (int c = 0; c < NumWrClients; c++) begin
      eligible[c] = wr_req_valid_i[c] && !checking[c] && !aborting[c] &&
                    ((c == WrJob) || shared_room);
    end
  end

  assign s1_kill    = s1_valid_q && job_abort_i[s1_slot_q];
  assign s1_advance = s1_valid_q && !s1_kill && (!s2_valid_q || s2_leave);
  assign pick       = (!s1_valid_q || s1_kill || s1_advance) && (eligible != '0);

  sbg_rr_arb #(
      .N(NumWrClients)
  ) u_accept_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (eligible),
      .ack_i (pick),
      .gnt_o (pick_gnt)
  );

  always_comb begin
    pick_req = '0;
    for (int c = 0; c < NumWrClients; c++) begin
      if (pick_gnt[c]) begin
        pick_req = pick_req | wr_req_i[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (pick) begin
      s1_valid_q <= 1'b1;
    end else if (s1_advance || s1_kill) begin
      s1_valid_q <= 1'b0;
    end
  end

  // Only address bits 47:5 travel down the stages. A request with offset
  // bits set is marked as a line at an odd beat, a shape that the guard
  // refuses, so no stage keeps a flag for it.
  assign pick_refused = pick_req.addr[BeatLsb-1:0] != '0;

  always_ff @(posedge clk_i) begin
    if (pick) begin
      s1_client_q <= client_index(pick_gnt);
      s1_gnt_q    <= pick_gnt;
      s1_slot_q   <= pick_req.slot;
      s1_addr_q   <= beat_addr_t'(pick_req.addr >> BeatLsb) | beat_addr_t'(pick_refused);
      s1_line_q   <= pick_req.line || pick_refused;
    end
  end

  // The guard selects the range as the request enters stage 1.
  logic range_ok;

  sbg_mem_guard #(
      .ClassMask(WriteClasses)
  ) u_guard (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ranges_i(ranges_i),
      .select_i(pick),
      .slot_i  (pick_req.slot),
      .rng_i   (pick_req.rng),
      .load_i  (s1_advance),
      .addr_i  ({s1_addr_q, BeatLsb'(0)}),
      .line_i  (s1_line_q),
      .ok_o    (range_ok)
  );

  // ==========================================================================
  // Stage 2: drop or accept into the write buffer
  // ==========================================================================

  logic buffer_valid_q;
  logic buffer_pop;
  logic s2_drop;
  logic s2_accept;

  assign s2_kill = s2_valid_q && job_abort_i[s2_slot_q];
  assign s2_drop = s2_valid_q && !s2_kill && !range_ok;
  assign s2_accept = s2_valid_q && !s2_kill && range_ok && any_entry && !load_q
                     && (!buffer_valid_q || buffer_pop);
  assign s2_leave = s2_kill || s2_drop || s2_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (s1_advance) begin
      s2_valid_q <= 1'b1;
    end else if (s2_leave) begin
      s2_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_advance) begin
      s2_client_q <= s1_client_q;
      s2_gnt_q    <= s1_gnt_q;
      s2_slot_q   <= s1_slot_q;
      s2_line_q   <= s1_line_q;
    end
  end

  // The client sees ready from a flop, so a W or AW ready never reaches it.
  // A dropped request and a one-beat write are handed over one cycle after
  // stage 2 is done with them. A line write is handed over one cycle after
  // its first W beat is taken, because its upper beat is read from the client
  // port when that beat goes. The client holds the request until then and is
  // not picked again before the handshake.
  logic  upper_load;
  slot_t buffer_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      ready_q <= '0;
      if (s2_drop || (s2_accept && !s2_line_q)) begin
        ready_q[s2_client_q] <= 1'b1;
      end
      if (upper_load && upper_due_q && !job_abort_i[buffer_slot_q]) begin
        ready_q[load_client_q] <= 1'b1;
      end
    end
  end

  // Requests of an aborting slot are taken and dropped so that no client
  // stalls.
  assign wr_req_ready_o     = ready_q | aborting;

  // The client still holds the request, so the fault address is its own.
  assign range_fault_o      = s2_drop;
  assign range_fault_slot_o = s2_slot_q;
  assign range_fault_addr_o = held_req(s2_gnt_q, wr_req_i).addr;

  // ==========================================================================
  // Write buffer
  // ==========================================================================

  // The buffer holds the address of one write and the W beat being sent. The
  // lower beat is loaded with the address, and the upper beat of a line when
  // the lower one is taken.
  logic                       buffer_load;
  /* verilator lint_off UNUSEDSIGNAL */  // the range class was used in stage 1
  wr_req_t                    load_req;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t                     buffer_entry_q;
  beat_addr_t                 buffer_addr_q;
  logic                       buffer_line_q;
  logic       [DataWidth-1:0] beat_data_q;
  word_strb_t                 beat_strb_q;
  logic                       w_fire;
  logic                       w_beat_q;

  assign load_req    = held_req(load_gnt_q, wr_req_i);
  assign buffer_load = load_q && !job_abort_i[load_slot_q];
  assign upper_load  = w_fire && !w_beat_q && buffer_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q         <= 1'b0;
      buffer_valid_q <= 1'b0;
      upper_due_q    <= 1'b0;
    end else begin
      load_q <= s2_accept;
      if (buffer_load) begin
        buffer_valid_q <= 1'b1;
      end else if (buffer_pop) begin
        buffer_valid_q <= 1'b0;
      end
      if (buffer_load) begin
        upper_due_q <= load_req.line;
      end else if (upper_load || job_abort_i[buffer_slot_q]) begin
        upper_due_q <= 1'b0;
      end
    end
  end

  // A client released by an abort may withdraw its request before its upper
  // beat is read. That beat is then sent with no strobes, because AXI needs
  // every W beat of an AW that was presented.
  //
  // Clients strobe whole 32-bit words, so one strobe bit is kept per word.
  always_ff @(posedge clk_i) begin
    if (s2_accept) begin
      load_client_q <= s2_client_q;
      load_gnt_q    <= s2_gnt_q;
      load_slot_q   <= s2_slot_q;
    end
    if (buffer_load) begin
      buffer_entry_q <= free_entry;
      buffer_slot_q  <= load_slot_q;
      buffer_addr_q  <= beat_addr_t'(load_req.addr >> BeatLsb);
      buffer_line_q <= load_req.line;
      beat_data_q   <= load_req.data[0+:DataWidth];
      beat_strb_q   <= word_strobes(load_req.strb[0+:StrbWidth]);
    end else if (upper_load) begin
      beat_data_q <= load_req.data[DataWidth+:DataWidth];
      beat_strb_q <= (upper_due_q && !job_abort_i[buffer_slot_q]) ? word_strobes(
          load_req.strb[StrbWidth+:StrbWidth]
      ) : '0;
    end
  end

  // ==========================================================================
  // AW and W
  // ==========================================================================

  logic   aw_done_q;
  logic   aw_hold_q;
  count_t outstanding_q;
  logic   aw_fire;
  logic   w_end;
  logic   buffer_drop;
  logic   b_push_ready;

  // An AW already presented stays valid through an abort, as AXI requires.
  assign m_axi_awvalid_o = buffer_valid_q && !aw_done_q &&
                           (aw_hold_q || (!job_abort_i[buffer_slot_q] &&
                                          (outstanding_q < MaxOutstanding) && !head_wait_i));
  assign head_addr_o = {buffer_addr_q, BeatLsb'(0)};
  assign head_slot_o = buffer_slot_q;
  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign buffer_drop = buffer_valid_q && !aw_done_q && !aw_hold_q && job_abort_i[buffer_slot_q];

  assign m_axi_wvalid_o = buffer_valid_q && aw_done_q;
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign w_end = w_fire && m_axi_wlast_o;
  assign buffer_pop = w_end || buffer_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_done_q <= 1'b0;
      aw_hold_q <= 1'b0;
      w_beat_q  <= 1'b0;
    end else begin
      aw_hold_q <= m_axi_awvalid_o && !m_axi_awready_i;
      if (aw_fire) begin
        aw_done_q <= 1'b1;
      end else if (w_end) begin
        aw_done_q <= 1'b0;
      end
      if (w_end) begin
        w_beat_q <= 1'b0;
      end else if (w_fire) begin
        w_beat_q <= 1'b1;
      end
    end
  end

  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = {buffer_addr_q, BeatLsb'(0)};
  assign m_axi_awlen_o = {7'd0, buffer_line_q};
  assign m_axi_awsize_o = BeatSize;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awcache_o = CacheBufferable;
  assign m_axi_awprot_o = '0;

  assign m_axi_wdata_o = beat_data_q;
  assign m_axi_wstrb_o = byte_strobes(beat_strb_q);
  assign m_axi_wlast_o = w_beat_q == buffer_line_q;

  // ==========================================================================
  // B channel
  // ==========================================================================

  logic        b_valid_q;
  logic  [1:0] b_resp_q;
  entry_t      b_entry;
  logic        b_entry_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= '0;
    end else begin
      b_valid_q <= m_axi_bvalid_i && axi_ready_i;
      if (m_axi_bvalid_i && axi_ready_i) begin
        b_resp_q <= m_axi_bresp_i;
      end
    end
  end

  assign m_axi_bready_o = axi_ready_i;

  // Writes share one ID, so their responses come in issue order. The queue
  // names the tracker entry, and with it the slot, of each response.
  /* verilator lint_off PINCONNECTEMPTY */  // the queue count is not needed
  sbg_fifo #(
      .T    (entry_t),
      .Depth(Cfg.MaxWrites)
  ) u_b_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (aw_fire),
      .in_data_i  (buffer_entry_q),
      .in_ready_o (b_push_ready),
      .out_valid_o(b_entry_valid),
      .out_data_o (b_entry),
      .out_ready_i(b_valid_q),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + count_t'(aw_fire) - count_t'(b_valid_q);
    end
  end

  // The entry index is wider than the tracker, so the read is decoded entry by
  // entry and a code past the last entry selects nothing.
  beat_addr_t b_addr;
  slot_t      b_slot;

  always_comb begin
    b_addr = '0;
    b_slot = '0;
    for (int i = 0; i < TrackEntries; i++) begin
      if (b_entry == entry_t'(i)) begin
        b_addr = track_addr_q[i];
        b_slot = track_slot_q[i];
      end
    end
  end

  assign resp_fault_o      = b_valid_q && b_resp_q[1];
  assign resp_fault_slot_o = b_slot;
  assign resp_fault_kind_o = (b_resp_q == RespSlvErr) ? FaultSlvErr : FaultDecErr;
  assign resp_fault_addr_o = {b_addr, BeatLsb'(0)};

  // ==========================================================================
  // Tracker update
  // ==========================================================================

  always_comb begin
    for (int i = 0; i < TrackEntries; i++) begin
      track_alloc[i] = buffer_load && (free_entry == entry_t'(i));
      track_free[i]  = (buffer_drop && (buffer_entry_q == entry_t'(i))) ||
                       (b_valid_q && (b_entry == entry_t'(i)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q <= '0;
    end else begin
      track_valid_q <= (track_valid_q | track_alloc) & ~track_free;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < TrackEntries; i++) begin
      if (track_alloc[i]) begin
        track_addr_q[i] <= beat_addr_t'(load_req.addr >> BeatLsb);
        track_slot_q[i] <= load_slot_q;
        track_job_q[i]  <= load_client_q == client_t'(WrJob);
      end
    end
  end

  // A slot is idle when no tracker entry holds a write of it. The flags are
  // taken from the next state, so a write loaded now makes its slot busy in
  // the next cycle.
  logic [NumSlots-1:0] idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '1;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        idle_q[s] <= !(buffer_load && (load_slot_q == slot_t'(s)));
        for (int i = 0; i < TrackEntries; i++) begin
          if (track_valid_q[i] && !track_free[i] && (track_slot_q[i] == slot_t'(s))) begin
            idle_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  assign idle_o = idle_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // class, address and size of the requests in the stages, for the checks only
  mem_range_e               s1_rng_check_q;
  addr_t                    s1_addr_check_q;
  logic                     s1_line_check_q;
  mem_range_e               s2_rng_check_q;
  addr_t                    s2_addr_check_q;
  logic                     s2_line_check_q;
  addr_t                    load_addr_check_q;
  mem_range_t               s2_range_check;
  logic       [AddrWidth:0] s2_end_check;

  always_ff @(posedge clk_i) begin
    if (pick) begin
      s1_rng_check_q  <= pick_req.rng;
      s1_addr_check_q <= pick_req.addr;
      s1_line_check_q <= pick_req.line;
    end
    if (s1_advance) begin
      s2_rng_check_q  <= s1_rng_check_q;
      s2_addr_check_q <= s1_addr_check_q;
      s2_line_check_q <= s1_line_check_q;
    end
    if (s2_accept) begin
      load_addr_check_q <= s2_addr_check_q;
    end
  end

  always_comb begin
    s2_range_check = '0;
    for (int r = 0; r < NumRanges; r++) begin
      if (s2_rng_check_q == mem_range_e'(r)) begin
        s2_range_check = ranges_i[s2_slot_q][r];
      end
    end
  end

  assign s2_end_check = {1'b0, s2_addr_check_q} + (s2_line_check_q ? 49'd64 : 49'd32);

  /* verilator lint_off UNUSEDSIGNAL */  // only the address and size are checked
  wr_req_t s2_req;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s2_req = wr_req_i[s2_client_q];

  // clients send only the known range classes
  a_client_class_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pick |-> (pick_req.rng < mem_range_e'(NumRanges)));

  // every write is taken inside its own slot's range for its class
  a_accept_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s2_accept |-> ((s2_rng_check_q < mem_range_e'(NumRanges)) &&
                                 WriteClasses[s2_rng_check_q] &&
                                 (s2_addr_check_q[BeatLsb-1:0] == '0) &&
                                 !(s2_line_check_q && s2_addr_check_q[BeatLsb]) &&
                                 (s2_range_check.base <= s2_addr_check_q) &&
                                 (s2_end_check <= s2_range_check.limit)));

  a_drop_reports_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   range_fault_o |-> (range_fault_addr_o == s2_addr_check_q));

  // clients strobe whole 32-bit words
  function automatic logic whole_words(logic [StrbWidth-1:0] strb);
    return byte_strobes(word_strobes(strb)) == strb;
  endfunction

  a_word_strobes_lower :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buffer_load |-> whole_words(
      load_req.strb[0+:StrbWidth]
  ));

  a_word_strobes_upper :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (upper_load && upper_due_q && !job_abort_i[buffer_slot_q]) |->
                   whole_words(
      load_req.strb[StrbWidth+:StrbWidth]
  ));

  a_entries_in_tracker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (32'(free_entry) < TrackEntries) &&
                   (!buffer_valid_q || (32'(buffer_entry_q) < TrackEntries)) &&
                   (!b_entry_valid || (32'(b_entry) < TrackEntries)));

  // a client may withdraw its request when an abort starts
  a_checked_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (s2_valid_q && !job_abort_i[s2_slot_q]) |-> (wr_req_valid_i[s2_client_q] && (s2_req.addr == s2_addr_check_q)
                                   && (s2_req.line == s2_line_check_q)));

  a_loaded_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   buffer_load |-> (wr_req_valid_i[load_client_q] &&
                                    (wr_req_ready_o[load_client_q] == !load_req.line) &&
                                    (load_req.addr == load_addr_check_q)));

  a_upper_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (upper_due_q && !job_abort_i[buffer_slot_q]) |-> (wr_req_valid_i[load_client_q] &&
                                                      !wr_req_ready_o[load_client_q] &&
                                                      load_req.line &&
                                                      (load_req.addr == head_addr_o)));

  a_upper_due_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   upper_due_q |-> (buffer_valid_q && buffer_line_q && !w_beat_q));

  // each stage's one-hot grant names the client of its index
  a_grant_matches_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!s1_valid_q || (s1_gnt_q == (NumWrClients'(1) << s1_client_q)))
                   && (!s2_valid_q || (s2_gnt_q == (NumWrClients'(1) << s2_client_q)))
                   && (!(load_q || upper_due_q)
                       || (load_gnt_q == (NumWrClients'(1) << load_client_q))));

  a_load_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buffer_load |-> any_entry);

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (m_axi_awvalid_o && !m_axi_awready_i)
                   |=> (m_axi_awvalid_o && $stable(
      m_axi_awaddr_o
  ) && $stable(
      m_axi_awlen_o
  )));

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (m_axi_wvalid_o && !m_axi_wready_i)
                   |=> (m_axi_wvalid_o && $stable(
      m_axi_wdata_o
  ) && $stable(
      m_axi_wstrb_o
  ) && $stable(
      m_axi_wlast_o
  )));

  a_outstanding_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= MaxOutstanding);

  a_b_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |-> b_push_ready);

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> b_entry_valid);

  a_bid_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (m_axi_bvalid_i && axi_ready_i) |-> (m_axi_bid_i == '0));

  a_track_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((track_alloc & track_valid_q) == '0));

  a_track_free_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((track_free & ~track_valid_q) == '0));

  a_no_aw_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (job_abort_i[buffer_slot_q] && m_axi_awvalid_o) |-> aw_hold_q);

  // the shared clients leave one write for the job unit
  a_shared_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shared_count <= MaxShared);

  // a slot with a write in the tracker is not idle
  logic [NumSlots-1:0] slot_busy;

  always_comb begin
    slot_busy = '0;
    for (int i = 0; i < TrackEntries; i++) begin
      if (track_valid_q[i]) begin
        slot_busy[track_slot_q[i]] = 1'b1;
      end
    end
  end

  a_idle_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (idle_o & slot_busy) == '0);
`endif

endmodule
