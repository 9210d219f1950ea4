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
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  job_ctx_t                   ctx_i,
    input  mem_range_t [NumRanges-1:0] ranges_i,
    input  satb_cfg_t                  satb_cfg_i,
    output logic       [         31:0] satb_cons_o,
    input  logic                       job_load_i,
    input  logic                       job_active_i,
    input  logic                       job_abort_i,

    // memory client
    output logic    rd_req_valid_o,
    output rd_req_t rd_req_o,
    input  logic    rd_req_ready_i,
    input  logic    rd_rsp_valid_i,
    input  rd_rsp_t rd_rsp_i,
    output logic    rd_room_o,

    // references to the filter
    output logic ref_valid_o,
    output ref_t ref_o,
    input  logic ref_ready_i,

    output logic  idle_o,
    output logic  satb_fault_valid_o,
    output addr_t satb_fault_addr_o
);
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  localparam int unsigned Slots = 2;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned Split = 24;
  localparam int unsigned BytesWidth = 35;
  localparam int unsigned LinesWidth = 30;
  localparam int unsigned RingSlotWidth = 15;
  localparam int unsigned LineShift = 6;
  localparam int unsigned EntryShift = 4;
  localparam int unsigned WordShift = 2;
  localparam client_id_t EntryId = client_id_t'(Slots);

  typedef logic [AddrWidth:0] limit_t;

  typedef enum logic [2:0] {
    EntIdle,
    EntLow,
    EntHigh,
    EntReq,
    EntWait,
    EntStop
  } entry_state_e;

  typedef logic [AddrWidth:Split] high_t;

  logic clear;
  assign clear = job_load_i || job_abort_i;

  // --------------------------------------------------------------------------
  // Root start
  // --------------------------------------------------------------------------

  logic root_inject_q;
  logic roots_done_q;
  logic root_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_inject_q <= 1'b0;
      roots_done_q  <= 1'b1;
    end else if (job_load_i) begin
      root_inject_q <= (ctx_i.root_count != '0);
      roots_done_q  <= (ctx_i.root_count == '0);
    end else if (job_abort_i) begin
      root_inject_q <= 1'b0;
    end else begin
      root_inject_q <= 1'b0;
      if (root_done) begin
        roots_done_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // SATB entry fetch
  // --------------------------------------------------------------------------

  entry_state_e                          entry_state_q;
  logic         [                  31:0] fetch_index_q;
  logic         [                  31:0] cons_q;
  logic                                  fault_q;
  logic                                  entry_carry_q;
  logic         [AddrWidth-1:EntryShift] entry_addr_q;
  logic                                  entry_fetch;
  logic                                  entry_req_take;
  logic                                  entry_rsp;
  logic                                  pipe_busy;
  logic                                  pend_valid_q;
  logic                                  satb_done;
  logic         [     RingSlotWidth-1:0] entry_slot;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved entry bits
  logic         [                 127:0] entry_words;
  /* verilator lint_on UNUSEDSIGNAL */

  assign entry_slot = fetch_index_q[RingSlotWidth-1:0]
                      & ~({RingSlotWidth{1'b1}} << satb_cfg_i.ring_log2);

  assign entry_fetch = (entry_state_q == EntIdle) && job_active_i && !job_abort_i
                       && !job_load_i && !root_inject_q && !fault_q
                       && (fetch_index_q != satb_cfg_i.prod) && !pipe_busy && !pend_valid_q;

  assign entry_rsp = rd_rsp_valid_i && (rd_rsp_i.id == EntryId);
  assign entry_words = entry_addr_q[4] ? rd_rsp_i.data[255:128] : rd_rsp_i.data[127:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_state_q <= EntIdle;
      fetch_index_q <= '0;
      cons_q        <= '0;
      entry_carry_q <= 1'b0;
      entry_addr_q  <= '0;
    end else if (clear) begin
      entry_state_q <= EntIdle;
      if (job_load_i) begin
        fetch_index_q <= '0;
        cons_q        <= '0;
      end
    end else begin
      if (satb_done) begin
        cons_q <= cons_q + 32'd1;
      end
      unique case (entry_state_q)
        EntIdle: if (entry_fetch) entry_state_q <= EntLow;
        EntLow: begin
          {entry_carry_q, entry_addr_q[Split-1:EntryShift]}
              <= {1'b0, satb_cfg_i.ring_base[Split-1:EntryShift]}
                 + (Split - EntryShift + 1)'(entry_slot);
          entry_state_q <= EntHigh;
        end
        EntHigh: begin
          entry_addr_q[AddrWidth-1:Split] <= satb_cfg_i.ring_base[AddrWidth-1:Split]
                                             + (AddrWidth - Split)'(entry_carry_q);
          entry_state_q <= EntReq;
        end
        EntReq:  if (entry_req_take) entry_state_q <= EntWait;
        EntWait: begin
          if (entry_rsp) begin
            fetch_index_q <= fetch_index_q + 32'd1;
            entry_state_q <= (rd_rsp_i.err || rd_rsp_i.poison) ? EntStop : EntIdle;
          end
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Exact SATB window
  // --------------------------------------------------------------------------

  // The window range is widened to whole lines, with bits 5:4 of the exact
  // base and end in limit bits 3:0. A buffer end is checked against the line
  // end, with the gap between the exact end and the line end (the pad) added
  // to the buffer end.
  mem_range_t       window_range;
  addr_t            window_base;
  logic       [1:0] window_end_bits_q;
  logic       [6:0] window_pad;

  assign window_range = ranges_i[RngSatbBuf];
  assign window_base = {window_range.base[AddrWidth-1:LineShift], window_range.limit[3:2], 4'd0};
  assign window_pad = (window_end_bits_q == 2'b00) ? 7'd0
                      : 7'(LineBytes) - {window_end_bits_q, 4'd0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_end_bits_q <= '0;
    end else begin
      window_end_bits_q <= window_range.limit[1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Range check
  // --------------------------------------------------------------------------

  // One range is checked at a time, from the root array or an entry. Its base
  // and byte count are held from the take to the handoff. The stage
  // registers follow the held copy without enables, so a stage may read any
  // earlier stage once its own valid bit is set.
  logic                           s0_valid_q;
  addr_t                          range_base_q;
  logic  [BytesWidth-1:WordShift] range_bytes_q;
  logic  [        BytesWidth-1:0] range_bytes;
  logic                           range_root_q;
  logic                           s0_inject;
  addr_t                          s0_base;
  logic  [                  31:0] s0_count;
  logic                           compressed_q;

  assign s0_inject = root_inject_q || ((entry_state_q == EntWait) && entry_rsp
                                       && !rd_rsp_i.err && !rd_rsp_i.poison);
  assign s0_base = root_inject_q ? ctx_i.root_base : entry_words[AddrWidth-1:0];
  assign s0_count = root_inject_q ? 32'(ctx_i.root_count) : entry_words[95:64];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= s0_inject && !clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_inject) begin
      range_base_q  <= s0_base;
      range_bytes_q <= compressed_q ? {1'b0, s0_count} : {s0_count, 1'b0};
      range_root_q  <= root_inject_q;
    end
  end

  assign range_bytes = {range_bytes_q, WordShift'(0)};

  // The reference mode is copied locally, so that no add below starts from
  // a port. It holds still through a job.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compressed_q <= 1'b0;
    end else begin
      compressed_q <= ctx_i.compressed;
    end
  end

  // Each half of the padded buffer end is added and compared with the line
  // end in one stage, and only the carry and the compare results are kept.
  // The low half adds three terms, so its carry can be two.
  logic  [Split+1:0] end_low;
  high_t             end_high;
  logic  [Split-1:0] window_line_low;
  high_t             window_line_high;

  assign window_line_low  = {window_range.limit[Split-1:LineShift], 6'd0};
  assign window_line_high = window_range.limit[AddrWidth:Split];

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
      s1_valid_q <= s0_valid_q && !clear;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_empty_q        <= (range_bytes_q == '0);
    s1_aligned_q      <= (range_base_q[1:0] == '0) && (compressed_q || !range_base_q[2]);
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
      s2_valid_q <= s1_valid_q && !clear;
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

  logic range_ready;
  logic fault_pulse_q;
  logic range_ok;

  assign range_ok = range_root_q
                 || (s1_aligned_q && s2_above_base_q
                     && (s2_end_high_lt_q || (s2_end_high_eq_q && s1_end_low_le_q)));
  assign pipe_busy = s0_valid_q || s1_valid_q || s2_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q  <= 1'b0;
      fault_q       <= 1'b0;
      fault_pulse_q <= 1'b0;
    end else if (clear) begin
      pend_valid_q  <= 1'b0;
      fault_pulse_q <= 1'b0;
      if (job_load_i) begin
        fault_q <= 1'b0;
      end
    end else begin
      fault_pulse_q <= 1'b0;
      if (pend_valid_q && range_ready) begin
        pend_valid_q <= 1'b0;
      end
      if (s2_valid_q && range_ok) begin
        pend_valid_q <= 1'b1;
      end else if (s2_valid_q) begin
        fault_q       <= 1'b1;
        fault_pulse_q <= 1'b1;
      end
    end
  end

  assign satb_fault_valid_o = fault_pulse_q;
  assign satb_fault_addr_o  = {entry_addr_q, EntryShift'(0)};

  // --------------------------------------------------------------------------
  // Line stream
  // --------------------------------------------------------------------------

  logic                  line_valid;
  addr_t                 line_addr;
  logic  [SlotWidth-1:0] line_slot;
  logic                  line_root;
  logic                  line_ready;
  logic                  stream_busy;

  sbg_ingest_stream #(
      .Slots(Slots)
  ) u_stream (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .compressed_i (compressed_q),
      .range_valid_i(pend_valid_q),
      .range_line_i (range_base_q[AddrWidth-1:LineShift]),
      .range_start_i(range_base_q[LineShift-1:0]),
      .range_lines_i(range_lines),
      .range_empty_i(s1_empty_q),
      .range_end_i  (range_stop),
      .range_root_i (range_root_q),
      .range_ready_o(range_ready),
      .line_valid_o (line_valid),
      .line_addr_o  (line_addr),
      .line_slot_o  (line_slot),
      .line_root_o  (line_root),
      .line_ready_i (line_ready),
      .rsp_valid_i  (rd_rsp_valid_i && (rd_rsp_i.id < EntryId) && !clear),
      .rsp_slot_i   (rd_rsp_i.id[SlotWidth-1:0]),
      .rsp_beat_i   (rd_rsp_i.beat),
      .rsp_bad_i    (rd_rsp_i.err || rd_rsp_i.poison),
      .rsp_data_i   (rd_rsp_i.data),
      .ref_valid_o  (ref_valid_o),
      .ref_o        (ref_o),
      .ref_ready_i  (ref_ready_i),
      .root_done_o  (root_done),
      .satb_done_o  (satb_done),
      .busy_o       (stream_busy)
  );

  // --------------------------------------------------------------------------
  // Read requests
  // --------------------------------------------------------------------------

  // The request is offered straight from the entry state or the line
  // stream, so the memory unit's ready reaches only those registers. A line
  // offered and not taken keeps the port until it is taken, which keeps the
  // offer stable under a stall.
  logic line_hold_q;
  logic entry_offer;

  assign entry_offer    = (entry_state_q == EntReq) && !line_hold_q;
  assign entry_req_take = entry_offer && rd_req_ready_i && !clear;
  assign line_ready     = !entry_offer && rd_req_ready_i && !clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_hold_q <= 1'b0;
    end else begin
      line_hold_q <= line_valid && !entry_offer && !rd_req_ready_i && !clear;
    end
  end

  always_comb begin
    rd_req_o = '0;
    if (entry_offer) begin
      rd_req_o.rng  = RngSatbRing;
      rd_req_o.addr = {entry_addr_q[AddrWidth-1:5], 5'd0};
      rd_req_o.line = 1'b0;
      rd_req_o.id   = EntryId;
    end else begin
      rd_req_o.rng  = line_root ? RngRoot : RngSatbBuf;
      rd_req_o.addr = line_addr;
      rd_req_o.line = 1'b1;
      rd_req_o.id   = client_id_t'(line_slot);
    end
  end

  assign rd_req_valid_o = entry_offer || line_valid;
  assign rd_room_o      = 1'b1;

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------

  assign satb_cons_o = cons_q;
  assign idle_o      = roots_done_q && satb_cfg_i.closed && (cons_q == satb_cfg_i.prod)
                       && (entry_state_q == EntIdle) && !pipe_busy && !pend_valid_q
                       && !stream_busy && !root_inject_q && !job_load_i;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
                   (rd_req_valid_o && !rd_req_ready_i) |=> (rd_req_valid_o && $stable(
      rd_req_o
  )));

  a_req_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o |-> (rd_req_o.line ? (rd_req_o.addr[5:0] == '0)
                                                     : (rd_req_o.addr[4:0] == '0)));

  a_no_req_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_abort_i |=> !rd_req_valid_o || !job_abort_i);

  a_cons_behind_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (fetch_index_q - cons_q) <= 32'(Slots + 4));

  // ranges widened to the read size, as the guard sees them
  limit_t sva_root_low;
  limit_t sva_root_high;
  limit_t sva_ring_low;
  limit_t sva_ring_high;
  limit_t sva_window_low;
  limit_t sva_window_high;
  limit_t sva_req_end;

  assign sva_root_low = limit_t'({ctx_i.root_base[AddrWidth-1:6], 6'd0});
  assign sva_root_high = (limit_t'(ctx_i.root_base) + (limit_t'(ctx_i.root_count) << (ctx_i.compressed ? 2 : 3))
                          + limit_t'(63)) & ~limit_t'(63);
  assign sva_ring_low = limit_t'({satb_cfg_i.ring_base[AddrWidth-1:5], 5'd0});
  assign sva_ring_high = (limit_t'(satb_cfg_i.ring_base) + (limit_t'(16) << satb_cfg_i.ring_log2)
                          + limit_t'(31)) & ~limit_t'(31);
  assign sva_window_low = limit_t'(window_range.base);
  assign sva_window_high = window_range.limit & ~limit_t'(63);
  assign sva_req_end = limit_t'(rd_req_o.addr) + (rd_req_o.line ? limit_t'(64) : limit_t'(32));

  a_root_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
                   rd_req_valid_o && rd_req_o.rng == RngRoot
                   |-> rd_req_o.line && limit_t'(rd_req_o.addr) >= sva_root_low
                   && sva_req_end <= sva_root_high);

  a_ring_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
                   rd_req_valid_o && rd_req_o.rng == RngSatbRing
                   |-> !rd_req_o.line && limit_t'(rd_req_o.addr) >= sva_ring_low
                   && sva_req_end <= sva_ring_high);

  a_buffer_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
                   rd_req_valid_o && rd_req_o.rng == RngSatbBuf
                   |-> rd_req_o.line && limit_t'(rd_req_o.addr) >= sva_window_low
                   && sva_req_end <= sva_window_high);

  a_ring_base_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_active_i |-> (satb_cfg_i.ring_base[EntryShift-1:0] == '0));

  a_known_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o |-> rd_req_o.rng inside {RngRoot, RngSatbRing, RngSatbBuf});

  // every root reference leaves before idle is raised, unless a faulty
  // line dropped some of them
  logic [16:0] sva_emitted_q;
  logic        sva_dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_emitted_q <= '0;
      sva_dropped_q <= 1'b0;
    end else if (job_load_i) begin
      sva_emitted_q <= '0;
      sva_dropped_q <= 1'b0;
    end else begin
      if (ref_valid_o && ref_ready_i && !job_abort_i) begin
        sva_emitted_q <= sva_emitted_q + 17'd1;
      end
      if (rd_rsp_valid_i && (rd_rsp_i.err || rd_rsp_i.poison)) begin
        sva_dropped_q <= 1'b1;
      end
    end
  end

  a_roots_before_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_abort_i || sva_dropped_q)
                   job_active_i && idle_o |-> sva_emitted_q >= 17'(ctx_i.root_count));
`endif

endmodule
