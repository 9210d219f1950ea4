// ============================================================================
// fv_reflist.sv : reference list writer proof harness
// ============================================================================

module fv_reflist
  import sbg_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             watch_slot_i,
    input logic                             watch_list_i,
    input list_index_t                      watch_index_i,
    input logic        [NumSlots-1:0][63:0] va_base_i,
    input addr_t       [NumSlots-1:0]       disc_base_i,
    input logic        [NumSlots-1:0][15:0] disc_blocks_i,
    input logic        [NumSlots-1:0]       discover_i,
    input job_tag_t    [NumSlots-1:0]       tag_i,
    input disc_count_t [NumSlots-1:0]       count_i,
    input list_index_t [NumSlots*NumLists-1:0] start_i,
    input logic                             entry_valid_i,
    input logic                             entry_slot_i,
    input logic                             entry_list_i,
    input granule_t                         entry_holder_i,
    input logic        [NumSlots-1:0]       flush_i,
    input logic        [NumSlots-1:0]       abort_i,
    input logic                             wr_req_ready_i
);

  localparam int unsigned NumBuffers = NumSlots * NumLists;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  logic past_valid = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    if (!past_valid)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // --------------------------------------------------------------------------
  // Constant inputs
  // --------------------------------------------------------------------------

  // The contexts, the watched entry and the list start points are free but
  // fixed for the run. The counts are fixed as well, since the filter's do
  // not move after DONE and are read only then.
  logic                                watch_slot_q;
  logic                                watch_list_q;
  list_index_t                         watch_index_q;
  logic        [NumSlots-1:0][63:0]    va_base_q;
  addr_t       [NumSlots-1:0]          disc_base_q;
  logic        [NumSlots-1:0][15:0]    disc_blocks_q;
  logic        [NumSlots-1:0]          discover_q;
  job_tag_t    [NumSlots-1:0]          tag_q;
  disc_count_t [NumSlots-1:0]          count_q;
  list_index_t [NumBuffers-1:0]        start_q;

  // Fixed bases keep the adders' other operand constant. Slot 0's heap base
  // carries out of the low half for most holders and its area crosses a
  // 2^29 boundary, where the beat address carries into its high half. Slot
  // 1's heap sits at the top of the 64-bit space and its area ends at 2^48
  // for the longest list.
  logic [NumSlots-1:0][63:0] va_base;
  addr_t [NumSlots-1:0]      disc_base;

`ifdef FIXED_BASES
  assign va_base   = {64'hFFFF_FFFF_0000_0010, 64'h1234_5678_FFFF_FF00};
  assign disc_base = {48'hFFFF_FFFF_F840, 48'h0000_1FFF_FFC0};
`else
  assign va_base   = va_base_i;
  assign disc_base = disc_base_i;
