// ============================================================================
// m30_held.sv : held counter read only after its write
// ============================================================================

module m30_held
  import sbg_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input job_ctx_t    [NumSlots-1:0] ctx_i,
    input logic        [NumSlots-1:0] job_load_i,
    input logic        [NumSlots-1:0] job_abort_i,
    input logic        [NumSlots-1:0] flush_i,
    input logic                       split_i,
    input logic                       alloc_valid_i,
    input logic                       alloc_slot_i,
    input logic        [         1:0] alloc_region_i,
    input logic                       add_valid_i,
    input logic                       add_slot_i,
    input logic        [         1:0] add_region_i,
    input logic        [        35:0] add_bytes_i,
    input logic                       add_ok_i,
    input logic                       rd_req_ready_i,
    input logic                       rd_rsp_valid_i,
    input mem_rd_rsp_t                rd_rsp_i,
    input logic                       wr_req_ready_i
);

  // --------------------------------------------------------------------------
  // Small configuration
  // --------------------------------------------------------------------------

  localparam int unsigned Entries = 2;

  localparam sbg_cfg_t HeldCfg = '{
      NumInstances: 4,
      NumSlots: NumSlots,
      ReadTags: 32,
      MaxWrites: 8,
      ScanIngestTagCap: 22,
      RingDepth: 6,
      EgressDepth: 4,
      BitmapSets: 32,
      BitmapWays: 4,
      Mshrs: 8,
      PoolEntries: 32,
      LiveEntries: Entries,
      StackEntries: 512,
      StackHighMark: 496,
      StackLowMark: 16,
      StackSplitHighMark: 240,
      LiveSplitShare: Entries / 2,
      DescEntries: 64,
      ScanLines: 16,
      ScanHeaderReads: 13,
      ScanFillReads: 4,
      ScanSlotReads: 8,
      ChunkSlots: 256,
      WorkWidth: 36
  };

  typedef struct packed {
    logic [NumSlots-1:0]        flush_done;
    logic                       alloc_ready;
    logic                       add_ready;
    logic                       rd_req_valid;
    mem_rd_req_t                rd_req;
    logic                       rd_room;
    addr_t                      rd_fault_addr;
    logic                       wr_req_valid;
    mem_wr_req_t                wr_req;
    logic [NumSlots-1:0]        wb_idle;
    logic                       stat_valid;
    slot_t                      stat_slot;
    logic [35:0]                stat_bytes;
    work_delta_t [NumSlots-1:0] work_dec;
  } outputs_t;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  logic past_valid = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    if (!past_valid) assume (!rst_ni);
  end

  // --------------------------------------------------------------------------
  // Unit
  // --------------------------------------------------------------------------

  outputs_t outputs;
  logic     rsp_valid;

  sbg_livebytes #(
      .Cfg     (HeldCfg),
      .rd_req_t(mem_rd_req_t),
      .rd_rsp_t(mem_rd_rsp_t),
      .wr_req_t(mem_wr_req_t)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctx_i          (ctx_i),
      .job_load_i     (job_load_i),
      .job_abort_i    (job_abort_i),
      .flush_i        (flush_i),
      .flush_done_o   (outputs.flush_done),
      .split_i        (split_i),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_slot_i   (alloc_slot_i),
      .alloc_region_i (region_t'(alloc_region_i)),
      .alloc_ready_o  (outputs.alloc_ready),
      .add_valid_i    (add_valid_i),
      .add_slot_i     (add_slot_i),
      .add_region_i   (region_t'(add_region_i)),
      .add_bytes_i    (add_bytes_i),
      .add_ok_i       (add_ok_i),
      .add_ready_o    (outputs.add_ready),
      .rd_req_valid_o (outputs.rd_req_valid),
      .rd_req_o       (outputs.rd_req),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_rsp_valid_i (rsp_valid),
      .rd_rsp_i       (rd_rsp_i),
      .rd_room_o      (outputs.rd_room),
      .rd_fault_addr_o(outputs.rd_fault_addr),
      .wr_req_valid_o (outputs.wr_req_valid),
      .wr_req_o       (outputs.wr_req),
      .wr_req_ready_i (wr_req_ready_i),
      .wb_idle_o      (outputs.wb_idle),
      .stat_valid_o   (outputs.stat_valid),
      .stat_slot_o    (outputs.stat_slot),
      .stat_bytes_o   (outputs.stat_bytes),
      .work_dec_o     (outputs.work_dec)
  );

  // --------------------------------------------------------------------------
  // Memory
  // --------------------------------------------------------------------------

  // A response names an entry of its slot with its read outstanding, as the
  // memory unit returns only reads it was given. A response of a clearing
  // slot is dropped by the unit whatever it names.
  logic rsp_entry;

  assign rsp_entry = rd_rsp_i.id[0];
  assign rsp_valid = rd_rsp_valid_i && (rd_rsp_i.id[ClientIdWidth-1:1] == '0) &&
                     ((u_dut.valid_q[rsp_entry] && u_dut.reading_q[rsp_entry] &&
                       (u_dut.slot_q[rsp_entry] == rd_rsp_i.slot)) ||
                      job_load_i[rd_rsp_i.slot] || job_abort_i[rd_rsp_i.slot]);

  // --------------------------------------------------------------------------
  // Property
  // --------------------------------------------------------------------------

  // An entry's counter is written by its allocation. Until then its reset
  // value must not be read, by the room check of an allocation hit or by an
  // update in stage 1.
  logic [Entries-1:0] written;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written <= '0;
    end else if (u_dut.alloc_miss_fire) begin
      written[u_dut.victim_id] <= 1'b1;
    end
  end

  always_comb begin
    if (past_valid && rst_ni) begin
      if (u_dut.alloc_valid && u_dut.alloc_hit) assert (written[u_dut.hit_id]);
      if (u_dut.s1_live) assert (written[u_dut.s1_id_q]);
    end
  end

endmodule
