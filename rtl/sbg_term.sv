// ============================================================================
// sbg_term.sv : termination detectors of both job slots
// ============================================================================

module sbg_term
  import sbg_pkg::*;
#(
    parameter sbg_cfg_t Cfg = SbgDefaultCfg
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  inst_t                      instance_id_i,
    input  job_ctx_t    [NumSlots-1:0] ctx_i,
    input  logic        [NumSlots-1:0] job_load_i,
    input  logic        [NumSlots-1:0] job_active_i,
    input  logic        [NumSlots-1:0] job_abort_i,
    input  logic        [NumSlots-1:0] abort_req_i,
    output logic        [NumSlots-1:0] ctl_out_valid_o,
    output ring_msg_t   [NumSlots-1:0] ctl_out_msg_o,
    input  logic        [NumSlots-1:0] ctl_out_ready_i,
    output logic        [NumSlots-1:0] abort_out_valid_o,
    output inst_t       [NumSlots-1:0] abort_out_origin_o,
    output job_tag_t    [NumSlots-1:0] abort_out_tag_o,
    input  logic        [NumSlots-1:0] abort_out_ready_i,
    input  logic        [NumSlots-1:0] ctl_in_valid_i,
    input  ring_msg_t   [NumSlots-1:0] ctl_in_msg_i,
    input  logic        [NumSlots-1:0] abort_entry_i,
    input  job_tag_t    [NumSlots-1:0] abort_entry_tag_i,
    input  logic        [NumSlots-1:0] abort_held_i,
    input  logic                       links_up_i,
    input  logic        [NumSlots-1:0] ref_sent_i,
    input  logic        [NumSlots-1:0] ref_recv_i,
    input  logic        [NumSlots-1:0] egress_empty_i,
    input  logic        [NumSlots-1:0] egress_quiet_i,
    input  logic        [NumSlots-1:0] ingest_idle_i,
    input  logic        [NumSlots-1:0] mem_rd_idle_i,
    input  work_delta_t [NumSlots-1:0] filter_inc_i,
    input  work_delta_t [NumSlots-1:0] filter_dec_i,
    input  work_delta_t [NumSlots-1:0] ring_inc_i,
    input  work_delta_t [NumSlots-1:0] mark_dec_i,
    input  work_delta_t [NumSlots-1:0] scan_inc_i,
    input  work_delta_t [NumSlots-1:0] scan_dec_i,
    input  work_delta_t [NumSlots-1:0] live_dec_i,
    output logic        [NumSlots-1:0] ref_go_o,
    output logic        [NumSlots-1:0] done_o,
    output logic        [NumSlots-1:0] remote_abort_o,
    output logic        [NumSlots-1:0] abort_drained_o,
    output logic        [NumSlots-1:0] work_idle_o,
    output logic        [NumSlots-1:0] declare_o
);

  // --------------------------------------------------------------------------
  // One detector per slot
  // --------------------------------------------------------------------------

  // The link-up levels are shared, so a link that goes down ends passive in
  // both slots at once, ahead of the link-down aborts of both jobs.
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    sbg_term_slot #(
        .Cfg (Cfg),
        .Slot(slot_t'(s))
    ) u_slot (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .instance_id_i     (instance_id_i),
        .ctx_i             (ctx_i[s]),
        .job_load_i        (job_load_i[s]),
        .job_active_i      (job_active_i[s]),
        .job_abort_i       (job_abort_i[s]),
        .abort_req_i       (abort_req_i[s]),
        .ctl_out_valid_o   (ctl_out_valid_o[s]),
        .ctl_out_msg_o     (ctl_out_msg_o[s]),
        .ctl_out_ready_i   (ctl_out_ready_i[s]),
        .abort_out_valid_o (abort_out_valid_o[s]),
        .abort_out_origin_o(abort_out_origin_o[s]),
        .abort_out_tag_o   (abort_out_tag_o[s]),
        .abort_out_ready_i (abort_out_ready_i[s]),
        .ctl_in_valid_i    (ctl_in_valid_i[s]),
        .ctl_in_msg_i      (ctl_in_msg_i[s]),
        .abort_entry_i     (abort_entry_i[s]),
        .abort_entry_tag_i (abort_entry_tag_i[s]),
        .abort_held_i      (abort_held_i[s]),
        .links_up_i        (links_up_i),
        .ref_sent_i        (ref_sent_i[s]),
        .ref_recv_i        (ref_recv_i[s]),
        .egress_empty_i    (egress_empty_i[s]),
        .egress_quiet_i    (egress_quiet_i[s]),
        .ingest_idle_i     (ingest_idle_i[s]),
        .mem_rd_idle_i     (mem_rd_idle_i[s]),
        .filter_inc_i      (filter_inc_i[s]),
        .filter_dec_i      (filter_dec_i[s]),
        .ring_inc_i        (ring_inc_i[s]),
        .mark_dec_i        (mark_dec_i[s]),
        .scan_inc_i        (scan_inc_i[s]),
        .scan_dec_i        (scan_dec_i[s]),
        .live_dec_i        (live_dec_i[s]),
        .ref_go_o          (ref_go_o[s]),
        .done_o            (done_o[s]),
        .remote_abort_o    (remote_abort_o[s]),
        .abort_drained_o   (abort_drained_o[s]),
        .work_idle_o       (work_idle_o[s]),
        .declare_o         (declare_o[s])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // each detector's messages travel in its own slot's channel
  for (genvar s = 0; s < NumSlots; s++) begin : g_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_out_valid_o[s] |-> ctl_out_msg_o[s][RingMsgWidth-17] == slot_t'(s))
    else $error("control message in the other slot's channel");
  end
`endif

endmodule