`endif

  always_ff @(posedge clk_i) begin
    watch_slot_q  <= watch_slot_i;
    watch_list_q  <= watch_list_i;
    watch_index_q <= watch_index_i;
    va_base_q     <= va_base_i;
    disc_base_q   <= disc_base_i;
    disc_blocks_q <= disc_blocks_i;
    discover_q    <= discover_i;
    tag_q         <= tag_i;
    count_q       <= count_i;
    start_q       <= start_i;
  end

  always_comb begin
    if (past_valid) begin
      assume (watch_slot_i == watch_slot_q);
      assume (watch_list_i == watch_list_q);
      assume (watch_index_i == watch_index_q);
      assume (va_base_i == va_base_q);
      assume (disc_base_i == disc_base_q);
      assume (disc_blocks_i == disc_blocks_q);
      assume (discover_i == discover_q);
      assume (tag_i == tag_q);
      assume (count_i == count_q);
      assume (start_i == start_q);
    end
    for (int s = 0; s < NumSlots; s++) begin
      // the area is 64-byte aligned and ends at or below 2^48
      assume (disc_base[s][5:0] == '0);
      assume ({1'b0, disc_base[s]} + 49'd64 + ({33'd0, disc_blocks_i[s]} << 7)
              <= 49'h1_0000_0000_0000);
    end
    // the watched entry lies in its list
    assume ({1'b0, watch_index_i} < {1'b0, disc_blocks_i[watch_slot_i], 3'b000});
    for (int b = 0; b < NumBuffers; b++) begin
      // a list may start at any beat, which stands for the entries before it
      assume (start_i[b][1:0] == '0);
      assume (({1'b0, start_i[b]} < {1'b0, disc_blocks_i[b>>1], 3'b000}) || (start_i[b] == '0));
    end
`ifdef SMALL_LISTS
    // short lists keep the solver off the carries of the index compares,
    // while the bases stay free over all 48 and 64 bits
    for (int s = 0; s < NumSlots; s++) begin
      assume (disc_blocks_i[s] < 16'd16);
    end
`endif
  end

  job_ctx_t [NumSlots-1:0] ctx;

  always_comb begin
    ctx = '0;
    for (int s = 0; s < NumSlots; s++) begin
      ctx[s].heap_va_base = va_base[s];
      ctx[s].disc_base    = disc_base[s];
      ctx[s].disc_blocks  = disc_blocks_i[s];
      ctx[s].discover     = discover_i[s];
      ctx[s].tag          = tag_i[s];
    end
  end

  // --------------------------------------------------------------------------
  // Job control
  // --------------------------------------------------------------------------

  // Each slot flushes at most once and aborts at most once, never both,
  // and an abort stays up.
  logic [NumSlots-1:0] flushed_q;
  logic [NumSlots-1:0] aborted_q;
  logic [NumSlots-1:0] job_abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_q <= '0;
      aborted_q <= '0;
    end else begin
      flushed_q <= flushed_q | flush_i;
      aborted_q <= aborted_q | abort_i;
    end
  end

  assign job_abort = aborted_q | abort_i;

  always_comb begin
    if (past_valid && rst_ni) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (flush_i[s]) assume (!flushed_q[s] && !job_abort[s]);
        if (abort_i[s]) assume (!flushed_q[s]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Filter
  // --------------------------------------------------------------------------

  // Each list hands out consecutive indices below its size, and a slot
  // sends no entry from its flush on. A slot that does not discover sends
  // none.
  list_index_t [NumBuffers-1:0] next_q;
  list_entry_t                  entry;
  logic                         entry_ready;
  logic        [           1:0] entry_buffer;
  logic                         entry_fire;

  assign entry_buffer = {entry_slot_i, entry_list_i};

  always_comb begin
    entry        = '0;
    entry.slot   = entry_slot_i;
    entry.list   = ref_list_e'(entry_list_i);
    entry.index  = next_q[entry_buffer];
    entry.holder = entry_holder_i;
  end

  assign entry_fire = entry_valid_i && entry_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= start_i;
    end else if (entry_fire) begin
      next_q[entry_buffer] <= next_q[entry_buffer] + list_index_t'(1);
    end
  end

  always_comb begin
    if (past_valid && rst_ni && entry_valid_i) begin
      assume ({1'b0, next_q[entry_buffer]} < {1'b0, disc_blocks_i[entry_slot_i], 3'b000});
      assume (discover_i[entry_slot_i]);
      assume (!flushed_q[entry_slot_i] && !flush_i[entry_slot_i]);
    end
  end

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------

  logic        [NumSlots-1:0] flush_done;
  logic                       wr_req_valid;
  mem_wr_req_t                wr_req;

  sbg_reflist #(
      .Cfg     (SbgDefaultCfg),
      .wr_req_t(mem_wr_req_t)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctx_i         (ctx),
      .job_load_i    ('0),
      .job_abort_i   (job_abort),
      .flush_i       (flush_i),
      .flush_done_o  (flush_done),
      .entry_valid_i (entry_valid_i),
      .entry_i       (entry),
      .entry_ready_o (entry_ready),
      .count_i       (count_i),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_o      (wr_req),
      .wr_req_ready_i(wr_req_ready_i)
  );

  // --------------------------------------------------------------------------
  // Beats of the lists
  // --------------------------------------------------------------------------

  // Addresses are compared in 32-byte beats. The beat of list l of slot s
  // that holds index i is base / 32 + 2 + 2 * blocks * l + i / 4, which is the
  // area's layout written in beats. A list's entries are written in the beat
  // of its last taken entry, because the list takes no entry of the next
  // beat before its full beat has been handed over.
  typedef logic [AddrWidth-6:0] beat_t;
  typedef logic [ListIndexWidth-3:0] list_beat_t;
  typedef logic [ListIndexWidth-1:0] area_beats_t;

  function automatic beat_t beat_of(addr_t base, logic [15:0] blocks, logic list,
                                    list_beat_t beat);
    return beat_t'(base[AddrWidth-1:5])
           + beat_t'(area_beats_t'(2) + (list ? area_beats_t'({blocks, 1'b0}) : '0)
                     + area_beats_t'(beat));
  endfunction

  list_beat_t [NumBuffers-1:0] last_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < NumBuffers; b++) last_beat_q[b] <= start_i[b][ListIndexWidth-1:2];
    end else if (entry_fire && !job_abort[entry_slot_i]) begin
      last_beat_q[entry_buffer] <= entry.index[ListIndexWidth-1:2];
    end
  end

  logic       write_fire;
  logic       write_soft;
  logic       write_weak;
  logic       write_list;
  list_beat_t write_beat;
  beat_t      write_addr;

  assign write_fire = wr_req_valid && wr_req_ready_i;
  assign write_addr = wr_req.addr[AddrWidth-1:5];
  assign write_soft = write_addr == beat_of(disc_base[wr_req.slot], disc_blocks_i[wr_req.slot],
                                            1'b0, last_beat_q[{wr_req.slot, 1'b0}]);
  assign write_weak = write_addr == beat_of(disc_base[wr_req.slot], disc_blocks_i[wr_req.slot],
                                            1'b1, last_beat_q[{wr_req.slot, 1'b1}]);
  assign write_list = !write_soft;
  assign write_beat = last_beat_q[{wr_req.slot, write_list}];

  // --------------------------------------------------------------------------
  // Watched entry
  // --------------------------------------------------------------------------

  // A write carries the watched entry when it is a beat of the watched
  // slot and list, at the watched index's beat, with that entry's strobes.
  logic [63:0] watch_va_q;
  logic        watch_taken_q;
  logic [ 1:0] watch_writes_q;
  logic [ 1:0] watch_word;
  logic        watch_take;
  logic        write_covers;
  logic [63:0] write_word;

  assign watch_word = watch_index_i[1:0];
  assign watch_take = entry_fire && !job_abort[entry_slot_i] && (entry_slot_i == watch_slot_i)
                    && (entry_list_i == watch_list_i) && (entry.index == watch_index_i);

  assign write_covers = write_fire && !wr_req.line && (wr_req.slot == watch_slot_i)
                      && (write_list == watch_list_i)
                      && (write_beat == watch_index_i[ListIndexWidth-1:2])
                      && (wr_req.strb[8*watch_word+:8] != '0);
  assign write_word   = wr_req.data[64*watch_word+:64];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_taken_q  <= 1'b0;
      watch_writes_q <= '0;
      watch_va_q     <= '0;
    end else begin
      if (watch_take) begin
        watch_taken_q <= 1'b1;
        watch_va_q    <= va_base[watch_slot_i] + {24'd0, entry_holder_i, 4'd0};
      end
      if (write_covers && (watch_writes_q != '1)) begin
        watch_writes_q <= watch_writes_q + 2'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic [511:0] header_expected;

  always_comb begin
    header_expected = '0;
    header_expected[63:0]    = 64'(count_i[wr_req.slot].entries[ListSoft]);
    header_expected[127:64]  = 64'(count_i[wr_req.slot].entries[ListWeak]);
    header_expected[191:128] = 64'(count_i[wr_req.slot].overflows[ListSoft]);
    header_expected[255:192] = 64'(count_i[wr_req.slot].overflows[ListWeak]);
    header_expected[263:256] = tag_i[wr_req.slot];
  end

  always_comb begin
    if (past_valid && rst_ni) begin
`ifdef CHECK_ONCE
      // the watched entry is written only once it is taken, with its
      // holder's address and its full strobes, at most once
      if (write_covers) begin
        assert (watch_taken_q);
        assert (wr_req.strb[8*watch_word+:8] == '1);
        assert (write_word == watch_va_q);
        assert (watch_writes_q == '0);
      end
      // the entry is in memory before the slot reports its flush done
      if (flush_done[watch_slot_i] && watch_taken_q && !job_abort[watch_slot_i]) begin
        assert (watch_writes_q == 2'd1);
      end
`endif
`ifdef CHECK_AREA
      // Every beat write is the beat of one of its slot's lists, a beat that
      // lies in the list, and the header is written at the base. With the
      // area ending at or below 2^48, every write then lies in the area.
      if (wr_req_valid) begin
        assert (!job_abort[wr_req.slot]);
        assert (wr_req.rng == RngDisc);
        if (wr_req.line) begin
          assert (wr_req.addr == disc_base[wr_req.slot]);
        end else begin
          assert (write_soft || write_weak);
          assert (wr_req.addr[4:0] == '0);
          assert (wr_req.strb[63:32] == '0);
          assert ({1'b0, write_beat} < {1'b0, disc_blocks_i[wr_req.slot], 1'b0});
        end
      end
`endif
`ifdef CHECK_HEADER
      // the header is written once at the flush, with the counts and the
      // tag, and never for an aborted or non-discovering job
      if (wr_req_valid && wr_req.line) begin
        assert (flushed_q[wr_req.slot]);
        assert (!job_abort[wr_req.slot]);
        assert (discover_i[wr_req.slot]);
        assert (wr_req.strb == '1);
        assert (wr_req.data == header_expected);
      end
      for (int s = 0; s < NumSlots; s++) begin
        if (flush_done[s]) begin
          assert (flushed_q[s]);
          assert (!job_abort[s]);
        end
      end
`endif
    end
  end

  // --------------------------------------------------------------------------
  // Address pipeline
  // --------------------------------------------------------------------------

  // The end-to-end proofs take the datapath proof's result as an
  // assumption, which is sound because it holds from any state.
`ifdef CHECK_DATAPATH
  `define DATAPATH_RULE assert
`elsif ASSUME_DATAPATH
  `define DATAPATH_RULE assume
`endif

`ifdef DATAPATH_RULE
  // The stages never stall, so an entry taken in cycle t is in S2 in cycle
  // t + 3. A shadow of the taken entries follows them, and the holder
  // address and beat address in S2 are checked against the entry. The
  // stages depend only on the last three cycles' inputs, so the check holds
  // by induction from any state.
  logic        [2:0] shadow_valid_q;
  logic        [2:0] shadow_slot_q;
  logic        [2:0] shadow_list_q;
  list_index_t [2:0] shadow_index_q;
  granule_t    [2:0] shadow_holder_q;
  logic              shadow_take;

  assign shadow_take = entry_fire && !job_abort[entry_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
    end else begin
      shadow_valid_q[0] <= shadow_take;
      for (int k = 1; k < 3; k++) begin
        shadow_valid_q[k] <= shadow_valid_q[k-1] && !job_abort[shadow_slot_q[k-1]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    shadow_slot_q[0]   <= entry_slot_i;
    shadow_list_q[0]   <= entry_list_i;
    shadow_index_q[0]  <= entry.index;
    shadow_holder_q[0] <= entry_holder_i;
    for (int k = 1; k < 3; k++) begin
      shadow_slot_q[k]   <= shadow_slot_q[k-1];
      shadow_list_q[k]   <= shadow_list_q[k-1];
      shadow_index_q[k]  <= shadow_index_q[k-1];
      shadow_holder_q[k] <= shadow_holder_q[k-1];
    end
  end

  logic  [63:0] s2_expected_va;
  beat_t        s2_expected_beat;
  beat_t        s2_beat;

  assign s2_expected_va   = va_base[shadow_slot_q[2]] + {24'd0, shadow_holder_q[2], 4'd0};
  assign s2_expected_beat = beat_of(disc_base[shadow_slot_q[2]], disc_blocks_i[shadow_slot_q[2]],
                                    shadow_list_q[2], shadow_index_q[2][ListIndexWidth-1:2]);
  assign s2_beat = {u_dut.s2_addr_high_q + 19'(u_dut.s2_addr_low_q[24]),
                    u_dut.s2_addr_low_q[23:0]};

  always_comb begin
    if (past_valid && rst_ni) begin
      `DATAPATH_RULE (u_dut.s0_valid_q == shadow_valid_q[0]);
      `DATAPATH_RULE (u_dut.s1_valid_q == shadow_valid_q[1]);
      `DATAPATH_RULE (u_dut.s2_valid_q == shadow_valid_q[2]);
      if (shadow_valid_q[0]) begin
        `DATAPATH_RULE (u_dut.s0_slot_q == shadow_slot_q[0]);
      end
      if (shadow_valid_q[1]) begin
        `DATAPATH_RULE (u_dut.s1_slot_q == shadow_slot_q[1]);
      end
      if (shadow_valid_q[2]) begin
        `DATAPATH_RULE (u_dut.s2_slot_q == shadow_slot_q[2]);
        `DATAPATH_RULE (u_dut.s2_list_q == ref_list_e'(shadow_list_q[2]));
        `DATAPATH_RULE (u_dut.s2_pos_q == shadow_index_q[2][1:0]);
        `DATAPATH_RULE (u_dut.s2_holder_va_q == s2_expected_va);
        `DATAPATH_RULE (s2_beat == s2_expected_beat);
      end
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

`ifdef CHECK_COVER
  logic [NumSlots-1:0] header_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_written_q <= '0;
    end else if (write_fire && wr_req.line) begin
      header_written_q[wr_req.slot] <= 1'b1;
    end
  end

  always_comb begin
    if (past_valid && rst_ni) begin
      // the watched entry in a full beat and in a partial beat
      cover (write_covers && (wr_req.strb[31:0] == '1) && (watch_word == 2'd3));
      cover (write_covers && (wr_req.strb[31:0] != '1) && flushed_q[watch_slot_i]);
      // both slots' headers, one after a full beat of the other slot
      cover (header_written_q == 2'b11);
      // the watched slot done with its entry written, the other one aborted
      cover (flush_done[watch_slot_i] && (watch_writes_q == 2'd1)
             && aborted_q[!watch_slot_i]);
      // a full beat withdrawn by an abort
      cover (job_abort[watch_slot_i] && watch_taken_q && (watch_writes_q == '0)
             && u_dut.pending_q[{watch_slot_i, watch_list_i}]);
    end
  end
`endif

endmodule
