// ============================================================================
// sbg_livebytes.sv : live-byte write-combining accumulator
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_livebytes
  import sbg_pkg::*;
#(
    parameter sbg_cfg_t Cfg      = SbgDefaultCfg,
    parameter type      rd_req_t = mem_rd_req_t,
    parameter type      rd_rsp_t = mem_rd_rsp_t,
    parameter type      wr_req_t = mem_wr_req_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // only the live-byte table base is used
    input  job_ctx_t    [NumSlots-1:0] ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NumSlots-1:0] job_load_i,
    input  logic        [NumSlots-1:0] job_abort_i,
    input  logic        [NumSlots-1:0] flush_i,
    output logic        [NumSlots-1:0] flush_done_o,
    input  logic                       split_i,
    input  logic                       alloc_valid_i,
    input  slot_t                      alloc_slot_i,
    input  region_t                    alloc_region_i,
    output logic                       alloc_ready_o,
    input  logic                       add_valid_i,
    input  slot_t                      add_slot_i,
    input  region_t                    add_region_i,
    /* verilator lint_off UNUSEDSIGNAL */  // sizes are whole granules
    input  logic        [        35:0] add_bytes_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       add_ok_i,
    output logic                       add_ready_o,
    output logic                       rd_req_valid_o,
    output rd_req_t                    rd_req_o,
    input  logic                       rd_req_ready_i,
    input  logic                       rd_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // one word of the beat is used
    input  rd_rsp_t                    rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       rd_room_o,
    output addr_t                      rd_fault_addr_o,
    output logic                       wr_req_valid_o,
    output wr_req_t                    wr_req_o,
    input  logic                       wr_req_ready_i,
    output logic        [NumSlots-1:0] wb_idle_o,
    output logic                       stat_valid_o,
    output slot_t                      stat_slot_o,
    output logic        [        35:0] stat_bytes_o,
    output work_delta_t [NumSlots-1:0] work_dec_o
);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Entries = Cfg.LiveEntries;
  localparam int unsigned Share = Cfg.LiveSplitShare;
  localparam int unsigned IdWidth = $clog2(Entries);
  localparam int unsigned OwnedWidth = $clog2(Entries + 1);
  localparam int unsigned CountWidth = 32;
  localparam int unsigned HalfWidth = CountWidth / 2;
  localparam int unsigned BytesWidth = 36;
  localparam int unsigned GranuleLsb = 4;
  localparam int unsigned PinWidth = 5;
  localparam int unsigned BacklogWidth = PinWidth + IdWidth + 1;
  localparam int unsigned BeatWords = DataWidth / CountWidth;
  localparam int unsigned WordSelWidth = $clog2(BeatWords);
  localparam int unsigned BeatLsb = $clog2(DataWidth / 8);
  localparam int unsigned SumWidth = 22;
  localparam int unsigned LowWidth = SumWidth - BeatLsb;

  typedef logic [IdWidth-1:0] id_t;
  typedef logic [OwnedWidth-1:0] owned_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [PinWidth-1:0] pin_t;
  typedef logic [BacklogWidth-1:0] backlog_t;
  typedef logic [WordSelWidth-1:0] word_sel_t;
  typedef logic [AddrWidth-1:SumWidth] high_t;
  typedef logic [LowWidth-1:0] low_t;

  localparam pin_t PinMax = '1;
  localparam work_delta_t DecMax = '1;

  // a load or abort clears the state of its slot only
  logic [NumSlots-1:0] clear;
  assign clear = job_load_i | job_abort_i;

  // ==========================================================================
  // Input registers
  // ==========================================================================

  // Each input is held in one register whose ready is the register being
  // empty. Inputs of a slot that loads or aborts are taken and discarded.
  // An allocation is admitted only into an empty register with no
  // allocation arriving, and only while its slot has a victim it may take
  // (section on admission below), so a held allocation never waits on an add.
  // An object size is a whole number of granules, so only the granule count
  // is held.
  typedef struct packed {
    slot_t                          slot;
    region_t                        region;
    logic [BytesWidth-1:GranuleLsb] granules;
    logic                           ok;
  } add_in_t;

  logic    [  NumSlots-1:0] admit_q;
  logic                     admit_split_q;
  logic                     alloc_push;
  logic                     alloc_valid;
  slot_t                    alloc_slot;
  region_t                  alloc_region;
  logic                     alloc_split;
  logic                     alloc_take;
  logic                     add_blocked;
  logic                     add_push;
  logic                     add_valid;
  add_in_t                  add_in;
  logic                     add_take;
  logic    [BytesWidth-1:0] add_bytes;

  assign add_bytes = {add_in.granules, GranuleLsb'(0)};

  assign alloc_ready_o = clear[alloc_slot_i] || (!alloc_valid && admit_q[alloc_slot_i]);
  assign alloc_push    = alloc_valid_i && !alloc_valid && admit_q[alloc_slot_i]
                         && !clear[alloc_slot_i];
  assign add_ready_o = clear[add_slot_i] || !add_valid;
  assign add_push = add_valid_i && !add_valid && !clear[add_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid <= 1'b0;
      add_valid   <= 1'b0;
    end else begin
      if (alloc_push) begin
        alloc_valid <= 1'b1;
      end else if (alloc_take || clear[alloc_slot]) begin
        alloc_valid <= 1'b0;
      end
      if (add_push) begin
        add_valid <= 1'b1;
      end else if (add_take || clear[add_in.slot]) begin
        add_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_push) begin
      alloc_slot   <= alloc_slot_i;
      alloc_region <= alloc_region_i;
      alloc_split  <= admit_split_q;
    end
    if (add_push) begin
      add_in <= '{
          slot: add_slot_i,
          region: add_region_i,
          granules: add_bytes_i[BytesWidth-1:GranuleLsb],
          ok: add_ok_i
      };
    end
  end

  // An add waits while an allocation of its slot and region is held, because
  // that allocation may be its own.
  assign add_blocked = add_valid && alloc_valid && (alloc_slot == add_in.slot)
                       && (alloc_region == add_in.region);

  // ==========================================================================
  // Entries
  // ==========================================================================

  logic    [ Entries-1:0]              valid_q;
  slot_t   [ Entries-1:0]              slot_q;
  region_t                             region_q        [Entries];
  count_t                              count_q         [Entries];
  pin_t                                pins_q          [Entries];
  pin_t                                held_q          [Entries];
  logic    [ Entries-1:0]              fresh_q;
  logic    [ Entries-1:0]              need_read_q;
  logic    [ Entries-1:0]              reading_q;
  logic    [ Entries-1:0]              dirty_q;
  logic    [ Entries-1:0]              write_pending_q;
  owned_t  [NumSlots-1:0]              owned_q;

  logic    [ Entries-1:0]              busy;
  logic    [ Entries-1:0]              idle_entry;
  logic    [ Entries-1:0]              entry_clear;
  logic    [NumSlots-1:0][Entries-1:0] own;

  for (genvar i = 0; i < Entries; i++) begin : g_state
    assign busy[i] = (pins_q[i] != '0) || need_read_q[i] || reading_q[i] || write_pending_q[i];
    assign idle_entry[i] = valid_q[i] && !busy[i];
    assign entry_clear[i] = clear[slot_q[i]];
    for (genvar s = 0; s < NumSlots; s++) begin : g_own
      assign own[s][i] = valid_q[i] && (slot_q[i] == slot_t'(s));
    end
  end

  // --------------------------------------------------------------------------
  // Victim classes
  // --------------------------------------------------------------------------

  // While split, a slot at its share replaces one of its own idle entries,
  // and a slot below it takes a free entry or an idle entry of a slot above
  // its share. Otherwise any free or idle entry will do.
  logic [ Entries-1:0]              shared_class;
  logic [NumSlots-1:0][Entries-1:0] split_class;

  always_comb begin
    shared_class = ~valid_q | idle_entry;
    for (int s = 0; s < NumSlots; s++) begin
      if (owned_q[s] >= owned_t'(Share)) begin
        split_class[s] = idle_entry & own[s];
      end else if (owned_q[NumSlots-1-s] > owned_t'(Share)) begin
        split_class[s] = ~valid_q | (idle_entry & own[NumSlots-1-s]);
      end else begin
        split_class[s] = ~valid_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Allocation admission
  // --------------------------------------------------------------------------

  // Only the allocation register takes entries, so a class that holds a
  // victim with no allocation held keeps it until the next allocation fires.
  // The split level is taken with the admission, so the victim is chosen by
  // the rule the admission was checked under. This takes one allocation
  // every third cycle at most, well above one per object.
  logic [NumSlots-1:0] admit_next;

  for (genvar s = 0; s < NumSlots; s++) begin : g_admit
    assign admit_next[s] = !alloc_valid && !alloc_push
                           && ((split_i ? split_class[s] : shared_class) != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_q       <= '0;
      admit_split_q <= 1'b0;
    end else begin
      admit_q       <= admit_next;
      admit_split_q <= split_i;
    end
  end

  // ==========================================================================
  // Allocation
  // ==========================================================================

  slot_t                 lookup_slot;
  region_t               lookup_region;
  logic    [Entries-1:0] lookup_match;
  id_t                   lookup_id;
  logic                  alloc_hit;
  id_t                   hit_id;
  logic                  hit_room;
  logic    [Entries-1:0] alloc_class;
  logic    [Entries-1:0] free_onehot;
  logic    [Entries-1:0] rr_grant;
  logic    [Entries-1:0] victim_onehot;
  id_t                   victim_id;
  logic                  victim_found;
  logic                  victim_dirty;
  logic                  alloc_fire;
  logic                  alloc_hit_fire;
  logic                  alloc_miss_fire;
  logic                  wb_in_valid;
  logic                  wb_in_ready;

  // One region compare serves adds and allocations, taken in turn while both
  // wait.
  logic                  lookup_add;
  logic                  add_turn_q;

  assign lookup_add    = add_valid && !add_blocked && (!alloc_valid || add_turn_q);
  assign lookup_slot   = lookup_add ? add_in.slot : alloc_slot;
  assign lookup_region = lookup_add ? add_in.region : alloc_region;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_turn_q <= 1'b1;
    end else if (add_valid && !add_blocked && alloc_valid) begin
      add_turn_q <= !lookup_add;
    end
  end

  always_comb begin
    lookup_match = '0;
    lookup_id    = '0;
    for (int i = 0; i < Entries; i++) begin
      lookup_match[i] = own[lookup_slot][i] && (region_q[i] == lookup_region);
      if (lookup_match[i]) begin
        lookup_id = id_t'(i);
      end
    end
  end

  assign hit_id      = lookup_id;
  assign alloc_hit   = (lookup_match != '0);
  assign hit_room    = (pins_q[hit_id] + held_q[hit_id]) != PinMax;
  assign alloc_class = alloc_split ? split_class[alloc_slot] : shared_class;

  always_comb begin
    free_onehot = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (alloc_class[i] && !valid_q[i]) begin
        free_onehot    = '0;
        free_onehot[i] = 1'b1;
      end
    end
  end

  sbg_rr_arb #(
      .N(Entries)
  ) u_victim_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (alloc_class & valid_q),
      .ack_i (alloc_miss_fire && (free_onehot == '0)),
      .gnt_o (rr_grant)
  );

  assign victim_onehot = (free_onehot != '0) ? free_onehot : rr_grant;
  assign victim_found  = (victim_onehot != '0);

  always_comb begin
    victim_id = '0;
    for (int i = 0; i < Entries; i++) begin
      if (victim_onehot[i]) begin
        victim_id = id_t'(i);
      end
    end
  end

  assign victim_dirty = valid_q[victim_id] && dirty_q[victim_id];
  assign alloc_take = alloc_valid && !clear[alloc_slot] && !lookup_add &&
                      (alloc_hit ? hit_room : (victim_found && (!victim_dirty || wb_in_ready)));
  assign alloc_fire = alloc_take;
  assign alloc_hit_fire = alloc_fire && alloc_hit;
  assign alloc_miss_fire = alloc_fire && !alloc_hit;

  // ==========================================================================
  // Flush
  // ==========================================================================

  // A slot's entries leave only once neither input register holds an item of
  // that slot, since a held allocation of a flushing slot would otherwise
  // hold its add, and the flush, forever. A flush pick gives way to an
  // allocation miss and to an add, which use the victim choice and the count
  // port.
  logic [NumSlots-1:0] flushing_q;
  logic [NumSlots-1:0] flush_done_q;
  logic [NumSlots-1:0] flush_go;
  logic [ Entries-1:0] flushable;
  id_t                 flush_id;
  logic                flush_found;
  logic                flush_dirty;
  logic                flush_take;

  for (genvar s = 0; s < NumSlots; s++) begin : g_flush_go
    assign flush_go[s] = flushing_q[s] && !clear[s]
                         && !(alloc_valid && (alloc_slot == slot_t'(s)))
                         && !(add_valid && (add_in.slot == slot_t'(s)));
  end

  always_comb begin
    flushable   = '0;
    flush_id    = '0;
    flush_found = 1'b0;
    for (int i = Entries - 1; i >= 0; i--) begin
      flushable[i] = idle_entry[i] && flush_go[slot_q[i]];
      if (flushable[i]) begin
        flush_id    = id_t'(i);
        flush_found = 1'b1;
      end
    end
  end

  assign flush_dirty = dirty_q[flush_id];
  assign flush_take  = flush_found && !alloc_miss_fire && !lookup_add
                       && (!flush_dirty || wb_in_ready);

  // write-back source: an evicted victim or a flushed entry, dropped when its
  // own slot is clearing
  id_t   wb_id;
  slot_t wb_slot;

  assign wb_id = alloc_miss_fire ? victim_id : flush_id;
  assign wb_slot = slot_q[wb_id];
  assign wb_in_valid = ((alloc_miss_fire && victim_dirty) || (flush_take && flush_dirty))
                       && !clear[wb_slot];

  // ==========================================================================
  // Update pipeline
  // ==========================================================================

  // Stage 0 registers the entry match and its count, stage 1 adds into
  // sum_q, and stage 2 writes sum_q into the entry. A read return takes stage
  // 0 ahead of an add and merges the memory word with the adds collected while
  // the read was outstanding. An update of the entry in stage 1 is chained to
  // the sum in stage 1, and one in stage 2 is bypassed from sum_q in stage 0.
  // A write-back reads its count through the same port in a cycle that has
  // neither a response nor an add.
  logic                       add_fire;
  logic                       rsp_fire;
  logic                       rsp_bad;
  logic                       fault_beat;
  logic      [   Entries-1:0] add_match;
  id_t                        add_id;
  id_t                        rsp_id;
  count_t                     rsp_word;
  word_sel_t                  rsp_word_sel;
  count_t    [ BeatWords-1:0] beat_words;
  id_t                        s0_id;
  count_t                     s0_count;

  logic                       s1_valid_q;
  logic                       s1_live;
  logic                       s1_read_q;
  logic                       s1_ok_q;
  slot_t                      s1_slot_q;
  id_t                        s1_id_q;
  logic      [BytesWidth-1:0] s1_value_q;
  count_t                     s1_base_q;
  logic                       s1_chain_q;
  logic                       s1_large_q;
  count_t                     s1_base;
  logic      [   HalfWidth:0] s1_low;
  logic      [   HalfWidth:0] s1_high_carry0;
  logic      [   HalfWidth:0] s1_high_carry1;
  count_t                     s1_sum;
  logic                       s1_writes;
  logic      [  CountWidth:0] s1_wide;
  count_t                     sum_q;
  logic                       s0_bypass;

  assign add_match = lookup_match;
  assign add_id = lookup_id;

  // Every beat is taken at once. A beat of a clearing slot is dropped, and a
  // faulted beat frees its read with its word taken as zero, since its job
  // is about to abort.
  assign rd_room_o = 1'b1;
  assign rsp_fire = rd_rsp_valid_i && !clear[rd_rsp_i.slot];
  assign rsp_bad = rd_rsp_i.err || rd_rsp_i.poison;
  assign fault_beat = rd_rsp_valid_i && rsp_bad;
  assign rsp_id = id_t'(rd_rsp_i.id);
  assign beat_words = rd_rsp_i.data;
  assign rsp_word_sel = word_sel_t'(region_q[rsp_id]);

  // Written as an AND-OR of decoded selects. As an indexed read, synthesis
  // built a chain of 13 cells per bit behind the late response data.
  always_comb begin
    rsp_word = '0;
    for (int w = 0; w < BeatWords; w++) begin
      rsp_word = rsp_word | (beat_words[w] & {CountWidth{rsp_word_sel == word_sel_t'(w)}});
    end
  end
  assign s0_id = rsp_fire ? rsp_id : (lookup_add ? add_id : wb_id);

  // a read response takes stage 0 ahead of an add
  assign add_take = lookup_add && alloc_hit && !rd_rsp_valid_i && !clear[add_in.slot];
  assign add_fire = add_take;

  // The add is split into carry-select halves. Left whole, synthesis built
  // it as a ripple chain once the chain select sat in front of it.
  assign s1_live = s1_valid_q && !clear[s1_slot_q];
  assign s1_writes = s1_live && (s1_read_q || s1_ok_q);
  assign s1_base = s1_chain_q ? sum_q : s1_base_q;
  assign s1_low = {1'b0, s1_base[HalfWidth-1:0]} + {1'b0, s1_value_q[HalfWidth-1:0]};
  assign s1_high_carry0 = {1'b0, s1_base[CountWidth-1:HalfWidth]}
                        + {1'b0, s1_value_q[CountWidth-1:HalfWidth]};
  assign s1_high_carry1 = {1'b0, s1_base[CountWidth-1:HalfWidth]}
                        + {1'b0, s1_value_q[CountWidth-1:HalfWidth]} + (HalfWidth + 1)'(1);
  assign s1_wide = {s1_low[HalfWidth] ? s1_high_carry1 : s1_high_carry0, s1_low[HalfWidth-1:0]};
  assign s1_sum = (s1_wide[CountWidth] || s1_large_q) ? '1 : s1_wide[CountWidth-1:0];

  // Stage 2 is held one-hot in write_pending_q, so the busy flags that steer
  // eviction and flush start at a flop.
  assign s0_bypass = write_pending_q[s0_id];
  assign s0_count = s0_bypass ? sum_q : (fresh_q[s0_id] ? '0 : count_q[s0_id]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q      <= 1'b0;
      write_pending_q <= '0;
    end else begin
      s1_valid_q <= rsp_fire || add_fire;
      for (int i = 0; i < Entries; i++) begin
        write_pending_q[i] <= s1_writes && (s1_id_q == id_t'(i)) && !entry_clear[i];
      end
    end
  end

  // A fresh entry reads as zero, so allocation never writes the count.
  always_ff @(posedge clk_i) begin
    s1_read_q  <= rsp_fire;
    s1_ok_q    <= add_in.ok;
    s1_slot_q  <= rsp_fire ? rd_rsp_i.slot : add_in.slot;
    s1_id_q    <= s0_id;
    s1_value_q <= (rsp_fire && !rsp_bad) ? BytesWidth'(rsp_word) : (rsp_fire ? '0 : add_bytes);
    s1_large_q <= !rsp_fire && (add_bytes[BytesWidth-1:CountWidth] != '0);
    s1_chain_q <= s1_writes && (s1_id_q == s0_id);
    s1_base_q  <= s0_count;
    sum_q      <= s1_sum;
  end

  // ==========================================================================
  // Memory requests
  // ==========================================================================

  // Reads and write-backs share one two-stage address pipeline. Stage A
  // takes the region, its slot and that slot's table base bits, and stage B
  // adds the low part of the table address. The high part comes from the
  // slot's base or its registered increment, chosen by the carry on the way
  // out. A write-back enters only an empty stage A with no read waiting and
  // no write in either stage, so one count register serves it. A read enters
  // only when no write-back is in the pipeline, because the memory unit
  // orders a read only behind writes it already holds. Stage A loads only
  // when it is empty, so the memory ready stops at stage B. A stage of a
  // clearing slot is dropped.
  logic      [               Entries-1:0] read_onehot;
  id_t                                    read_id;
  logic                                   read_pick;
  id_t                                    source_id;
  slot_t                                  source_slot;
  region_t                                source_region;
  logic                                   a_valid_q;
  logic                                   a_write_q;
  slot_t                                  a_slot_q;
  id_t                                    a_id_q;
  word_sel_t                              a_word_q;
  logic      [RegionWidth-1:WordSelWidth] a_region_q;
  low_t                                   source_base;
  low_t                                   a_base_q;
  count_t                                 wb_count_q;
  high_t     [              NumSlots-1:0] high_next_q;
  logic      [                LowWidth:0] b_low;
  logic                                   b_valid_q;
  logic                                   b_write_q;
  slot_t                                  b_slot_q;
  id_t                                    b_id_q;
  word_sel_t                              b_word_q;
  low_t                                   b_low_q;
  logic                                   b_carry_q;
  addr_t                                  b_addr;
  logic                                   b_ready;
  logic                                   b_free;
  logic                                   a_free;
  logic                                   a_load;
  logic                                   a_keep;
  logic                                   b_keep;
  logic                                   writes_pending;

  always_comb begin
    read_onehot = '0;
    read_id     = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (need_read_q[i]) begin
        read_onehot    = '0;
        read_onehot[i] = 1'b1;
        read_id        = id_t'(i);
      end
    end
  end

  assign a_keep         = a_valid_q && !clear[a_slot_q];
  assign b_keep         = b_valid_q && !clear[b_slot_q];
  assign writes_pending = (a_valid_q && a_write_q) || (b_valid_q && b_write_q);
  assign wb_in_ready    = !a_valid_q && (read_onehot == '0) && !writes_pending && !rd_rsp_valid_i;
  assign b_ready        = b_write_q ? wr_req_ready_i : rd_req_ready_i;
  assign b_free         = !b_keep || b_ready;
  assign a_free         = !a_valid_q;
  assign read_pick      = a_free && (read_onehot != '0) && !writes_pending && !entry_clear[read_id];
  assign a_load         = wb_in_valid || read_pick;
  assign source_id      = (read_onehot != '0) ? read_id : wb_id;
  assign source_slot    = slot_q[source_id];
  assign source_region  = region_q[source_id];
  assign source_base    = ctx_i[source_slot].live_base[SumWidth-1:BeatLsb];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      if (a_free) begin
        a_valid_q <= a_load;
      end else if (b_free || !a_keep) begin
        a_valid_q <= 1'b0;
      end
      if (b_free) begin
        b_valid_q <= a_keep;
      end
    end
  end

  assign b_low = {1'b0, a_base_q} + (LowWidth + 1)'(a_region_q);

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSlots; s++) begin
      high_next_q[s] <= ctx_i[s].live_base[AddrWidth-1:SumWidth] + high_t'(1);
    end
    if (a_load && a_free) begin
      a_write_q  <= wb_in_valid;
      a_slot_q   <= source_slot;
      a_id_q     <= read_id;
      a_word_q   <= word_sel_t'(source_region);
      a_region_q <= source_region[RegionWidth-1:WordSelWidth];
      a_base_q   <= source_base;
    end
    if (wb_in_valid && a_free) begin
      wb_count_q <= s0_count;
    end
    if (b_free && a_valid_q) begin
      b_write_q <= a_write_q;
      b_slot_q  <= a_slot_q;
      b_id_q    <= a_id_q;
      b_word_q  <= a_word_q;
      b_low_q   <= b_low[LowWidth-1:0];
      b_carry_q <= b_low[LowWidth];
    end
  end

  assign b_addr = {
    b_carry_q ? high_next_q[b_slot_q] : ctx_i[b_slot_q].live_base[AddrWidth-1:SumWidth],
    b_low_q,
    BeatLsb'(0)
  };

  always_comb begin
    rd_req_o      = '0;
    rd_req_o.slot = b_slot_q;
    rd_req_o.rng  = RngLive;
    rd_req_o.addr = b_addr;
    rd_req_o.line = 1'b0;
    rd_req_o.id   = client_id_t'(b_id_q);
  end

  always_comb begin
    wr_req_o                     = '0;
    wr_req_o.slot                = b_slot_q;
    wr_req_o.rng                 = RngLive;
    wr_req_o.addr                = b_addr;
    wr_req_o.line                = 1'b0;
    wr_req_o.data[DataWidth-1:0] = {BeatWords{wb_count_q}};
    for (int w = 0; w < BeatWords; w++) begin
      if (word_sel_t'(w) == b_word_q) begin
        wr_req_o.strb[w*(CountWidth/8)+:(CountWidth/8)] = '1;
      end
    end
  end

  assign rd_req_valid_o = b_valid_q && !b_write_q && !job_abort_i[b_slot_q];
  assign wr_req_valid_o = b_valid_q && b_write_q && !job_abort_i[b_slot_q];

  // --------------------------------------------------------------------------
  // Write-backs per slot
  // --------------------------------------------------------------------------

  // A write-back counts from its victim choice until the memory unit takes
  // it. At most one is in the pipeline.
  logic [NumSlots-1:0] wb_busy;
  logic [NumSlots-1:0] wb_idle_q;

  for (genvar s = 0; s < NumSlots; s++) begin : g_wb_busy
    assign wb_busy[s] = (wb_in_valid && (wb_slot == slot_t'(s)))
                      || (a_keep && a_write_q && (a_slot_q == slot_t'(s)))
                      || (b_keep && b_write_q && (b_slot_q == slot_t'(s)) && !wr_req_ready_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_idle_q <= '1;
    end else begin
      wb_idle_q <= ~wb_busy;
    end
  end

  assign wb_idle_o = wb_idle_q;

  // --------------------------------------------------------------------------
  // Fault address
  // --------------------------------------------------------------------------

  // The read's address is rebuilt from its entry in the cycle of the faulted
  // beat, low part first, and the high part is chosen on the way out.
  low_t fault_low_q;
  logic fault_carry_q;
  slot_t fault_slot_q;
  logic [LowWidth:0] fault_low;

  assign fault_low = {1'b0, ctx_i[rd_rsp_i.slot].live_base[SumWidth-1:BeatLsb]}
                   + (LowWidth + 1)'(region_q[rsp_id][RegionWidth-1:WordSelWidth]);

  always_ff @(posedge clk_i) begin
    if (fault_beat) begin
      fault_low_q   <= fault_low[LowWidth-1:0];
      fault_carry_q <= fault_low[LowWidth];
      fault_slot_q  <= rd_rsp_i.slot;
    end
  end

  assign rd_fault_addr_o = {
    fault_carry_q ? high_next_q[fault_slot_q] : ctx_i[fault_slot_q].live_base[AddrWidth-1:SumWidth],
    fault_low_q,
    BeatLsb'(0)
  };

  // ==========================================================================
  // Entry update
  // ==========================================================================

  logic     retire_now;
  backlog_t released;

  // An add with ok = 0 (invalid header) carries its object's work item too,
  // so it retires under the same rule as a counted add.
  assign retire_now = s1_live && !s1_read_q && !need_read_q[s1_id_q] && !reading_q[s1_id_q];
  assign released   = (s1_live && s1_read_q) ? backlog_t'(held_q[s1_id_q]) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      fresh_q     <= '0;
      need_read_q <= '0;
      reading_q   <= '0;
      dirty_q     <= '0;
      for (int i = 0; i < Entries; i++) begin
        pins_q[i] <= '0;
        held_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (write_pending_q[i]) begin
          fresh_q[i] <= 1'b0;
        end
      end

      // pin and unpin
      if (alloc_hit_fire) begin
        pins_q[hit_id] <= pins_q[hit_id] + pin_t'(1) -
                          pin_t'(s1_live && !s1_read_q && (s1_id_q == hit_id));
      end
      if (s1_live && !s1_read_q && !(alloc_hit_fire && (s1_id_q == hit_id))) begin
        pins_q[s1_id_q] <= pins_q[s1_id_q] - pin_t'(1);
      end

      // adds held behind a read, and the read's return
      if (s1_live && s1_read_q) begin
        reading_q[s1_id_q] <= 1'b0;
        held_q[s1_id_q]    <= '0;
      end
      if (s1_live && !s1_read_q) begin
        if (s1_ok_q) begin
          dirty_q[s1_id_q] <= 1'b1;
        end
        if (!retire_now) begin
          held_q[s1_id_q] <= held_q[s1_id_q] + pin_t'(1);
        end
      end

      // read issue
      if (read_pick) begin
        need_read_q[read_id] <= 1'b0;
        reading_q[read_id]   <= 1'b1;
      end

      if (flush_take) begin
        valid_q[flush_id] <= 1'b0;
        dirty_q[flush_id] <= 1'b0;
      end

      // A clearing slot's entries are freed ahead of the new region that may
      // reuse one. Only the flags read while an entry is free are cleared,
      // since an allocation sets all the others.
      for (int i = 0; i < Entries; i++) begin
        if (entry_clear[i]) begin
          valid_q[i]     <= 1'b0;
          need_read_q[i] <= 1'b0;
        end
      end

      // new region
      if (alloc_miss_fire) begin
        valid_q[victim_id]     <= 1'b1;
        fresh_q[victim_id]     <= 1'b1;
        pins_q[victim_id]      <= pin_t'(1);
        held_q[victim_id]      <= '0;
        need_read_q[victim_id] <= 1'b1;
        reading_q[victim_id]   <= 1'b0;
        dirty_q[victim_id]     <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Entries; i++) begin
      if (write_pending_q[i]) begin
        count_q[i] <= sum_q;
      end
    end
    if (alloc_miss_fire) begin
      region_q[victim_id] <= alloc_region;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (alloc_miss_fire) begin
      slot_q[victim_id] <= alloc_slot;
    end
  end

  // --------------------------------------------------------------------------
  // Entries per slot
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (clear[s]) begin
          owned_q[s] <= owned_t'(alloc_miss_fire && (alloc_slot == slot_t'(s)));
        end else begin
          owned_q[s] <= owned_q[s]
                      + owned_t'(alloc_miss_fire && (alloc_slot == slot_t'(s)))
                      - owned_t'(alloc_miss_fire && own[s][victim_id])
                      - owned_t'(flush_take && own[s][flush_id]);
        end
      end
    end
  end

  // ==========================================================================
  // Flush state
  // ==========================================================================

  logic [NumSlots-1:0] flush_idle;

  for (genvar s = 0; s < NumSlots; s++) begin : g_flush_idle
    assign flush_idle[s] = (own[s] == '0) && !wb_busy[s]
                        && !(s1_valid_q && (s1_slot_q == slot_t'(s)))
                        && !(alloc_valid && (alloc_slot == slot_t'(s)))
                        && !(add_valid && (add_in.slot == slot_t'(s)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushing_q   <= '0;
      flush_done_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (job_load_i[s]) begin
          flushing_q[s]   <= 1'b0;
          flush_done_q[s] <= 1'b0;
        end else if (job_abort_i[s]) begin
          flushing_q[s] <= 1'b0;
        end else begin
          if (flush_i[s]) begin
            flushing_q[s] <= 1'b1;
          end
          if (flushing_q[s] && flush_idle[s]) begin
            flush_done_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  assign flush_done_o = flush_done_q;

  // ==========================================================================
  // Statistics and work
  // ==========================================================================

  backlog_t    [NumSlots-1:0] backlog_q;
  work_delta_t [NumSlots-1:0] dec_q;
  backlog_t    [NumSlots-1:0] backlog_sum;
  work_delta_t [NumSlots-1:0] dec_next;

  for (genvar s = 0; s < NumSlots; s++) begin : g_work
    assign backlog_sum[s] = backlog_q[s] + ((s1_slot_q == slot_t'(s))
                                            ? released + backlog_t'(retire_now) : '0);
    assign dec_next[s]    = (backlog_sum[s] >= backlog_t'(DecMax)) ? DecMax
                                                                    : work_delta_t'(backlog_sum[s]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        backlog_q[s] <= '0;
        dec_q[s]     <= '0;
      end else if (clear[s]) begin
        backlog_q[s] <= '0;
        dec_q[s]     <= '0;
      end else begin
        backlog_q[s] <= backlog_sum[s] - backlog_t'(dec_next[s]);
        dec_q[s]     <= dec_next[s];
      end
    end
  end

  assign work_dec_o   = dec_q;
  assign stat_valid_o = s1_live && !s1_read_q && s1_ok_q;
  assign stat_slot_o  = s1_slot_q;
  assign stat_bytes_o = s1_value_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_add_whole_granules :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   add_valid_i && !clear[add_slot_i] |-> (add_bytes_i[GranuleLsb-1:0] == '0));

  a_add_hits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   add_fire |-> ((add_match != '0) && (pins_q[add_id] != '0)));

  a_add_finds_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lookup_add && !clear[add_in.slot] |-> alloc_hit);

  a_match_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lookup_match));

  a_victim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_miss_fire |-> (!valid_q[victim_id] || !busy[victim_id]));

  a_victim_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_valid && !clear[alloc_slot] && !alloc_hit |-> victim_found);

  a_victim_in_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_miss_fire |-> alloc_class[victim_id]);

  a_split_own_share :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_miss_fire && alloc_split && (owned_q[alloc_slot] >= owned_t'(Share))
                   |-> own[alloc_slot][victim_id]);

  a_split_take_above :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_miss_fire && alloc_split && valid_q[victim_id]
                   && (slot_q[victim_id] != alloc_slot)
                   |-> (owned_q[slot_q[victim_id]] > owned_t'(Share)));

  a_victim_not_in_pipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_miss_fire |-> !(s1_live && (s1_id_q == victim_id)));

  a_victim_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_miss_fire |-> !write_pending_q[victim_id]);

  a_flush_own_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   flush_take |-> flushing_q[slot_q[flush_id]] && !write_pending_q[flush_id]);

  a_owned_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owned_q[0] == owned_t'($countones(
      own[0]
  )));

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_fire |-> (own[rd_rsp_i.slot][rsp_id] && reading_q[rsp_id]));

  a_no_read_behind_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_pick |-> !writes_pending);

  a_wb_port_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_in_valid |-> !rsp_fire && !lookup_add);

  a_one_write_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_in_valid |-> !writes_pending);

  a_wb_idle_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_in_valid |=> !wb_idle_o[$past(
      wb_slot
  )]);

  a_wb_idle_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_q && b_write_q && !job_abort_i[b_slot_q] |-> !wb_idle_o[b_slot_q]);

  a_backlog_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (backlog_q[0] != '1) && (backlog_q[NumSlots-1] != '1));

  a_flush_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   flush_take |-> !alloc_miss_fire && !lookup_add);

  a_rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (job_abort_i != '0))
                   (rd_req_valid_o && !rd_req_ready_i) |=> (rd_req_valid_o && $stable(
      rd_req_o
  )));

  a_wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (job_abort_i != '0))
                   (wr_req_valid_o && !wr_req_ready_i) |=> (wr_req_valid_o && $stable(
      wr_req_o
  )));

  a_flush_done_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (flush_done_o[0] && !job_load_i[0]) |=> flush_done_o[0]);

  a_flush_done_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_done_o[0] && !$past(
      job_load_i[0]
  ) |-> wb_idle_o[0]);
`endif

endmodule
