// ============================================================================
// sbg_reflist.sv : reference discovery list writer
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_reflist
  import sbg_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // every size of the unit is fixed by the list format
    parameter sbg_cfg_t Cfg      = SbgDefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter type      wr_req_t = mem_wr_req_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // only the heap and discovery fields are used
    input  job_ctx_t    [NumSlots-1:0] ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NumSlots-1:0] job_load_i,
    input  logic        [NumSlots-1:0] job_abort_i,
    input  logic        [NumSlots-1:0] flush_i,
    output logic        [NumSlots-1:0] flush_done_o,
    input  logic                       entry_valid_i,
    input  list_entry_t                entry_i,
    output logic                       entry_ready_o,
    input  disc_count_t [NumSlots-1:0] count_i,
    output logic                       wr_req_valid_o,
    output wr_req_t                    wr_req_o,
    input  logic                       wr_req_ready_i
);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned EntryBits = 8 * ListEntryBytes;
  localparam int unsigned BeatEntries = DataWidth / EntryBits;
  localparam int unsigned PosWidth = $clog2(BeatEntries);
  localparam int unsigned BeatLsb = $clog2(DataWidth / 8);
  localparam int unsigned BeatIndexWidth = ListIndexWidth - PosWidth;
  localparam int unsigned NumBuffers = NumSlots * NumLists;
  localparam int unsigned BufferWidth = $clog2(NumBuffers);
  localparam int unsigned NumWrites = NumBuffers + NumSlots;
  localparam int unsigned WriteWidth = $clog2(NumWrites);
  localparam int unsigned HalfWidth = 32;
  localparam int unsigned GranuleLsb = 4;
  localparam int unsigned LowGranuleWidth = HalfWidth - GranuleLsb;
  localparam int unsigned HighGranuleWidth = GranuleWidth - LowGranuleWidth;
  localparam int unsigned AreaOffsetWidth = ListIndexWidth;
  localparam int unsigned AddrLowWidth = 24;
  localparam int unsigned AddrHighWidth = AddrWidth - BeatLsb - AddrLowWidth;
  localparam int unsigned WordBits = 64;

  typedef logic [PosWidth-1:0] pos_t;
  typedef logic [BeatIndexWidth-1:0] beat_index_t;
  typedef logic [BufferWidth-1:0] buffer_t;
  typedef logic [WriteWidth-1:0] write_t;
  typedef logic [AddrWidth-1:BeatLsb] beat_addr_t;
  typedef logic [AreaOffsetWidth-1:0] area_offset_t;
  typedef logic [AddrLowWidth-1:0] addr_low_t;
  typedef logic [AddrHighWidth-1:0] addr_high_t;
  typedef logic [EntryBits-1:0] list_word_t;
  typedef logic [BeatEntries-1:0] fill_t;

  // the header takes the first two beats of the area
  localparam area_offset_t HeaderBeats = area_offset_t'(DiscHeaderBytes / (DataWidth / 8));
  localparam pos_t LastPos = pos_t'(BeatEntries - 1);

  // buffer b holds the list b[0] of slot b[1]
  function automatic buffer_t buffer_of(slot_t slot, ref_list_e list);
    return {slot, list};
  endfunction

  function automatic slot_t slot_of_write(write_t write);
    if (write < write_t'(NumBuffers)) begin
      return slot_t'(write >> 1);
    end
    return slot_t'(write - write_t'(NumBuffers));
  endfunction

  // a load or abort clears the state of its slot only
  logic [NumSlots-1:0] clear;
  assign clear = job_load_i | job_abort_i;

  // ==========================================================================
  // Entry admission
  // ==========================================================================

  // A list is held from the acceptance of a beat's last entry until that
  // beat is handed to the memory unit, so a full beat never meets the next
  // entry of its list in the pipeline. The ready selects one flop by the
  // entry's slot and list, and an entry of a clearing slot is taken and
  // discarded.
  logic    [NumBuffers-1:0] busy_q;
  buffer_t                  entry_buffer;
  logic                     entry_take;

  assign entry_buffer  = buffer_of(entry_i.slot, entry_i.list);
  assign entry_ready_o = clear[entry_i.slot] || !busy_q[entry_buffer];
  assign entry_take    = entry_valid_i && !clear[entry_i.slot] && !busy_q[entry_buffer];

  // ==========================================================================
  // Stage 0: context select
  // ==========================================================================

  logic               s0_valid_q;
  slot_t              s0_slot_q;
  ref_list_e          s0_list_q;
  pos_t               s0_pos_q;
  beat_index_t        s0_beat_q;
  granule_t           s0_holder_q;
  logic        [63:0] s0_va_base_q;
  beat_addr_t         s0_disc_base_q;
  logic        [15:0] s0_blocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= entry_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_take) begin
      s0_slot_q      <= entry_i.slot;
      s0_list_q      <= entry_i.list;
      s0_pos_q       <= entry_i.index[PosWidth-1:0];
      s0_beat_q      <= entry_i.index[ListIndexWidth-1:PosWidth];
      s0_holder_q    <= entry_i.holder;
      s0_va_base_q   <= ctx_i[entry_i.slot].heap_va_base;
      s0_disc_base_q <= ctx_i[entry_i.slot].disc_base[AddrWidth-1:BeatLsb];
      s0_blocks_q    <= ctx_i[entry_i.slot].disc_blocks;
    end
  end

  // ==========================================================================
  // Stage 1: low half of the holder address, beat offset in the area
  // ==========================================================================

  // The soft list starts after the header and the weak list one list
  // length later, so the offset in beats is 2 + 2 * blocks (weak) + beat.
  logic                                s1_valid_q;
  slot_t                               s1_slot_q;
  ref_list_e                           s1_list_q;
  pos_t                                s1_pos_q;
  logic         [         HalfWidth:0] s1_va_low_q;
  logic         [       HalfWidth-1:0] s1_va_high_q;
  logic         [HighGranuleWidth-1:0] s1_holder_high_q;
  area_offset_t                        s1_offset_q;
  beat_addr_t                          s1_disc_base_q;
  area_offset_t                        s0_list_start;

  assign s0_list_start = (s0_list_q == ListWeak) ? area_offset_t'({s0_blocks_q, 1'b0}) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q && !clear[s0_slot_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid_q) begin
      s1_slot_q <= s0_slot_q;
      s1_list_q <= s0_list_q;
      s1_pos_q <= s0_pos_q;
      s1_va_low_q      <= {1'b0, s0_va_base_q[HalfWidth-1:0]}
                        + {1'b0, s0_holder_q[LowGranuleWidth-1:0], GranuleLsb'(0)};
      s1_va_high_q <= s0_va_base_q[63:HalfWidth];
      s1_holder_high_q <= s0_holder_q[GranuleWidth-1:LowGranuleWidth];
      s1_offset_q <= HeaderBeats + s0_list_start + area_offset_t'(s0_beat_q);
      s1_disc_base_q <= s0_disc_base_q;
    end
  end

  // ==========================================================================
  // Stage 2: high half of the holder address, low half of the beat address
  // ==========================================================================

  logic                        s2_valid_q;
  slot_t                       s2_slot_q;
  ref_list_e                   s2_list_q;
  pos_t                        s2_pos_q;
  list_word_t                  s2_holder_va_q;
  logic       [AddrLowWidth:0] s2_addr_low_q;
  addr_high_t                  s2_addr_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !clear[s1_slot_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_slot_q <= s1_slot_q;
      s2_list_q <= s1_list_q;
      s2_pos_q <= s1_pos_q;
      s2_holder_va_q <= {
        s1_va_high_q + HalfWidth'(s1_holder_high_q) + HalfWidth'(s1_va_low_q[HalfWidth]),
        s1_va_low_q[HalfWidth-1:0]
      };
      s2_addr_low_q  <= {1'b0, s1_disc_base_q[BeatLsb+:AddrLowWidth]}
                      + (AddrLowWidth + 1)'(s1_offset_q);
      s2_addr_high_q <= s1_disc_base_q[AddrWidth-1-:AddrHighWidth];
    end
  end

  // ==========================================================================
  // Beat buffers
  // ==========================================================================

  // Stage 3 is the buffer itself: the holder address is written into its
  // entry and the carry of the beat address is added into the high half.
  // A beat becomes pending when its last entry is written, or at the flush
  // with the entries it holds.
  buffer_t                                      s2_buffer;
  logic                                         s2_write;
  list_word_t [NumBuffers-1:0][BeatEntries-1:0] buffer_data_q;
  beat_addr_t [NumBuffers-1:0]                  buffer_addr_q;
  fill_t      [NumBuffers-1:0]                  fill_q;
  logic       [NumBuffers-1:0]                  pending_q;
  logic       [NumBuffers-1:0]                  buffer_handed;
  logic       [NumBuffers-1:0]                  buffer_clear;
  logic       [NumBuffers-1:0]                  buffer_close;
  logic       [  NumSlots-1:0]                  flushing_q;
  logic       [  NumSlots-1:0]                  slot_quiet;

  assign s2_buffer = buffer_of(s2_slot_q, s2_list_q);
  assign s2_write  = s2_valid_q && !clear[s2_slot_q];

  for (genvar s = 0; s < NumSlots; s++) begin : g_quiet
    assign slot_quiet[s] = !(s0_valid_q && (s0_slot_q == slot_t'(s)))
                        && !(s1_valid_q && (s1_slot_q == slot_t'(s)))
                        && !(s2_valid_q && (s2_slot_q == slot_t'(s)));
  end

  for (genvar b = 0; b < NumBuffers; b++) begin : g_buffer
    localparam slot_t BufferSlot = slot_t'(b >> 1);

    assign buffer_clear[b] = clear[BufferSlot];
    assign buffer_close[b] = flushing_q[BufferSlot] && slot_quiet[BufferSlot]
                             && (fill_q[b] != '0) && !pending_q[b];

    always_ff @(posedge clk_i) begin
      if (s2_write && (s2_buffer == buffer_t'(b))) begin
        buffer_data_q[b][s2_pos_q] <= s2_holder_va_q;
        buffer_addr_q[b] <= {
          s2_addr_high_q + addr_high_t'(s2_addr_low_q[AddrLowWidth]),
          s2_addr_low_q[AddrLowWidth-1:0]
        };
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_q[b]    <= '0;
        pending_q[b] <= 1'b0;
        busy_q[b]    <= 1'b0;
      end else if (buffer_clear[b] || buffer_handed[b]) begin
        fill_q[b]    <= '0;
        pending_q[b] <= 1'b0;
        busy_q[b]    <= 1'b0;
      end else begin
        if (s2_write && (s2_buffer == buffer_t'(b))) begin
          fill_q[b][s2_pos_q] <= 1'b1;
          if (s2_pos_q == LastPos) begin
            pending_q[b] <= 1'b1;
          end
        end
        if (buffer_close[b]) begin
          pending_q[b] <= 1'b1;
        end
        if (entry_take && (entry_buffer == buffer_t'(b))
            && (entry_i.index[PosWidth-1:0] == LastPos)) begin
          busy_q[b] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Flush
  // ==========================================================================

  // After the slot's last entry has left the pipeline, its partial beats
  // close, and once every beat of the slot has been handed over the header
  // block follows. The done level rises in the cycle after the header's
  // handshake, when the memory unit already counts the write as the
  // slot's, and stays up until the next load.
  logic [NumSlots-1:0] header_q;
  logic [NumSlots-1:0] header_handed;
  logic [NumSlots-1:0] flush_done_q;
  logic [NumSlots-1:0] slot_empty;

  for (genvar s = 0; s < NumSlots; s++) begin : g_flush
    assign slot_empty[s] = slot_quiet[s] && (fill_q[buffer_of(
        slot_t'(s), ListSoft
    )] == '0) && (fill_q[buffer_of(
        slot_t'(s), ListWeak
    )] == '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flushing_q[s]   <= 1'b0;
        header_q[s]     <= 1'b0;
        flush_done_q[s] <= 1'b0;
      end else if (clear[s]) begin
        flushing_q[s] <= 1'b0;
        header_q[s]   <= 1'b0;
        if (job_load_i[s]) begin
          flush_done_q[s] <= 1'b0;
        end
      end else begin
        if (flush_i[s]) begin
          if (ctx_i[s].discover) begin
            flushing_q[s] <= 1'b1;
          end else begin
            flush_done_q[s] <= 1'b1;
          end
        end else if (flushing_q[s] && slot_empty[s]) begin
          flushing_q[s] <= 1'b0;
          header_q[s]   <= 1'b1;
        end
        if (header_handed[s]) begin
          header_q[s]     <= 1'b0;
          flush_done_q[s] <= 1'b1;
        end
      end
    end
  end

  assign flush_done_o = flush_done_q;

  // ==========================================================================
  // Write port
  // ==========================================================================

  // Writes 0 to 3 are the beat buffers and 4 and 5 the header blocks of the
  // two slots. The presented write is held in a flop until its handshake,
  // and the request is read from the buffer it names, which takes no entry
  // while the write waits. A write of a clearing slot is withdrawn.
  logic   [NumWrites-1:0] write_req;
  logic   [NumWrites-1:0] write_gnt;
  logic   [NumWrites-1:0] present_q;
  logic                   present_valid;
  slot_t                  present_slot;
  logic                   present_header;
  write_t                 present_write;
  logic                   handed;
  logic                   pick;

  always_comb begin
    present_write = '0;
    for (int w = 0; w < NumWrites; w++) begin
      if (present_q[w]) begin
        present_write = present_write | write_t'(w);
      end
    end
  end

  assign present_slot   = slot_of_write(present_write);
  assign present_header = present_write >= write_t'(NumBuffers);
  assign present_valid  = (present_q != '0) && !clear[present_slot];
  assign handed         = present_valid && wr_req_ready_i;

  for (genvar b = 0; b < NumBuffers; b++) begin : g_handed_beat
    assign buffer_handed[b] = handed && present_q[b];
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_handed_header
    assign header_handed[s] = handed && present_q[NumBuffers+s];
  end

  // the write just handed is still pending in this cycle and is not taken
  always_comb begin
    for (int b = 0; b < NumBuffers; b++) begin
      write_req[b] = pending_q[b] && !clear[b>>1] && !buffer_handed[b];
    end
    for (int s = 0; s < NumSlots; s++) begin
      write_req[NumBuffers+s] = header_q[s] && !clear[s] && !header_handed[s];
    end
  end

  assign pick = (!present_valid || handed) && (write_req != '0);

  sbg_rr_arb #(
      .N(NumWrites)
  ) u_write_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (write_req),
      .ack_i (pick),
      .gnt_o (write_gnt)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
    end else if (pick) begin
      present_q <= write_gnt;
    end else if (handed || !present_valid) begin
      present_q <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Request
  // --------------------------------------------------------------------------

  // The beat data is an AND-OR of the four buffers, and the header block is
  // built from the filter's counts, which stay still after DONE.
  logic       [  DataWidth-1:0] beat_data;
  fill_t                        beat_fill;
  beat_addr_t                   beat_addr;
  logic       [2*DataWidth-1:0] header_data;
  logic       [  StrbWidth-1:0] beat_strb;

  always_comb begin
    beat_data = '0;
    beat_fill = '0;
    beat_addr = '0;
    for (int b = 0; b < NumBuffers; b++) begin
      beat_data = beat_data | (buffer_data_q[b] & {DataWidth{present_q[b]}});
      beat_fill = beat_fill | (fill_q[b] & {BeatEntries{present_q[b]}});
      beat_addr = beat_addr | (buffer_addr_q[b] & {(AddrWidth - BeatLsb) {present_q[b]}});
    end
    for (int e = 0; e < BeatEntries; e++) begin
      beat_strb[e*ListEntryBytes+:ListEntryBytes] = {ListEntryBytes{beat_fill[e]}};
    end
  end

  always_comb begin
    header_data = '0;
    header_data[DiscWordSoftEntries*WordBits+:WordBits] =
        WordBits'(count_i[present_slot].entries[ListSoft]);
    header_data[DiscWordWeakEntries*WordBits+:WordBits] =
        WordBits'(count_i[present_slot].entries[ListWeak]);
    header_data[DiscWordSoftOverflows*WordBits+:WordBits] =
        WordBits'(count_i[present_slot].overflows[ListSoft]);
    header_data[DiscWordWeakOverflows*WordBits+:WordBits] =
        WordBits'(count_i[present_slot].overflows[ListWeak]);
    header_data[DiscWordTag*WordBits+:TagWidth] = ctx_i[present_slot].tag;
  end

  always_comb begin
    wr_req_o      = '0;
    wr_req_o.slot = present_slot;
    wr_req_o.rng  = RngDisc;
    if (present_header) begin
      wr_req_o.addr = ctx_i[present_slot].disc_base;
      wr_req_o.line = 1'b1;
      wr_req_o.data = header_data;
      wr_req_o.strb = '1;
    end else begin
      wr_req_o.addr                = {beat_addr, BeatLsb'(0)};
      wr_req_o.line                = 1'b0;
      wr_req_o.data[DataWidth-1:0] = beat_data;
      wr_req_o.strb[StrbWidth-1:0] = beat_strb;
    end
  end

  assign wr_req_valid_o = present_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // expected next index of each list, kept for the checks only
  list_index_t [NumBuffers-1:0] next_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_index_q <= '0;
    end else begin
      for (int b = 0; b < NumBuffers; b++) begin
        if (job_load_i[b>>1]) begin
          next_index_q[b] <= '0;
        end else if (entry_take && (entry_buffer == buffer_t'(b))) begin
          next_index_q[b] <= entry_i.index + list_index_t'(1);
        end
      end
    end
  end

  a_entry_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   entry_take |-> (entry_i.index == next_index_q[entry_buffer]));

  a_entry_in_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   entry_take |-> (entry_i.index < {ctx_i[entry_i.slot].disc_blocks, 3'b000}));

  a_no_entry_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   entry_valid_i |-> !flushing_q[entry_i.slot] && !header_q[entry_i.slot]
                                     && !flush_done_q[entry_i.slot]);

  a_beat_fills_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s2_write |-> (fill_q[s2_buffer] == fill_t'((1 << s2_pos_q) - 1))
                                && !pending_q[s2_buffer]);

  a_wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (wr_req_valid_o && !wr_req_ready_i)
                   |=> (clear[$past(
      present_slot
  )] || (wr_req_valid_o && $stable(
      wr_req_o
  ))));

  a_present_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(present_q));

  a_no_write_of_clearing_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_req_valid_o |-> !clear[wr_req_o.slot]);

  a_write_in_area :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req_valid_o |->
                   (wr_req_o.addr >= ctx_i[wr_req_o.slot].disc_base)
                   && ({1'b0, wr_req_o.addr} + (wr_req_o.line ? (AddrWidth + 1)'(LineBytes)
                                                               : (AddrWidth + 1)'(DataWidth / 8))
                       <= {1'b0, ctx_i[wr_req_o.slot].disc_base}
                          + (AddrWidth + 1)'(DiscHeaderBytes)
                          + ((AddrWidth + 1)'(ctx_i[wr_req_o.slot].disc_blocks) << 7)));

  a_header_after_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req_valid_o && present_header |-> slot_empty[present_slot]);

  for (genvar b = 0; b < NumBuffers; b++) begin : g_buffer_checks
    a_partial_only_in_flush :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pending_q[b] && !busy_q[b] |-> flushing_q[b>>1]);

    a_full_beat_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (fill_q[b] == '1) |-> pending_q[b]);
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_checks
    a_no_beat_in_header :
    assert property (@(posedge clk_i) disable iff (!rst_ni) header_q[s] |-> slot_empty[s]);

    a_flush_done_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (flush_done_o[s] && !job_load_i[s]) |=> flush_done_o[s]);

    a_flush_done_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     flush_done_o[s] |-> !header_q[s] && !flushing_q[s] && slot_empty[s]);

    a_flush_done_no_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     flush_done_o[s] |-> !(wr_req_valid_o && (present_slot == slot_t'(s))));
  end
`endif

endmodule
