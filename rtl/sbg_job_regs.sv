// ============================================================================
// sbg_job_regs.sv : register port and register file
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_job_regs
  import sbg_pkg::*;
(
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

    // job state
    input logic               job_idle_i,
    input logic               job_active_i,
    input logic               job_abort_i,
    input logic               cpl_pending_i,
    input job_tag_t           tag_i,
    input logic               egress_up_i,
    input logic               ingress_up_i,
    input logic        [31:0] cnt_objects_i,
    input logic        [63:0] cnt_bytes_i,
    input logic        [31:0] cnt_spills_i,
    input logic        [31:0] cnt_bad_refs_i,
    input logic        [63:0] fault_addr_i,
    input logic        [31:0] satb_cons_i,
    input logic               finish_i,
    /* verilator lint_off UNUSEDSIGNAL */  // every status code fits in its low four bits
    input job_status_e        finish_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               finish_bitmap_valid_i,

    // configuration
    output addr_t            job_base_o,
    output logic      [ 3:0] job_size_o,
    output logic      [31:0] job_prod_o,
    output logic      [31:0] job_cons_o,
    output addr_t            cpl_base_o,
    output logic      [ 3:0] cpl_size_o,
    output logic      [31:0] cpl_prod_o,
    output logic      [31:0] cpl_cons_o,
    output satb_cfg_t        satb_cfg_o,
    output addr_t            satb_win_base_o,
    output addr_t            satb_win_size_o,
    output logic             ring_write_o,
    output logic             doorbell_o,
    output logic             host_abort_o,
    output logic             irq_o
);
  /* verilator lint_on SYNCASYNCNET */

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  typedef logic [LiteAddrWidth-1:0] reg_addr_t;
  typedef logic [LiteDataWidth-1:0] reg_data_t;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  localparam int unsigned HighWidth = AddrWidth - LiteDataWidth;
  localparam int unsigned SizeWidth = 4;
  localparam int unsigned StatusWidth = 4;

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

  assign s_axil_awready_o = enable_q && !aw_valid_q;
  assign s_axil_wready_o = enable_q && !w_valid_q;
  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_error_q ? RespSlvErr : RespOkay;

  assign write_fire = aw_valid_q && w_valid_q && !b_valid_q;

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

  // --------------------------------------------------------------------------
  // Write decode
  // --------------------------------------------------------------------------

  reg_data_t strobe_mask;

  for (genvar lane = 0; lane < 4; lane++) begin : g_mask
    assign strobe_mask[lane*8+:8] = {8{w_strb_q[lane]}};
  end

  function automatic reg_data_t merge(input reg_data_t old_value, input reg_data_t new_value,
                                      input reg_data_t mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  function automatic logic mapped(input reg_addr_t addr);
    case (addr)
      RegId, RegInstance, RegStatus, RegCtrl, RegJobBaseLo, RegJobBaseHi, RegJobSize,
      RegJobProd, RegJobCons, RegCplBaseLo, RegCplBaseHi, RegCplSize, RegCplProd,
      RegCplCons, RegSatbBaseLo, RegSatbBaseHi, RegSatbSize, RegSatbProd, RegSatbCons,
      RegSatbCtrl, RegSatbWinLo, RegSatbWinHi, RegSatbWinSzLo, RegSatbWinSzHi,
      RegIrqStatus, RegIrqEnable, RegCntObjects, RegCntBytesLo, RegCntBytesHi,
      RegCntSpills, RegCntBadRefs, RegFaultLo, RegFaultHi, RegLastStatus:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  assign write_hit = mapped(aw_addr_q);

  logic write_enable;
  assign write_enable = write_fire && write_hit;

  function automatic logic hit(input logic enable, input reg_addr_t addr, input reg_addr_t target);
    return enable && (addr == target);
  endfunction

  // --------------------------------------------------------------------------
  // Ring registers
  // --------------------------------------------------------------------------

  logic      [         31:6] job_base_lo_q;
  logic      [HighWidth-1:0] job_base_hi_q;
  logic      [SizeWidth-1:0] job_size_q;
  logic      [         31:0] job_prod_q;
  logic      [         31:0] job_cons_q;
  logic      [         31:5] cpl_base_lo_q;
  logic      [HighWidth-1:0] cpl_base_hi_q;
  logic      [SizeWidth-1:0] cpl_size_q;
  logic      [         31:0] cpl_prod_q;
  logic      [         31:0] cpl_cons_q;
  logic      [         31:4] satb_base_lo_q;
  logic      [HighWidth-1:0] satb_base_hi_q;
  logic      [SizeWidth-1:0] satb_size_q;
  logic      [         31:0] satb_prod_q;
  logic                      satb_closed_q;
  logic      [         31:4] satb_win_lo_q;
  logic      [HighWidth-1:0] satb_win_hi_q;
  logic      [         31:4] satb_winsz_lo_q;
  logic      [HighWidth-1:0] satb_winsz_hi_q;
  logic                      irq_status_q;
  logic                      irq_enable_q;
  logic                      last_valid_q;
  logic      [StatusWidth-1:0] last_status_q;
  logic                      host_abort_q;
  logic                      doorbell_q;

  reg_data_t                 wd;
  assign wd = w_data_q;


  // Byte strobes merge the new data into the register's own value.
  function automatic reg_data_t update(input reg_data_t old_value);
    return merge(old_value, wd, strobe_mask);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_base_lo_q   <= '0;
      job_base_hi_q   <= '0;
      job_size_q      <= '0;
      job_prod_q      <= '0;
      job_cons_q      <= '0;
      cpl_base_lo_q   <= '0;
      cpl_base_hi_q   <= '0;
      cpl_size_q      <= '0;
      cpl_prod_q      <= '0;
      cpl_cons_q      <= '0;
      satb_base_lo_q  <= '0;
      satb_base_hi_q  <= '0;
      satb_size_q     <= '0;
      satb_prod_q     <= '0;
      satb_closed_q   <= 1'b0;
      satb_win_lo_q   <= '0;
      satb_win_hi_q   <= '0;
      satb_winsz_lo_q <= '0;
      satb_winsz_hi_q <= '0;
      irq_status_q    <= 1'b0;
      irq_enable_q    <= 1'b0;
      last_valid_q    <= 1'b0;
      last_status_q   <= '0;
      host_abort_q    <= 1'b0;
      doorbell_q      <= 1'b0;
    end else begin
      // job ring
      if (hit(write_enable, aw_addr_q, RegJobBaseLo)) begin
        job_base_lo_q <= update({job_base_lo_q, 6'd0}) [31:6];
      end
      if (hit(write_enable, aw_addr_q, RegJobBaseHi)) begin
        job_base_hi_q <= update(32'(job_base_hi_q)) [HighWidth-1:0];
      end
      if (hit(write_enable, aw_addr_q, RegJobSize)) begin
        job_size_q <= update(32'(job_size_q)) [SizeWidth-1:0];
      end
      if (hit(write_enable, aw_addr_q, RegJobProd)) begin
        job_prod_q <= update(job_prod_q);
      end
      if (finish_i) begin
        job_cons_q <= job_cons_q + 32'd1;
      end else if (hit(write_enable, aw_addr_q, RegJobCons) && job_idle_i) begin
        job_cons_q <= update(job_cons_q);
      end

      // A JOB_CONS write holds the fetch back until the next JOB_PROD write,
      // so the two can be set in either order without a fetch between them.
      if (hit(write_enable, aw_addr_q, RegJobProd)) begin
        doorbell_q <= 1'b1;
      end else if (hit(write_enable, aw_addr_q, RegJobCons) && job_idle_i) begin
        doorbell_q <= 1'b0;
      end

      // completion ring
      if (hit(write_enable, aw_addr_q, RegCplBaseLo)) begin
        cpl_base_lo_q <= update({cpl_base_lo_q, 5'd0}) [31:5];
      end
      if (hit(write_enable, aw_addr_q, RegCplBaseHi)) begin
        cpl_base_hi_q <= update(32'(cpl_base_hi_q)) [HighWidth-1:0];
      end
      if (hit(write_enable, aw_addr_q, RegCplSize)) begin
        cpl_size_q <= update(32'(cpl_size_q)) [SizeWidth-1:0];
      end
      if (finish_i) begin
        cpl_prod_q <= cpl_prod_q + 32'd1;
      end
      if (hit(write_enable, aw_addr_q, RegCplCons)) begin
        cpl_cons_q <= update(cpl_cons_q);
      end

      // SATB ring and window
      if (hit(write_enable, aw_addr_q, RegSatbBaseLo)) begin
        satb_base_lo_q <= update({satb_base_lo_q, 4'd0}) [31:4];
      end
      if (hit(write_enable, aw_addr_q, RegSatbBaseHi)) begin
        satb_base_hi_q <= update(32'(satb_base_hi_q)) [HighWidth-1:0];
      end
      if (hit(write_enable, aw_addr_q, RegSatbSize)) begin
        satb_size_q <= update(32'(satb_size_q)) [SizeWidth-1:0];
      end
      if (hit(write_enable, aw_addr_q, RegSatbProd)) begin
        satb_prod_q <= update(satb_prod_q);
      end
      if (hit(write_enable, aw_addr_q, RegSatbCtrl) && w_strb_q[0]) begin
        satb_closed_q <= wd[0];
      end
      if (hit(write_enable, aw_addr_q, RegSatbWinLo)) begin
        satb_win_lo_q <= update({satb_win_lo_q, 4'd0}) [31:4];
      end
      if (hit(write_enable, aw_addr_q, RegSatbWinHi)) begin
        satb_win_hi_q <= update(32'(satb_win_hi_q)) [HighWidth-1:0];
      end
      if (hit(write_enable, aw_addr_q, RegSatbWinSzLo)) begin
        satb_winsz_lo_q <= update({satb_winsz_lo_q, 4'd0}) [31:4];
      end
      if (hit(write_enable, aw_addr_q, RegSatbWinSzHi)) begin
        satb_winsz_hi_q <= update(32'(satb_winsz_hi_q)) [HighWidth-1:0];
      end

      // interrupt; a completion in the same cycle as the clear wins
      if (finish_i) begin
        irq_status_q <= 1'b1;
      end else if (hit(write_enable, aw_addr_q, RegIrqStatus) && w_strb_q[0] && wd[0]) begin
        irq_status_q <= 1'b0;
      end
      if (hit(write_enable, aw_addr_q, RegIrqEnable) && w_strb_q[0]) begin
        irq_enable_q <= wd[0];
      end

      // status of the last job
      if (finish_i) begin
        last_valid_q  <= finish_bitmap_valid_i;
        last_status_q <= finish_status_i[StatusWidth-1:0];
      end

      // commands
      host_abort_q <= hit(write_enable, aw_addr_q, RegCtrl) && w_strb_q[0] && wd[0];
    end
  end

  // --------------------------------------------------------------------------
  // Read channels
  // --------------------------------------------------------------------------

  logic            ar_valid_q;
  reg_addr_t       ar_addr_q;
  logic            r_valid_q;
  reg_data_t       r_data_q;
  logic            r_error_q;
  logic            read_fire;

  assign s_axil_arready_o = enable_q && !ar_valid_q;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o = r_data_q;
  assign s_axil_rresp_o = r_error_q ? RespSlvErr : RespOkay;

  assign read_fire = ar_valid_q && (!r_valid_q || s_axil_rready_i);

  // register read values, selected by the held read address
  reg_data_t read_value;

  always_comb begin
    unique case (ar_addr_q)
      RegId: read_value = BlockId;
      RegInstance: read_value = 32'(instance_id_i);
      RegStatus:
      read_value = {
        16'd0, tag_i, 3'd0, cpl_pending_i, ingress_up_i, egress_up_i, job_abort_i, job_active_i
      };
      RegJobBaseLo: read_value = {job_base_lo_q, 6'd0};
      RegJobBaseHi: read_value = 32'(job_base_hi_q);
      RegJobSize: read_value = 32'(job_size_q);
      RegJobProd: read_value = job_prod_q;
      RegJobCons: read_value = job_cons_q;
      RegCplBaseLo: read_value = {cpl_base_lo_q, 5'd0};
      RegCplBaseHi: read_value = 32'(cpl_base_hi_q);
      RegCplSize: read_value = 32'(cpl_size_q);
      RegCplProd: read_value = cpl_prod_q;
      RegCplCons: read_value = cpl_cons_q;
      RegSatbBaseLo: read_value = {satb_base_lo_q, 4'd0};
      RegSatbBaseHi: read_value = 32'(satb_base_hi_q);
      RegSatbSize: read_value = 32'(satb_size_q);
      RegSatbProd: read_value = satb_prod_q;
      RegSatbCons: read_value = satb_cons_i;
      RegSatbCtrl: read_value = 32'(satb_closed_q);
      RegSatbWinLo: read_value = {satb_win_lo_q, 4'd0};
      RegSatbWinHi: read_value = 32'(satb_win_hi_q);
      RegSatbWinSzLo: read_value = {satb_winsz_lo_q, 4'd0};
      RegSatbWinSzHi: read_value = 32'(satb_winsz_hi_q);
      RegIrqStatus: read_value = 32'(irq_status_q);
      RegIrqEnable: read_value = 32'(irq_enable_q);
      RegCntObjects: read_value = cnt_objects_i;
      RegCntBytesLo: read_value = cnt_bytes_i[31:0];
      RegCntBytesHi: read_value = cnt_bytes_i[63:32];
      RegCntSpills: read_value = cnt_spills_i;
      RegCntBadRefs: read_value = cnt_bad_refs_i;
      RegFaultLo: read_value = fault_addr_i[31:0];
      RegFaultHi: read_value = fault_addr_i[63:32];
      RegLastStatus: read_value = 32'({last_valid_q, 8'(last_status_q)});
      default: read_value = '0;
    endcase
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
  // Outputs
  // --------------------------------------------------------------------------

  assign job_base_o      = {job_base_hi_q, job_base_lo_q, 6'd0};
  assign job_size_o      = job_size_q;
  assign job_prod_o      = job_prod_q;
  assign job_cons_o      = job_cons_q;
  assign cpl_base_o      = {cpl_base_hi_q, cpl_base_lo_q, 5'd0};
  assign cpl_size_o      = cpl_size_q;
  assign cpl_prod_o      = cpl_prod_q;
  assign cpl_cons_o      = cpl_cons_q;
  assign satb_win_base_o = {satb_win_hi_q, satb_win_lo_q, 4'd0};
  assign satb_win_size_o = {satb_winsz_hi_q, satb_winsz_lo_q, 4'd0};
  assign ring_write_o    = write_enable && (aw_addr_q >= RegJobBaseLo) && (aw_addr_q <= RegCplCons);
  assign host_abort_o    = host_abort_q;
  assign doorbell_o      = doorbell_q;
  assign irq_o           = irq_status_q && irq_enable_q;

  always_comb begin
    satb_cfg_o           = '0;
    satb_cfg_o.ring_base = {satb_base_hi_q, satb_base_lo_q, 4'd0};
    satb_cfg_o.ring_log2 = 5'(satb_size_q);
    satb_cfg_o.prod      = satb_prod_q;
    satb_cfg_o.closed    = satb_closed_q;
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

  a_cons_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      job_cons_q
  ) |-> ($past(
      job_idle_i
  ) || $past(
      finish_i
  )));

  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == (irq_status_q && irq_enable_q));
`endif

endmodule
