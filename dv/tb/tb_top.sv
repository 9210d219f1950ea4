// ============================================================================
// tb_top.sv : four instances on the ring with memory and host
// ============================================================================

module tb_top;

  import sbg_pkg::*;
  import sbg_tb_pkg::*;

  localparam sbg_cfg_t Cfg = SbgDefaultCfg;
  localparam int unsigned ClockHigh = 870;
  localparam int unsigned ClockLow = 869;

  // --------------------------------------------------------------------------
  // Clock and cycle count
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  time  rise_time = 0;

  always begin
    #(ClockLow) rise_time = $time;
    clk = 1'b1;
    #(ClockHigh) clk = 1'b0;
  end

  // counted on the falling edge, so every rising-edge reader sees one value
  always @(negedge clk) cycle = cycle + 1;

  // --------------------------------------------------------------------------
  // Host
  // --------------------------------------------------------------------------

  // per-slot outputs of each instance, and the same by slot for the hosts
  logic [NumInst-1:0]               rst_n;
  logic [NumInst-1:0][NumSlots-1:0] irq;
  logic [NumInst-1:0][NumSlots-1:0] obs_mark;
  logic [NumInst-1:0][NumSlots-1:0] obs_work_idle;
  logic [NumInst-1:0][NumSlots-1:0] obs_term;
  logic [NumSlots-1:0][NumInst-1:0] slot_irq;

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_irq
    for (genvar i = 0; i < NumInst; i++) begin : g_inst_irq
      assign slot_irq[s][i] = irq[i][s];
    end
  end

  sbg_axil_master u_lite[NumInst] (.clk_i(clk));

  // Both hosts share each register port, and only host 0 drives the resets.
  sbg_host #(
      .Cfg (Cfg),
      .Slot(0)
  ) u_host (
      .clk_i (clk),
      .rst_no(rst_n),
      .irq_i (slot_irq[0]),
      .lite  (u_lite)
  );

  sbg_host #(
      .Cfg (Cfg),
      .Slot(1)
  ) u_host_1 (
      .clk_i (clk),
      .rst_no(),
      .irq_i (slot_irq[1]),
      .lite  (u_lite)
  );

  // --------------------------------------------------------------------------
  // Power-up
  // --------------------------------------------------------------------------

  // set once the first reset of each instance has taken effect
  bit reset_known[NumInst];

  // The reset synchronizer has no reset, so every instance is unknown until
  // its first reset takes effect, and the design's assertions are held off
  // until then.
  initial begin
    $assertoff;
    for (int i = 0; i < NumInst; i++) wait (reset_known[i]);
    $asserton;
  end

  // --------------------------------------------------------------------------
  // Edge check
  // --------------------------------------------------------------------------

  // A running neighbour or fabric samples every output, so none may change
  // between clock edges, also when rst_ni falls, except the port handshakes
  // below. Changes before the first reset has taken effect are from the
  // unknown power-up state.
  function automatic void edge_check(int unsigned inst, string port);
    if (reset_known[inst] && $time != rise_time)
      fail($sformatf(
           "edge check: instance %0d %s changed at time %0t, %0t after the rising edge",
           inst,
           port,
           $time,
           $time - rise_time
           ));
  endfunction

  // The valids and readies of the AXI4 and register ports may also fall in
  // the time step in which rst_ni of their instance falls, because the fabric
  // and the interconnect are in reset from then on.
  function automatic void handshake_edge_check(int unsigned inst, string port, logic value,
                                               time fall_time);
    if ($time == fall_time && value === 1'b0) return;
    edge_check(inst, port);
  endfunction

  initial begin
    wait (host_finished[0] && host_finished[1]);
    if (blocks_done[0] + blocks_done[1] == 0) fail("no job block ran in either slot");
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // --------------------------------------------------------------------------
  // Ring links, link i from instance i to the next
  // --------------------------------------------------------------------------

  logic                ring_valid  [NumInst];
  ring_msg_t           ring_msg    [NumInst];
  logic                ring_up     [NumInst];
  logic [NumSlots-1:0] ring_credit [NumInst];
  logic                ring_link_up[NumInst];

  // --------------------------------------------------------------------------
  // Instances
  // --------------------------------------------------------------------------

  for (genvar i = 0; i < NumInst; i++) begin : g_inst
    localparam int unsigned Prev = (i + NumInst - 1) % NumInst;
    localparam int unsigned Next = (i + 1) % NumInst;

    logic                   awvalid;
    logic                   awready;
    logic  [AxiIdWidth-1:0] awid;
    addr_t                  awaddr;
    logic  [           7:0] awlen;
    logic  [           2:0] awsize;
    logic  [           1:0] awburst;
    logic  [           3:0] awcache;
    logic  [           2:0] awprot;
    logic                   wvalid;
    logic                   wready;
    logic  [ DataWidth-1:0] wdata;
    logic  [ StrbWidth-1:0] wstrb;
    logic                   wlast;
    logic                   bvalid;
    logic                   bready;
    logic  [AxiIdWidth-1:0] bid;
    logic  [           1:0] bresp;
    logic                   arvalid;
    logic                   arready;
    logic  [AxiIdWidth-1:0] arid;
    addr_t                  araddr;
    logic  [           7:0] arlen;
    logic  [           2:0] arsize;
    logic  [           1:0] arburst;
    logic  [           3:0] arcache;
    logic  [           2:0] arprot;
    logic                   rvalid;
    logic                   rready;
    logic  [AxiIdWidth-1:0] rid;
    logic  [ DataWidth-1:0] rdata;
    logic  [           1:0] rresp;
    logic                   rlast;
    logic                   ruser;

    assign u_lite[i].rst_ni = rst_n[i];

    sbg_top #(
        .Cfg(Cfg)
    ) u_top (
        .clk_i             (clk),
        .rst_ni            (rst_n[i]),
        .instance_id_i     (inst_t'(i)),
        .s_axil_awvalid_i  (u_lite[i].awvalid),
        .s_axil_awready_o  (u_lite[i].awready),
        .s_axil_awaddr_i   (u_lite[i].awaddr),
        .s_axil_awprot_i   (u_lite[i].awprot),
        .s_axil_wvalid_i   (u_lite[i].wvalid),
        .s_axil_wready_o   (u_lite[i].wready),
        .s_axil_wdata_i    (u_lite[i].wdata),
        .s_axil_wstrb_i    (u_lite[i].wstrb),
        .s_axil_bvalid_o   (u_lite[i].bvalid),
        .s_axil_bready_i   (u_lite[i].bready),
        .s_axil_bresp_o    (u_lite[i].bresp),
        .s_axil_arvalid_i  (u_lite[i].arvalid),
        .s_axil_arready_o  (u_lite[i].arready),
        .s_axil_araddr_i   (u_lite[i].araddr),
        .s_axil_arprot_i   (u_lite[i].arprot),
        .s_axil_rvalid_o   (u_lite[i].rvalid),
        .s_axil_rready_i   (u_lite[i].rready),
        .s_axil_rdata_o    (u_lite[i].rdata),
        .s_axil_rresp_o    (u_lite[i].rresp),
        .m_axi_awvalid_o   (awvalid),
        .m_axi_awready_i   (awready),
        .m_axi_awid_o      (awid),
        .m_axi_awaddr_o    (awaddr),
        .m_axi_awlen_o     (awlen),
        .m_axi_awsize_o    (awsize),
        .m_axi_awburst_o   (awburst),
        .m_axi_awcache_o   (awcache),
        .m_axi_awprot_o    (awprot),
        .m_axi_wvalid_o    (wvalid),
        .m_axi_wready_i    (wready),
        .m_axi_wdata_o     (wdata),
        .m_axi_wstrb_o     (wstrb),
        .m_axi_wlast_o     (wlast),
        .m_axi_bvalid_i    (bvalid),
        .m_axi_bready_o    (bready),
        .m_axi_bid_i       (bid),
        .m_axi_bresp_i     (bresp),
        .m_axi_arvalid_o   (arvalid),
        .m_axi_arready_i   (arready),
        .m_axi_arid_o      (arid),
        .m_axi_araddr_o    (araddr),
        .m_axi_arlen_o     (arlen),
        .m_axi_arsize_o    (arsize),
        .m_axi_arburst_o   (arburst),
        .m_axi_arcache_o   (arcache),
        .m_axi_arprot_o    (arprot),
        .m_axi_rvalid_i    (rvalid),
        .m_axi_rready_o    (rready),
        .m_axi_rid_i       (rid),
        .m_axi_rdata_i     (rdata),
        .m_axi_rresp_i     (rresp),
        .m_axi_rlast_i     (rlast),
        .m_axi_ruser_i     (ruser),
        .ring_in_valid_i   (ring_valid[Prev]),
        .ring_in_msg_i     (ring_msg[Prev]),
        .ring_in_up_i      (ring_up[Prev]),
        .ring_in_credit_o  (ring_credit[Prev]),
        .ring_in_link_up_o (ring_link_up[Prev]),
        .ring_out_valid_o  (ring_valid[i]),
        .ring_out_msg_o    (ring_msg[i]),
        .ring_out_up_o     (ring_up[i]),
        .ring_out_credit_i (ring_credit[i]),
        .ring_out_link_up_i(ring_link_up[i]),
        .irq_o             (irq[i]),
        .obs_mark_o        (obs_mark[i]),
        .obs_work_idle_o   (obs_work_idle[i]),
        .obs_term_o        (obs_term[i])
    );

    sbg_axi_mem #(
        .Cfg     (Cfg),
        .Instance(i)
    ) u_mem (
        .clk_i          (clk),
        .rst_ni         (rst_n[i]),
        .s_axi_awvalid_i(awvalid),
        .s_axi_awready_o(awready),
        .s_axi_awid_i   (awid),
        .s_axi_awaddr_i (awaddr),
        .s_axi_awlen_i  (awlen),
        .s_axi_awsize_i (awsize),
        .s_axi_awburst_i(awburst),
        .s_axi_awcache_i(awcache),
        .s_axi_awprot_i (awprot),
        .s_axi_wvalid_i (wvalid),
        .s_axi_wready_o (wready),
        .s_axi_wdata_i  (wdata),
        .s_axi_wstrb_i  (wstrb),
        .s_axi_wlast_i  (wlast),
        .s_axi_bvalid_o (bvalid),
        .s_axi_bready_i (bready),
        .s_axi_bid_o    (bid),
        .s_axi_bresp_o  (bresp),
        .s_axi_arvalid_i(arvalid),
        .s_axi_arready_o(arready),
        .s_axi_arid_i   (arid),
        .s_axi_araddr_i (araddr),
        .s_axi_arlen_i  (arlen),
        .s_axi_arsize_i (arsize),
        .s_axi_arburst_i(arburst),
        .s_axi_arcache_i(arcache),
        .s_axi_arprot_i (arprot),
        .s_axi_rvalid_o (rvalid),
        .s_axi_rready_i (rready),
        .s_axi_rid_o    (rid),
        .s_axi_rdata_o  (rdata),
        .s_axi_rresp_o  (rresp),
        .s_axi_rlast_o  (rlast),
        .s_axi_ruser_o  (ruser)
    );

    // discovery list and header writes, seen at the ports
    sbg_cover_disc #(
        .Instance(i)
    ) u_cover_disc (
        .clk_i    (clk),
        .rst_ni   (rst_n[i]),
        .awvalid_i(awvalid),
        .awready_i(awready),
        .awaddr_i (awaddr),
        .wvalid_i (wvalid),
        .wready_i (wready),
        .wdata_i  (wdata),
        .wstrb_i  (wstrb),
        .wlast_i  (wlast)
    );

    // ------------------------------------------------------------------------
    // Cover points, on internal signals by hierarchical reference
    // ------------------------------------------------------------------------

    // A synthesis netlist has none of these signals.
