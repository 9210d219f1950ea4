// ============================================================================
// sbg_top.sv : synthesized instance under the RTL name
// ============================================================================

module sbg_top
  import sbg_pkg::*;
#(
    parameter sbg_cfg_t Cfg      = SbgDefaultCfg,
    parameter type      rd_req_t = mem_rd_req_t,
    parameter type      rd_rsp_t = mem_rd_rsp_t,
    parameter type      wr_req_t = mem_wr_req_t
) (
    input logic  clk_i,
    input logic  rst_ni,
    input inst_t instance_id_i,

    // register port
    input  logic                     s_axil_awvalid_i,
    output logic                     s_axil_awready_o,
    input  logic [LiteAddrWidth-1:0] s_axil_awaddr_i,
    input  logic [              2:0] s_axil_awprot_i,
    input  logic                     s_axil_wvalid_i,
    output logic                     s_axil_wready_o,
    input  logic [LiteDataWidth-1:0] s_axil_wdata_i,
    input  logic [              3:0] s_axil_wstrb_i,
    output logic                     s_axil_bvalid_o,
    input  logic                     s_axil_bready_i,
    output logic [              1:0] s_axil_bresp_o,
    input  logic                     s_axil_arvalid_i,
    output logic                     s_axil_arready_o,
    input  logic [LiteAddrWidth-1:0] s_axil_araddr_i,
    input  logic [              2:0] s_axil_arprot_i,
    output logic                     s_axil_rvalid_o,
    input  logic                     s_axil_rready_i,
    output logic [LiteDataWidth-1:0] s_axil_rdata_o,
    output logic [              1:0] s_axil_rresp_o,

    // memory port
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
    input  logic                   m_axi_ruser_i,

    // ring link from the previous instance
    input  logic      ring_in_valid_i,
    input  ring_msg_t ring_in_msg_i,
    input  logic      ring_in_up_i,
    output logic [NumSlots-1:0] ring_in_credit_o,
    output logic      ring_in_link_up_o,

    // ring link to the next instance
    output logic      ring_out_valid_o,
    output ring_msg_t ring_out_msg_o,
    output logic      ring_out_up_o,
    input  logic [NumSlots-1:0] ring_out_credit_i,
    input  logic      ring_out_link_up_i,

    output logic [NumSlots-1:0] irq_o,

    // activity
    output logic [NumSlots-1:0] obs_mark_o,
    output logic [NumSlots-1:0] obs_work_idle_o,
    output logic [NumSlots-1:0] obs_term_o
);

  // ==========================================================================
  // Netlist
  // ==========================================================================

  sbg_top_netlist u_netlist (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .instance_id_i     (instance_id_i),
      .s_axil_awvalid_i  (s_axil_awvalid_i),
      .s_axil_awready_o  (s_axil_awready_o),
      .s_axil_awaddr_i   (s_axil_awaddr_i),
      .s_axil_awprot_i   (s_axil_awprot_i),
      .s_axil_wvalid_i   (s_axil_wvalid_i),
      .s_axil_wready_o   (s_axil_wready_o),
      .s_axil_wdata_i    (s_axil_wdata_i),
      .s_axil_wstrb_i    (s_axil_wstrb_i),
      .s_axil_bvalid_o   (s_axil_bvalid_o),
      .s_axil_bready_i   (s_axil_bready_i),
      .s_axil_bresp_o    (s_axil_bresp_o),
      .s_axil_arvalid_i  (s_axil_arvalid_i),
      .s_axil_arready_o  (s_axil_arready_o),
      .s_axil_araddr_i   (s_axil_araddr_i),
      .s_axil_arprot_i   (s_axil_arprot_i),
      .s_axil_rvalid_o   (s_axil_rvalid_o),
      .s_axil_rready_i   (s_axil_rready_i),
      .s_axil_rdata_o    (s_axil_rdata_o),
      .s_axil_rresp_o    (s_axil_rresp_o),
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
      .ring_in_valid_i   (ring_in_valid_i),
      .ring_in_msg_i     (ring_in_msg_i),
      .ring_in_up_i      (ring_in_up_i),
      .ring_in_credit_o  (ring_in_credit_o),
      .ring_in_link_up_o (ring_in_link_up_o),
      .ring_out_valid_o  (ring_out_valid_o),
      .ring_out_msg_o    (ring_out_msg_o),
      .ring_out_up_o     (ring_out_up_o),
      .ring_out_credit_i (ring_out_credit_i),
      .ring_out_link_up_i(ring_out_link_up_i),
      .irq_o             (irq_o),
      .obs_mark_o        (obs_mark_o),
      .obs_work_idle_o   (obs_work_idle_o),
      .obs_term_o        (obs_term_o)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Synthesis ran on the default configuration only, so any other one is refused.
  if (Cfg != SbgDefaultCfg) begin : g_cfg_check
    $error("sbg_top: the netlist holds the default configuration only");
  end

endmodule
