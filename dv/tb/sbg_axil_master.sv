// ============================================================================
// sbg_axil_master.sv : register port driver with random channel order
// ============================================================================

interface sbg_axil_master
  import sbg_pkg::*;
(
    input logic clk_i
);

  // driven by the testbench with the instance reset
  logic                     rst_ni;

  logic                     awvalid;
  logic                     awready;
  logic [LiteAddrWidth-1:0] awaddr = '0;
  logic [              2:0] awprot = '0;
  logic                     wvalid;
  logic                     wready;
  logic [LiteDataWidth-1:0] wdata = '0;
  logic [              3:0] wstrb = '0;
  logic                     bvalid;
  logic                     bready = 1'b0;
  logic [              1:0] bresp;
  logic                     arvalid;
  logic                     arready;
  logic [LiteAddrWidth-1:0] araddr = '0;
  logic [              2:0] arprot = '0;
  logic                     rvalid;
  logic                     rready = 1'b0;
  logic [LiteDataWidth-1:0] rdata;
  logic [              1:0] rresp;

  // an access cut short by a reset of the instance
  localparam int RespLost = -1;

  bit write_busy;
  bit read_busy;
  int unsigned max_gap = 2;

  // a test holds the response readies low until the reset
  bit hold_responses = 1'b0;

  // Valids as the accesses drive them. The port's valids fall with rst_ni,
  // also between edges, because the interconnect shares the instance reset.
  logic awvalid_level = 1'b0;
  logic wvalid_level = 1'b0;
  logic arvalid_level = 1'b0;

  assign awvalid = awvalid_level && rst_ni;
  assign wvalid  = wvalid_level && rst_ni;
  assign arvalid = arvalid_level && rst_ni;

  function automatic int unsigned gap(bit immediate);
    return immediate ? 0 : $urandom_range(max_gap, 0);
  endfunction

  // --------------------------------------------------------------------------
  // Write: address and data in random order, then the response
  // --------------------------------------------------------------------------

  task automatic write(input logic [LiteAddrWidth-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb, output int resp, input bit immediate = 0);
    bit lost = 1'b0;
    while (write_busy) @(posedge clk_i);
    write_busy = 1'b1;
    // Levels left by an access cut short are cleared, so that no response
    // passes unseen. In reset the readies are left to the reset process.
    awvalid_level <= 1'b0;
    wvalid_level  <= 1'b0;
    if (rst_ni) bready <= 1'b0;
    fork
      begin
        repeat (gap(immediate)) @(posedge clk_i);
        awvalid_level <= 1'b1;
        awaddr        <= addr;
        awprot        <= 3'($urandom);
        do @(posedge clk_i); while (!awready && rst_ni);
        if (!rst_ni) lost = 1'b1;
        awvalid_level <= 1'b0;
      end
      begin
        repeat (gap(immediate)) @(posedge clk_i);
        wvalid_level <= 1'b1;
        wdata        <= data;
        wstrb        <= strb;
        do @(posedge clk_i); while (!wready && rst_ni);
        if (!rst_ni) lost = 1'b1;
        wvalid_level <= 1'b0;
      end
    join
    resp = RespLost;
    if (!lost) begin
      repeat (gap(immediate)) @(posedge clk_i);
      while (hold_responses && rst_ni) @(posedge clk_i);
    end
    if (!lost && rst_ni) begin
      bready <= 1'b1;
      do @(posedge clk_i); while (!bvalid && rst_ni);
      if (rst_ni) begin
        bready <= 1'b0;
        resp = int'(bresp);
      end
    end
    write_busy = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Read
  // --------------------------------------------------------------------------

  task automatic read(input logic [LiteAddrWidth-1:0] addr, output logic [31:0] data,
                      output int resp, input bit immediate = 0);
    while (read_busy) @(posedge clk_i);
    read_busy = 1'b1;
    arvalid_level <= 1'b0;
    if (rst_ni) rready <= 1'b0;
    resp = RespLost;
    data = '0;
    repeat (gap(immediate)) @(posedge clk_i);
    arvalid_level <= 1'b1;
    araddr        <= addr;
    arprot        <= 3'($urandom);
    do @(posedge clk_i); while (!arready && rst_ni);
    arvalid_level <= 1'b0;
    if (rst_ni) begin
      repeat (gap(immediate)) @(posedge clk_i);
      while (hold_responses && rst_ni) @(posedge clk_i);
    end
    if (rst_ni) begin
      rready <= 1'b1;
      do @(posedge clk_i); while (!rvalid && rst_ni);
      if (rst_ni) begin
        rready <= 1'b0;
        data = rdata;
        resp = int'(rresp);
      end
    end
    read_busy = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Slave side checks
  // --------------------------------------------------------------------------

  int unsigned writes_open;
  int unsigned reads_open;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_open <= 0;
      reads_open  <= 0;
    end else begin
      writes_open <= writes_open + int'(awvalid && awready) - int'(bvalid && bready);
      reads_open  <= reads_open + int'(arvalid && arready) - int'(rvalid && rready);
      if (bvalid && writes_open == 0 && !(awvalid && awready))
        sbg_tb_pkg::fail("register port: B without a write");
      if (rvalid && reads_open == 0 && !(arvalid && arready))
        sbg_tb_pkg::fail("register port: R without a read");
    end
  end

  int unsigned down_edges = 0;
  bit          readies_drawn = 1'b0;

  // The instance's readies may still be high at the first edges with rst_ni
  // low, as in the memory model.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (down_edges < 8) down_edges <= down_edges + 1;
      if (down_edges >= sbg_tb_pkg::ResetRunEdges &&
          (awready || wready || arready || bvalid || rvalid))
        sbg_tb_pkg::fail("register port: handshake signal high in reset");
    end else begin
      down_edges <= 0;
    end
  end

  // The driver's readies are random from the fall of rst_ni and at every edge
  // in reset, which AXI allows, and cleared at the first edge after it, where
  // no access can be waiting for a response yet.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready        <= 1'($urandom);
      rready        <= 1'($urandom);
      readies_drawn <= 1'b1;
    end else if (readies_drawn) begin
      bready        <= 1'b0;
      rready        <= 1'b0;
      readies_drawn <= 1'b0;
    end
  end

  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp}
  ));

endinterface
