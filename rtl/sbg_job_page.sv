// ============================================================================
// sbg_job_page.sv : register file of one job slot
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_job_page
  import sbg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // register access, offsets within the page
    input  logic        write_i,
    input  logic [11:0] write_offset_i,
    input  logic [31:0] write_data_i,
    input  logic [ 3:0] write_strb_i,
    input  logic [11:0] read_offset_i,
    output logic [31:0] read_value_o,

    // job state
    input logic               job_idle_i,
    input logic               config_open_i,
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
    input logic               finish_record_i,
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
    output addr_t            disc_base_o,
    output logic      [15:0] disc_blocks_o,
    output logic      [63:0] soft_clock_o,
    output logic             ring_write_o,
    output logic             doorbell_o,
    output logic             host_abort_o,
    output logic             irq_o
);
  /* verilator lint_on SYNCASYNCNET */

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  typedef logic [11:0] reg_offset_t;
  typedef logic [LiteDataWidth-1:0] reg_data_t;

  localparam int unsigned HighWidth = AddrWidth - LiteDataWidth;
  localparam int unsigned SizeWidth = 4;
  localparam int unsigned StatusWidth = 4;
  localparam int unsigned BlocksWidth = 16;

  // --------------------------------------------------------------------------
  // Write decode
  // --------------------------------------------------------------------------

  reg_data_t strobe_mask;
  reg_data_t wd;

  for (genvar lane = 0; lane < 4; lane++) begin : g_mask
    assign strobe_mask[lane*8+:8] = {8{write_strb_i[lane]}};
  end

  assign wd = write_data_i;

  // Byte strobes merge the new data into the register's own value.
  function automatic reg_data_t update(input reg_data_t old_value, input reg_data_t new_value,
                                       input reg_data_t mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  function automatic logic hit(input logic write, input reg_offset_t offset,
                               input reg_offset_t target);
    return write && (offset == target);
  endfunction

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  logic [           31:6] job_base_lo_q;
  logic [  HighWidth-1:0] job_base_hi_q;
  logic [  SizeWidth-1:0] job_size_q;
  logic [           31:0] job_prod_q;
  logic [           31:0] job_cons_q;
  logic [           31:5] cpl_base_lo_q;
  logic [  HighWidth-1:0] cpl_base_hi_q;
  logic [  SizeWidth-1:0] cpl_size_q;
  logic [           31:0] cpl_prod_q;
  logic [           31:0] cpl_cons_q;
  logic [           31:4] satb_base_lo_q;
  logic [  HighWidth-1:0] satb_base_hi_q;
  logic [  SizeWidth-1:0] satb_size_q;
  logic [           31:0] satb_prod_q;
  logic                   satb_closed_q;
  logic [           31:4] satb_win_lo_q;
  logic [  HighWidth-1:0] satb_win_hi_q;
  logic [           31:4] satb_winsz_lo_q;
  logic [  HighWidth-1:0] satb_winsz_hi_q;
  logic [           31:6] disc_base_lo_q;
  logic [  HighWidth-1:0] disc_base_hi_q;
  logic [BlocksWidth-1:0] disc_size_q;
  logic [           31:0] soft_clock_lo_q;
  logic [           31:0] soft_clock_hi_q;
  logic                   irq_status_q;
  logic                   irq_enable_q;
  logic                   last_valid_q;
  logic [StatusWidth-1:0] last_status_q;
  logic                   host_abort_q;
  logic                   doorbell_q;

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
      disc_base_lo_q  <= '0;
      disc_base_hi_q  <= '0;
      disc_size_q     <= '0;
      soft_clock_lo_q <= '0;
      soft_clock_hi_q <= '0;
      irq_status_q    <= 1'b0;
      irq_enable_q    <= 1'b0;
      last_valid_q    <= 1'b0;
      last_status_q   <= '0;
      host_abort_q    <= 1'b0;
      doorbell_q      <= 1'b0;
    end else begin
      // Ring bases and sizes hold from the fetch to the completion, so the
      // requests, the guard's ranges and the window check agree.

      // job ring
      if (hit(write_i, write_offset_i, RegJobBaseLo) && config_open_i) begin
        job_base_lo_q <= update({job_base_lo_q, 6'd0}, wd, strobe_mask) [31:6];
      end
      if (hit(write_i, write_offset_i, RegJobBaseHi) && config_open_i) begin
        job_base_hi_q <= update(32'(job_base_hi_q), wd, strobe_mask) [HighWidth-1:0];
      end
      if (hit(write_i, write_offset_i, RegJobSize) && config_open_i) begin
        job_size_q <= update(32'(job_size_q), wd, strobe_mask) [SizeWidth-1:0];
      end
      if (hit(write_i, write_offset_i, RegJobProd)) begin
        job_prod_q <= update(job_prod_q, wd, strobe_mask);
      end
      if (finish_i) begin
        job_cons_q <= job_cons_q + 32'd1;
      end else if (hit(write_i, write_offset_i, RegJobCons) && job_idle_i) begin
        job_cons_q <= update(job_cons_q, wd, strobe_mask);
      end

      // A JOB_CONS write holds the fetch back until the next JOB_PROD write,
      // so the two can be set in either order without a fetch between them.
      if (hit(write_i, write_offset_i, RegJobProd)) begin
        doorbell_q <= 1'b1;
      end else if (hit(write_i, write_offset_i, RegJobCons) && job_idle_i) begin
        doorbell_q <= 1'b0;
      end

      // completion ring, whose producer stays put when no record is written
      if (hit(write_i, write_offset_i, RegCplBaseLo) && config_open_i) begin
        cpl_base_lo_q <= update({cpl_base_lo_q, 5'd0}, wd, strobe_mask) [31:5];
      end
      if (hit(write_i, write_offset_i, RegCplBaseHi) && config_open_i) begin
        cpl_base_hi_q <= update(32'(cpl_base_hi_q), wd, strobe_mask) [HighWidth-1:0];
      end
      if (hit(write_i, write_offset_i, RegCplSize) && config_open_i) begin
        cpl_size_q <= update(32'(cpl_size_q), wd, strobe_mask) [SizeWidth-1:0];
      end
      if (finish_i && finish_record_i) begin
        cpl_prod_q <= cpl_prod_q + 32'd1;
      end
      if (hit(write_i, write_offset_i, RegCplCons)) begin
        cpl_cons_q <= update(cpl_cons_q, wd, strobe_mask);
      end

      // SATB ring and window
      if (hit(write_i, write_offset_i, RegSatbBaseLo) && config_open_i) begin
        satb_base_lo_q <= update({satb_base_lo_q, 4'd0}, wd, strobe_mask) [31:4];
      end
      if (hit(write_i, write_offset_i, RegSatbBaseHi) && config_open_i) begin
        satb_base_hi_q <= update(32'(satb_base_hi_q), wd, strobe_mask) [HighWidth-1:0];
      end
      if (hit(write_i, write_offset_i, RegSatbSize) && config_open_i) begin
        satb_size_q <= update(32'(satb_size_q), wd, strobe_mask) [SizeWidth-1:0];
      end
      if (hit(write_i, write_offset_i, RegSatbProd)) begin
        satb_prod_q <= update(satb_prod_q, wd, strobe_mask);
      end
      if (hit(write_i, write_offset_i, RegSatbCtrl) && write_strb_i[0]) begin
        satb_closed_q <= wd[0];
      end
      if (hit(write_i, write_offset_i, RegSatbWinLo) && config_open_i) begin
        satb_win_lo_q <= update({satb_win_lo_q, 4'd0}, wd, strobe_mask) [31:4];
      end
      if (hit(write_i, write_offset_i, RegSatbWinHi) && config_open_i) begin
        satb_win_hi_q <= update(32'(satb_win_hi_q), wd, strobe_mask) [HighWidth-1:0];
      end
      if (hit(write_i, write_offset_i, RegSatbWinSzLo) && config_open_i) begin
        satb_winsz_lo_q <= update({satb_winsz_lo_q, 4'd0}, wd, strobe_mask) [31:4];
      end
      if (hit(write_i, write_offset_i, RegSatbWinSzHi) && config_open_i) begin
        satb_winsz_hi_q <= update(32'(satb_winsz_hi_q), wd, strobe_mask) [HighWidth-1:0];
      end

      // discovery area and soft clock
      if (hit(write_i, write_offset_i, RegDiscBaseLo) && config_open_i) begin
        disc_base_lo_q <= update({disc_base_lo_q, 6'd0}, wd, strobe_mask) [31:6];
      end
      if (hit(write_i, write_offset_i, RegDiscBaseHi) && config_open_i) begin
        disc_base_hi_q <= update(32'(disc_base_hi_q), wd, strobe_mask) [HighWidth-1:0];
      end
      if (hit(write_i, write_offset_i, RegDiscSize) && config_open_i) begin
        disc_size_q <= update(32'(disc_size_q), wd, strobe_mask) [BlocksWidth-1:0];
      end
      if (hit(write_i, write_offset_i, RegSoftClockLo) && config_open_i) begin
        soft_clock_lo_q <= update(soft_clock_lo_q, wd, strobe_mask);
      end
      if (hit(write_i, write_offset_i, RegSoftClockHi) && config_open_i) begin
        soft_clock_hi_q <= update(soft_clock_hi_q, wd, strobe_mask);
      end

      // interrupt; a completion in the same cycle as the clear wins
      if (finish_i) begin
        irq_status_q <= 1'b1;
      end else if (hit(write_i, write_offset_i, RegIrqStatus) && write_strb_i[0] && wd[0]) begin
        irq_status_q <= 1'b0;
      end
      if (hit(write_i, write_offset_i, RegIrqEnable) && write_strb_i[0]) begin
        irq_enable_q <= wd[0];
      end

      // status of the last job
      if (finish_i) begin
        last_valid_q  <= finish_bitmap_valid_i;
        last_status_q <= finish_status_i[StatusWidth-1:0];
      end

      // commands
      host_abort_q <= hit(write_i, write_offset_i, RegCtrl) && write_strb_i[0] && wd[0];
    end
  end

  // --------------------------------------------------------------------------
  // Read values
  // --------------------------------------------------------------------------

  // ID and INSTANCE are answered by the port, which sees every page.
  always_comb begin
    unique case (read_offset_i)
      RegStatus:
      read_value_o = {
        16'd0, tag_i, 3'd0, cpl_pending_i, ingress_up_i, egress_up_i, job_abort_i, job_active_i
      };
      RegJobBaseLo: read_value_o = {job_base_lo_q, 6'd0};
      RegJobBaseHi: read_value_o = 32'(job_base_hi_q);
      RegJobSize: read_value_o = 32'(job_size_q);
      RegJobProd: read_value_o = job_prod_q;
      RegJobCons: read_value_o = job_cons_q;
      RegCplBaseLo: read_value_o = {cpl_base_lo_q, 5'd0};
      RegCplBaseHi: read_value_o = 32'(cpl_base_hi_q);
      RegCplSize: read_value_o = 32'(cpl_size_q);
      RegCplProd: read_value_o = cpl_prod_q;
      RegCplCons: read_value_o = cpl_cons_q;
      RegSatbBaseLo: read_value_o = {satb_base_lo_q, 4'd0};
      RegSatbBaseHi: read_value_o = 32'(satb_base_hi_q);
      RegSatbSize: read_value_o = 32'(satb_size_q);
      RegSatbProd: read_value_o = satb_prod_q;
      RegSatbCons: read_value_o = satb_cons_i;
      RegSatbCtrl: read_value_o = 32'(satb_closed_q);
      RegSatbWinLo: read_value_o = {satb_win_lo_q, 4'd0};
      RegSatbWinHi: read_value_o = 32'(satb_win_hi_q);
      RegSatbWinSzLo: read_value_o = {satb_winsz_lo_q, 4'd0};
      RegSatbWinSzHi: read_value_o = 32'(satb_winsz_hi_q);
      RegIrqStatus: read_value_o = 32'(irq_status_q);
      RegIrqEnable: read_value_o = 32'(irq_enable_q);
      RegCntObjects: read_value_o = cnt_objects_i;
      RegCntBytesLo: read_value_o = cnt_bytes_i[31:0];
      RegCntBytesHi: read_value_o = cnt_bytes_i[63:32];
      RegCntSpills: read_value_o = cnt_spills_i;
      RegCntBadRefs: read_value_o = cnt_bad_refs_i;
      RegFaultLo: read_value_o = fault_addr_i[31:0];
      RegFaultHi: read_value_o = fault_addr_i[63:32];
      RegLastStatus: read_value_o = 32'({last_valid_q, 8'(last_status_q)});
      RegDiscBaseLo: read_value_o = {disc_base_lo_q, 6'd0};
      RegDiscBaseHi: read_value_o = 32'(disc_base_hi_q);
      RegDiscSize: read_value_o = 32'(disc_size_q);
      RegSoftClockLo: read_value_o = soft_clock_lo_q;
      RegSoftClockHi: read_value_o = soft_clock_hi_q;
      default: read_value_o = '0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  // Writes to the SATB ring and window also count as ring writes, because
  // their ranges are summed while idle.
  assign job_base_o = {job_base_hi_q, job_base_lo_q, 6'd0};
  assign job_size_o = job_size_q;
  assign job_prod_o = job_prod_q;
  assign job_cons_o = job_cons_q;
  assign cpl_base_o = {cpl_base_hi_q, cpl_base_lo_q, 5'd0};
  assign cpl_size_o = cpl_size_q;
  assign cpl_prod_o = cpl_prod_q;
  assign cpl_cons_o = cpl_cons_q;
  assign satb_win_base_o = {satb_win_hi_q, satb_win_lo_q, 4'd0};
  assign satb_win_size_o = {satb_winsz_hi_q, satb_winsz_lo_q, 4'd0};
  assign disc_base_o = {disc_base_hi_q, disc_base_lo_q, 6'd0};
  assign disc_blocks_o = disc_size_q;
  assign soft_clock_o = {soft_clock_hi_q, soft_clock_lo_q};
  assign ring_write_o    = write_i && (write_offset_i >= RegJobBaseLo)
                           && (write_offset_i <= RegSatbWinSzHi);
  assign host_abort_o = host_abort_q;
  assign doorbell_o = doorbell_q;
  assign irq_o = irq_status_q && irq_enable_q;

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
  a_cons_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      job_cons_q
  ) |-> ($past(
      job_idle_i
  ) || $past(
      finish_i
  )));

  a_prod_only_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      cpl_prod_q
  ) |-> $past(
      finish_i && finish_record_i
  ));

  // the discovery registers hold from the fetch to the completion
  a_disc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      config_open_i
  ) |-> $stable(
      disc_base_o
  ) && $stable(
      disc_blocks_o
  ) && $stable(
      soft_clock_o
  ));

  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == (irq_status_q && irq_enable_q));
`endif

endmodule
