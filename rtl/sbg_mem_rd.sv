// ============================================================================
// sbg_mem_rd.sv : read tags, AR issue and read data buffer
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_mem_rd
  import sbg_pkg::*;
#(
    parameter sbg_cfg_t    Cfg          = SbgDefaultCfg,
    parameter type         rd_req_t     = mem_rd_req_t,
    parameter type         rd_rsp_t     = mem_rd_rsp_t,
    parameter int unsigned TrackEntries = 12
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input mem_range_t [NumSlots-1:0][NumRanges-1:0] ranges_i,
    input logic       [NumSlots-1:0]                job_load_i,
    input logic       [NumSlots-1:0]                job_abort_i,

    // clients
    input  logic    [  NumRdClients-1:0] rd_req_valid_i,
    input  rd_req_t [  NumRdClients-1:0] rd_req_i,
    output logic    [  NumRdClients-1:0] rd_req_ready_o,
    output logic    [  NumRdClients-1:0] rd_rsp_valid_o,
    output rd_rsp_t                      rd_rsp_o,
    input  logic    [NumRoomClasses-1:0] rd_room_i,

    // writes in flight, for the read-after-write hold
    input logic  [TrackEntries-1:0]                track_valid_i,
    input logic  [TrackEntries-1:0][AddrWidth-7:0] track_line_i,
    input slot_t [TrackEntries-1:0]                track_slot_i,

    // write about to be presented on AW, held while an older read of its slot
    // and line still waits for the AR channel
    input  addr_t wr_head_addr_i,
    input  slot_t wr_head_slot_i,
    output logic  wr_head_wait_o,

    // AXI read channels, rready from the unit's ready flop
    input  logic                   axi_ready_i,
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

    // status and faults
    output logic       [NumSlots-1:0] idle_o,
    output logic       [NumSlots-1:0] range_fault_o,
    output addr_t      [NumSlots-1:0] range_fault_addr_o,
    output logic                      data_fault_o,
    output slot_t                     data_fault_slot_o,
    output mem_fault_e                data_fault_kind_o,
    output logic       [$clog2(NumRdClients)-1:0] data_fault_client_o
);
  /* verilator lint_on SYNCASYNCNET */


  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned Tags = Cfg.ReadTags;
  localparam int unsigned TagIndexWidth = $clog2(Tags);
  localparam int unsigned ClientWidth = $clog2(NumRdClients);
  localparam int unsigned ClassWidth = $clog2(NumRoomClasses);
  localparam int unsigned CountWidth = $clog2(Tags + 1);
  localparam int unsigned BufferWords = 2 * Tags;
  localparam int unsigned BufferAddrWidth = $clog2(BufferWords);
  localparam int unsigned LineLsb = 6;
  localparam int unsigned BeatLsb = 5;

  localparam logic [2:0] BeatSize = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;
  localparam logic [1:0] RespDecErr = 2'b11;

  // Nothing reads the completion ring or the discovery area.
  localparam logic [NumRanges-1:0] ReadClasses = ~((NumRanges'(1) << RngCplRing) |
                                                   (NumRanges'(1) << RngDisc));

  typedef logic [TagIndexWidth-1:0] tag_t;
  typedef logic [ClientWidth-1:0] client_t;
  typedef logic [ClassWidth-1:0] class_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [1:0] free_count_t;
  typedef logic [AddrWidth-LineLsb-1:0] line_addr_t;

  // Write hazards compare the low bits of the line address only. A write to
  // another line with the same low bits holds a read as well, which is rare
  // and costs that write's round trip, and the compares stay short.
  localparam int unsigned HazardWidth = 16;

  typedef logic [HazardWidth-1:0] hazard_line_t;
  typedef logic [AddrWidth-BeatLsb-1:0] beat_addr_t;

  typedef struct packed {
    tag_t       tag;
    mem_range_e rng;
    addr_t      addr;
    logic       line;
  } entry_t;

  typedef struct packed {
    tag_t       tag;
    slot_t      slot;
    beat_addr_t addr;
    logic       line;
  } ar_entry_t;

  localparam count_t ScanIngestCap = count_t'(Cfg.ScanIngestTagCap);
  localparam count_t ScanIngestLast = count_t'(Cfg.ScanIngestTagCap - 1);

  function automatic logic is_scan_ingest(class_t kind);
    return (kind == class_t'(RoomIngest)) || (kind >= class_t'(RoomScanHeader));
  endfunction

  function automatic client_t client_of(class_t kind);
    case (kind)
      class_t'(RoomJob):    return client_t'(RdJob);
      class_t'(RoomIngest): return client_t'(RdIngest);
      class_t'(RoomMark):   return client_t'(RdMark);
      class_t'(RoomStack):  return client_t'(RdStack);
      class_t'(RoomLive):   return client_t'(RdLive);
      default:              return client_t'(RdScan);
    endcase
  endfunction

  function automatic tag_t tag_index(logic [Tags-1:0] onehot);
    tag_t index = '0;
    for (int i = 0; i < Tags; i++) begin
      if (onehot[i]) begin
        index = index | tag_t'(i);
      end
    end
    return index;
  endfunction

  function automatic client_t client_index(logic [NumRdClients-1:0] onehot);
    client_t index = '0;
    for (int i = 0; i < NumRdClients; i++) begin
      if (onehot[i]) begin
        index = index | client_t'(i);
      end
    end
    return index;
  endfunction

  // ==========================================================================
  // Tag table
  // ==========================================================================

  logic       [Tags-1:0] in_use_q;
  logic       [Tags-1:0] alloc_vec;
  logic       [Tags-1:0] free_vec;
  class_t     [Tags-1:0] tag_class_q;
  client_id_t [Tags-1:0] tag_id_q;
  logic       [Tags-1:0] tag_line_q;
  logic       [Tags-1:0] tag_beat_q;
  slot_t      [Tags-1:0] tag_slot_q;
  logic       [Tags-1:0] tag_err_q;
  logic       [Tags-1:0] tag_decerr_q;
  logic       [Tags-1:0] tag_poison_q;
  logic       [Tags-1:0] complete_q;
  count_t                scan_ingest_count_q;

  // first free tag
  logic                  any_free;
  logic                  two_free;
  tag_t                  free_tag;

  always_comb begin
    any_free = 1'b0;
    free_tag = '0;
    for (int i = Tags - 1; i >= 0; i--) begin
      if (!in_use_q[i]) begin
        any_free = 1'b1;
        free_tag = tag_t'(i);
      end
    end
    two_free = (~in_use_q & (~in_use_q - 1'b1)) != '0;
  end

  // ==========================================================================
  // Admission
  // ==========================================================================

  // A client is granted one cycle before its request is taken, so the ready
  // it sees is a flop. The grant reserves a tag, a place under the scanner
  // and ingest cap and a place in the lane of the request's slot, counting
  // the request taken in the same cycle.
  logic    [NumRdClients-1:0] eligible;
  logic    [NumRdClients-1:0] grant;
  logic    [NumRdClients-1:0] grant_q;
  logic                       admit;
  logic                       accept;
  rd_req_t                    accept_req;
  client_t                    accept_client;
  class_t                     accept_class;
  logic                       accept_scan_ingest;
  logic                       tag_room;
  logic                       cap_room;

  logic    [    NumSlots-1:0] lane_accept;
  logic    [    NumSlots-1:0] stage_room;
  logic    [    NumSlots-1:0] s1_valid_q;
  logic    [    NumSlots-1:0] skid_valid_q;
  logic    [    NumSlots-1:0] s1_advance;

  always_comb begin
    accept_req = '0;
    for (int c = 0; c < NumRdClients; c++) begin
      if (grant_q[c]) begin
        accept_req = accept_req | rd_req_i[c];
      end
    end
    accept_client      = client_index(grant_q);
    accept_class       = class_t'(room_class(32'(accept_client), accept_req.id[ScanKindLsb+:2]));
    accept_scan_ingest = is_scan_ingest(accept_class);
  end

  assign accept = ((rd_req_valid_i & grant_q) != '0) && !job_abort_i[accept_req.slot];
  assign tag_room = accept ? two_free : any_free;
  assign cap_room   = scan_ingest_count_q < ((accept && accept_scan_ingest) ? ScanIngestLast :
                                                                              ScanIngestCap);

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      lane_accept[s] = accept && (accept_req.slot == slot_t'(s));
      stage_room[s]  = (2'(s1_valid_q[s]) + 2'(skid_valid_q[s]) + 2'(lane_accept[s]) -
                        2'(s1_advance[s])) <= 2'd1;
    end
    for (int c = 0; c < NumRdClients; c++) begin
      eligible[c] = rd_req_valid_i[c] && !grant_q[c] && !job_abort_i[rd_req_i[c].slot] &&
          stage_room[rd_req_i[c].slot] && ((c != RdScan && c != RdIngest) || cap_room);
    end
  end

  assign admit = tag_room && (eligible != '0);

  sbg_rr_arb #(
      .N(NumRdClients)
  ) u_accept_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (eligible),
      .ack_i (admit),
      .gnt_o (grant)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
    end else begin
      grant_q <= admit ? grant : '0;
    end
  end

  // Requests of an aborting slot are taken and dropped so that no client
  // stalls.
  always_comb begin
    for (int c = 0; c < NumRdClients; c++) begin
      rd_req_ready_o[c] = grant_q[c] || job_abort_i[rd_req_i[c].slot];
    end
  end

  // ==========================================================================
  // Stage 1: range and write compare
  // ==========================================================================

  // Each slot has its own lane of stage 1, skid entry and stage 2, so a read
  // held for a write of one slot never stands in front of the other slot's
  // reads. Only a write of the lane's own slot can hold a read, because a
  // read is ordered only after the writes of its own slot.
  entry_t                                  accept_entry;
  entry_t [NumSlots-1:0]                   skid_q;
  logic   [NumSlots-1:0]                   s1_take;
  logic   [NumSlots-1:0]                   s1_load;

  entry_t [NumSlots-1:0]                   s1_entry;
  tag_t   [NumSlots-1:0]                   s1_tag_q;
  addr_t  [NumSlots-1:0]                   s1_addr_q;
  logic   [NumSlots-1:0]                   s1_line_q;

  logic   [NumSlots-1:0]                   s2_valid_q;
  tag_t   [NumSlots-1:0]                   s2_tag_q;
  addr_t  [NumSlots-1:0]                   s2_addr_q;
  logic   [NumSlots-1:0]                   s2_line_q;
  logic   [NumSlots-1:0][TrackEntries-1:0] s2_hazard_q;
  logic   [NumSlots-1:0]                   s2_leave;

  logic   [NumSlots-1:0][TrackEntries-1:0] track_own;
  logic   [NumSlots-1:0][TrackEntries-1:0] s1_hazard;
  logic   [NumSlots-1:0]                   range_ok;

  assign accept_entry = '{
          tag: free_tag,
          rng: accept_req.rng,
          addr: accept_req.addr,
          line: accept_req.line
      };

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      for (int e = 0; e < TrackEntries; e++) begin
        track_own[s][e] = track_valid_i[e] && (track_slot_i[e] == slot_t'(s));
      end
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_lane
    // A request that finds stage 1 busy waits in the skid entry, which is
    // older and so goes first.
    assign s1_advance[s] = s1_valid_q[s] && (!s2_valid_q[s] || s2_leave[s]);
    assign s1_take[s]    = !s1_valid_q[s] || s1_advance[s];
    assign s1_load[s]    = s1_take[s] && (skid_valid_q[s] || lane_accept[s]);
    assign s1_entry[s]   = skid_valid_q[s] ? skid_q[s] : accept_entry;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        s1_valid_q[s]   <= 1'b0;
        skid_valid_q[s] <= 1'b0;
      end else begin
        if (s1_load[s]) begin
          s1_valid_q[s] <= 1'b1;
        end else if (s1_advance[s]) begin
          s1_valid_q[s] <= 1'b0;
        end
        skid_valid_q[s] <= skid_valid_q[s] ? (!s1_take[s] || lane_accept[s]) :
                                             (lane_accept[s] && !s1_take[s]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (lane_accept[s] && (skid_valid_q[s] == s1_take[s])) begin
        skid_q[s] <= accept_entry;
      end
      if (s1_load[s]) begin
        s1_tag_q[s]  <= s1_entry[s].tag;
        s1_addr_q[s] <= s1_entry[s].addr;
        s1_line_q[s] <= s1_entry[s].line;
      end
    end

    always_comb begin
      for (int e = 0; e < TrackEntries; e++) begin
        s1_hazard[s][e] = track_own[s][e] && (hazard_line_t'(track_line_i[e]) ==
                                              hazard_line_t'(s1_addr_q[s] >> LineLsb));
      end
    end

    // The guard selects the range as the request enters stage 1. Reads use
    // every class but the completion ring and the discovery area.
    sbg_mem_guard #(
        .ClassMask(ReadClasses)
    ) u_guard (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .ranges_i(ranges_i),
        .select_i(s1_load[s]),
        .slot_i  (slot_t'(s)),
        .rng_i   (s1_entry[s].rng),
        .load_i  (s1_advance[s]),
        .addr_i  (s1_addr_q[s]),
        .line_i  (s1_line_q[s]),
        .ok_o    (range_ok[s])
    );
  end

  // ==========================================================================
  // Stage 2: hold, drop or issue
  // ==========================================================================

  logic                  ar_push_ready;
  logic   [NumSlots-1:0] s2_hold;
  logic   [NumSlots-1:0] s2_drop;
  logic   [NumSlots-1:0] s2_cancel;
  logic   [NumSlots-1:0] s2_ready;
  logic   [NumSlots-1:0] s2_issue;
  logic                  push;
  slot_t                 push_slot;
  slot_t                 push_turn_q;

  // A write accepted in the cycle a read leaves stage 1 is in the tracker one
  // cycle later, so entries that have just become valid are compared with the
  // read in stage 2 as well. A read then never issues while a write of its
  // slot to its line is outstanding, whichever was requested first. At most
  // one entry becomes valid in a cycle, and it holds the write just loaded
  // into the write buffer, so one compare with the buffer address serves every
  // entry.
  logic       [TrackEntries-1:0]                   track_seen_q;
  logic       [    NumSlots-1:0][TrackEntries-1:0] s2_new_hazard;
  logic       [    NumSlots-1:0]                   s2_head_match;
  line_addr_t                                      wr_head_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_seen_q <= '0;
    end else begin
      track_seen_q <= track_valid_i;
    end
  end

  assign wr_head_line = line_addr_t'(wr_head_addr_i >> LineLsb);

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      s2_head_match[s] = (wr_head_slot_i == slot_t'(s)) &&
                         (hazard_line_t'(wr_head_line) == hazard_line_t'(s2_addr_q[s] >> LineLsb));
      s2_new_hazard[s] = track_own[s] & ~track_seen_q & {TrackEntries{s2_head_match[s]}};
      s2_hold[s] = ((s2_hazard_q[s] | s2_new_hazard[s]) & track_valid_i) != '0;
      s2_drop[s] = s2_valid_q[s] && (job_abort_i[s] || !range_ok[s]);
      s2_cancel[s] = s2_valid_q[s] && job_abort_i[s];
      s2_ready[s] = s2_valid_q[s] && !job_abort_i[s] && range_ok[s] && !s2_hold[s];
    end
  end

  // The lanes take turns at the AR queue when both are ready.
  assign push_slot = s2_ready[push_turn_q] ? push_turn_q : ~push_turn_q;
  assign push      = (s2_ready != '0) && ar_push_ready;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      s2_issue[s] = push && (push_slot == slot_t'(s));
      s2_leave[s] = s2_drop[s] || s2_issue[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_turn_q <= '0;
      s2_valid_q  <= '0;
      s2_hazard_q <= '0;
    end else begin
      if (push) begin
        push_turn_q <= ~push_slot;
      end
      for (int s = 0; s < NumSlots; s++) begin
        if (s1_advance[s]) begin
          s2_valid_q[s] <= 1'b1;
        end else if (s2_leave[s]) begin
          s2_valid_q[s] <= 1'b0;
        end
        s2_hazard_q[s] <= s1_advance[s] ? s1_hazard[s] :
                                          ((s2_hazard_q[s] | s2_new_hazard[s]) & track_valid_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSlots; s++) begin
      if (s1_advance[s]) begin
        s2_tag_q[s]  <= s1_tag_q[s];
        s2_addr_q[s] <= s1_addr_q[s];
        s2_line_q[s] <= s1_line_q[s];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      range_fault_o[s]      = s2_valid_q[s] && !job_abort_i[s] && !range_ok[s];
      range_fault_addr_o[s] = s2_addr_q[s];
    end
  end

  // ==========================================================================
  // AR queue
  // ==========================================================================

  // The queue shifts toward entry 0, which is the head. Both entries are in
  // view, because a write at the head of the write buffer waits while a
  // queued read has its line.
  localparam int unsigned ArDepth = 2;

  ar_entry_t               ar_push;
  ar_entry_t               ar_head;
  ar_entry_t [ArDepth-1:0] ar_q;
  logic      [ArDepth-1:0] ar_valid_q;
  logic      [ArDepth-1:0] ar_line_match;
  logic                    ar_head_valid;
  logic                    ar_pop;
  logic                    ar_drop;
  logic                    ar_hold_q;

  assign ar_push       = '{
          tag: s2_tag_q[push_slot],
          slot: push_slot,
          addr: beat_addr_t'(s2_addr_q[push_slot] >> BeatLsb),
          line: s2_line_q[push_slot]
      };
  assign ar_push_ready = !ar_valid_q[1];
  assign ar_head       = ar_q[0];
  assign ar_head_valid = ar_valid_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= '0;
    end else begin
      unique case ({
        push, ar_pop
      })
        2'b10: begin
          ar_valid_q <= {ar_valid_q[0], 1'b1};
        end
        2'b01: begin
          ar_valid_q <= {1'b0, ar_valid_q[1]};
        end
        default: begin
        end
      endcase
    end
  end

  // A push always finds entry 1 free, so a push with a pop lands in entry 0.
  always_ff @(posedge clk_i) begin
    unique case ({
      push, ar_pop
    })
      2'b10: begin
        ar_q[ar_valid_q[0]] <= ar_push;
      end
      2'b01: begin
        ar_q[0] <= ar_q[1];
      end
      2'b11: begin
        ar_q[0] <= ar_push;
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    for (int e = 0; e < ArDepth; e++) begin
      ar_line_match[e] = ar_valid_q[e] && (ar_q[e].slot == wr_head_slot_i) &&
                         (hazard_line_t'(ar_q[e].addr >> (LineLsb - BeatLsb)) ==
                          hazard_line_t'(wr_head_line));
    end
  end

  // A read in stage 2 is not compared here: a write accepted before it left
  // stage 2 is in its hazard set, so the read waits for that write instead.
  assign wr_head_wait_o  = (ar_line_match != '0);

  // An AR already presented stays valid through an abort, as AXI requires.
  assign m_axi_arvalid_o = ar_head_valid && (ar_hold_q || !job_abort_i[ar_head.slot]);
  assign ar_drop         = ar_head_valid && job_abort_i[ar_head.slot] && !ar_hold_q;
  assign ar_pop          = (m_axi_arvalid_o && m_axi_arready_i) || ar_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_hold_q <= 1'b0;
    end else begin
      ar_hold_q <= m_axi_arvalid_o && !m_axi_arready_i;
    end
  end

  assign m_axi_arid_o    = AxiIdWidth'(ar_head.tag);
  assign m_axi_araddr_o  = {ar_head.addr, BeatLsb'(0)};
  assign m_axi_arlen_o   = {7'd0, ar_head.line};
  assign m_axi_arsize_o  = BeatSize;
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arcache_o = CacheBufferable;
  assign m_axi_arprot_o  = '0;

  logic r_valid_q;
  tag_t r_tag_q;

  // ==========================================================================
  // R channel
  // ==========================================================================

  logic       r_fire;
  tag_t       r_tag;
  logic       r_beat;
  logic       r_beat_q;
  logic [1:0] r_resp_q;
  logic       r_user_q;
  logic       r_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_fire;
    end
  end

  // The beat goes into the read buffer in the cycle it arrives, so its data
  // is never registered. The rest of the R payload is registered for the tag
  // table and the fault report, qualified by r_valid_q.
  assign r_fire = m_axi_rvalid_i && axi_ready_i;
  assign r_tag  = tag_t'(m_axi_rid_i);
  assign r_beat = tag_beat_q[r_tag];

  always_ff @(posedge clk_i) begin
    r_tag_q  <= r_tag;
    r_beat_q <= r_beat;
    r_resp_q <= m_axi_rresp_i;
    r_user_q <= m_axi_ruser_i;
  end

  assign m_axi_rready_o = axi_ready_i;
  assign r_last         = r_beat_q == tag_line_q[r_tag_q];

  // ==========================================================================
  // Read data buffer
  // ==========================================================================

  logic                       buffer_read;
  logic [BufferAddrWidth-1:0] buffer_raddr;
  logic [      DataWidth-1:0] buffer_rdata;

  sbg_ram_1r1w #(
      .Words(BufferWords),
      .Width(DataWidth)
  ) u_buffer (
      .clk_i  (clk_i),
      .re_i   (buffer_read),
      .raddr_i(buffer_raddr),
      .rdata_o(buffer_rdata),
      .we_i   (r_fire),
      .waddr_i({r_tag, r_beat}),
      .wdata_i(m_axi_rdata_i)
  );

  // ==========================================================================
  // Delivery: select a complete tag
  // ==========================================================================

  // A tag is eligible when its line is complete and its class has room. The
  // read buffer output register is the only stage after the select, so a line
  // picked here presents its first beat in the next cycle, and no other line
  // is ever between its pick and that beat.
  //
  // A faulted line and every line of an aborting slot go without room,
  // because the client drops them and a fault must not wait for a client
  // that may itself be waiting on the job.
  logic       [Tags-1:0] tag_urgent;
  logic       [Tags-1:0] tag_req;
  logic       [Tags-1:0] tag_gnt;
  logic                  pick;
  logic                  second;
  tag_t                  sel_tag;
  class_t                sel_class;
  client_id_t            sel_id;
  slot_t                 sel_slot;
  logic                  sel_line;
  logic                  sel_err;
  logic                  sel_decerr;
  logic                  sel_poison;
  logic                  deliver_free;
  tag_t                  deliver_tag;
  class_t                deliver_class;
  slot_t                 deliver_slot;

  logic                  pending_q;
  tag_t                  pending_tag_q;
  class_t                pending_class_q;
  client_id_t            pending_id_q;
  slot_t                 pending_slot_q;
  logic                  pending_err_q;
  logic                  pending_poison_q;

  logic                  d1_valid_q;
  client_t               d1_client_q;
  client_id_t            d1_id_q;
  slot_t                 d1_slot_q;
  logic                  d1_beat_q;
  logic                  d1_last_q;
  logic                  d1_err_q;
  logic                  d1_decerr_q;
  logic                  d1_poison_q;

  always_comb begin
    for (int i = 0; i < Tags; i++) begin
      tag_urgent[i] = job_abort_i[tag_slot_q[i]] || tag_err_q[i] || tag_poison_q[i];
      tag_req[i]    = complete_q[i] && !pending_q &&
                      (tag_urgent[i] || rd_room_i[tag_class_q[i]]);
    end
  end

  sbg_rr_arb #(
      .N(Tags)
  ) u_tag_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (tag_req),
      .ack_i (pick),
      .gnt_o (tag_gnt)
  );

  // fields of the picked tag, selected by the one-hot grant
  always_comb begin
    sel_class  = '0;
    sel_id     = '0;
    sel_slot   = '0;
    sel_line   = 1'b0;
    sel_err    = 1'b0;
    sel_decerr = 1'b0;
    sel_poison = 1'b0;
    for (int i = 0; i < Tags; i++) begin
      sel_class  = sel_class | (tag_class_q[i] & {ClassWidth{tag_gnt[i]}});
      sel_id     = sel_id | (tag_id_q[i] & {ClientIdWidth{tag_gnt[i]}});
      sel_slot   = sel_slot | (tag_slot_q[i] && tag_gnt[i]);
      sel_line   = sel_line | (tag_line_q[i] && tag_gnt[i]);
      sel_err    = sel_err | (tag_err_q[i] && tag_gnt[i]);
      sel_decerr = sel_decerr | (tag_decerr_q[i] && tag_gnt[i]);
      sel_poison = sel_poison | (tag_poison_q[i] && tag_gnt[i]);
    end
  end

  assign pick          = tag_req != '0;
  assign sel_tag       = tag_index(tag_gnt);
  assign second        = pending_q;

  assign buffer_read   = second || pick;
  assign buffer_raddr  = second ? {pending_tag_q, 1'b1} : {sel_tag, 1'b0};

  assign deliver_free  = second || (pick && !sel_line);
  assign deliver_tag   = second ? pending_tag_q : sel_tag;
  assign deliver_class = second ? pending_class_q : sel_class;
  assign deliver_slot  = second ? pending_slot_q : sel_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= 1'b0;
      d1_valid_q <= 1'b0;
    end else begin
      pending_q  <= pick && sel_line;
      d1_valid_q <= buffer_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      pending_tag_q    <= sel_tag;
      pending_class_q  <= sel_class;
      pending_id_q     <= sel_id;
      pending_slot_q   <= sel_slot;
      pending_err_q    <= sel_err;
      pending_poison_q <= sel_poison;
    end
    if (buffer_read) begin
      d1_client_q <= client_of(deliver_class);
      d1_id_q     <= second ? pending_id_q : sel_id;
      d1_slot_q   <= deliver_slot;
      d1_beat_q   <= second;
      d1_last_q   <= second || !sel_line;
      d1_err_q    <= second ? pending_err_q : sel_err;
      d1_decerr_q <= sel_decerr;
      d1_poison_q <= second ? pending_poison_q : sel_poison;
    end
  end

  // ==========================================================================
  // Delivery: output
  // ==========================================================================

  // The buffer's read register is the output stage. Every beat is presented
  // for one cycle only, because the client took room for it before the pick
  // or drops it.
  always_comb begin
    rd_rsp_valid_o = '0;
    for (int c = 0; c < NumRdClients; c++) begin
      rd_rsp_valid_o[c] = d1_valid_q && (d1_client_q == client_t'(c));
    end
  end

  always_comb begin
    rd_rsp_o        = '0;
    rd_rsp_o.data   = buffer_rdata;
    rd_rsp_o.slot   = d1_slot_q;
    rd_rsp_o.id     = d1_id_q;
    rd_rsp_o.beat   = d1_beat_q;
    rd_rsp_o.last   = d1_last_q;
    rd_rsp_o.err    = d1_err_q;
    rd_rsp_o.poison = d1_poison_q;
  end

  // ==========================================================================
  // Read faults
  // ==========================================================================

  // The fault of a read is raised once, in the cycle after its first beat,
  // which is when its client presents the read's address. A response error
  // ranks above poison.
  logic                   data_fault_q;
  slot_t                  data_fault_slot_q;
  mem_fault_e             data_fault_kind_q;
  client_t                data_fault_client_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_fault_q <= 1'b0;
    end else begin
      data_fault_q <= d1_valid_q && !d1_beat_q && (d1_err_q || d1_poison_q);
    end
  end

  always_ff @(posedge clk_i) begin
    data_fault_slot_q   <= d1_slot_q;
    data_fault_client_q <= d1_client_q;
    data_fault_kind_q   <= !d1_err_q ? FaultPoison : d1_decerr_q ? FaultDecErr : FaultSlvErr;
  end

  assign data_fault_o        = data_fault_q;
  assign data_fault_slot_o   = data_fault_slot_q;
  assign data_fault_kind_o   = data_fault_kind_q;
  assign data_fault_client_o = data_fault_client_q;

  // ==========================================================================
  // Tag table update
  // ==========================================================================

  // At most three tags are freed in a cycle, a delivery and a range drop in
  // each lane. A read of an aborting slot that leaves stage 2 or the AR queue
  // unissued keeps its tag, which is marked complete instead. It is then delivered like a read
  // that returned, so its client frees whatever the read holds.
  logic        [Tags-1:0] scan_ingest_vec;
  count_t                 scan_ingest_alloc;
  free_count_t            scan_ingest_free;
  free_count_t            scan_ingest_free_q;

  always_comb begin
    alloc_vec = '0;
    free_vec  = '0;
    if (accept) begin
      alloc_vec[free_tag] = 1'b1;
    end
    if (deliver_free) begin
      free_vec[deliver_tag] = 1'b1;
    end
    for (int i = 0; i < Tags; i++) begin
      scan_ingest_vec[i] = is_scan_ingest(tag_class_q[i]);
    end
    scan_ingest_alloc = count_t'(accept && accept_scan_ingest);
    scan_ingest_free  = free_count_t'(deliver_free && is_scan_ingest(deliver_class));
    for (int s = 0; s < NumSlots; s++) begin
      if (s2_drop[s] && !s2_cancel[s]) begin
        free_vec[s2_tag_q[s]] = 1'b1;
        scan_ingest_free = scan_ingest_free + free_count_t'(scan_ingest_vec[s2_tag_q[s]]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q            <= '0;
      scan_ingest_count_q <= '0;
      scan_ingest_free_q  <= '0;
      tag_beat_q          <= '0;
      complete_q          <= '0;
    end else begin
      in_use_q <= (in_use_q | alloc_vec) & ~free_vec;
      // Frees reach the count a cycle late, off the pick path. The count only
      // overstates, which keeps the cap.
      scan_ingest_free_q <= scan_ingest_free;
      scan_ingest_count_q <= scan_ingest_count_q + scan_ingest_alloc - count_t'(scan_ingest_free_q);

      if (accept) begin
        tag_beat_q[free_tag] <= 1'b0;
      end
      if (r_fire) begin
        tag_beat_q[r_tag] <= 1'b1;
      end
      if (r_valid_q) begin
        if (r_last) begin
          complete_q[r_tag_q] <= 1'b1;
        end
      end
      for (int s = 0; s < NumSlots; s++) begin
        if (s2_cancel[s]) begin
          complete_q[s2_tag_q[s]] <= 1'b1;
        end
      end
      if (ar_drop) begin
        complete_q[ar_head.tag] <= 1'b1;
      end
      if (pick) begin
        complete_q[sel_tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      tag_class_q[free_tag]  <= accept_class;
      tag_id_q[free_tag]     <= accept_req.id;
      tag_line_q[free_tag]   <= accept_req.line;
      tag_slot_q[free_tag]   <= accept_req.slot;
      tag_err_q[free_tag]    <= 1'b0;
      tag_decerr_q[free_tag] <= 1'b0;
      tag_poison_q[free_tag] <= 1'b0;
    end
    if (r_valid_q) begin
      if (r_resp_q[1]) begin
        tag_err_q[r_tag_q] <= 1'b1;
      end
      if (r_resp_q == RespDecErr) begin
        tag_decerr_q[r_tag_q] <= 1'b1;
      end
      if (r_user_q) begin
        tag_poison_q[r_tag_q] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  // A slot is idle when none of its tags is in use and no beat of it is in
  // the output register. The flags are taken from the next state, so an
  // accept makes its slot busy in the next cycle.
  logic  [    Tags-1:0] in_use_next;
  slot_t [    Tags-1:0] tag_slot_next;
  logic  [NumSlots-1:0] idle_q;

  always_comb begin
    in_use_next   = (in_use_q | alloc_vec) & ~free_vec;
    tag_slot_next = tag_slot_q;
    if (accept) begin
      tag_slot_next[free_tag] = accept_req.slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '1;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        idle_q[s] <= !(buffer_read && (deliver_slot == slot_t'(s)));
        for (int i = 0; i < Tags; i++) begin
          if (in_use_next[i] && (tag_slot_next[i] == slot_t'(s))) begin
            idle_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  assign idle_o = idle_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // range class of the requests in stages 1 and 2, for the checks only
  mem_range_e [NumSlots-1:0] s1_rng_check_q;
  mem_range_e [NumSlots-1:0] s2_rng_check_q;
  mem_range_e                push_rng_check;
  mem_range_t                push_range_check;
  logic       [ AddrWidth:0] push_end_check;
  addr_t                     push_addr_check;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSlots; s++) begin
      if (s1_load[s]) begin
        s1_rng_check_q[s] <= s1_entry[s].rng;
      end
      if (s1_advance[s]) begin
        s2_rng_check_q[s] <= s1_rng_check_q[s];
      end
    end
  end

  always_comb begin
    push_rng_check   = s2_rng_check_q[push_slot];
    push_addr_check  = s2_addr_q[push_slot];
    push_range_check = '0;
    for (int r = 0; r < NumRanges; r++) begin
      if (push_rng_check == mem_range_e'(r)) begin
        push_range_check = ranges_i[push_slot][r];
      end
    end
  end

  assign push_end_check = {1'b0, push_addr_check} + (s2_line_q[push_slot] ? 49'd64 : 49'd32);

  // clients send only the nine range classes
  a_client_class_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept |-> (accept_req.rng < mem_range_e'(NumRanges)));

  // every read is issued inside its own slot's range for its class
  a_issue_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push |-> ((push_rng_check < mem_range_e'(NumRanges)) &&
                             ReadClasses[push_rng_check] &&
                             (push_range_check.base <= push_addr_check) &&
                             (push_end_check <= push_range_check.limit)));

  // A read is held only by a tracked write of its own slot whose line matches
  // in the compared bits.
  logic [NumSlots-1:0] hold_by_own;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      hold_by_own[s] = 1'b0;
      for (int e = 0; e < TrackEntries; e++) begin
        if (track_valid_i[e] && (track_slot_i[e] == slot_t'(s)) &&
            (hazard_line_t'(track_line_i[e]) == hazard_line_t'(s2_addr_q[s] >> LineLsb))) begin
          hold_by_own[s] = 1'b1;
        end
      end
    end
  end

  a_hold_own_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((s2_valid_q & s2_hold & ~hold_by_own) == '0));

  // A lane of an aborting slot is empty after three cycles of the abort,
  // whatever the other lane holds.
  logic [NumSlots-1:0][1:0] abort_age_q;
  logic [NumSlots-1:0]      lane_busy;
  logic [NumSlots-1:0]      lane_aborted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_age_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (!job_abort_i[s]) begin
          abort_age_q[s] <= '0;
        end else if (abort_age_q[s] != 2'd3) begin
          abort_age_q[s] <= abort_age_q[s] + 2'd1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      lane_busy[s]    = s1_valid_q[s] || skid_valid_q[s] || s2_valid_q[s];
      lane_aborted[s] = abort_age_q[s] == 2'd3;
    end
  end

  a_abort_lane_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((lane_aborted & lane_busy) == '0));

  // the write loaded last cycle is the only entry that has just become valid
  logic [TrackEntries-1:0] new_entry_is_head;

  always_comb begin
    for (int e = 0; e < TrackEntries; e++) begin
      new_entry_is_head[e] = !track_valid_i[e] || track_seen_q[e] ||
                             (track_line_i[e] == wr_head_line);
    end
  end

  a_new_entry_is_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (&new_entry_is_head));

  logic [Tags-1:0] ar_open_q;
  logic            r_rlast_q;

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      r_rlast_q <= m_axi_rlast_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_open_q <= '0;
    end else begin
      if (m_axi_arvalid_o && m_axi_arready_i) begin
        ar_open_q[ar_head.tag] <= 1'b1;
      end
      if (r_valid_q && r_last) begin
        ar_open_q[r_tag_q] <= 1'b0;
      end
    end
  end

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (m_axi_arvalid_o && !m_axi_arready_i)
                   |=> (m_axi_arvalid_o && $stable(
      m_axi_araddr_o
  ) && $stable(
      m_axi_arid_o
  ) && $stable(
      m_axi_arlen_o
  )));

  a_ar_queue_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ar_valid_q[1] || ar_valid_q[0]);

  a_ar_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_q[1] |-> !push);

  a_ar_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_pop |-> ar_head_valid);

  a_ar_tag_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_axi_arvalid_o |-> in_use_q[ar_head.tag]);

  a_ar_tag_not_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_axi_arvalid_o |-> !ar_open_q[ar_head.tag]);

  a_r_tag_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> ar_open_q[r_tag_q]);

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((alloc_vec & in_use_q) == '0));

  a_free_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((free_vec & ~in_use_q) == '0));

  a_accept_has_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> any_free);

  a_accept_has_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((lane_accept & skid_valid_q & ~s1_take) == '0));

  a_ready_is_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_q));

  a_scan_ingest_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_ingest_count_q <= ScanIngestCap);

  a_scan_ingest_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(scan_ingest_count_q) == $countones(
      in_use_q & scan_ingest_vec
  ) + 32'(scan_ingest_free_q));

  // Delivery rules. A line starts only with room for its class unless it is
  // faulted or its slot aborts, its first beat is presented in the next cycle
  // and its second beat in the cycle after, and at most one line of any class
  // is between its start and its first beat.
  logic             start;
  logic             start_q;
  logic             start_line_q;
  client_t          start_client_q;
  client_id_t       start_id_q;
  logic             first_beat;
  logic       [1:0] lines_started_q;
  class_t           d1_class_check_q;

  assign start      = pick;
  assign first_beat = d1_valid_q && !d1_beat_q;

  always_ff @(posedge clk_i) begin
    if (buffer_read) begin
      d1_class_check_q <= deliver_class;
    end
    start_line_q   <= sel_line;
    start_client_q <= client_of(sel_class);
    start_id_q     <= sel_id;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q         <= 1'b0;
      lines_started_q <= '0;
    end else begin
      start_q         <= start;
      lines_started_q <= lines_started_q + 2'(start) - 2'(first_beat);
    end
  end

  a_start_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start |-> (rd_room_i[sel_class] || sel_err || sel_poison ||
                              job_abort_i[sel_slot]));

  a_first_beat_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_q |-> ((rd_rsp_valid_o == (NumRdClients'(1) << start_client_q)) &&
                                          !rd_rsp_o.beat &&
                                          (rd_rsp_o.last == !start_line_q) &&
                                          (rd_rsp_o.id == start_id_q)));

  a_beat_only_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_beat |-> start_q);

  a_one_line_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (lines_started_q + 2'(start) - 2'(first_beat)) <= 2'd1);

  a_start_after_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !(d1_valid_q && !d1_last_q));

  a_second_beat_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (d1_valid_q && !d1_last_q)
                   |=> (d1_valid_q && d1_beat_q && (d1_client_q == $past(
      d1_client_q
  )) && (d1_id_q == $past(
      d1_id_q
  ))));

  // Requests open per client, slot and id, for the response check. A client
  // may give the id of an aborting slot's read to the other slot while that
  // read is still outstanding, and the old read's last beat can be presented
  // in the cycle the new read is taken.
  logic [NumRdClients-1:0][NumSlots-1:0][(1<<ClientIdWidth)-1:0][3:0] open_count_q;
  logic                                                               rsp_fire;
  logic                                                               rsp_close;
  logic                                                               same_open;

  assign rsp_fire  = d1_valid_q;
  assign rsp_close = rsp_fire && d1_last_q;
  assign same_open = accept && rsp_close && (accept_client == d1_client_q) &&
                     (accept_req.slot == d1_slot_q) && (accept_req.id == d1_id_q);

  // a take and a last beat of one key in one cycle leave its count unchanged
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_count_q <= '0;
    end else if (!same_open) begin
      if (accept) begin
        open_count_q[accept_client][accept_req.slot][accept_req.id] <=
            open_count_q[accept_client][accept_req.slot][accept_req.id] + 1'b1;
      end
      if (rsp_close) begin
        open_count_q[d1_client_q][d1_slot_q][d1_id_q] <=
            open_count_q[d1_client_q][d1_slot_q][d1_id_q] - 1'b1;
      end
    end
  end

  a_rsp_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_fire |-> (open_count_q[d1_client_q][d1_slot_q][d1_id_q] != '0));

  a_rsp_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_fire |-> (32'(d1_class_check_q) == room_class(
      32'(d1_client_q), d1_id_q[ScanKindLsb+:2]
  )));

  a_rlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> (r_rlast_q == r_last));

  // both beats of a line carry the line's fault flags and its slot
  a_line_flags_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (d1_valid_q && !d1_last_q) |=> ((d1_err_q == $past(
      d1_err_q
  )) && (d1_poison_q == $past(
      d1_poison_q
  )) && (d1_slot_q == $past(
      d1_slot_q
  ))));

  // a slot with a tag in use is not idle
  logic [NumSlots-1:0] slot_busy;

  always_comb begin
    slot_busy = '0;
    for (int i = 0; i < Tags; i++) begin
      if (in_use_q[i]) begin
        slot_busy[tag_slot_q[i]] = 1'b1;
      end
    end
  end

  a_idle_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (idle_o & slot_busy) == '0);

  // A slot loads only once its reads are done, so no line of the old job
  // can reach the new one's clients.
  a_load_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (job_load_i & slot_busy) == '0);

`endif

endmodule
