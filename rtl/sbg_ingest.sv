// ============================================================================
// sbg_ingest.sv : root array and SATB ring ingest
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
/* verilator lint_off UNUSEDPARAM */  // Cfg is carried for the common parameter list
/* verilator lint_off UNUSEDSIGNAL */  // context and range fields used by other units
module sbg_ingest
  import sbg_pkg::*;
#(
    parameter sbg_cfg_t Cfg      = SbgDefaultCfg,
    parameter type      rd_req_t = mem_rd_req_t,
    parameter type      rd_rsp_t = mem_rd_rsp_t
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  job_ctx_t   [NumSlots-1:0]                ctx_i,
    input  mem_range_t [NumSlots-1:0][NumRanges-1:0] ranges_i,
    input  satb_cfg_t  [NumSlots-1:0]                satb_cfg_i,
    output logic       [NumSlots-1:0][         31:0] satb_cons_o,
    input  logic       [NumSlots-1:0]                job_load_i,
    input  logic       [NumSlots-1:0]                job_active_i,
    input  logic       [NumSlots-1:0]                job_abort_i,
    input  logic       [NumSlots-1:0]                go_i,

    // memory client
    output logic    rd_req_valid_o,
    output rd_req_t rd_req_o,
    input  logic    rd_req_ready_i,
    input  logic    rd_rsp_valid_i,
    input  rd_rsp_t rd_rsp_i,
    output logic    rd_room_o,
    output addr_t   rd_fault_addr_o,

    // references to the filter
    output logic  ref_valid_o,
    output slot_t ref_slot_o,
    output ref_t  ref_o,
    input  logic  ref_ready_i,

    output logic  [NumSlots-1:0] idle_o,
    output logic                 satb_fault_valid_o,
    output slot_t                satb_fault_slot_o,
    output addr_t                satb_fault_addr_o
);
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  localparam int unsigned Lines = 2;
  localparam int unsigned LineIdWidth = $clog2(Lines);
  localparam int unsigned Split = 24;
  localparam int unsigned BytesWidth = 35;
  localparam int unsigned LinesWidth = 30;
  localparam int unsigned RingSlotWidth = 15;
  localparam int unsigned LineShift = 6;
  localparam int unsigned EntryShift = 4;
  localparam int unsigned WordShift = 2;
  localparam client_id_t EntryId = client_id_t'(Lines);

  typedef logic [AddrWidth:0] limit_t;

  typedef enum logic [2:0] {
    EntIdle,
    EntLow,
    EntHigh,
    EntReq,
    EntWait
  } entry_state_e;

  typedef logic [AddrWidth:Split] high_t;

  // a load or abort clears the state of its slot only
  logic [NumSlots-1:0] clear;
  assign clear = job_load_i | job_abort_i;

  // --------------------------------------------------------------------------
  // Slot state
  // --------------------------------------------------------------------------

  // Roots wait for the slot's go, and so do SATB entries, so no work of a
  // slot enters the filter before its references may be sent. A SATB fault
  // or a faulted entry read stops the slot's entry fetch until its next load.
  // SATB_CONS is kept as the number of fetched entries not yet done, which
  // is at most six, behind the fetch index.
  //
  // The ring is drained from the first cycle in which it is closed, the
  // fetch index equals SATB_PROD and no entry is being read or behind. From
  // then to the next load no entry is fetched, whatever SATB_PROD does,
  // because the slot may already have passed the token.
  logic [NumSlots-1:0]       root_wait_q;
  logic [NumSlots-1:0]       roots_done_q;
  logic [NumSlots-1:0][31:0] fetch_index_q;
  logic [NumSlots-1:0][ 2:0] behind_q;
  logic [NumSlots-1:0][31:0] cons;
  logic [NumSlots-1:0]       stop_q;
  logic [NumSlots-1:0]       drained_q;
  logic [NumSlots-1:0]       drain_now;
  logic [NumSlots-1:0]       entry_busy;
  logic [NumSlots-1:0]       root_done;
  logic [NumSlots-1:0]       satb_done;
  logic [NumSlots-1:0]       root_done_q;
  logic [NumSlots-1:0]       satb_done_q;
  logic [NumSlots-1:0]       root_want;
  logic [NumSlots-1:0]       entry_want;
  logic [NumSlots-1:0]       fetch_done;
  logic [        31:0]       fetch_next;
  logic [NumSlots-1:0]       want;
  logic [NumSlots-1:0]       stop_set;
  logic                      fetch_step;

  for (genvar s = 0; s < NumSlots; s++) begin : g_want
    assign root_want[s] = root_wait_q[s] && go_i[s] && job_active_i[s] && !clear[s];
    assign fetch_done[s] = (fetch_index_q[s] == satb_cfg_i[s].prod);
    assign drain_now[s] = satb_cfg_i[s].closed && fetch_done[s] && (behind_q[s] == '0)
                          && !entry_busy[s];
    assign entry_want[s] = !root_wait_q[s] && go_i[s] && job_active_i[s] && !clear[s]
                           && !stop_q[s] && !drained_q[s] && !fetch_done[s];
    assign want[s] = root_want[s] || entry_want[s];
  end

  // --------------------------------------------------------------------------
  // Engine turn
  // --------------------------------------------------------------------------

  // One range at a time is fetched, checked and handed to the line stream.
  // The slots take turns at each pick.
  entry_state_e entry_state_q;
  logic         root_inject_q;
  logic         pipe_busy;
  logic         pend_valid_q;
  logic         engine_idle;
  logic         pick;
  slot_t        pick_slot;
  slot_t        engine_slot_q;
  slot_t        turn_q;

  assign engine_idle = (entry_state_q == EntIdle) && !root_inject_q && !pipe_busy && !pend_valid_q;
  assign pick_slot   = want[turn_q] ? turn_q : !turn_q;
  assign pick        = engine_idle && (want != '0);

  for (genvar s = 0; s < NumSlots; s++) begin : g_entry_busy
    assign entry_busy[s] = (entry_state_q != EntIdle) && (engine_slot_q == slot_t'(s));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_slot_q <= '0;
      turn_q        <= '0;
      root_inject_q <= 1'b0;
    end else begin
      root_inject_q <= pick && root_want[pick_slot];
      if (pick) begin
        engine_slot_q <= pick_slot;
        turn_q        <= !pick_slot;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_wait_q   <= '0;
      roots_done_q  <= '1;
      fetch_index_q <= '0;
      behind_q      <= '0;
      stop_q        <= '0;
      drained_q     <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (job_load_i[s]) begin
          root_wait_q[s]   <= (ctx_i[s].root_count != '0);
          roots_done_q[s]  <= (ctx_i[s].root_count == '0);
          fetch_index_q[s] <= '0;
          behind_q[s]      <= '0;
          stop_q[s]        <= 1'b0;
          drained_q[s]     <= 1'b0;
        end else if (job_abort_i[s]) begin
          root_wait_q[s] <= 1'b0;
        end else begin
          if (pick && root_want[s] && (pick_slot == slot_t'(s))) begin
            root_wait_q[s] <= 1'b0;
          end
          if (root_done_q[s]) begin
            roots_done_q[s] <= 1'b1;
          end
          if (fetch_step && (engine_slot_q == slot_t'(s))) begin
            fetch_index_q[s] <= fetch_next;
          end
          behind_q[s] <= behind_q[s] + 3'(fetch_step && (engine_slot_q == slot_t'(s)))
                         - 3'(satb_done_q[s]);
          if (stop_set[s]) begin
            stop_q[s] <= 1'b1;
          end
          if (drain_now[s]) begin
            drained_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  // The stream's done pulses are registered, which keeps the clear of a slot
  // out of the SATB_CONS add. Idle waits for the count, so it still rises
  // only once the count has moved.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_done_q <= '0;
      satb_done_q <= '0;
    end else begin
      root_done_q <= root_done;
      satb_done_q <= satb_done;
    end
  end

  // --------------------------------------------------------------------------
  // SATB entry fetch
  // --------------------------------------------------------------------------

  // The ring base of the engine's slot is added in two halves, each in a
  // state of its own, so its slot select sits ahead of a 20-bit add only.
  /* verilator lint_off UNUSEDSIGNAL */  // the ring fields only
  satb_cfg_t                          ring;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               entry_carry_q;
  logic      [AddrWidth-1:EntryShift] entry_addr_q;
  logic                               entry_req_take;
  logic                               entry_rsp;
  logic                               entry_bad;
  logic      [     RingSlotWidth-1:0] entry_slot;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved entry bits
  logic      [                 127:0] entry_words;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ring = satb_cfg_i[engine_slot_q];
  // only the engine's slot fetches, so one increment serves both
  assign fetch_next = fetch_index_q[engine_slot_q] + 32'd1;
  assign entry_slot = fetch_index_q[engine_slot_q][RingSlotWidth-1:0]
                      & ~({RingSlotWidth{1'b1}} << ring.ring_log2);

  assign entry_rsp = rd_rsp_valid_i && (rd_rsp_i.id == EntryId) && (entry_state_q == EntWait)
                     && (rd_rsp_i.slot == engine_slot_q) && !clear[engine_slot_q];
  assign entry_bad = rd_rsp_i.err || rd_rsp_i.poison;
  assign entry_words = entry_addr_q[4] ? rd_rsp_i.data[255:128] : rd_rsp_i.data[127:0];
  assign fetch_step = entry_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_state_q <= EntIdle;
      entry_carry_q <= 1'b0;
      entry_addr_q  <= '0;
    end else if (clear[engine_slot_q]) begin
      entry_state_q <= EntIdle;
    end else begin
      unique case (entry_state_q)
        EntIdle: if (pick && entry_want[pick_slot]) entry_state_q <= EntLow;
        EntLow: begin
          {entry_carry_q, entry_addr_q[Split-1:EntryShift]}
              <= {1'b0, ring.ring_base[Split-1:EntryShift]}
                 + (Split - EntryShift + 1)'(entry_slot);
          entry_state_q <= EntHigh;
        end
        EntHigh: begin
          entry_addr_q[AddrWidth-1:Split] <= ring.ring_base[AddrWidth-1:Split]
                                             + (AddrWidth - Split)'(entry_carry_q);
          entry_state_q <= EntReq;
        end
        EntReq:  if (entry_req_take) entry_state_q <= EntWait;
        EntWait: if (entry_rsp) entry_state_q <= EntIdle;
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Exact SATB window
  // --------------------------------------------------------------------------

  // The window of the engine's slot is taken into a register stage ahead of
  // the compares. It is widened to whole lines, with bits 5:4 of the exact
  // base and end in limit bits 3:0. A buffer end is checked against the line
  // end, with the gap between the exact end and the line end (the pad) added
  // to the buffer end.
  mem_range_t       window_q;
  addr_t            window_base;
  logic       [1:0] window_end_bits;
  logic       [6:0] window_pad;

  always_ff @(posedge clk_i) begin
    window_q <= ranges_i[engine_slot_q][RngSatbBuf];
  end

  assign window_base = {window_q.base[AddrWidth-1:LineShift], window_q.limit[3:2], 4'd0};
  assign window_end_bits = window_q.limit[1:0];
  assign window_pad = (window_end_bits == 2'b00) ? 7'd0 : 7'(LineBytes) - {window_end_bits, 4'd0};

  // --------------------------------------------------------------------------
  // Range check
  // --------------------------------------------------------------------------

  // One range is checked at a time, from the root array or an entry. Its
  // base, byte count, slot and mode are held from the take to the handoff.
  // The stage registers follow the held copy without enables, so a stage may
  // read any earlier stage once its own valid bit is set.
  logic                           s0_valid_q;
  addr_t                          range_base_q;
  logic  [BytesWidth-1:WordShift] range_bytes_q;
  logic  [        BytesWidth-1:0] range_bytes;
  logic                           range_root_q;
  slot_t                          range_slot_q;
  logic                           range_compressed_q;
  logic                           range_keep;
  logic                           s0_inject;
  logic                           s0_compressed;
  addr_t                          s0_base;
  logic  [                  31:0] s0_count;

  assign s0_inject = (root_inject_q && !clear[engine_slot_q]) || (entry_rsp && !entry_bad);
  assign s0_compressed = ctx_i[engine_slot_q].compressed;
  assign s0_base = root_inject_q ? ctx_i[engine_slot_q].root_base : entry_words[AddrWidth-1:0];
  assign s0_count = root_inject_q ? 32'(ctx_i[engine_slot_q].root_count) : entry_words[95:64];
  assign range_keep = !clear[range_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= s0_inject;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_inject) begin
      range_base_q       <= s0_base;
      range_bytes_q      <= s0_compressed ? {1'b0, s0_count} : {s0_count, 1'b0};
      range_root_q       <= root_inject_q;
      range_slot_q       <= engine_slot_q;
      range_compressed_q <= s0_compressed;
    end
  end

  assign range_bytes = {range_bytes_q, WordShift'(0)};

  // Each half of the padded buffer end is added and compared with the line
  // end in one stage, and only the carry and the compare results are kept.
  // The low half adds three terms, so its carry can be two.
  logic  [Split+1:0] end_low;
  high_t             end_high;
  logic  [Split-1:0] window_line_low;
  high_t             window_line_high;

  assign window_line_low  = {window_q.limit[Split-1:LineShift], 6'd0};
  assign window_line_high = window_q.limit[AddrWidth:Split];

  // stage 1
  logic               s1_valid_q;
  logic               s1_empty_q;
  logic               s1_aligned_q;
  logic [        1:0] s1_end_carry_q;
  logic               s1_end_low_le_q;
  logic [LineShift:0] s1_span_low_q;
  logic               s1_base_high_gt_q;
  logic               s1_base_high_eq_q;
  logic               s1_base_low_ge_q;

  assign end_low = (Split + 2)'(range_base_q[Split-1:0]) + (Split + 2)'(range_bytes[Split-1:0])
                   + (Split + 2)'(window_pad);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q && range_keep;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_empty_q        <= (range_bytes_q == '0);
    s1_aligned_q      <= (range_base_q[1:0] == '0) && (range_compressed_q || !range_base_q[2]);
    s1_end_carry_q    <= end_low[Split+1:Split];
    s1_end_low_le_q   <= end_low[Split-1:0] <= window_line_low;
    s1_span_low_q     <= {1'b0, range_base_q[LineShift-1:0]} + {1'b0, range_bytes[LineShift-1:0]};
    s1_base_high_gt_q <= range_base_q[AddrWidth-1:Split] > window_base[AddrWidth-1:Split];
    s1_base_high_eq_q <= range_base_q[AddrWidth-1:Split] == window_base[AddrWidth-1:Split];
    s1_base_low_ge_q  <= range_base_q[Split-1:0] >= window_base[Split-1:0];
  end

  // stage 2
  logic                  s2_valid_q;
  logic                  s2_above_base_q;
  logic                  s2_end_high_lt_q;
  logic                  s2_end_high_eq_q;
  logic [LinesWidth-1:0] range_lines;
  logic [           6:0] range_stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && range_keep;
    end
  end

  assign end_high = high_t'(range_base_q[AddrWidth-1:Split])
                    + high_t'(range_bytes[BytesWidth-1:Split]) + high_t'(s1_end_carry_q);

  always_ff @(posedge clk_i) begin
    s2_above_base_q  <= s1_base_high_gt_q || (s1_base_high_eq_q && s1_base_low_ge_q);
    s2_end_high_lt_q <= end_high < window_line_high;
    s2_end_high_eq_q <= end_high == window_line_high;
  end

  // line count and end offset of the last line, read by the stream only at
  // the handoff
  assign range_lines = s1_empty_q ? '0
                       : LinesWidth'(range_bytes[BytesWidth-1:LineShift])
                         + LinesWidth'(s1_span_low_q[LineShift])
                         + LinesWidth'(s1_span_low_q[LineShift-1:0] != '0);
  assign range_stop  = (s1_span_low_q[LineShift-1:0] == '0) ? 7'(LineBytes)
                       : {1'b0, s1_span_low_q[LineShift-1:0]};

  // --------------------------------------------------------------------------
  // Range handoff
  // --------------------------------------------------------------------------

  logic  range_ready;
  logic  fault_pulse_q;
  slot_t fault_slot_q;
  logic  range_ok;

  assign range_ok = range_root_q
                 || (s1_aligned_q && s2_above_base_q
                     && (s2_end_high_lt_q || (s2_end_high_eq_q && s1_end_low_le_q)));
  assign pipe_busy = s0_valid_q || s1_valid_q || s2_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q  <= 1'b0;
      fault_pulse_q <= 1'b0;
      fault_slot_q  <= '0;
    end else begin
      fault_pulse_q <= 1'b0;
      if (!range_keep || (pend_valid_q && range_ready)) begin
        pend_valid_q <= 1'b0;
      end
      if (s2_valid_q && range_keep && range_ok) begin
        pend_valid_q <= 1'b1;
      end else if (s2_valid_q && range_keep) begin
        fault_pulse_q <= 1'b1;
        fault_slot_q  <= range_slot_q;
      end
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_stop
    assign stop_set[s] = (s2_valid_q && range_keep && !range_ok && (range_slot_q == slot_t'(s)))
                      || (entry_rsp && entry_bad && (engine_slot_q == slot_t'(s)));
  end

  assign satb_fault_valid_o = fault_pulse_q;
  assign satb_fault_slot_o  = fault_slot_q;
  assign satb_fault_addr_o  = {entry_addr_q, EntryShift'(0)};

  // --------------------------------------------------------------------------
  // Line stream
  // --------------------------------------------------------------------------

  logic                                   line_valid;
  addr_t                                  line_addr;
  slot_t                                  line_slot;
  logic  [LineIdWidth-1:0]                line_id;
  logic                                   line_root;
  logic                                   line_ready;
  logic  [   NumSlots-1:0]                stream_busy;
  logic  [      Lines-1:0][AddrWidth-1:6] line_addr_kept;

  sbg_ingest_stream #(
      .Lines(Lines)
  ) u_stream (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear),
      .range_valid_i     (pend_valid_q),
      .range_slot_i      (range_slot_q),
      .range_compressed_i(range_compressed_q),
      .range_line_i      (range_base_q[AddrWidth-1:LineShift]),
      .range_start_i     (range_base_q[LineShift-1:0]),
      .range_lines_i     (range_lines),
      .range_empty_i     (s1_empty_q),
      .range_end_i       (range_stop),
      .range_root_i      (range_root_q),
      .range_ready_o     (range_ready),
      .line_valid_o      (line_valid),
      .line_addr_o       (line_addr),
      .line_slot_o       (line_slot),
      .line_id_o         (line_id),
      .line_root_o       (line_root),
      .line_ready_i      (line_ready),
      .rsp_valid_i       (rd_rsp_valid_i && (rd_rsp_i.id < EntryId)),
      .rsp_slot_i        (rd_rsp_i.slot),
      .rsp_id_i          (rd_rsp_i.id[LineIdWidth-1:0]),
      .rsp_beat_i        (rd_rsp_i.beat),
      .rsp_bad_i         (rd_rsp_i.err || rd_rsp_i.poison),
      .rsp_data_i        (rd_rsp_i.data),
      .line_addr_kept_o  (line_addr_kept),
      .ref_valid_o       (ref_valid_o),
      .ref_slot_o        (ref_slot_o),
      .ref_o             (ref_o),
      .ref_ready_i       (ref_ready_i),
      .root_done_o       (root_done),
      .satb_done_o       (satb_done),
      .busy_o            (stream_busy)
  );

  // --------------------------------------------------------------------------
  // Read requests
  // --------------------------------------------------------------------------

  // The request is offered straight from the entry state or the line
  // stream, so the memory unit's ready reaches only those registers. A line
  // offered and not taken keeps the port until it is taken, which keeps the
  // offer stable under a stall. A clear of the request's slot withdraws it
  // from the next cycle, as in the single-slot unit, so no port of the unit
  // reaches the request valid.
  logic line_hold_q;
  logic entry_offer;

  assign entry_offer    = (entry_state_q == EntReq) && !line_hold_q;
  assign entry_req_take = entry_offer && rd_req_ready_i;
  assign line_ready     = !entry_offer && rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_hold_q <= 1'b0;
    end else begin
      line_hold_q <= line_valid && !entry_offer && !rd_req_ready_i;
    end
  end

  always_comb begin
    rd_req_o = '0;
    if (entry_offer) begin
      rd_req_o.slot = engine_slot_q;
      rd_req_o.rng  = RngSatbRing;
      rd_req_o.addr = {entry_addr_q[AddrWidth-1:5], 5'd0};
      rd_req_o.line = 1'b0;
      rd_req_o.id   = EntryId;
    end else begin
      rd_req_o.slot = line_slot;
      rd_req_o.rng  = line_root ? RngRoot : RngSatbBuf;
      rd_req_o.addr = line_addr;
      rd_req_o.line = 1'b1;
      rd_req_o.id   = client_id_t'(line_id);
    end
  end

  assign rd_req_valid_o = entry_offer || line_valid;
  assign rd_room_o      = 1'b1;

  // --------------------------------------------------------------------------
  // Fault address
  // --------------------------------------------------------------------------

  // Every beat is taken at once, and a faulted one gives the address its read
  // was issued with in the next cycle. Only the choice is registered. The
  // entry read's address is held by the entry state, which loads no new
  // address until two cycles after the response, and each line keeps its own
  // until the line is issued again, which is at least two cycles after its
  // last beat.
  logic                   fault_entry_q;
  logic [LineIdWidth-1:0] fault_line_q;

  always_ff @(posedge clk_i) begin
    if (rd_rsp_valid_i && (rd_rsp_i.err || rd_rsp_i.poison)) begin
      fault_entry_q <= (rd_rsp_i.id == EntryId);
      fault_line_q  <= rd_rsp_i.id[LineIdWidth-1:0];
    end
  end

  assign rd_fault_addr_o = fault_entry_q ? {entry_addr_q[AddrWidth-1:5], 5'd0}
                                         : {line_addr_kept[fault_line_q], 6'd0};

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------

  logic engine_busy;

  assign engine_busy = (entry_state_q != EntIdle) || root_inject_q || pipe_busy || pend_valid_q;

  // SATB_CONS trails the fetch index by the entries still behind, so it
  // equals SATB_PROD once the fetch index does and nothing is behind.
  for (genvar s = 0; s < NumSlots; s++) begin : g_idle
    assign cons[s] = fetch_index_q[s] - 32'(behind_q[s]);
    assign satb_cons_o[s] = cons[s];
    assign idle_o[s]      = roots_done_q[s] && !root_wait_q[s] && !root_done_q[s]
                            && !satb_done_q[s] && drained_q[s] && (behind_q[s] == '0)
                            && !(engine_busy && (engine_slot_q == slot_t'(s)))
                            && !stream_busy[s] && !job_load_i[s];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (clear != '0))
                   (rd_req_valid_o && !rd_req_ready_i) |=> (rd_req_valid_o && $stable(
      rd_req_o
  )));

  a_req_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o |-> (rd_req_o.line ? (rd_req_o.addr[5:0] == '0)
                                                     : (rd_req_o.addr[4:0] == '0)));

  // a request may still be offered in the first cycle of its slot's abort
  logic [NumSlots-1:0] sva_abort_q;

  always_ff @(posedge clk_i) begin
    sva_abort_q <= job_abort_i;
  end

  a_no_req_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o |-> !(job_abort_i[rd_req_o.slot] && sva_abort_q[rd_req_o.slot]));

  // a slot's work never starts before its go since its load; the go may
  // drop again as the job ends
  logic [NumSlots-1:0] sva_gone_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_gone_q <= '0;
    end else begin
      sva_gone_q <= (sva_gone_q | go_i) & ~job_load_i;
    end
  end

  a_no_req_before_go :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o |-> go_i[rd_req_o.slot] || sva_gone_q[rd_req_o.slot]);

  a_no_ref_before_go :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ref_valid_o |-> go_i[ref_slot_o] || sva_gone_q[ref_slot_o]);

  // no entry is read once the slot's ring has drained, until its next load
  a_no_entry_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rd_req_valid_o && (rd_req_o.rng == RngSatbRing) && !job_load_i[rd_req_o.slot])
                   |-> !drained_q[rd_req_o.slot]);

  for (genvar s = 0; s < NumSlots; s++) begin : g_sva_drain
    a_idle_no_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     idle_o[s] |-> !entry_busy[s] && (behind_q[s] == '0));
  end

  a_cons_behind_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (behind_q[0] <= 3'(Lines + 4)) && (behind_q[1] <= 3'(Lines + 4)));

  a_behind_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (satb_done_q[0] |-> (behind_q[0] != '0))
                   and (satb_done_q[1] |-> (behind_q[1] != '0)));

  a_range_slot_is_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (pipe_busy || pend_valid_q) |-> (range_slot_q == engine_slot_q));

  // ranges widened to the read size, as the guard sees them
  /* verilator lint_off UNUSEDSIGNAL */
  job_ctx_t   sva_ctx;
  satb_cfg_t  sva_satb;
  /* verilator lint_on UNUSEDSIGNAL */
  mem_range_t sva_window;
  limit_t     sva_root_low;
  limit_t     sva_root_high;
  limit_t     sva_ring_low;
  limit_t     sva_ring_high;
  limit_t     sva_window_low;
  limit_t     sva_window_high;
  limit_t     sva_req_end;

  assign sva_ctx = ctx_i[rd_req_o.slot];
  assign sva_satb = satb_cfg_i[rd_req_o.slot];
  assign sva_window = ranges_i[rd_req_o.slot][RngSatbBuf];
  assign sva_root_low = limit_t'({sva_ctx.root_base[AddrWidth-1:6], 6'd0});
  assign sva_root_high = (limit_t'(sva_ctx.root_base)
                          + (limit_t'(sva_ctx.root_count) << (sva_ctx.compressed ? 2 : 3))
                          + limit_t'(63)) & ~limit_t'(63);
  assign sva_ring_low = limit_t'({sva_satb.ring_base[AddrWidth-1:5], 5'd0});
  assign sva_ring_high = (limit_t'(sva_satb.ring_base) + (limit_t'(16) << sva_satb.ring_log2)
                          + limit_t'(31)) & ~limit_t'(31);
  assign sva_window_low = limit_t'(sva_window.base);
  assign sva_window_high = sva_window.limit & ~limit_t'(63);
  assign sva_req_end = limit_t'(rd_req_o.addr) + (rd_req_o.line ? limit_t'(64) : limit_t'(32));

  a_root_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o && rd_req_o.rng == RngRoot && !clear[rd_req_o.slot]
                   |-> rd_req_o.line && limit_t'(rd_req_o.addr) >= sva_root_low
                   && sva_req_end <= sva_root_high);

  a_ring_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o && rd_req_o.rng == RngSatbRing && !clear[rd_req_o.slot]
                   |-> !rd_req_o.line && limit_t'(rd_req_o.addr) >= sva_ring_low
                   && sva_req_end <= sva_ring_high);

  a_buffer_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o && rd_req_o.rng == RngSatbBuf && !clear[rd_req_o.slot]
                   |-> rd_req_o.line && limit_t'(rd_req_o.addr) >= sva_window_low
                   && sva_req_end <= sva_window_high);

  a_ring_base_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (job_active_i[0] |-> (satb_cfg_i[0].ring_base[EntryShift-1:0] == '0))
                   and (job_active_i[1] |-> (satb_cfg_i[1].ring_base[EntryShift-1:0] == '0)));

  a_known_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o |-> rd_req_o.rng inside {RngRoot, RngSatbRing, RngSatbBuf});

  // every root reference of a slot leaves before its idle is raised, unless
  // a faulty line dropped some of them
  logic [NumSlots-1:0][16:0] sva_emitted_q;
  logic [NumSlots-1:0]       sva_dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_emitted_q <= '0;
      sva_dropped_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (job_load_i[s]) begin
          sva_emitted_q[s] <= '0;
          sva_dropped_q[s] <= 1'b0;
        end else begin
          if (ref_valid_o && ref_ready_i && (ref_slot_o == slot_t'(s)) && !job_abort_i[s]) begin
            sva_emitted_q[s] <= sva_emitted_q[s] + 17'd1;
          end
          if (rd_rsp_valid_i && (rd_rsp_i.slot == slot_t'(s))
              && (rd_rsp_i.err || rd_rsp_i.poison)) begin
            sva_dropped_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_sva_roots
    a_roots_before_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni || job_abort_i[s] || sva_dropped_q[s])
                     job_active_i[s] && idle_o[s] |-> sva_emitted_q[s] >= 17'(ctx_i[s].root_count));
  end
`endif

endmodule
