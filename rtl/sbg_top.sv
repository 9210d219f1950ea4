// ============================================================================
// sbg_top.sv : one heap-marking instance
// ============================================================================

module sbg_top
  import sbg_pkg::*;
#(
  parameter sbg_cfg_t Cfg      = SbgDefaultCfg,
  parameter type      rd_req_t = mem_rd_req_t,
  parameter type      rd_rsp_t = mem_rd_rsp_t,
  parameter type      wr_req_t = mem_wr_req_t
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  inst_t                    instance_id_i,

  // register port
  input  logic                     s_axil_awvalid_i,
  output logic                     s_axil_awready_o,
  input  logic [LiteAddrWidth-1:0] s_axil_awaddr_i,
  input  logic [2:0]               s_axil_awprot_i,
  input  logic                     s_axil_wvalid_i,
  output logic                     s_axil_wready_o,
  input  logic [LiteDataWidth-1:0] s_axil_wdata_i,
  input  logic [3:0]               s_axil_wstrb_i,
  output logic                     s_axil_bvalid_o,
  input  logic                     s_axil_bready_i,
  output logic [1:0]               s_axil_bresp_o,
  input  logic                     s_axil_arvalid_i,
  output logic                     s_axil_arready_o,
  input  logic [LiteAddrWidth-1:0] s_axil_araddr_i,
  input  logic [2:0]               s_axil_arprot_i,
  output logic                     s_axil_rvalid_o,
  input  logic                     s_axil_rready_i,
  output logic [LiteDataWidth-1:0] s_axil_rdata_o,
  output logic [1:0]               s_axil_rresp_o,

  // memory port
  output logic                     m_axi_awvalid_o,
  input  logic                     m_axi_awready_i,
  output logic [AxiIdWidth-1:0]    m_axi_awid_o,
  output addr_t                    m_axi_awaddr_o,
  output logic [7:0]               m_axi_awlen_o,
  output logic [2:0]               m_axi_awsize_o,
  output logic [1:0]               m_axi_awburst_o,
  output logic [3:0]               m_axi_awcache_o,
  output logic [2:0]               m_axi_awprot_o,
  output logic                     m_axi_wvalid_o,
  input  logic                     m_axi_wready_i,
  output logic [DataWidth-1:0]     m_axi_wdata_o,
  output logic [StrbWidth-1:0]     m_axi_wstrb_o,
  output logic                     m_axi_wlast_o,
  input  logic                     m_axi_bvalid_i,
  output logic                     m_axi_bready_o,
  input  logic [AxiIdWidth-1:0]    m_axi_bid_i,
  input  logic [1:0]               m_axi_bresp_i,
  output logic                     m_axi_arvalid_o,
  input  logic                     m_axi_arready_i,
  output logic [AxiIdWidth-1:0]    m_axi_arid_o,
  output addr_t                    m_axi_araddr_o,
  output logic [7:0]               m_axi_arlen_o,
  output logic [2:0]               m_axi_arsize_o,
  output logic [1:0]               m_axi_arburst_o,
  output logic [3:0]               m_axi_arcache_o,
  output logic [2:0]               m_axi_arprot_o,
  input  logic                     m_axi_rvalid_i,
  output logic                     m_axi_rready_o,
  input  logic [AxiIdWidth-1:0]    m_axi_rid_i,
  input  logic [DataWidth-1:0]     m_axi_rdata_i,
  input  logic [1:0]               m_axi_rresp_i,
  input  logic                     m_axi_rlast_i,
  input  logic                     m_axi_ruser_i,

  // ring link from the previous instance, one credit line per channel
  input  logic                     ring_in_valid_i,
  input  ring_msg_t                ring_in_msg_i,
  input  logic                     ring_in_up_i,
  output logic [NumSlots-1:0]      ring_in_credit_o,
  output logic                     ring_in_link_up_o,

  // ring link to the next instance
  output logic                     ring_out_valid_o,
  output ring_msg_t                ring_out_msg_o,
  output logic                     ring_out_up_o,
  input  logic [NumSlots-1:0]      ring_out_credit_i,
  input  logic                     ring_out_link_up_i,

  // one interrupt per slot
  output logic [NumSlots-1:0]      irq_o,

  // activity per slot
  output logic [NumSlots-1:0]      obs_mark_o,
  output logic [NumSlots-1:0]      obs_work_idle_o,
  output logic [NumSlots-1:0]      obs_term_o
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n;
  logic port_en;

  logic lite_awready;
  logic lite_wready;
  logic lite_bvalid;
  logic lite_arready;
  logic lite_rvalid;
  logic mem_awvalid;
  logic mem_wvalid;
  logic mem_bready;
  logic mem_arvalid;
  logic mem_rready;

  logic [NumSlots-1:0] irq;
  logic [NumSlots-1:0] obs_mark;
  logic [NumSlots-1:0] obs_work_idle;
  logic [NumSlots-1:0] obs_term;
  logic [NumSlots-1:0] irq_q;
  logic [NumSlots-1:0] obs_mark_q;
  logic [NumSlots-1:0] obs_work_idle_q;
  logic [NumSlots-1:0] obs_term_q;

  sbg_rst_sync u_rst_sync (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rst_no    (rst_n),
    .port_en_o (port_en)
  );

  // ==========================================================================
  // Job contexts and control, one of each per slot
  // ==========================================================================

  typedef mem_range_t [NumRanges-1:0] slot_ranges_t;

  job_ctx_t     [NumSlots-1:0] job_ctx;
  slot_ranges_t [NumSlots-1:0] job_ranges;
  satb_cfg_t    [NumSlots-1:0] satb_cfg;
  logic         [NumSlots-1:0][31:0] satb_cons;
  logic         [NumSlots-1:0] job_load;
  logic         [NumSlots-1:0] job_active;
  logic         [NumSlots-1:0] job_abort;
  logic         [NumSlots-1:0] mem_abort;
  logic         [NumSlots-1:0] job_flush;
  logic                        split;
  logic                        live_split;

  // ==========================================================================
  // Memory clients
  // ==========================================================================

  logic    [  NumRdClients-1:0] rd_req_valid;
  rd_req_t [  NumRdClients-1:0] rd_req;
  logic    [  NumRdClients-1:0] rd_req_ready;
  logic    [  NumRdClients-1:0] rd_rsp_valid;
  rd_rsp_t                      rd_rsp;
  logic    [NumRoomClasses-1:0] rd_room;
  addr_t   [  NumRdClients-1:0] rd_fault_addr;

  logic    [NumWrClients-1:0] wr_req_valid;
  wr_req_t [NumWrClients-1:0] wr_req;
  logic    [NumWrClients-1:0] wr_req_ready;

  logic [NumSlots-1:0] mem_rd_idle;
  logic [NumSlots-1:0] mem_wr_idle;
  logic                mem_fault_valid;
  mem_fault_t          mem_fault;

  // ==========================================================================
  // Reference path
  // ==========================================================================

  logic                ingest_ref_valid;
  slot_t               ingest_ref_slot;
  ref_t                ingest_ref;
  logic                ingest_ref_ready;
  logic [NumSlots-1:0] ingest_idle;
  logic                satb_fault_valid;
  slot_t               satb_fault_slot;
  addr_t               satb_fault_addr;

  logic                scan_ref_valid;
  slot_t               scan_ref_slot;
  ref_t                scan_ref;
  referent_tag_t       scan_ref_tag;
  logic                scan_ref_ready;

  logic                filter_local_valid;
  slot_t               filter_local_slot;
  granule_t            filter_local_granule;
  logic                filter_local_ready;
  logic                filter_remote_valid;
  slot_t               filter_remote_slot;
  inst_t               filter_remote_dst;
  granule_t            filter_remote_granule;
  logic                filter_remote_ready;
  logic                filter_bad_valid;
  slot_t               filter_bad_slot;
  ref_t                filter_bad_ref;

  logic                list_valid;
  list_entry_t         list_entry;
  logic                list_ready;
  disc_count_t [NumSlots-1:0] list_count;
  logic [NumSlots-1:0] list_flush_done;

  logic                ring_local_valid;
  slot_t               ring_local_slot;
  granule_t            ring_local_granule;
  logic                ring_local_ready;

  logic                clear_valid;
  slot_t               clear_slot;
  granule_t            clear_granule;
  logic                clear_ready;

  logic                mark_push_valid;
  stack_entry_t        mark_push_entry;
  logic                mark_push_ready;
  logic [NumSlots-1:0] mark_flush_done;
  logic [NumSlots-1:0] mark_wb_idle;
  logic [NumSlots-1:0] mark_mshr_idle;

  logic                cont_valid;
  stack_entry_t        cont_entry;
  logic                cont_ready;
  logic                pop_valid;
  stack_entry_t        pop_entry;
  logic                pop_ready;
  logic [NumSlots-1:0] stack_spill;
  logic [NumSlots-1:0] stack_overflow;

  logic                live_alloc_valid;
  slot_t               live_alloc_slot;
  region_t             live_alloc_region;
  logic                live_alloc_ready;
  logic                live_add_valid;
  slot_t               live_add_slot;
  region_t             live_add_region;
  logic [35:0]         live_add_bytes;
  logic                live_add_ok;
  logic                live_add_ready;
  logic [NumSlots-1:0] live_flush_done;
  logic [NumSlots-1:0] live_wb_idle;
  logic                live_stat_valid;
  slot_t               live_stat_slot;
  logic [35:0]         live_stat_bytes;

  logic                scan_bad_valid;
  slot_t               scan_bad_slot;
  ref_t                scan_bad_ref;

  // ==========================================================================
  // Ring and termination, control per slot
  // ==========================================================================

  logic      [NumSlots-1:0] ctl_out_valid;
  ring_msg_t [NumSlots-1:0] ctl_out_msg;
  logic      [NumSlots-1:0] ctl_out_ready;
  logic      [NumSlots-1:0] ctl_in_valid;
  ring_msg_t [NumSlots-1:0] ctl_in_msg;
  logic      [NumSlots-1:0] abort_out_valid;
  inst_t     [NumSlots-1:0] abort_out_origin;
  job_tag_t  [NumSlots-1:0] abort_out_tag;
  logic      [NumSlots-1:0] abort_out_ready;
  logic      [NumSlots-1:0] abort_entry;
  job_tag_t  [NumSlots-1:0] abort_entry_tag;
  logic      [NumSlots-1:0] abort_held;
  logic                     links_up;
  logic      [NumSlots-1:0] ref_sent;
  logic      [NumSlots-1:0] ref_recv;
  logic      [NumSlots-1:0] egress_empty;
  logic      [NumSlots-1:0] egress_quiet;
  logic      [NumSlots-1:0] ref_go;
  logic      [NumSlots-1:0] term_done;
  logic      [NumSlots-1:0] term_remote_abort;
  logic      [NumSlots-1:0] term_abort_drained;
  logic      [NumSlots-1:0] abort_req;

  // work events per slot, one pair per unit
  work_delta_t [NumSlots-1:0] filter_work_inc;
  work_delta_t [NumSlots-1:0] filter_work_dec;
  work_delta_t [NumSlots-1:0] ring_work_inc;
  work_delta_t [NumSlots-1:0] mark_work_dec;
  work_delta_t [NumSlots-1:0] scan_work_inc;
  work_delta_t [NumSlots-1:0] scan_work_dec;
  work_delta_t [NumSlots-1:0] live_work_dec;

  // ==========================================================================
  // Job and register unit
  // ==========================================================================

  sbg_job #(
    .Cfg      (Cfg),
    .rd_req_t (rd_req_t),
    .rd_rsp_t (rd_rsp_t),
    .wr_req_t (wr_req_t)
  ) u_job (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .instance_id_i      (instance_id_i),
    .egress_up_i        (ring_out_link_up_i),
    .ingress_up_i       (ring_in_link_up_o),
    .s_axil_awvalid_i   (s_axil_awvalid_i),
    .s_axil_awready_o   (lite_awready),
    .s_axil_awaddr_i    (s_axil_awaddr_i),
    .s_axil_awprot_i    (s_axil_awprot_i),
    .s_axil_wvalid_i    (s_axil_wvalid_i),
    .s_axil_wready_o    (lite_wready),
    .s_axil_wdata_i     (s_axil_wdata_i),
    .s_axil_wstrb_i     (s_axil_wstrb_i),
    .s_axil_bvalid_o    (lite_bvalid),
    .s_axil_bready_i    (s_axil_bready_i),
    .s_axil_bresp_o     (s_axil_bresp_o),
    .s_axil_arvalid_i   (s_axil_arvalid_i),
    .s_axil_arready_o   (lite_arready),
    .s_axil_araddr_i    (s_axil_araddr_i),
    .s_axil_arprot_i    (s_axil_arprot_i),
    .s_axil_rvalid_o    (lite_rvalid),
    .s_axil_rready_i    (s_axil_rready_i),
    .s_axil_rdata_o     (s_axil_rdata_o),
    .s_axil_rresp_o     (s_axil_rresp_o),
    .ctx_o              (job_ctx),
    .ranges_o           (job_ranges),
    .satb_cfg_o         (satb_cfg),
    .satb_cons_i        (satb_cons),
    .job_load_o         (job_load),
    .job_active_o       (job_active),
    .job_abort_o        (job_abort),
    .mem_abort_o        (mem_abort),
    .job_flush_o        (job_flush),
    .split_o            (split),
    .go_i               (ref_go),
    .rd_req_valid_o     (rd_req_valid[RdJob]),
    .rd_req_o           (rd_req[RdJob]),
    .rd_req_ready_i     (rd_req_ready[RdJob]),
    .rd_rsp_valid_i     (rd_rsp_valid[RdJob]),
    .rd_rsp_i           (rd_rsp),
    .rd_room_o          (rd_room[RoomJob]),
    .rd_fault_addr_o    (rd_fault_addr[RdJob]),
    .wr_req_valid_o     (wr_req_valid[WrJob]),
    .wr_req_o           (wr_req[WrJob]),
    .wr_req_ready_i     (wr_req_ready[WrJob]),
    .mem_rd_idle_i      (mem_rd_idle),
    .mem_wr_idle_i      (mem_wr_idle),
    .mark_wb_idle_i     (mark_wb_idle),
    .mark_mshr_idle_i   (mark_mshr_idle),
    .live_wb_idle_i     (live_wb_idle),
    .mem_fault_valid_i  (mem_fault_valid),
    .mem_fault_i        (mem_fault),
    .term_done_i        (term_done),
    .term_abort_i       (term_remote_abort),
    .abort_drained_i    (term_abort_drained),
    .abort_req_o        (abort_req),
    .mark_flush_done_i  (mark_flush_done),
    .live_flush_done_i  (live_flush_done),
    .list_flush_done_i  (list_flush_done),
    .filter_bad_valid_i (filter_bad_valid),
    .filter_bad_slot_i  (filter_bad_slot),
    .filter_bad_ref_i   (filter_bad_ref),
    .scan_bad_valid_i   (scan_bad_valid),
    .scan_bad_slot_i    (scan_bad_slot),
    .scan_bad_ref_i     (scan_bad_ref),
    .live_stat_valid_i  (live_stat_valid),
    .live_stat_slot_i   (live_stat_slot),
    .live_stat_bytes_i  (live_stat_bytes),
    .stack_spill_i      (stack_spill),
    .stack_overflow_i   (stack_overflow),
    .satb_fault_valid_i (satb_fault_valid),
    .satb_fault_slot_i  (satb_fault_slot),
    .satb_fault_addr_i  (satb_fault_addr),
    .irq_o              (irq)
  );

  // ==========================================================================
  // Root and SATB ingest
  // ==========================================================================

  sbg_ingest #(
    .Cfg      (Cfg),
    .rd_req_t (rd_req_t),
    .rd_rsp_t (rd_rsp_t)
  ) u_ingest (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .ctx_i              (job_ctx),
    .ranges_i           (job_ranges),
    .satb_cfg_i         (satb_cfg),
    .satb_cons_o        (satb_cons),
    .job_load_i         (job_load),
    .job_active_i       (job_active),
    .job_abort_i        (job_abort),
    .go_i               (ref_go),
    .rd_req_valid_o     (rd_req_valid[RdIngest]),
    .rd_req_o           (rd_req[RdIngest]),
    .rd_req_ready_i     (rd_req_ready[RdIngest]),
    .rd_rsp_valid_i     (rd_rsp_valid[RdIngest]),
    .rd_rsp_i           (rd_rsp),
    .rd_room_o          (rd_room[RoomIngest]),
    .rd_fault_addr_o    (rd_fault_addr[RdIngest]),
    .ref_valid_o        (ingest_ref_valid),
    .ref_slot_o         (ingest_ref_slot),
    .ref_o              (ingest_ref),
    .ref_ready_i        (ingest_ref_ready),
    .idle_o             (ingest_idle),
    .satb_fault_valid_o (satb_fault_valid),
    .satb_fault_slot_o  (satb_fault_slot),
    .satb_fault_addr_o  (satb_fault_addr)
  );

  // ==========================================================================
  // Reference filter
  // ==========================================================================

  sbg_filter #(
    .Cfg (Cfg)
  ) u_filter (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .instance_id_i    (instance_id_i),
    .ctx_i            (job_ctx),
    .job_load_i       (job_load),
    .job_abort_i      (job_abort),
    .ingest_valid_i   (ingest_ref_valid),
    .ingest_slot_i    (ingest_ref_slot),
    .ingest_ref_i     (ingest_ref),
    .ingest_ready_o   (ingest_ref_ready),
    .scan_valid_i     (scan_ref_valid),
    .scan_slot_i      (scan_ref_slot),
    .scan_ref_i       (scan_ref),
    .scan_tag_i       (scan_ref_tag),
    .scan_ready_o     (scan_ref_ready),
    .local_valid_o    (filter_local_valid),
    .local_slot_o     (filter_local_slot),
    .local_granule_o  (filter_local_granule),
    .local_ready_i    (filter_local_ready),
    .remote_valid_o   (filter_remote_valid),
    .remote_slot_o    (filter_remote_slot),
    .remote_dst_o     (filter_remote_dst),
    .remote_granule_o (filter_remote_granule),
    .remote_ready_i   (filter_remote_ready),
    .bad_valid_o      (filter_bad_valid),
    .bad_slot_o       (filter_bad_slot),
    .bad_ref_o        (filter_bad_ref),
    .list_valid_o     (list_valid),
    .list_entry_o     (list_entry),
    .list_ready_i     (list_ready),
    .list_count_o     (list_count),
    .work_inc_o       (filter_work_inc),
    .work_dec_o       (filter_work_dec)
  );

  // ==========================================================================
  // Mark-bit unit
  // ==========================================================================

  sbg_markbit #(
    .Cfg      (Cfg),
    .rd_req_t (rd_req_t),
    .rd_rsp_t (rd_rsp_t),
    .wr_req_t (wr_req_t)
  ) u_markbit (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .ctx_i           (job_ctx),
    .job_load_i      (job_load),
    .job_abort_i     (job_abort),
    .flush_i         (job_flush),
    .flush_done_o    (mark_flush_done),
    .split_i         (split),
    .ring_valid_i    (ring_local_valid),
    .ring_slot_i     (ring_local_slot),
    .ring_granule_i  (ring_local_granule),
    .ring_ready_o    (ring_local_ready),
    .local_valid_i   (filter_local_valid),
    .local_slot_i    (filter_local_slot),
    .local_granule_i (filter_local_granule),
    .local_ready_o   (filter_local_ready),
    .clear_valid_i   (clear_valid),
    .clear_slot_i    (clear_slot),
    .clear_granule_i (clear_granule),
    .clear_ready_o   (clear_ready),
    .push_valid_o    (mark_push_valid),
    .push_entry_o    (mark_push_entry),
    .push_ready_i    (mark_push_ready),
    .rd_req_valid_o  (rd_req_valid[RdMark]),
    .rd_req_o        (rd_req[RdMark]),
    .rd_req_ready_i  (rd_req_ready[RdMark]),
    .rd_rsp_valid_i  (rd_rsp_valid[RdMark]),
    .rd_rsp_i        (rd_rsp),
    .rd_room_o       (rd_room[RoomMark]),
    .rd_fault_addr_o (rd_fault_addr[RdMark]),
    .wr_req_valid_o  (wr_req_valid[WrMark]),
    .wr_req_o        (wr_req[WrMark]),
    .wr_req_ready_i  (wr_req_ready[WrMark]),
    .wb_idle_o       (mark_wb_idle),
    .mshr_idle_o     (mark_mshr_idle),
    .work_dec_o      (mark_work_dec),
    .obs_mark_o      (obs_mark)
  );

  // ==========================================================================
  // Mark stack
  // ==========================================================================

  sbg_stack #(
    .Cfg      (Cfg),
    .rd_req_t (rd_req_t),
    .rd_rsp_t (rd_rsp_t),
    .wr_req_t (wr_req_t)
  ) u_stack (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .ctx_i           (job_ctx),
    .job_load_i      (job_load),
    .job_abort_i     (job_abort),
    .split_i         (split),
    .push_valid_i    (mark_push_valid),
    .push_entry_i    (mark_push_entry),
    .push_ready_o    (mark_push_ready),
    .cont_valid_i    (cont_valid),
    .cont_entry_i    (cont_entry),
    .cont_ready_o    (cont_ready),
    .pop_valid_o     (pop_valid),
    .pop_entry_o     (pop_entry),
    .pop_ready_i     (pop_ready),
    .rd_req_valid_o  (rd_req_valid[RdStack]),
    .rd_req_o        (rd_req[RdStack]),
    .rd_req_ready_i  (rd_req_ready[RdStack]),
    .rd_rsp_valid_i  (rd_rsp_valid[RdStack]),
    .rd_rsp_i        (rd_rsp),
    .rd_room_o       (rd_room[RoomStack]),
    .rd_fault_addr_o (rd_fault_addr[RdStack]),
    .wr_req_valid_o  (wr_req_valid[WrStack]),
    .wr_req_o        (wr_req[WrStack]),
    .wr_req_ready_i  (wr_req_ready[WrStack]),
    .spill_o         (stack_spill),
    .overflow_o      (stack_overflow)
  );

  // ==========================================================================
  // Object scanner
  // ==========================================================================

  sbg_scanner #(
    .Cfg      (Cfg),
    .rd_req_t (rd_req_t),
    .rd_rsp_t (rd_rsp_t)
  ) u_scanner (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .ctx_i               (job_ctx),
    .job_load_i          (job_load),
    .job_abort_i         (job_abort),
    .split_i             (split),
    .pop_valid_i         (pop_valid),
    .pop_entry_i         (pop_entry),
    .pop_ready_o         (pop_ready),
    .cont_valid_o        (cont_valid),
    .cont_entry_o        (cont_entry),
    .cont_ready_i        (cont_ready),
    .ref_valid_o         (scan_ref_valid),
    .ref_slot_o          (scan_ref_slot),
    .ref_o               (scan_ref),
    .ref_tag_o           (scan_ref_tag),
    .ref_ready_i         (scan_ref_ready),
    .clear_valid_o       (clear_valid),
    .clear_slot_o        (clear_slot),
    .clear_granule_o     (clear_granule),
    .clear_ready_i       (clear_ready),
    .live_split_o        (live_split),
    .live_alloc_valid_o  (live_alloc_valid),
    .live_alloc_slot_o   (live_alloc_slot),
    .live_alloc_region_o (live_alloc_region),
    .live_alloc_ready_i  (live_alloc_ready),
    .live_add_valid_o    (live_add_valid),
    .live_add_slot_o     (live_add_slot),
    .live_add_region_o   (live_add_region),
    .live_add_bytes_o    (live_add_bytes),
    .live_add_ok_o       (live_add_ok),
    .live_add_ready_i    (live_add_ready),
    .rd_req_valid_o      (rd_req_valid[RdScan]),
    .rd_req_o            (rd_req[RdScan]),
    .rd_req_ready_i      (rd_req_ready[RdScan]),
    .rd_rsp_valid_i      (rd_rsp_valid[RdScan]),
    .rd_rsp_i            (rd_rsp),
    .rd_room_o           (rd_room[RoomScanHeader+:NumScanReads]),
    .rd_fault_addr_o     (rd_fault_addr[RdScan]),
    .bad_valid_o         (scan_bad_valid),
    .bad_slot_o          (scan_bad_slot),
    .bad_ref_o           (scan_bad_ref),
    .work_inc_o          (scan_work_inc),
    .work_dec_o          (scan_work_dec)
  );

  // ==========================================================================
  // Live-byte accumulator
  // ==========================================================================

  sbg_livebytes #(
    .Cfg      (Cfg),
    .rd_req_t (rd_req_t),
    .rd_rsp_t (rd_rsp_t),
    .wr_req_t (wr_req_t)
  ) u_livebytes (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .ctx_i           (job_ctx),
    .job_load_i      (job_load),
    .job_abort_i     (job_abort),
    .flush_i         (job_flush),
    .flush_done_o    (live_flush_done),
    .split_i         (live_split),
    .alloc_valid_i   (live_alloc_valid),
    .alloc_slot_i    (live_alloc_slot),
    .alloc_region_i  (live_alloc_region),
    .alloc_ready_o   (live_alloc_ready),
    .add_valid_i     (live_add_valid),
    .add_slot_i      (live_add_slot),
    .add_region_i    (live_add_region),
    .add_bytes_i     (live_add_bytes),
    .add_ok_i        (live_add_ok),
    .add_ready_o     (live_add_ready),
    .rd_req_valid_o  (rd_req_valid[RdLive]),
    .rd_req_o        (rd_req[RdLive]),
    .rd_req_ready_i  (rd_req_ready[RdLive]),
    .rd_rsp_valid_i  (rd_rsp_valid[RdLive]),
    .rd_rsp_i        (rd_rsp),
    .rd_room_o       (rd_room[RoomLive]),
    .rd_fault_addr_o (rd_fault_addr[RdLive]),
    .wr_req_valid_o  (wr_req_valid[WrLive]),
    .wr_req_o        (wr_req[WrLive]),
    .wr_req_ready_i  (wr_req_ready[WrLive]),
    .wb_idle_o       (live_wb_idle),
    .stat_valid_o    (live_stat_valid),
    .stat_slot_o     (live_stat_slot),
    .stat_bytes_o    (live_stat_bytes),
    .work_dec_o      (live_work_dec)
  );

  // ==========================================================================
  // Reference list writer
  // ==========================================================================

  sbg_reflist #(
    .Cfg      (Cfg),
    .wr_req_t (wr_req_t)
  ) u_reflist (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .ctx_i          (job_ctx),
    .job_load_i     (job_load),
    .job_abort_i    (job_abort),
    .flush_i        (job_flush),
    .flush_done_o   (list_flush_done),
    .entry_valid_i  (list_valid),
    .entry_i        (list_entry),
    .entry_ready_o  (list_ready),
    .count_i        (list_count),
    .wr_req_valid_o (wr_req_valid[WrList]),
    .wr_req_o       (wr_req[WrList]),
    .wr_req_ready_i (wr_req_ready[WrList])
  );

  // ==========================================================================
  // Memory request unit
  // ==========================================================================

  sbg_mem #(
    .Cfg      (Cfg),
    .rd_req_t (rd_req_t),
    .rd_rsp_t (rd_rsp_t),
    .wr_req_t (wr_req_t)
  ) u_mem (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .ranges_i        (job_ranges),
    .job_load_i      (job_load),
    .job_abort_i     (mem_abort),
    .rd_req_valid_i  (rd_req_valid),
    .rd_req_i        (rd_req),
    .rd_req_ready_o  (rd_req_ready),
    .rd_rsp_valid_o  (rd_rsp_valid),
    .rd_rsp_o        (rd_rsp),
    .rd_room_i       (rd_room),
    .rd_fault_addr_i (rd_fault_addr),
    .wr_req_valid_i  (wr_req_valid),
    .wr_req_i        (wr_req),
    .wr_req_ready_o  (wr_req_ready),
    .rd_idle_o       (mem_rd_idle),
    .wr_idle_o       (mem_wr_idle),
    .fault_valid_o   (mem_fault_valid),
    .fault_o         (mem_fault),
    .m_axi_awvalid_o (mem_awvalid),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_awid_o    (m_axi_awid_o),
    .m_axi_awaddr_o  (m_axi_awaddr_o),
    .m_axi_awlen_o   (m_axi_awlen_o),
    .m_axi_awsize_o  (m_axi_awsize_o),
    .m_axi_awburst_o (m_axi_awburst_o),
    .m_axi_awcache_o (m_axi_awcache_o),
    .m_axi_awprot_o  (m_axi_awprot_o),
    .m_axi_wvalid_o  (mem_wvalid),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_wdata_o   (m_axi_wdata_o),
    .m_axi_wstrb_o   (m_axi_wstrb_o),
    .m_axi_wlast_o   (m_axi_wlast_o),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (mem_bready),
    .m_axi_bid_i     (m_axi_bid_i),
    .m_axi_bresp_i   (m_axi_bresp_i),
    .m_axi_arvalid_o (mem_arvalid),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_arid_o    (m_axi_arid_o),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (m_axi_arlen_o),
    .m_axi_arsize_o  (m_axi_arsize_o),
    .m_axi_arburst_o (m_axi_arburst_o),
    .m_axi_arcache_o (m_axi_arcache_o),
    .m_axi_arprot_o  (m_axi_arprot_o),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (mem_rready),
    .m_axi_rid_i     (m_axi_rid_i),
    .m_axi_rdata_i   (m_axi_rdata_i),
    .m_axi_rresp_i   (m_axi_rresp_i),
    .m_axi_rlast_i   (m_axi_rlast_i),
    .m_axi_ruser_i   (m_axi_ruser_i)
  );

  // ==========================================================================
  // Forward ring port
  // ==========================================================================

  sbg_ring #(
    .Cfg (Cfg)
  ) u_ring (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .instance_id_i      (instance_id_i),
    .ctx_i              (job_ctx),
    .job_active_i       (job_active),
    .job_abort_i        (job_abort),
    .ref_go_i           (ref_go),
    .ring_in_valid_i    (ring_in_valid_i),
    .ring_in_msg_i      (ring_in_msg_i),
    .ring_in_up_i       (ring_in_up_i),
    .ring_in_credit_o   (ring_in_credit_o),
    .ring_in_link_up_o  (ring_in_link_up_o),
    .ring_out_valid_o   (ring_out_valid_o),
    .ring_out_msg_o     (ring_out_msg_o),
    .ring_out_up_o      (ring_out_up_o),
    .ring_out_credit_i  (ring_out_credit_i),
    .ring_out_link_up_i (ring_out_link_up_i),
    .ref_valid_i        (filter_remote_valid),
    .ref_slot_i         (filter_remote_slot),
    .ref_dst_i          (filter_remote_dst),
    .ref_granule_i      (filter_remote_granule),
    .ref_ready_o        (filter_remote_ready),
    .local_valid_o      (ring_local_valid),
    .local_slot_o       (ring_local_slot),
    .local_granule_o    (ring_local_granule),
    .local_ready_i      (ring_local_ready),
    .ctl_out_valid_i    (ctl_out_valid),
    .ctl_out_msg_i      (ctl_out_msg),
    .ctl_out_ready_o    (ctl_out_ready),
    .abort_out_valid_i  (abort_out_valid),
    .abort_out_origin_i (abort_out_origin),
    .abort_out_tag_i    (abort_out_tag),
    .abort_out_ready_o  (abort_out_ready),
    .abort_entry_o      (abort_entry),
    .abort_entry_tag_o  (abort_entry_tag),
    .abort_held_o       (abort_held),
    .links_up_o         (links_up),
    .ctl_in_valid_o     (ctl_in_valid),
    .ctl_in_msg_o       (ctl_in_msg),
    .ref_sent_o         (ref_sent),
    .ref_recv_o         (ref_recv),
    .egress_empty_o     (egress_empty),
    .egress_quiet_o     (egress_quiet),
    .work_inc_o         (ring_work_inc)
  );

  // ==========================================================================
  // Termination detector
  // ==========================================================================

  sbg_term #(
    .Cfg (Cfg)
  ) u_term (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .instance_id_i      (instance_id_i),
    .ctx_i              (job_ctx),
    .job_load_i         (job_load),
    .job_active_i       (job_active),
    .job_abort_i        (job_abort),
    .abort_req_i        (abort_req),
    .ctl_out_valid_o    (ctl_out_valid),
    .ctl_out_msg_o      (ctl_out_msg),
    .ctl_out_ready_i    (ctl_out_ready),
    .abort_out_valid_o  (abort_out_valid),
    .abort_out_origin_o (abort_out_origin),
    .abort_out_tag_o    (abort_out_tag),
    .abort_out_ready_i  (abort_out_ready),
    .ctl_in_valid_i     (ctl_in_valid),
    .ctl_in_msg_i       (ctl_in_msg),
    .abort_entry_i      (abort_entry),
    .abort_entry_tag_i  (abort_entry_tag),
    .abort_held_i       (abort_held),
    .links_up_i         (links_up),
    .ref_sent_i         (ref_sent),
    .ref_recv_i         (ref_recv),
    .egress_empty_i     (egress_empty),
    .egress_quiet_i     (egress_quiet),
    .ingest_idle_i      (ingest_idle),
    .mem_rd_idle_i      (mem_rd_idle),
    .filter_inc_i       (filter_work_inc),
    .filter_dec_i       (filter_work_dec),
    .ring_inc_i         (ring_work_inc),
    .mark_dec_i         (mark_work_dec),
    .scan_inc_i         (scan_work_inc),
    .scan_dec_i         (scan_work_dec),
    .live_dec_i         (live_work_dec),
    .ref_go_o           (ref_go),
    .done_o             (term_done),
    .remote_abort_o     (term_remote_abort),
    .abort_drained_o    (term_abort_drained),
    .work_idle_o        (obs_work_idle),
    .declare_o          (obs_term)
  );

  // ==========================================================================
  // AXI4 and register port handshakes
  // ==========================================================================

  // The fabric and the interconnect are reset by rst_ni itself, so these
  // valids and readies fall with it, two edges before the internal reset
  // clears the units. A transfer that a far side starts after a short reset
  // then waits for the release instead of being lost in the internal reset.
  assign s_axil_awready_o = lite_awready && port_en;
  assign s_axil_wready_o  = lite_wready && port_en;
  assign s_axil_bvalid_o  = lite_bvalid && port_en;
  assign s_axil_arready_o = lite_arready && port_en;
  assign s_axil_rvalid_o  = lite_rvalid && port_en;
  assign m_axi_awvalid_o  = mem_awvalid && port_en;
  assign m_axi_wvalid_o   = mem_wvalid && port_en;
  assign m_axi_bready_o   = mem_bready && port_en;
  assign m_axi_arvalid_o  = mem_arvalid && port_en;
  assign m_axi_rready_o   = mem_rready && port_en;

  // ==========================================================================
  // Interrupt and activity outputs
  // ==========================================================================

  // The interrupt controller and an activity monitor are not reset with the
  // instance. These outputs leave through flops with a synchronous reset, as
  // the ring link levels do, so a reset changes them only at an edge.
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      irq_q           <= '0;
      obs_mark_q      <= '0;
      obs_work_idle_q <= '1;
      obs_term_q      <= '0;
    end else begin
      irq_q           <= irq;
      obs_mark_q      <= obs_mark;
      obs_work_idle_q <= obs_work_idle;
      obs_term_q      <= obs_term;
    end
  end

  assign irq_o           = irq_q;
  assign obs_mark_o      = obs_mark_q;
  assign obs_work_idle_o = obs_work_idle_q;
  assign obs_term_o      = obs_term_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_response :
  assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(rd_rsp_valid));

  a_load_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_n) (job_load & $past(job_load)) == '0);

  a_mem_abort_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_n) (mem_abort & ~job_abort) == '0);

  // Not disabled by the internal reset, which falls two edges after rst_ni.
  a_ports_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !(m_axi_arvalid_o || m_axi_awvalid_o ||
                                                  m_axi_wvalid_o || s_axil_bvalid_o ||
                                                  s_axil_rvalid_o || m_axi_rready_o ||
                                                  m_axi_bready_o || s_axil_awready_o ||
                                                  s_axil_wready_o || s_axil_arready_o));

  // A transfer taken just before the internal reset would be dropped by it,
  // also after a low of rst_ni that no edge sees.
  a_no_transfer_into_reset :
  assert property (@(posedge clk_i) (s_axil_awvalid_i && s_axil_awready_o ||
                                     s_axil_wvalid_i && s_axil_wready_o ||
                                     s_axil_arvalid_i && s_axil_arready_o ||
                                     s_axil_bvalid_o && s_axil_bready_i ||
                                     s_axil_rvalid_o && s_axil_rready_i ||
                                     m_axi_awvalid_o && m_axi_awready_i ||
                                     m_axi_wvalid_o && m_axi_wready_i ||
                                     m_axi_arvalid_o && m_axi_arready_i ||
                                     m_axi_bvalid_i && m_axi_bready_o ||
                                     m_axi_rvalid_i && m_axi_rready_o) |=> rst_n);

`endif

endmodule
