// ============================================================================
// tb_gate_reset.sv : control outputs known after reset from X
// ============================================================================

module tb_gate_reset;

  import sbg_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned SyncCycles = 4;
  localparam int unsigned CheckCycles = 64;
  localparam int unsigned ReleaseEdges = 5;

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // --------------------------------------------------------------------------
  // Instance with idle peers
  // --------------------------------------------------------------------------

  logic                          s_axil_awready;
  logic                          s_axil_wready;
  logic                          s_axil_bvalid;
  logic      [              1:0] s_axil_bresp;
  logic                          s_axil_arready;
  logic                          s_axil_rvalid;
  logic      [LiteDataWidth-1:0] s_axil_rdata;
  logic      [              1:0] s_axil_rresp;

  logic                          m_axi_awvalid;
  logic      [   AxiIdWidth-1:0] m_axi_awid;
  addr_t                         m_axi_awaddr;
  logic      [              7:0] m_axi_awlen;
  logic      [              2:0] m_axi_awsize;
  logic      [              1:0] m_axi_awburst;
  logic      [              3:0] m_axi_awcache;
  logic      [              2:0] m_axi_awprot;
  logic                          m_axi_wvalid;
  logic      [    DataWidth-1:0] m_axi_wdata;
  logic      [    StrbWidth-1:0] m_axi_wstrb;
  logic                          m_axi_wlast;
  logic                          m_axi_bready;
  logic                          m_axi_arvalid;
  logic      [   AxiIdWidth-1:0] m_axi_arid;
  addr_t                         m_axi_araddr;
  logic      [              7:0] m_axi_arlen;
  logic      [              2:0] m_axi_arsize;
  logic      [              1:0] m_axi_arburst;
  logic      [              3:0] m_axi_arcache;
  logic      [              2:0] m_axi_arprot;
  logic                          m_axi_rready;

  logic      [     NumSlots-1:0] ring_in_credit;
  logic                          ring_in_link_up;
  logic                          ring_out_valid;
  ring_msg_t                     ring_out_msg;
  logic                          ring_out_up;

  logic      [     NumSlots-1:0] irq;
  logic      [     NumSlots-1:0] obs_mark;
  logic      [     NumSlots-1:0] obs_work_idle;
  logic      [     NumSlots-1:0] obs_term;

  sbg_top u_top (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .instance_id_i     (inst_t'(0)),
      .s_axil_awvalid_i  (1'b0),
      .s_axil_awready_o  (s_axil_awready),
      .s_axil_awaddr_i   ('0),
      .s_axil_awprot_i   ('0),
      .s_axil_wvalid_i   (1'b0),
      .s_axil_wready_o   (s_axil_wready),
      .s_axil_wdata_i    ('0),
      .s_axil_wstrb_i    ('0),
      .s_axil_bvalid_o   (s_axil_bvalid),
      .s_axil_bready_i   (1'b1),
      .s_axil_bresp_o    (s_axil_bresp),
      .s_axil_arvalid_i  (1'b0),
      .s_axil_arready_o  (s_axil_arready),
      .s_axil_araddr_i   ('0),
      .s_axil_arprot_i   ('0),
      .s_axil_rvalid_o   (s_axil_rvalid),
      .s_axil_rready_i   (1'b1),
      .s_axil_rdata_o    (s_axil_rdata),
      .s_axil_rresp_o    (s_axil_rresp),
      .m_axi_awvalid_o   (m_axi_awvalid),
      .m_axi_awready_i   (1'b1),
      .m_axi_awid_o      (m_axi_awid),
      .m_axi_awaddr_o    (m_axi_awaddr),
      .m_axi_awlen_o     (m_axi_awlen),
      .m_axi_awsize_o    (m_axi_awsize),
      .m_axi_awburst_o   (m_axi_awburst),
      .m_axi_awcache_o   (m_axi_awcache),
      .m_axi_awprot_o    (m_axi_awprot),
      .m_axi_wvalid_o    (m_axi_wvalid),
      .m_axi_wready_i    (1'b1),
      .m_axi_wdata_o     (m_axi_wdata),
      .m_axi_wstrb_o     (m_axi_wstrb),
      .m_axi_wlast_o     (m_axi_wlast),
      .m_axi_bvalid_i    (1'b0),
      .m_axi_bready_o    (m_axi_bready),
      .m_axi_bid_i       ('0),
      .m_axi_bresp_i     ('0),
      .m_axi_arvalid_o   (m_axi_arvalid),
      .m_axi_arready_i   (1'b1),
      .m_axi_arid_o      (m_axi_arid),
      .m_axi_araddr_o    (m_axi_araddr),
      .m_axi_arlen_o     (m_axi_arlen),
      .m_axi_arsize_o    (m_axi_arsize),
      .m_axi_arburst_o   (m_axi_arburst),
      .m_axi_arcache_o   (m_axi_arcache),
      .m_axi_arprot_o    (m_axi_arprot),
      .m_axi_rvalid_i    (1'b0),
      .m_axi_rready_o    (m_axi_rready),
      .m_axi_rid_i       ('0),
      .m_axi_rdata_i     ('0),
      .m_axi_rresp_i     ('0),
      .m_axi_rlast_i     (1'b0),
      .m_axi_ruser_i     (1'b0),
      .ring_in_valid_i   (1'b0),
      .ring_in_msg_i     ('0),
      .ring_in_up_i      (1'b1),
      .ring_in_credit_o  (ring_in_credit),
      .ring_in_link_up_o (ring_in_link_up),
      .ring_out_valid_o  (ring_out_valid),
      .ring_out_msg_o    (ring_out_msg),
      .ring_out_up_o     (ring_out_up),
      .ring_out_credit_i ('0),
      .ring_out_link_up_i(1'b1),
      .irq_o             (irq),
      .obs_mark_o        (obs_mark),
      .obs_work_idle_o   (obs_work_idle),
      .obs_term_o        (obs_term)
  );

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------

  typedef struct {
    string name;
    logic [NumSlots-1:0] value;
  } control_t;

  function automatic void check_known(ref int unsigned failures, input int unsigned cycle);
    control_t controls[$];
    controls = '{
        '{"s_axil_awready_o", s_axil_awready},
        '{"s_axil_wready_o", s_axil_wready},
        '{"s_axil_bvalid_o", s_axil_bvalid},
        '{"s_axil_arready_o", s_axil_arready},
        '{"s_axil_rvalid_o", s_axil_rvalid},
        '{"m_axi_awvalid_o", m_axi_awvalid},
        '{"m_axi_wvalid_o", m_axi_wvalid},
        '{"m_axi_bready_o", m_axi_bready},
        '{"m_axi_arvalid_o", m_axi_arvalid},
        '{"m_axi_rready_o", m_axi_rready},
        '{"ring_in_credit_o", ring_in_credit},
        '{"ring_in_link_up_o", ring_in_link_up},
        '{"ring_out_valid_o", ring_out_valid},
        '{"ring_out_up_o", ring_out_up},
        '{"irq_o", irq},
        '{"obs_mark_o", obs_mark},
        '{"obs_work_idle_o", obs_work_idle},
        '{"obs_term_o", obs_term}
    };
    foreach (controls[i]) begin
      if ($isunknown(controls[i].value)) begin
        failures++;
        $display("cycle %0d: %s is %b after reset", cycle, controls[i].name, controls[i].value);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Port handshakes in reset
  // --------------------------------------------------------------------------

  logic        [9:0] handshakes;
  logic              handshakes_held = 1'b0;
  bit                handshakes_done = 1'b0;
  int unsigned       handshake_failures = 0;

  assign handshakes = {
      m_axi_arvalid,
      m_axi_awvalid,
      m_axi_wvalid,
      s_axil_bvalid,
      s_axil_rvalid,
      m_axi_rready,
      m_axi_bready,
      s_axil_awready,
      s_axil_wready,
      s_axil_arready
  };

  clocking edge_cb @(posedge clk);
    input handshakes;
    input rst_n;
  endclocking

  // The valids and readies are judged at every rising edge from the first, power-up
  // included, up to the fifth edge after rst_n rises. Between those edges a
  // level monitor also catches a pulse that no edge sees.
  initial begin : handshakes_at_edges
    int unsigned edge_count;
    int unsigned high_edges;

    edge_count = 0;
    high_edges = 0;
    while (high_edges < ReleaseEdges) begin
      @(edge_cb);
      edge_count++;
      high_edges = edge_cb.rst_n === 1'b1 ? high_edges + 1 : 0;
      if (edge_cb.handshakes !== '0) begin
        handshake_failures++;
        $display("edge %0d (%0d after the release): handshakes %b (ar aw w b r, r b aw w ar ready), rst_n %b", edge_count,
                 high_edges, edge_cb.handshakes, edge_cb.rst_n);
      end

      // leave the last half cycle to the fifth edge's check
      if (high_edges < ReleaseEdges - 1) begin
        handshakes_held = 1'b1;
      end else if (high_edges == ReleaseEdges - 1) begin
        @(negedge clk) handshakes_held = 1'b0;
      end
    end
    handshakes_done = 1'b1;
  end

  always @(handshakes) begin
    if (handshakes_held && handshakes !== '0) begin
      handshake_failures++;
      $display("time %0t: handshakes %b between edges in reset", $time, handshakes);
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  initial begin
    int unsigned failures;

    failures = 0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (SyncCycles) @(negedge clk);

    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_known(failures, cycle);
    end

    if (!handshakes_done) begin
      $error("handshakes not judged up to the fifth edge after the release");
    end
    if (handshake_failures != 0) begin
      $error("%0d port valids or readies not 0 in reset", handshake_failures);
    end
    if (failures != 0) begin
      $error("%0d unknown control outputs after reset", failures);
    end
    if (handshakes_done && handshake_failures == 0 && failures == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
