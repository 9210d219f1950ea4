// ============================================================================
// sbg_mem.sv : memory request unit, AXI4 master
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_mem
  import sbg_pkg::*;
#(
    parameter sbg_cfg_t Cfg      = SbgDefaultCfg,
    parameter type      rd_req_t = mem_rd_req_t,
    parameter type      rd_rsp_t = mem_rd_rsp_t,
    parameter type      wr_req_t = mem_wr_req_t
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input mem_range_t [NumSlots-1:0][NumRanges-1:0] ranges_i,
    input logic       [NumSlots-1:0]                job_load_i,
    input logic       [NumSlots-1:0]                job_abort_i,

    // read clients
    input  logic    [  NumRdClients-1:0] rd_req_valid_i,
    input  rd_req_t [  NumRdClients-1:0] rd_req_i,
    output logic    [  NumRdClients-1:0] rd_req_ready_o,
    output logic    [  NumRdClients-1:0] rd_rsp_valid_o,
    output rd_rsp_t                      rd_rsp_o,
    input  logic    [NumRoomClasses-1:0] rd_room_i,
    input  addr_t   [  NumRdClients-1:0] rd_fault_addr_i,

    // write clients
    input  logic    [NumWrClients-1:0] wr_req_valid_i,
    input  wr_req_t [NumWrClients-1:0] wr_req_i,
    output logic    [NumWrClients-1:0] wr_req_ready_o,

    // status
    output logic       [NumSlots-1:0] rd_idle_o,
    output logic       [NumSlots-1:0] wr_idle_o,
    output logic                      fault_valid_o,
    output mem_fault_t                fault_o,

    // AXI4 master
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
    output logic                   m_axi_arvalid_o,
    input  logic                   m_axi_arready_i,
    output logic  [AxiIdWidth-1:0] m_axi_arid_o,
    output addr_t                  m_axi_araddr_o,
    output logic  [           7:0] m_axi_arlen_o,
    output logic  [           2:0] m_axi_arsize_o,
    output logic  [           1:0] m_axi_arburst_o,
    output logic  [           3:0] m_axi_arcache_o,
    output logic  [           2:0] m_axi_arprot_o,
    input  logic                   m_axi_rvalid_i,
    output logic                   m_axi_rready_o,
    input  logic  [AxiIdWidth-1:0] m_axi_rid_i,
    input  logic  [ DataWidth-1:0] m_axi_rdata_i,
    input  logic  [           1:0] m_axi_rresp_i,
    input  logic                   m_axi_rlast_i,
    input  logic                   m_axi_ruser_i
);
  /* verilator lint_on SYNCASYNCNET */

  // Writes are tracked from acceptance to response: up to MaxWrites issued
  // and one in the write buffer.
  localparam int unsigned TrackEntries = Cfg.MaxWrites + 1;
  localparam int unsigned LineLsb = 6;

  logic                                                 axi_ready_q;
  logic       [TrackEntries-1:0]                        track_valid;
  addr_t                                                wr_head_addr;
  slot_t                                                wr_head_slot;
  logic                                                 wr_head_wait;
  logic       [TrackEntries-1:0][AddrWidth-LineLsb-1:0] track_line;
  slot_t      [TrackEntries-1:0]                        track_slot;

  logic       [NumSlots-1:0]                            rd_range_fault;
  addr_t      [NumSlots-1:0]                            rd_range_fault_addr;
  logic                                                 rd_data_fault;
  slot_t                                                rd_data_fault_slot;
  mem_fault_e                                           rd_data_fault_kind;
  logic       [$clog2(NumRdClients)-1:0]                rd_data_fault_client;
  logic                                                 wr_range_fault;
  slot_t                                                wr_range_fault_slot;
  addr_t                                                wr_range_fault_addr;
  logic                                                 wr_resp_fault;
  slot_t                                                wr_resp_fault_slot;
  mem_fault_e                                           wr_resp_fault_kind;
  addr_t                                                wr_resp_fault_addr;

  // ==========================================================================
  // Ready of R and B
  // ==========================================================================

  // One flop serves rready and bready, low in reset and high after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_ready_q <= 1'b0;
    end else begin
      axi_ready_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Reads
  // ==========================================================================

  sbg_mem_rd #(
      .Cfg         (Cfg),
      .rd_req_t    (rd_req_t),
      .rd_rsp_t    (rd_rsp_t),
      .TrackEntries(TrackEntries)
  ) u_rd (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ranges_i          (ranges_i),
      .job_load_i        (job_load_i),
      .job_abort_i       (job_abort_i),
      .rd_req_valid_i    (rd_req_valid_i),
      .rd_req_i          (rd_req_i),
      .rd_req_ready_o    (rd_req_ready_o),
      .rd_rsp_valid_o    (rd_rsp_valid_o),
      .rd_rsp_o          (rd_rsp_o),
      .rd_room_i         (rd_room_i),
      .track_valid_i     (track_valid),
      .track_line_i      (track_line),
      .track_slot_i      (track_slot),
      .wr_head_addr_i    (wr_head_addr),
      .wr_head_slot_i    (wr_head_slot),
      .wr_head_wait_o    (wr_head_wait),
      .axi_ready_i       (axi_ready_q),
      .m_axi_arvalid_o   (m_axi_arvalid_o),
      .m_axi_arready_i   (m_axi_arready_i),
      .m_axi_arid_o      (m_axi_arid_o),
      .m_axi_araddr_o    (m_axi_araddr_o),
      .m_axi_arlen_o     (m_axi_arlen_o),
      .m_axi_arsize_o    (m_axi_arsize_o),
      .m_axi_arburst_o   (m_axi_arburst_o),
      .m_axi_arcache_o   (m_axi_arcache_o),
      .m_axi_arprot_o    (m_axi_arprot_o),
      .m_axi_rvalid_i    (m_axi_rvalid_i),
      .m_axi_rready_o    (m_axi_rready_o),
      .m_axi_rid_i       (m_axi_rid_i),
      .m_axi_rdata_i     (m_axi_rdata_i),
      .m_axi_rresp_i     (m_axi_rresp_i),
      .m_axi_rlast_i     (m_axi_rlast_i),
      .m_axi_ruser_i     (m_axi_ruser_i),
      .idle_o             (rd_idle_o),
      .range_fault_o      (rd_range_fault),
      .range_fault_addr_o (rd_range_fault_addr),
      .data_fault_o       (rd_data_fault),
      .data_fault_slot_o  (rd_data_fault_slot),
      .data_fault_kind_o  (rd_data_fault_kind),
      .data_fault_client_o(rd_data_fault_client)
  );

  // ==========================================================================
  // Writes
  // ==========================================================================

  sbg_mem_wr #(
      .Cfg         (Cfg),
      .wr_req_t    (wr_req_t),
      .TrackEntries(TrackEntries)
  ) u_wr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ranges_i          (ranges_i),
      .job_abort_i       (job_abort_i),
      .wr_req_valid_i    (wr_req_valid_i),
      .wr_req_i          (wr_req_i),
      .wr_req_ready_o    (wr_req_ready_o),
      .track_valid_o     (track_valid),
      .track_line_o      (track_line),
      .track_slot_o      (track_slot),
      .head_addr_o       (wr_head_addr),
      .head_slot_o       (wr_head_slot),
      .head_wait_i       (wr_head_wait),
      .axi_ready_i       (axi_ready_q),
      .m_axi_awvalid_o   (m_axi_awvalid_o),
      .m_axi_awready_i   (m_axi_awready_i),
      .m_axi_awid_o      (m_axi_awid_o),
      .m_axi_awaddr_o    (m_axi_awaddr_o),
      .m_axi_awlen_o     (m_axi_awlen_o),
      .m_axi_awsize_o    (m_axi_awsize_o),
      .m_axi_awburst_o   (m_axi_awburst_o),
      .m_axi_awcache_o   (m_axi_awcache_o),
      .m_axi_awprot_o    (m_axi_awprot_o),
      .m_axi_wvalid_o    (m_axi_wvalid_o),
      .m_axi_wready_i    (m_axi_wready_i),
      .m_axi_wdata_o     (m_axi_wdata_o),
      .m_axi_wstrb_o     (m_axi_wstrb_o),
      .m_axi_wlast_o     (m_axi_wlast_o),
      .m_axi_bvalid_i    (m_axi_bvalid_i),
      .m_axi_bready_o    (m_axi_bready_o),
      .m_axi_bid_i       (m_axi_bid_i),
      .m_axi_bresp_i     (m_axi_bresp_i),
      .idle_o            (wr_idle_o),
      .range_fault_o     (wr_range_fault),
      .range_fault_slot_o(wr_range_fault_slot),
      .range_fault_addr_o(wr_range_fault_addr),
      .resp_fault_o      (wr_resp_fault),
      .resp_fault_slot_o (wr_resp_fault_slot),
      .resp_fault_kind_o (wr_resp_fault_kind),
      .resp_fault_addr_o (wr_resp_fault_addr)
  );

  // ==========================================================================
  // Faults
  // ==========================================================================

  // Each slot keeps one fault until it is reported, so that a fault of one
  // slot never hides the other's. A later fault of a slot that still keeps one
  // is dropped, because the first already ends its job. A read fault is
  // reported two cycles after its first beat, unless a kept fault goes first,
  // in which case it is kept with that address.
  typedef struct packed {
    logic       valid;
    mem_fault_e kind;
    addr_t      addr;
    logic       write;
  } kept_fault_t;

  kept_fault_t [NumSlots-1:0] kept_q;
  kept_fault_t [NumSlots-1:0] fresh;
  addr_t                      client_addr;
  kept_fault_t                read_fault;
  logic        [NumSlots-1:0] kept_valid;
  logic                       report_kept;
  slot_t                      report_slot;
  slot_t                      turn_q;

  // client address of the read fault
  always_comb begin
    client_addr = '0;
    for (int c = 0; c < NumRdClients; c++) begin
      if (rd_data_fault_client == ($clog2(NumRdClients))'(c)) begin
        client_addr = rd_fault_addr_i[c];
      end
    end
  end

  // The scanner adds its fault address in two stages, so every read fault
  // waits a cycle here. The other clients present their address in the cycle
  // after the first beat, and it is taken then. The scanner's is taken a
  // cycle later, straight from its port.
  logic       late_fault_q;
  slot_t      late_slot_q;
  mem_fault_e late_kind_q;
  logic       late_scan_q;
  addr_t      late_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_fault_q <= 1'b0;
    end else begin
      late_fault_q <= rd_data_fault;
    end
  end

  always_ff @(posedge clk_i) begin
    late_slot_q <= rd_data_fault_slot;
    late_kind_q <= rd_data_fault_kind;
    late_scan_q <= rd_data_fault_client == ($clog2(NumRdClients))'(RdScan);
    late_addr_q <= client_addr;
  end

  assign read_fault = '{
      valid: late_fault_q,
      kind: late_kind_q,
      addr: late_scan_q ? rd_fault_addr_i[RdScan] : late_addr_q,
      write: 1'b0
  };

  // new faults of each slot, the write response first
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      fresh[s] = '0;
      if (wr_range_fault && (wr_range_fault_slot == slot_t'(s))) begin
        fresh[s] = '{valid: 1'b1, kind: FaultRange, addr: wr_range_fault_addr, write: 1'b1};
      end
      if (rd_range_fault[s]) begin
        fresh[s] = '{valid: 1'b1, kind: FaultRange, addr: rd_range_fault_addr[s], write: 1'b0};
      end
      if (wr_resp_fault && (wr_resp_fault_slot == slot_t'(s))) begin
        fresh[s] = '{valid: 1'b1, kind: wr_resp_fault_kind, addr: wr_resp_fault_addr, write: 1'b1};
      end
    end
  end

  // kept faults first, the slots in turn
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      kept_valid[s] = kept_q[s].valid;
    end
    report_kept = kept_valid != '0;
    report_slot = kept_valid[turn_q] ? turn_q : ~turn_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else if (report_kept) begin
      turn_q <= ~report_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSlots; s++) begin
        kept_q[s].valid <= 1'b0;
      end
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (job_load_i[s]) begin
          kept_q[s].valid <= 1'b0;
        end else if (!kept_q[s].valid || (report_kept && (report_slot == slot_t'(s)))) begin
          if (late_fault_q && report_kept && (late_slot_q == slot_t'(s))) begin
            kept_q[s] <= read_fault;
          end else begin
            kept_q[s] <= fresh[s];
          end
        end
      end
    end
  end

  always_comb begin
    fault_valid_o = report_kept || late_fault_q;
    if (report_kept) begin
      fault_o = '{
          slot: report_slot,
          kind: kept_q[report_slot].kind,
          addr: kept_q[report_slot].addr,
          write: kept_q[report_slot].write
      };
    end else begin
      fault_o = '{slot: late_slot_q, kind: read_fault.kind, addr: read_fault.addr, write: 1'b0};
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // with both slots keeping a fault, the one not reported goes next
  a_kept_fault_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (kept_valid == '1) |=> (report_kept && (report_slot != $past(
      report_slot
  ))));

  // a read fault with no kept fault ahead is reported at once
  a_read_fault_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (late_fault_q && !report_kept) |-> (fault_valid_o && !fault_o.write &&
                                                       (fault_o.slot == late_slot_q)));
`endif

endmodule
