// ============================================================================
// sbg_job_regs.sv : register port, pages and management page
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_job_regs
  import sbg_pkg::*;
#(
    parameter int unsigned WinWidth = AddrWidth - WinAlignLog2
) (
    input logic  clk_i,
    input logic  rst_ni,
    input inst_t instance_id_i,

    // register port
    input  logic                     s_axil_awvalid_i,
    output logic                     s_axil_awready_o,
    input  logic [LiteAddrWidth-1:0] s_axil_awaddr_i,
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
    output logic                     s_axil_rvalid_o,
    input  logic                     s_axil_rready_i,
    output logic [LiteDataWidth-1:0] s_axil_rdata_o,
    output logic [              1:0] s_axil_rresp_o,

    // slot pages
    output logic [     NumSlots-1:0]                    page_write_o,
    output logic [             11:0]                    write_offset_o,
    output logic [LiteDataWidth-1:0]                    write_data_o,
    output logic [              3:0]                    write_strb_o,
    output logic [             11:0]                    read_offset_o,
    input  logic [     NumSlots-1:0][LiteDataWidth-1:0] page_read_i,

    // memory windows, in 4 KiB pages
    output logic [NumSlots-1:0][WinWidth-1:0] win_base_o,
    output logic [NumSlots-1:0][WinWidth-1:0] win_limit_o
);
  /* verilator lint_on SYNCASYNCNET */

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  typedef logic [LiteAddrWidth-1:0] reg_addr_t;
  typedef logic [LiteDataWidth-1:0] reg_data_t;
  typedef logic [11:0] reg_offset_t;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam int unsigned LowBits = LiteDataWidth - WinAlignLog2;
  localparam int unsigned HighBits = WinWidth - LowBits;

  // --------------------------------------------------------------------------
  // Port enable
  // --------------------------------------------------------------------------

  // Held low through reset and one cycle after, so no channel accepts a
  // transfer while the block is in reset.
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] page_of(input reg_addr_t addr);
    return addr[LiteAddrWidth-1:PageLsb];
  endfunction

  function automatic reg_offset_t offset_of(input reg_addr_t addr);
    return addr[PageLsb-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic slot_mapped(input reg_offset_t offset);
    case (offset)
      RegId, RegInstance, RegStatus, RegCtrl, RegJobBaseLo, RegJobBaseHi, RegJobSize,
      RegJobProd, RegJobCons, RegCplBaseLo, RegCplBaseHi, RegCplSize, RegCplProd,
      RegCplCons, RegSatbBaseLo, RegSatbBaseHi, RegSatbSize, RegSatbProd, RegSatbCons,
      RegSatbCtrl, RegSatbWinLo, RegSatbWinHi, RegSatbWinSzLo, RegSatbWinSzHi,
      RegIrqStatus, RegIrqEnable, RegCntObjects, RegCntBytesLo, RegCntBytesHi,
      RegCntSpills, RegCntBadRefs, RegFaultLo, RegFaultHi, RegLastStatus, RegDiscBaseLo,
      RegDiscBaseHi, RegDiscSize, RegSoftClockLo, RegSoftClockHi:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // management page: ID, INSTANCE and four window words per slot
  function automatic logic mgmt_mapped(input reg_offset_t offset);
    return (offset == RegId) || (offset == RegInstance)
           || ((offset >= RegWinBaseLo) && (offset < RegWinBaseLo + 12'(NumSlots * WinStride))
               && (offset[1:0] == 2'b00));
  endfunction

  function automatic logic mapped(input reg_addr_t addr);
    if (page_of(addr) == PageMgmt) return mgmt_mapped(offset_of(addr));
    return (page_of(addr) < 2'(NumSlots)) && slot_mapped(offset_of(addr));
  endfunction

  // --------------------------------------------------------------------------
  // Write channels
  // --------------------------------------------------------------------------

  logic            aw_valid_q;
  reg_addr_t       aw_addr_q;
  logic            w_valid_q;
  reg_data_t       w_data_q;
  logic      [3:0] w_strb_q;
  logic            b_valid_q;
  logic            b_error_q;
  logic            write_fire;
  logic            write_hit;
  logic            write_enable;

  assign s_axil_awready_o = enable_q && !aw_valid_q;
  assign s_axil_wready_o = enable_q && !w_valid_q;
  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_error_q ? RespSlvErr : RespOkay;

  assign write_fire = aw_valid_q && w_valid_q && !b_valid_q;
  assign write_hit = mapped(aw_addr_q);
  assign write_enable = write_fire && write_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      w_valid_q  <= 1'b0;
      w_data_q   <= '0;
      w_strb_q   <= '0;
      b_valid_q  <= 1'b0;
      b_error_q  <= 1'b0;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= s_axil_awaddr_i;
      end else if (write_fire) begin
        aw_valid_q <= 1'b0;
      end

      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_valid_q <= 1'b1;
        w_data_q  <= s_axil_wdata_i;
        w_strb_q  <= s_axil_wstrb_i;
      end else if (write_fire) begin
        w_valid_q <= 1'b0;
      end

      if (write_fire) begin
        b_valid_q <= 1'b1;
        b_error_q <= !write_hit;
      end else if (s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_page_write
    assign page_write_o[slot] = write_enable && (page_of(aw_addr_q) == 2'(slot));
  end

  assign write_offset_o = offset_of(aw_addr_q);
  assign write_data_o   = w_data_q;
  assign write_strb_o   = w_strb_q;

  // --------------------------------------------------------------------------
  // Memory windows
  // --------------------------------------------------------------------------

  reg_data_t strobe_mask;

  for (genvar lane = 0; lane < 4; lane++) begin : g_mask
    assign strobe_mask[lane*8+:8] = {8{w_strb_q[lane]}};
  end

  function automatic reg_data_t update(input reg_data_t old_value, input reg_data_t new_value,
                                       input reg_data_t mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  logic        mgmt_write;
  reg_offset_t mgmt_offset;

  assign mgmt_write  = write_enable && (page_of(aw_addr_q) == PageMgmt);
  assign mgmt_offset = offset_of(aw_addr_q);

  logic [NumSlots-1:0][ LowBits-1:0] win_base_lo_q;
  logic [NumSlots-1:0][HighBits-1:0] win_base_hi_q;
  logic [NumSlots-1:0][ LowBits-1:0] win_limit_lo_q;
  logic [NumSlots-1:0][HighBits-1:0] win_limit_hi_q;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_window
    localparam reg_offset_t Stride = reg_offset_t'(slot * WinStride);

    function automatic logic win_hit(input logic write, input reg_offset_t offset,
                                     input reg_offset_t target);
      return write && (offset == target + Stride);
    endfunction

    // cleared to an empty window at reset
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        win_base_lo_q[slot]  <= '0;
        win_base_hi_q[slot]  <= '0;
        win_limit_lo_q[slot] <= '0;
        win_limit_hi_q[slot] <= '0;
      end else begin
        if (win_hit(mgmt_write, mgmt_offset, RegWinBaseLo)) begin
          win_base_lo_q[slot] <= update({win_base_lo_q[slot], WinAlignLog2'(0)}, w_data_q,
                                        strobe_mask) [31:WinAlignLog2];
        end
        if (win_hit(mgmt_write, mgmt_offset, RegWinBaseHi)) begin
          win_base_hi_q[slot] <=
              update(32'(win_base_hi_q[slot]), w_data_q, strobe_mask) [HighBits-1:0];
        end
        if (win_hit(mgmt_write, mgmt_offset, RegWinLimitLo)) begin
          win_limit_lo_q[slot] <= update({win_limit_lo_q[slot], WinAlignLog2'(0)}, w_data_q,
                                         strobe_mask) [31:WinAlignLog2];
        end
        if (win_hit(mgmt_write, mgmt_offset, RegWinLimitHi)) begin
          win_limit_hi_q[slot] <=
              update(32'(win_limit_hi_q[slot]), w_data_q, strobe_mask) [HighBits-1:0];
        end
      end
    end

    assign win_base_o[slot]  = {win_base_hi_q[slot], win_base_lo_q[slot]};
    assign win_limit_o[slot] = {win_limit_hi_q[slot], win_limit_lo_q[slot]};
  end

  // --------------------------------------------------------------------------
  // Read channels
  // --------------------------------------------------------------------------

  logic      ar_valid_q;
  reg_addr_t ar_addr_q;
  logic      r_valid_q;
  reg_data_t r_data_q;
  logic      r_error_q;
  logic      read_fire;

  assign s_axil_arready_o = enable_q && !ar_valid_q;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o = r_data_q;
  assign s_axil_rresp_o = r_error_q ? RespSlvErr : RespOkay;

  assign read_fire = ar_valid_q && (!r_valid_q || s_axil_rready_i);
  assign read_offset_o = offset_of(ar_addr_q);

  reg_data_t mgmt_value;
  reg_data_t read_value;

  always_comb begin
    mgmt_value = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (read_offset_o == RegWinBaseLo + 12'(slot * WinStride)) begin
        mgmt_value = {win_base_lo_q[slot], WinAlignLog2'(0)};
      end
      if (read_offset_o == RegWinBaseHi + 12'(slot * WinStride)) begin
        mgmt_value = 32'(win_base_hi_q[slot]);
      end
      if (read_offset_o == RegWinLimitLo + 12'(slot * WinStride)) begin
        mgmt_value = {win_limit_lo_q[slot], WinAlignLog2'(0)};
      end
      if (read_offset_o == RegWinLimitHi + 12'(slot * WinStride)) begin
        mgmt_value = 32'(win_limit_hi_q[slot]);
      end
    end
  end

  // ID and INSTANCE sit in every page
  always_comb begin
    if (read_offset_o == RegId) begin
      read_value = BlockId;
    end else if (read_offset_o == RegInstance) begin
      read_value = 32'(instance_id_i);
    end else if (page_of(ar_addr_q) == PageMgmt) begin
      read_value = mgmt_value;
    end else begin
      read_value = page_read_i[page_of(ar_addr_q) [0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      r_valid_q  <= 1'b0;
      r_data_q   <= '0;
      r_error_q  <= 1'b0;
    end else begin
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= s_axil_araddr_i;
      end else if (read_fire) begin
        ar_valid_q <= 1'b0;
      end

      if (read_fire) begin
        r_valid_q <= 1'b1;
        r_data_q  <= read_value;
        r_error_q <= !mapped(ar_addr_q);
      end else if (s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (s_axil_bvalid_o && !s_axil_bready_i) |=> (s_axil_bvalid_o && $stable(
      s_axil_bresp_o
  )));

  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (s_axil_rvalid_o && !s_axil_rready_i)
                   |=> (s_axil_rvalid_o && $stable(
      s_axil_rdata_o
  ) && $stable(
      s_axil_rresp_o
  )));

  a_one_page_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(page_write_o));

  a_window_only_mgmt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      win_base_o
  ) || !$stable(
      win_limit_o
  ) |-> $past(
      mgmt_write
  ));
`endif

endmodule