`ifndef SBG_NETLIST
    // one cover instance per slot, so each slot's job phases count
    for (genvar s = 0; s < NumSlots; s++) begin : g_cover
      sbg_cover_inst #(
          .Cfg(Cfg)
      ) u_cover (
          .clk_i               (clk),
          .rst_ni              (rst_n[i]),
          .job_state_i         (u_top.u_job.g_slot[s].u_slot.state_q),
          .job_status_i        (job_status_e'(u_top.u_job.g_slot[s].u_slot.status_q)),
          .host_abort_i        (u_top.u_job.g_slot[s].u_slot.host_abort),
          .abort_enter_i       (u_top.u_job.g_slot[s].u_slot.abort_enter),
          .job_load_i          (u_top.job_load[s]),
          .ref_go_i            (u_top.ref_go[s]),
          .rd_rsp_valid_i      (u_top.rd_rsp_valid & {NumRdClients{u_top.rd_rsp.slot == s}}),
          .rd_rsp_err_i        (u_top.rd_rsp.err),
          .rd_rsp_poison_i     (u_top.rd_rsp.poison),
          .fault_valid_i       (u_top.mem_fault_valid && (u_top.mem_fault.slot == s)),
          .fault_i             (u_top.mem_fault),
          .ranges_i            (u_top.job_ranges[s]),
          .tags_in_use_i       (u_top.u_mem.u_rd.in_use_q),
          .scan_ingest_count_i (32'(u_top.u_mem.u_rd.scan_ingest_count_q)),
          .mshr_free_zero_i    (u_top.u_markbit.u_miss.mshr_free_q == '0),
          .pool_free_zero_i    (u_top.u_markbit.u_miss.pool_free_q == '0),
          .stage2_valid_i      (u_top.u_markbit.s2_valid_q),
          .stage2_locked_i     (u_top.u_markbit.s2_locked),
          .victim_i            (u_top.u_markbit.ev_victim),
          .set_dirty_i         (u_top.u_markbit.u_tags.dirty_q[u_top.u_markbit.s2_set]),
          .victim_way_i        (u_top.u_markbit.victim_way),
          .hit_in_flight_i     (u_top.u_markbit.s34_busy != '0),
          .spill_i             (u_top.u_stack.spill_commit),
          .fill_i              (u_top.u_stack.fill_issue),
          .overflow_i          (u_top.stack_overflow[s]),
          .credit_zero_i       (u_top.u_ring.credit_q[s] == '0),
          .credit_short_i      (u_top.u_ring.credit_q[s] == 1),
          .pass_waiting_i      (u_top.u_ring.head_pass[s]),
          .pass_send_i         (u_top.u_ring.pass_send[s]),
          .own_waiting_i       (u_top.u_ring.egress_fifo_valid[s] || u_top.ctl_out_valid[s]),
          .ring_local_valid_i  (u_top.ring_local_valid),
          .filter_local_valid_i(u_top.filter_local_valid),
          .desc_fill_request_i (u_top.u_scanner.u_object.need_any),
          .desc_fill_pending_i (u_top.u_scanner.u_object.fill_pending),
          .live_alloc_miss_i   (u_top.u_livebytes.alloc_miss_fire),
          .live_victim_found_i (u_top.u_livebytes.victim_found),
          .live_evict_dirty_i  (u_top.u_livebytes.victim_dirty),
          .live_add_in_flight_i(u_top.u_livebytes.s1_valid_q),
          .satb_cfg_i          (u_top.satb_cfg[s]),
          .satb_cons_i         (u_top.satb_cons[s])
      );
    end

    sbg_cover_slots u_cover_slots (
        .clk_i         (clk),
        .rst_ni        (rst_n[i]),
        .split_i       (u_top.split),
        .victim_i      (u_top.u_markbit.ev_victim),
        .victim_valid_i(u_top.u_markbit.s2_valid[u_top.u_markbit.victim_way]),
        .victim_slot_i (u_top.u_markbit.victim_slot),
        .request_slot_i(u_top.u_markbit.s2_slot),
        .clear_i       (u_top.u_markbit.flush_clear || (u_top.u_markbit.kill != '0)),
        .array_full_i  (u_top.u_stack.array_full),
        .both_used_i   ((u_top.u_stack.used_q[0] != '0) && (u_top.u_stack.used_q[1] != '0)),
        .credit_short_i({u_top.u_ring.credit_q[1] < 3, u_top.u_ring.credit_q[0] < 3}),
        .waiting_i     (u_top.u_ring.egress_fifo_valid | u_top.u_ring.head_pass | u_top.ctl_out_valid)
    );

    sbg_perf_inst #(
        .Cfg     (Cfg),
        .Instance(i)
    ) u_perf (
        .clk_i             (clk),
        .rst_ni            (rst_n[i]),
        .tags_in_use_i     (u_top.u_mem.u_rd.in_use_q),
        .scan_ingest_tags_i(32'(u_top.u_mem.u_rd.scan_ingest_count_q)),
        .mshrs_free_i      (32'(u_top.u_markbit.u_miss.mshr_free_q)),
        .miss_alloc_i      (u_top.u_markbit.alloc),
        .spill_i           (u_top.u_stack.spill_commit),
        .fill_i            (u_top.u_stack.fill_issue),
        .mark_i            (obs_mark[i]),
        .local_valid_i     (u_top.filter_local_valid),
        .local_ready_i     (u_top.filter_local_ready),
        .ring_valid_i      (u_top.ring_local_valid),
        .ring_ready_i      (u_top.ring_local_ready),
        .pop_valid_i       (u_top.pop_valid),
        .pop_ready_i       (u_top.pop_ready)
    );
`endif

    // ------------------------------------------------------------------------
    // Spill writes in flight and watched heap lines, for the host mutators
    // ------------------------------------------------------------------------

    bit          spill_queue[NumSlots][$];
    int unsigned write_slots[$];

    always @(negedge rst_n[i]) write_slots.delete();

    // B responses come back in order, because every write carries ID 0. The
    // port carries no slot, so each write goes to the slot whose memory it hits.
    always @(posedge clk or negedge rst_n[i]) begin : p_mutator_view
      int unsigned open_count;
      addr_t       line;
      int unsigned slot;
      if (!rst_n[i]) begin
        for (int s = 0; s < NumSlots; s++) begin
          spill_queue[s].delete();
          spill_open[s][i] = 0;
        end
      end else begin
        if (bvalid && bready && write_slots.size() != 0) begin
          slot = write_slots.pop_front();
          if (spill_queue[slot].size() != 0) void'(spill_queue[slot].pop_front());
        end
        if (awvalid && awready) begin
          slot = slot_of(awaddr);
          write_slots.push_back(slot);
          spill_queue[slot].push_back(in_range(slot, i, RngSpill, awaddr));
        end
        for (int s = 0; s < NumSlots; s++) begin
          open_count = 0;
          foreach (spill_queue[s][k]) open_count += spill_queue[s][k];
          spill_open[s][i] = open_count;
        end
        line = line_of(araddr);
        slot = slot_of(araddr);
        if (arvalid && arready && line_watch[slot].exists(line) && !line_read[slot].exists(line))
          line_read[slot][line] = cycle;
      end
    end

    // ------------------------------------------------------------------------
    // Descriptor fetch and first read of the job, seen at the memory port
    // ------------------------------------------------------------------------

    logic [AxiIdWidth-1:0] desc_id[NumSlots];

    // Only the descriptor read of a slot is open during its fetch, so its ID
    // names its beats.
    always @(posedge clk) begin : p_phase_view
      int unsigned slot;
      if (rst_n[i]) begin
        if (arvalid && arready) begin
          slot = slot_of(araddr);
          if (!in_range(slot, i, RngJobRing, araddr)) begin
            if (run_read_cycle[slot][i] == 0) run_read_cycle[slot][i] = cycle;
          end else if (desc_ar_cycle[slot][i] == 0) begin
            desc_ar_cycle[slot][i] = cycle;
            desc_id[slot] = arid;
          end
        end
        for (int s = 0; s < NumSlots; s++)
        if (rvalid && rready && rlast && rid == desc_id[s] && desc_ar_cycle[s][i] != 0 &&
            desc_data_cycle[s][i] == 0)
          desc_data_cycle[s][i] = cycle;
      end
    end

    // ------------------------------------------------------------------------
    // Reset behaviour of the instance
    // ------------------------------------------------------------------------

    int unsigned reset_cycles = 0;

    // Rising edges with rst_ni low are counted before this one, so the reset
    // values are checked from the third, and those of the link, the
    // interrupts and the activity outputs from the fourth.
    always @(posedge clk) begin
      if (!rst_n[i]) begin
        if (reset_cycles < 8) reset_cycles <= reset_cycles + 1;
        if (reset_cycles >= ResetRunEdges) reset_known[i] = 1'b1;
        if (reset_cycles >= ResetLinkEdges &&
            (ring_valid[i] || ring_up[i] || ring_credit[Prev] != '0 || ring_link_up[Prev]))
          fail($sformatf("instance %0d: ring output high in reset", i));
        if (reset_cycles >= ResetLinkEdges && irq[i] != '0)
          fail($sformatf("instance %0d: irq high in reset", i));
        if (reset_cycles >= ResetLinkEdges &&
            (obs_mark[i] != '0 || obs_term[i] != '0 || obs_work_idle[i] != '1))
          fail($sformatf("instance %0d: activity outputs not at their reset values", i));
      end else begin
        reset_cycles <= 0;
      end
    end

    // ------------------------------------------------------------------------
    // Reset valid check
    // ------------------------------------------------------------------------

    // The ten port handshakes must be low at every rising edge with rst_ni
    // low and at the first ResetReleaseEdges edges after it rises. The check
    // is armed from time 0, so it covers power-up before any reset has taken
    // effect, and a pulse that no edge sees arms it too.
    localparam int unsigned NumHandshakes = 10;

    bit          handshakes_held = 1'b1;
    int unsigned edges_since_rise = 0;
    time         reset_fall_time = 0;

    always @(negedge rst_n[i]) begin
      handshakes_held  = 1'b1;
      edges_since_rise = 0;
      reset_fall_time  = $time;
    end

    always @(posedge clk) begin : p_reset_valid
      logic  [NumHandshakes-1:0] levels;
      string                     names  [NumHandshakes];
      if (handshakes_held) begin
        reset_valid_edges[i]++;
        if (rst_n[i] === 1'b1) edges_since_rise++;
        levels = {
          rready,
          bready,
          u_lite[i].arready,
          u_lite[i].wready,
          u_lite[i].awready,
          arvalid,
          awvalid,
          wvalid,
          u_lite[i].bvalid,
          u_lite[i].rvalid
        };
        names = '{
            "s_axil_rvalid_o",
            "s_axil_bvalid_o",
            "m_axi_wvalid_o",
            "m_axi_awvalid_o",
            "m_axi_arvalid_o",
            "s_axil_awready_o",
            "s_axil_wready_o",
            "s_axil_arready_o",
            "m_axi_bready_o",
            "m_axi_rready_o"
        };
        for (int k = 0; k < NumHandshakes; k++) begin
          if (levels[k] !== 1'b0)
            fail($sformatf(
                 "reset valid check: instance %0d %s is %b at time %0t, %s",
                 i,
                 names[k],
                 levels[k],
                 $time,
                 edges_since_rise == 0 ? "an edge with rst_ni low" :
                     $sformatf("edge %0d after rst_ni rose", edges_since_rise)
                 ));
        end
        if (edges_since_rise >= ResetReleaseEdges) handshakes_held = 1'b0;
      end
    end

    // ------------------------------------------------------------------------
    // Outputs change only at rising edges
    // ------------------------------------------------------------------------

    always @(u_top.s_axil_awready_o)
      handshake_edge_check(i, "s_axil_awready_o", u_top.s_axil_awready_o, reset_fall_time);
    always @(u_top.s_axil_wready_o)
      handshake_edge_check(i, "s_axil_wready_o", u_top.s_axil_wready_o, reset_fall_time);
    always @(u_top.s_axil_bvalid_o)
      handshake_edge_check(i, "s_axil_bvalid_o", u_top.s_axil_bvalid_o, reset_fall_time);
    always @(u_top.s_axil_bresp_o) edge_check(i, "s_axil_bresp_o");
    always @(u_top.s_axil_arready_o)
      handshake_edge_check(i, "s_axil_arready_o", u_top.s_axil_arready_o, reset_fall_time);
    always @(u_top.s_axil_rvalid_o)
      handshake_edge_check(i, "s_axil_rvalid_o", u_top.s_axil_rvalid_o, reset_fall_time);
    always @(u_top.s_axil_rdata_o) edge_check(i, "s_axil_rdata_o");
    always @(u_top.s_axil_rresp_o) edge_check(i, "s_axil_rresp_o");
    always @(u_top.m_axi_awvalid_o)
      handshake_edge_check(i, "m_axi_awvalid_o", u_top.m_axi_awvalid_o, reset_fall_time);
    always @(u_top.m_axi_awid_o) edge_check(i, "m_axi_awid_o");
    always @(u_top.m_axi_awaddr_o) edge_check(i, "m_axi_awaddr_o");
    always @(u_top.m_axi_awlen_o) edge_check(i, "m_axi_awlen_o");
    always @(u_top.m_axi_awsize_o) edge_check(i, "m_axi_awsize_o");
    always @(u_top.m_axi_awburst_o) edge_check(i, "m_axi_awburst_o");
    always @(u_top.m_axi_awcache_o) edge_check(i, "m_axi_awcache_o");
    always @(u_top.m_axi_awprot_o) edge_check(i, "m_axi_awprot_o");
    always @(u_top.m_axi_wvalid_o)
      handshake_edge_check(i, "m_axi_wvalid_o", u_top.m_axi_wvalid_o, reset_fall_time);
    always @(u_top.m_axi_wdata_o) edge_check(i, "m_axi_wdata_o");
    always @(u_top.m_axi_wstrb_o) edge_check(i, "m_axi_wstrb_o");
    always @(u_top.m_axi_wlast_o) edge_check(i, "m_axi_wlast_o");
    always @(u_top.m_axi_bready_o)
      handshake_edge_check(i, "m_axi_bready_o", u_top.m_axi_bready_o, reset_fall_time);
    always @(u_top.m_axi_arvalid_o)
      handshake_edge_check(i, "m_axi_arvalid_o", u_top.m_axi_arvalid_o, reset_fall_time);
    always @(u_top.m_axi_arid_o) edge_check(i, "m_axi_arid_o");
    always @(u_top.m_axi_araddr_o) edge_check(i, "m_axi_araddr_o");
    always @(u_top.m_axi_arlen_o) edge_check(i, "m_axi_arlen_o");
    always @(u_top.m_axi_arsize_o) edge_check(i, "m_axi_arsize_o");
    always @(u_top.m_axi_arburst_o) edge_check(i, "m_axi_arburst_o");
    always @(u_top.m_axi_arcache_o) edge_check(i, "m_axi_arcache_o");
    always @(u_top.m_axi_arprot_o) edge_check(i, "m_axi_arprot_o");
    always @(u_top.m_axi_rready_o)
      handshake_edge_check(i, "m_axi_rready_o", u_top.m_axi_rready_o, reset_fall_time);
    always @(u_top.ring_in_credit_o) edge_check(i, "ring_in_credit_o");
    always @(u_top.ring_in_link_up_o) edge_check(i, "ring_in_link_up_o");
    always @(u_top.ring_out_valid_o) edge_check(i, "ring_out_valid_o");
    always @(u_top.ring_out_msg_o) edge_check(i, "ring_out_msg_o");
    always @(u_top.ring_out_up_o) edge_check(i, "ring_out_up_o");
    always @(u_top.irq_o) edge_check(i, "irq_o");
    always @(u_top.obs_mark_o) edge_check(i, "obs_mark_o");
    always @(u_top.obs_work_idle_o) edge_check(i, "obs_work_idle_o");
    always @(u_top.obs_term_o) edge_check(i, "obs_term_o");

    // link and memory port levels for the host
    always_comb begin
      ring_out_valid_now[i]  = ring_valid[i];
      ring_in_credit_now[i]  = ring_credit[Prev];
      ring_out_up_now[i]     = ring_up[i];
      ring_in_link_up_now[i] = ring_link_up[Prev];
      axi_valid_now[i]       = {wvalid, awvalid, arvalid};
      axi_ready_now[i]       = {wready, awready, arready};
    end

    // link down at the sender or the receiver, job or none
    always @(posedge clk) begin
      if (!ring_up[i]) sender_down_cycle[i] = cycle;
      if (!ring_link_up[i]) receiver_down_cycle[i] = cycle;
    end

    // ------------------------------------------------------------------------
    // Link from this instance to the next: credits and messages per channel
    // ------------------------------------------------------------------------

    int unsigned      down_cycles = 0;
    int unsigned      need;
    bit               in_up_q = 1'b0;
    bit               out_link_up_q = 1'b0;

    // REFs that entered this instance for another, per channel and source, in
    // arrival order
    ring_msg_fields_t passing[NumSlots][NumInst][$];

    // Link outputs are defined only from the fourth edge of the first reset,
    // which matters from a two-state random start.
    bit          link_checked = 1'b0;

    always @(posedge clk) if (reset_known[i]) link_checked <= 1'b1;

    // Either link of the instance falling while a job block runs, for both
    // slots, because the link levels are shared
    always @(posedge clk) begin : p_link_down
      if (rst_n[i] && ((in_up_q && !ring_up[Prev]) || (out_link_up_q && !ring_link_up[i]))) begin
        for (int s = 0; s < NumSlots; s++)
        if (block_active[s] && link_down_cycle[s][i] == 0) link_down_cycle[s][i] = cycle;
      end
      in_up_q       <= ring_up[Prev];
      out_link_up_q <= ring_link_up[i];
    end

    // Pass-through REFs of one source and channel leave in the order in which
    // they came in. A REF may be dropped on the way, by an abort or a stale
    // tag, but never overtaken or made up.
    always @(posedge clk) begin : p_link_order
      ring_msg_fields_t msg;
      int               found;
      if (!rst_n[i]) begin
        for (int c = 0; c < NumSlots; c++) for (int s = 0; s < NumInst; s++) passing[c][s].delete();
      end else begin
        if (ring_valid[Prev] && !$isunknown(ring_msg[Prev])) begin
          msg = ring_msg_fields_t'(ring_msg[Prev]);
          if (msg.mtype == MsgRef && msg.dst != inst_t'(i))
            passing[msg.slot][msg.src].push_back(msg);
          if (msg.mtype == MsgRef && msg.dst == inst_t'(i) && msg.tag == current_tag[msg.slot])
            ref_in_cycle[msg.slot][i] = cycle;
        end
        if (ring_valid[i] && ring_link_up[i] && !$isunknown(ring_msg[i])) begin
          msg = ring_msg_fields_t'(ring_msg[i]);
          if (msg.mtype == MsgRef && msg.src != inst_t'(i)) begin
            found = -1;
            for (int k = 0; k < passing[msg.slot][msg.src].size() && found < 0; k++)
              if (passing[msg.slot][msg.src][k] == msg) found = k;
            if (found < 0)
              fail($sformatf(
                   "link %0d channel %0d: REF from %0d to %0d granule %09h never came in, or was overtaken",
                   i,
                   msg.slot,
                   msg.src,
                   msg.dst,
                   msg.body[35:0]
                   ));
            else for (int k = 0; k <= found; k++) void'(passing[msg.slot][msg.src].pop_front());
          end
        end
      end
    end

    // Credits are counted per channel. A sender may take two cycles to see
    // link-up fall, and the message is then dropped.
    always @(posedge clk) begin : p_link
      ring_msg_fields_t msg;
      int unsigned      ch;
      if (!rst_n[i]) for (int s = 0; s < NumSlots; s++) abort_sent[s][i].delete();
      if (!ring_link_up[i]) begin
        for (int s = 0; s < NumSlots; s++) link_credits[s][i] = 0;
        if (down_cycles < 4) down_cycles <= down_cycles + 1;
        if (ring_valid[i] && down_cycles >= 2)
          fail($sformatf("link %0d: message sent while the link is down", i));
      end else begin
        down_cycles <= 0;
        // A pulse of this cycle is counted before the message, so a sender
        // that adds it in the same cycle is not flagged.
        for (int s = 0; s < NumSlots; s++) if (ring_credit[i][s]) link_credits[s][i]++;
        if (ring_valid[i] && link_checked && !$isunknown(ring_msg[i])) begin
          msg = ring_msg_fields_t'(ring_msg[i]);
          ch  = int'(msg.slot);
          if (link_credits[ch][i] == 0) begin
            fail($sformatf("link %0d channel %0d: message sent without a credit", i, ch));
          end else begin
            need = msg.mtype == MsgAbort ? 1 : msg.mtype == MsgRef && msg.src != inst_t'(i) ? 2 : 3;
            if (link_credits[ch][i] < need)
              fail($sformatf(
                   "link %0d channel %0d: %s from %0d sent with %0d credits, needs %0d",
                   i,
                   ch,
                   msg.mtype.name(),
                   msg.src,
                   link_credits[ch][i],
                   need
                   ));
            link_credits[ch][i]--;
          end
        end
        for (int s = 0; s < NumSlots; s++)
        if (link_credits[s][i] > Cfg.RingDepth)
          fail($sformatf("link %0d channel %0d: %0d credits returned", i, s, link_credits[s][i]));
      end

      if (ring_valid[i] && link_checked) begin
        if ($isunknown(ring_msg[i])) fail($sformatf("link %0d: unknown bits in a message", i));
        msg = ring_msg_fields_t'(ring_msg[i]);
        ch  = int'(msg.slot);
        own_ref_run[ch][i] = msg.mtype == MsgRef && msg.src == inst_t'(i) ? own_ref_run[ch][i] + 1 : 0;
        if (trace_ring)
          note($sformatf(
               "link %0d: %s slot %0d src %0d dst %0d flag %0d tag %02h body %014h",
               i,
               msg.mtype.name(),
               msg.slot,
               msg.src,
               msg.dst,
               msg.flag,
               msg.tag,
               msg.body
               ));
        case (msg.mtype)
          MsgRef: begin
            if (msg.dst == inst_t'(i) || msg.src == inst_t'(Next))
              fail($sformatf("link %0d: REF from %0d to %0d passed its end", i, msg.src, msg.dst));
            if (msg.tag == current_tag[ch]) begin
              if (msg.src == inst_t'(i)) begin
                refs_sent[ch][msg.dst]++;
                if (!go_seen[ch][i])
                  fail($sformatf("slot %0d instance %0d: REF sent before the second START pass",
                                 ch, i));
              end
              if (msg.dst == inst_t'(Next)) refs_arrived[ch][msg.dst]++;
            end
          end
          MsgStart: begin
            // Instance 0 may send its own REFs once the first pass is back.
            if (!msg.flag && msg.tag == current_tag[ch] && Next == 0) go_seen[ch][0] = 1'b1;
            if (msg.flag && msg.tag == current_tag[ch]) begin
              if (i == 0) go_seen[ch][0] = 1'b1;
              go_seen[ch][Next] = 1'b1;
            end
          end
          MsgAbort: begin
            if (msg.tag == current_tag[ch] && abort_msg_cycle[ch][Next] == 0)
              abort_msg_cycle[ch][Next] = cycle;
            if (abort_sent[ch][i].exists(int'(msg.tag)))
              fail($sformatf("slot %0d instance %0d: second ABORT for tag %02h", ch, i, msg.tag));
            abort_sent[ch][i][int'(msg.tag)] = 1'b1;
          end
          MsgDone: begin
            if (msg.tag == current_tag[ch] && done_msg_cycle[ch][Next] == 0)
              done_msg_cycle[ch][Next] = cycle;
          end
          MsgToken: if (msg.tag == current_tag[ch]) token_out_cycle[ch][i] = cycle;
          default:  fail($sformatf("link %0d: message type %0d", i, msg.mtype));
        endcase
      end
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_cover_ring
    sbg_cover_ring #(
        .Slot(s)
    ) u_cover_ring (
        .clk_i         (clk),
        .rst_ni        (rst_n[0]),
        .start_valid_i (ring_valid[0]),
        .start_msg_i   (ring_msg[0]),
        .return_valid_i(ring_valid[NumInst-1]),
        .return_msg_i  (ring_msg[NumInst-1]),
        .term_i        (obs_term[0][s])
    );
  end

  // --------------------------------------------------------------------------
  // Marks, termination and its latency, per slot
  // --------------------------------------------------------------------------

  logic [NumSlots-1:0][NumInst-1:0] idle_q = '0;
  longint unsigned                  last_idle_rise[NumSlots];
  longint unsigned                  last_mark[NumSlots][NumInst];
  longint unsigned                  last_idle_change[NumSlots][NumInst];

  always @(posedge clk) begin
    for (int s = 0; s < NumSlots; s++) begin
      for (int i = 0; i < NumInst; i++) begin
        if (obs_mark[i][s]) begin
          marks[s][i]++;
          last_mark[s][i] = cycle;
          if (measuring) mark_times[s][i].push_back(cycle);
        end
        if (obs_work_idle[i][s] && !idle_q[s][i]) last_idle_rise[s] = cycle;
        if (obs_work_idle[i][s] != idle_q[s][i]) last_idle_change[s][i] = cycle;
        if (obs_term[i][s] && block_active[s] && done_cycle[s][i] == 0) done_cycle[s][i] = cycle;
        work_idle[s][i] = obs_work_idle[i][s];
        idle_q[s][i] <= obs_work_idle[i][s];
      end

      if (terminated[s] && (obs_mark[0][s] || obs_mark[1][s] || obs_mark[2][s] || obs_mark[3][s]))
        fail($sformatf("slot %0d: granule marked after termination", s));

      if (obs_term[0][s] && block_active[s] && !terminated[s]) begin
        terminated[s]   = 1'b1;
        term_latency[s] = cycle - last_idle_rise[s];
        for (int i = 0; i < NumInst; i++) begin
          if (!obs_work_idle[i][s])
            fail($sformatf("slot %0d: termination with work on instance %0d", s, i));
          if (refs_sent[s][i] != refs_arrived[s][i])
            fail($sformatf(
                 "slot %0d: termination with %0d REFs to instance %0d on the ring",
                 s,
                 refs_sent[s][i] - refs_arrived[s][i],
                 i
                 ));
          if (!satb_closed[s][i])
            fail($sformatf("slot %0d: termination before SATB ring %0d was closed", s, i));
          if (reads_open[s][i] != 0)
            fail($sformatf("slot %0d: termination with %0d reads open on instance %0d", s,
                           reads_open[s][i], i));
        end
      end
    end
  end

  // where a job that never terminated stopped
  final begin
    for (int s = 0; s < NumSlots; s++) begin
      if (!block_active[s] || terminated[s]) continue;
      for (int i = 0; i < NumInst; i++)
      note($sformatf(
           "slot %0d instance %0d: last mark at %0d, work idle %0d since %0d",
           s,
           i,
           last_mark[s][i],
           idle_q[s][i],
           last_idle_change[s][i]
           ));
    end
  end

endmodule
