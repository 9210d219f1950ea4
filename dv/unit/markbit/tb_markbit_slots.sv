// ============================================================================
// tb_markbit_slots.sv : mark-bit unit testbench, two job slots
// ============================================================================

module tb_markbit_slots;
  import sbg_pkg::*;

  localparam sbg_cfg_t Cfg = SbgDefaultCfg;
  localparam longint unsigned Watchdog = 400_000;
  localparam int unsigned LineBits = 512;
  localparam int unsigned LineWidth = GranuleWidth - 9;
  localparam int unsigned Sets = Cfg.BitmapSets;
  localparam int unsigned Ways = Cfg.BitmapWays;
  localparam int unsigned DrainLimit = 20_000;

  typedef logic [LineWidth-1:0] line_t;
  typedef logic [LineBits-1:0] line_data_t;
  typedef logic [AddrWidth-7:0] line_addr_t;

  typedef struct packed {
    slot_t    slot;
    granule_t granule;
  } item_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                        clk;
  logic                        rst_n;
  job_ctx_t     [NumSlots-1:0] ctx;
  logic         [NumSlots-1:0] job_load;
  logic         [NumSlots-1:0] job_abort;
  logic         [NumSlots-1:0] flush;
  logic         [NumSlots-1:0] flush_done;
  logic                        split;
  logic                        ring_valid;
  item_t                       ring_item;
  logic                        ring_ready;
  logic                        local_valid;
  item_t                       local_item;
  logic                        local_ready;
  logic                        clear_ready;
  logic                        push_valid;
  stack_entry_t                push_entry;
  logic                        push_ready;
  logic                        rd_req_valid;
  mem_rd_req_t                 rd_req;
  logic                        rd_req_ready;
  logic                        rd_rsp_valid;
  mem_rd_rsp_t                 rd_rsp;
  logic                        rd_room;
  addr_t                       rd_fault_addr;
  logic                        wr_req_valid;
  mem_wr_req_t                 wr_req;
  logic                        wr_req_ready;
  logic         [NumSlots-1:0] wb_idle;
  logic         [NumSlots-1:0] mshr_idle;
  work_delta_t  [NumSlots-1:0] work_dec;
  logic         [NumSlots-1:0] obs_mark;

  initial clk = 1'b0;
  always #5 clk = !clk;

  sbg_markbit #(
      .Cfg     (Cfg),
      .rd_req_t(mem_rd_req_t),
      .rd_rsp_t(mem_rd_rsp_t),
      .wr_req_t(mem_wr_req_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctx_i          (ctx),
      .job_load_i     (job_load),
      .job_abort_i    (job_abort),
      .flush_i        (flush),
      .flush_done_o   (flush_done),
      .split_i        (split),
      .ring_valid_i   (ring_valid),
      .ring_slot_i    (ring_item.slot),
      .ring_granule_i (ring_item.granule),
      .ring_ready_o   (ring_ready),
      .local_valid_i  (local_valid),
      .local_slot_i   (local_item.slot),
      .local_granule_i(local_item.granule),
      .local_ready_o  (local_ready),
      .clear_valid_i  (1'b0),
      .clear_slot_i   (slot_t'(0)),
      .clear_granule_i('0),
      .clear_ready_o  (clear_ready),
      .push_valid_o   (push_valid),
      .push_entry_o   (push_entry),
      .push_ready_i   (push_ready),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_o       (rd_req),
      .rd_req_ready_i (rd_req_ready),
      .rd_rsp_valid_i (rd_rsp_valid),
      .rd_rsp_i       (rd_rsp),
      .rd_room_o      (rd_room),
      .rd_fault_addr_o(rd_fault_addr),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_o       (wr_req),
      .wr_req_ready_i (wr_req_ready),
      .wb_idle_o      (wb_idle),
      .mshr_idle_o    (mshr_idle),
      .work_dec_o     (work_dec),
      .obs_mark_o     (obs_mark)
  );

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  int unsigned     errors;
  longint unsigned cycle;
  int unsigned     wr_ready_pct;
  int unsigned     lat_max;
  bit              wr_hold;
  bit              fault_next[NumSlots];
  bit              closed     [NumSlots];
  longint unsigned accepted   [NumSlots];
  longint unsigned done_count [NumSlots];
  longint unsigned own_way_misses;
  longint unsigned cross_victims;
  longint unsigned flush_skips;
  longint unsigned clear_meets_victim;
  longint unsigned clear_meets_alloc;
  longint unsigned held_writes;
  longint unsigned faults_seen;

  // memory by line address, both slots' bitmaps in one space
  line_data_t      mem_img    [line_addr_t];
  bit              expect_bit [item_t];
  bit              reported   [item_t];
  item_t           ring_list  [$];
  item_t           local_list [$];

  function automatic line_t line_at(int unsigned set, int unsigned k);
    return line_t'((1 << 14) + set + Sets * (k % 4) + 512 * (k / 4));
  endfunction

  function automatic item_t item(slot_t slot, int unsigned set, int unsigned k,
                                 int unsigned bit_index);
    item_t it;
    it.slot    = slot;
    it.granule = {line_at(set, k), 9'(bit_index)};
    return it;
  endfunction

  function automatic line_addr_t addr_of(item_t it);
    return line_addr_t'((ctx[it.slot].bitmap_base >> 6) + addr_t'(it.granule[GranuleWidth-1:9]));
  endfunction

  function automatic bit mem_bit(item_t it);
    line_data_t d;
    d = mem_img.exists(addr_of(it)) ? mem_img[addr_of(it)] : '0;
    return d[it.granule[8:0]];
  endfunction

  function automatic bit expected(item_t it);
    if (!expect_bit.exists(it)) expect_bit[it] = mem_bit(it);
    return expect_bit[it];
  endfunction

  // ---- requests: accepted counts, reports and decrements per slot
  always @(posedge clk) begin
    if (rst_n) begin
      if (ring_valid && ring_ready) accepted[ring_item.slot]++;
      if (local_valid && local_ready) accepted[local_item.slot]++;
      for (int s = 0; s < NumSlots; s++) begin
        if (!job_abort[s]) done_count[s] += longint'(work_dec[s]);
      end
      if (push_valid && push_ready) begin
        item_t it;
        it.slot    = push_entry.slot;
        it.granule = push_entry.granule;
        if (!job_abort[it.slot]) begin
          done_count[it.slot]++;
          if (expected(it)) begin
            $error("slot %0d granule %h reported newly set but it was already set", it.slot,
                   it.granule);
            errors++;
          end
          expect_bit[it] = 1'b1;
          reported[it]   = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) push_ready <= ($urandom_range(0, 99) < 80);
  end

  // ---- drivers, one item per port and cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_valid  <= 1'b0;
      local_valid <= 1'b0;
      ring_item   <= '0;
      local_item  <= '0;
    end else begin
      if (!ring_valid || ring_ready) begin
        ring_valid <= 1'b0;
        if (ring_list.size() != 0) begin
          ring_valid <= 1'b1;
          ring_item  <= ring_list.pop_front();
        end
      end
      if (!local_valid || local_ready) begin
        local_valid <= 1'b0;
        if (local_list.size() != 0) begin
          local_valid <= 1'b1;
          local_item  <= local_list.pop_front();
        end
      end
    end
  end

  // ==========================================================================
  // Memory: reads answered after a delay, faults on request, writes held
  // ==========================================================================

  typedef struct {
    client_id_t      id;
    slot_t           slot;
    line_addr_t      line;
    bit              fault;
    longint unsigned due;
  } read_t;

  read_t       reads        [$];
  bit          rsp_second;
  read_t       rsp_read;
  bit          fault_check_q;
  bit          fault_beat_q;
  line_addr_t  fault_line_q;
  int unsigned open_reads   [NumSlots];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_ready  <= 1'b0;
      wr_req_ready  <= 1'b0;
      rd_rsp_valid  <= 1'b0;
      rd_rsp        <= '0;
      rsp_second    <= 1'b0;
      fault_check_q <= 1'b0;
      fault_beat_q  <= 1'b0;
      reads.delete();
    end else begin
      // The first faulted beat is on the port in the cycle after fault_beat_q
      // is set, and its address is on rd_fault_addr_o in the cycle after that.
      fault_beat_q  <= 1'b0;
      fault_check_q <= fault_beat_q;
      if (fault_check_q) begin
        faults_seen++;
        if (rd_fault_addr != {fault_line_q, 6'd0}) begin
          $error("fault address %h, expected %h", rd_fault_addr, {fault_line_q, 6'd0});
          errors++;
        end
      end

      // writes: whole lines, counted against their slot, landing on accept
      if (wr_req_valid) begin
        if (wb_idle[wr_req.slot]) begin
          $error("write-back of slot %0d offered while its count is idle", wr_req.slot);
          errors++;
        end
        if (wr_req_ready) begin
          line_addr_t la;
          la = line_addr_t'(wr_req.addr >> 6);
          if (closed[wr_req.slot]) begin
            $error("write of slot %0d after its abort drained", wr_req.slot);
            errors++;
          end
          if (wr_req.rng != RngBitmap || !wr_req.line || wr_req.strb != '1) begin
            $error("bad bitmap write %p", wr_req);
            errors++;
          end
          if ((wr_req.addr >> 32) != addr_t'(wr_req.slot) + 1) begin
            $error("write of slot %0d outside its bitmap at %h", wr_req.slot, wr_req.addr);
            errors++;
          end
          mem_img[la] = wr_req.data;
        end
      end
      if (wr_req_valid && !wr_req_ready && wr_hold) held_writes++;
      wr_req_ready <= !wr_hold && ($urandom_range(0, 99) < wr_ready_pct);

      if (rd_req_valid && rd_req_ready) begin
        read_t r;
        r.id    = rd_req.id;
        r.slot  = rd_req.slot;
        r.line  = line_addr_t'(rd_req.addr >> 6);
        r.fault = fault_next[rd_req.slot];
        r.due   = cycle + longint'($urandom_range(2, lat_max));
        fault_next[rd_req.slot] = 1'b0;
        if ((rd_req.addr >> 32) != addr_t'(rd_req.slot) + 1) begin
          $error("read of slot %0d outside its bitmap at %h", rd_req.slot, rd_req.addr);
          errors++;
        end
        open_reads[rd_req.slot]++;
        reads.push_back(r);
      end
      rd_req_ready <= ($urandom_range(0, 99) < 70);

      // A line is started on room, or at any time when it is faulted or its
      // slot is aborting, and its two beats follow back to back.
      if (rsp_second) begin
        line_data_t d;
        d = mem_img.exists(rsp_read.line) ? mem_img[rsp_read.line] : '0;
        rd_rsp_valid  <= 1'b1;
        rd_rsp.data   <= d[511:256];
        rd_rsp.beat   <= 1'b1;
        rd_rsp.last   <= 1'b1;
        rsp_second    <= 1'b0;
        open_reads[rsp_read.slot]--;
      end else begin
        int pick;
        pick = -1;
        rd_rsp_valid <= 1'b0;
        foreach (reads[i]) begin
          if (pick < 0 && reads[i].due <= cycle &&
              (rd_room || reads[i].fault || job_abort[reads[i].slot]) &&
              !write_pending(reads[i].line)) begin
            pick = i;
          end
        end
        if (pick >= 0) begin
          line_data_t d;
          rsp_read = reads[pick];
          d = mem_img.exists(rsp_read.line) ? mem_img[rsp_read.line] : '0;
          rd_rsp_valid  <= 1'b1;
          rd_rsp.id     <= rsp_read.id;
          rd_rsp.slot   <= rsp_read.slot;
          rd_rsp.data   <= d[255:0];
          rd_rsp.beat   <= 1'b0;
          rd_rsp.last   <= 1'b0;
          rd_rsp.err    <= rsp_read.fault;
          rd_rsp.poison <= 1'b0;
          rsp_second    <= 1'b1;
          if (rsp_read.fault) begin
            fault_beat_q <= 1'b1;
            fault_line_q <= rsp_read.line;
          end
          reads.delete(pick);
        end
      end
    end
  end

  // a read of a line waits while the unit offers a write of it
  function automatic bit write_pending(line_addr_t line);
    return wr_req_valid && (line_addr_t'(wr_req.addr >> 6) == line);
  endfunction

  // ---- way rule: while split, a slot allocates in its own two ways
  logic [3:0] split_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_age <= '0;
    end else begin
      split_age <= split ? ((split_age == 4'hf) ? split_age : split_age + 1'b1) : '0;
      // requests admitted before the split rose may still take any way
      if (u_dut.ev_alloc && split && split_age > 4'd4) begin
        if ((int'(u_dut.victim_way) / 2) != int'(u_dut.s2_slot)) begin
          $error("slot %0d allocated way %0d while split", u_dut.s2_slot, u_dut.victim_way);
          errors++;
        end else begin
          own_way_misses++;
        end
      end
      if (u_dut.ev_victim && (u_dut.victim_slot != u_dut.s2_slot)) cross_victims++;
      // the rule of a clear against the other slot's victim choice
      if (u_dut.s2_valid_q && (u_dut.s2_op_q.kind == 3'd4) && !u_dut.s2_resv_q && !u_dut.flush_ok) begin
        flush_skips++;
      end
      if (u_dut.ev_victim && u_dut.kill[u_dut.victim_slot]) clear_meets_victim++;
      if (u_dut.ev_alloc && (u_dut.kill != '0) && u_dut.s2_valid[u_dut.victim_way]) begin
        clear_meets_alloc++;
      end
    end
  end

  // ---- joins to a faulted MSHR, and nothing of the faulted slot after them
  bit              watch_faulted;
  longint unsigned late_joins;
  longint unsigned late_joins_before;
  longint unsigned faulted_before;

  always @(posedge clk) begin
    if (rst_n && watch_faulted) begin
      if (u_dut.join_wait && (u_dut.u_miss.state_q[u_dut.s2_mshr_q] == 3'd6)) late_joins++;
      if (push_valid && (push_entry.slot == slot_t'(0))) begin
        $error("slot 0 pushed granule %h after its fill faulted", push_entry.granule);
        errors++;
      end
      if (obs_mark[0]) begin
        $error("slot 0 set a mark after its fill faulted");
        errors++;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cycle > Watchdog) $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  // ==========================================================================
  // Job steps
  // ==========================================================================

  task automatic load(slot_t slot);
    item_t      stale_items[$];
    line_addr_t stale_lines[$];
    foreach (expect_bit[it]) if (it.slot == slot) stale_items.push_back(it);
    foreach (stale_items[i]) begin
      expect_bit.delete(stale_items[i]);
      if (reported.exists(stale_items[i])) reported.delete(stale_items[i]);
    end
    // the host clears the slot's bitmap
    foreach (mem_img[la]) if ((la >> 26) == line_addr_t'(slot) + 1) stale_lines.push_back(la);
    foreach (stale_lines[i]) mem_img.delete(stale_lines[i]);
    @(negedge clk);
    closed[slot]     = 1'b0;
    accepted[slot]   = 0;
    done_count[slot] = 0;
    job_load[slot]   = 1'b1;
    @(negedge clk);
    job_load[slot] = 1'b0;
  endtask

  task automatic drain(slot_t slot);
    int unsigned waited;
    waited = 0;
    while ((ring_list.size() != 0 || local_list.size() != 0 || ring_valid || local_valid ||
            accepted[slot] != done_count[slot]) && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    if (accepted[slot] != done_count[slot]) begin
      $error("slot %0d: %0d accepted, %0d answered", slot, accepted[slot], done_count[slot]);
      errors++;
    end
  endtask

  task automatic start_flush(slot_t slot);
    @(negedge clk);
    flush[slot] = 1'b1;
    @(negedge clk);
    flush[slot] = 1'b0;
  endtask

  task automatic check_flush(slot_t slot);
    int unsigned waited;
    int unsigned bad;
    waited = 0;
    while (!flush_done[slot] && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    if (!flush_done[slot]) begin
      $error("flush of slot %0d did not finish", slot);
      errors++;
    end
    bad = 0;
    foreach (expect_bit[it]) begin
      if (it.slot == slot && mem_bit(it) != expect_bit[it]) begin
        if (bad < 8) begin
          $error("slot %0d granule %h in memory %0b, expected %0b", slot, it.granule, mem_bit(it),
                 expect_bit[it]);
        end
        bad++;
      end
    end
    errors += bad;
    $display("slot %0d flushed at cycle %0d: %0d requests, %0d granules checked", slot, cycle,
             accepted[slot], expect_bit.size());
  endtask

  // Abort, then drain as the job unit does: every read of the slot answered
  // and the unit's write-back count idle. Nothing of the slot is written after.
  task automatic abort(slot_t slot);
    @(negedge clk);
    abort_now(slot);
  endtask

  task automatic abort_now(slot_t slot);
    job_abort[slot] = 1'b1;
    ring_list       = ring_list.find(it) with (it.slot != slot);
    local_list      = local_list.find(it) with (it.slot != slot);
    repeat (4) @(negedge clk);
    while (open_reads[slot] != 0 || !wb_idle[slot]) @(negedge clk);
    closed[slot] = 1'b1;
    repeat (200) @(negedge clk);
    // the job unit loads the slot's next job only once its MSHRs retired
    while (!mshr_idle[slot]) @(negedge clk);
    job_abort[slot] = 1'b0;
  endtask

  // k lines of a set for a slot, one mark each
  task automatic fill_set(slot_t slot, int unsigned set, int unsigned first, int unsigned count,
                          int unsigned bit_index);
    for (int k = 0; k < count; k++) ring_list.push_back(item(slot, set, first + k, bit_index));
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  // S1: slot 0's DONE flush walks set 3 while slot 1's misses allocate its ways
  task automatic case_flush_meets_allocation(int unsigned offset);
    load(0);
    load(1);
    fill_set(0, 3, 0, 4, 11);
    drain(0);
    for (int k = 0; k < 16; k++) local_list.push_back(item(1, 3, 100 + k, 12));
    lat_max = 20 + 8 * (offset % 4);
    repeat (offset / 4) @(negedge clk);
    start_flush(0);
    for (int k = 0; k < 16; k++) local_list.push_back(item(1, 3, 100 + k, 13));
    check_flush(0);
    drain(1);
    start_flush(1);
    check_flush(1);
    lat_max = 40;
  endtask

  // S1: slot 0 aborts while slot 1's misses take the ways of its dirty lines
  task automatic case_abort_meets_allocation();
    load(0);
    load(1);
    fill_set(0, 5, 0, 4, 21);
    drain(0);
    fill_set(0, 5, 0, 4, 22);
    for (int k = 0; k < 12; k++) local_list.push_back(item(1, 5, 200 + k, 23));
    // abort in the cycle that a miss of slot 1 takes a way of slot 0
    for (int i = 0; i < 400; i++) begin
      if (u_dut.s2_valid_q && u_dut.s2_request && !u_dut.s2_hit_q && !u_dut.s2_mhit_q &&
          (u_dut.s2_slot == slot_t'(1)) && !u_dut.wb_busy && u_dut.s2_valid[u_dut.victim_way] &&
          (u_dut.s2_slot_vec[u_dut.victim_way] == slot_t'(0))) begin
        break;
      end
      @(negedge clk);
    end
    abort_now(0);
    drain(1);
    // slot 0 again, clean, on the same set
    load(0);
    fill_set(0, 5, 0, 6, 24);
    drain(0);
    start_flush(0);
    check_flush(0);
    start_flush(1);
    check_flush(1);
  endtask

  // The split starts and ends while lines of both slots sit in all ways.
  task automatic case_split_change();
    load(0);
    load(1);
    for (int k = 0; k < 4; k++) begin
      ring_list.push_back(item(slot_t'(k % 2), 7, 10 + k, 31));
    end
    drain(0);
    drain(1);
    @(negedge clk);
    split = 1'b1;
    // hits on lines in the other slot's ways, then new lines of each slot
    for (int k = 0; k < 4; k++) ring_list.push_back(item(slot_t'(k % 2), 7, 10 + k, 32));
    for (int k = 0; k < 12; k++) begin
      ring_list.push_back(item(slot_t'(0), 7, 40 + k, 33));
      local_list.push_back(item(slot_t'(1), 7, 60 + k, 34));
    end
    repeat (60) @(negedge clk);
    split = 1'b0;
    for (int k = 0; k < 12; k++) begin
      ring_list.push_back(item(slot_t'(1), 7, 40 + k, 35));
      local_list.push_back(item(slot_t'(0), 7, 60 + k, 36));
    end
    drain(0);
    drain(1);
    split = 1'b1;
    for (int k = 0; k < 8; k++) ring_list.push_back(item(slot_t'(k % 2), 7, 10 + k, 37));
    drain(0);
    drain(1);
    split = 1'b0;
    start_flush(0);
    start_flush(1);
    check_flush(0);
    check_flush(1);
  endtask

  // S2: slot 1's misses evict slot 0's dirty lines while writes are held, then
  // slot 0 aborts and retries on a cleared bitmap; and again before its DONE
  task automatic case_cross_evictions();
    load(0);
    load(1);
    fill_set(0, 9, 0, 4, 41);
    drain(0);
    wr_hold = 1'b1;
    split   = 1'b1;
    for (int k = 0; k < 4; k++) local_list.push_back(item(1, 9, 300 + k, 42));
    repeat (120) @(negedge clk);
    if (wb_idle[0]) begin
      $error("slot 0's held write-back is not counted");
      errors++;
    end
    abort(0);
    wr_hold = 1'b0;
    split   = 1'b0;
    drain(1);
    load(0);
    fill_set(0, 9, 0, 4, 43);
    drain(0);
    // before DONE: slot 1 evicts slot 0's lines behind held writes
    wr_hold = 1'b1;
    for (int k = 0; k < 4; k++) local_list.push_back(item(1, 9, 310 + k, 44));
    repeat (120) @(negedge clk);
    start_flush(0);
    for (int i = 0; i < 100; i++) begin
      @(negedge clk);
      if (flush_done[0] && !wb_idle[0]) begin
        $error("slot 0's flush finished with its write-back held");
        errors++;
      end
    end
    wr_hold = 1'b0;
    check_flush(0);
    drain(1);
    start_flush(1);
    check_flush(1);
  endtask

  // A faulted fill of slot 0 reports its address, and slot 1 runs on.
  task automatic case_faulted_fill();
    load(0);
    load(1);
    for (int k = 0; k < 8; k++) local_list.push_back(item(1, 11, 400 + k, 51));
    fault_next[0] = 1'b1;
    ring_list.push_back(item(0, 11, 500, 52));
    ring_list.push_back(item(0, 11, 500, 53));
    while (faults_seen == 0) @(negedge clk);
    abort(0);
    drain(1);
    start_flush(1);
    check_flush(1);
  endtask

  // A request of slot 0 joins the MSHR of a faulted fill before the slot's
  // abort arrives. The abort discards it: no push and no mark of the slot.
  task automatic case_join_faulted_fill();
    load(0);
    load(1);
    for (int k = 0; k < 8; k++) local_list.push_back(item(1, 13, 600 + k, 61));
    fault_next[0] = 1'b1;
    ring_list.push_back(item(0, 13, 700, 62));
    while (faults_seen == faulted_before) @(negedge clk);
    late_joins_before = late_joins;
    watch_faulted = 1'b1;
    ring_list.push_back(item(0, 13, 700, 63));
    ring_list.push_back(item(0, 13, 700, 64));
    repeat (30) @(negedge clk);
    abort(0);
    watch_faulted = 1'b0;
    if (late_joins == late_joins_before) begin
      $error("no request joined the faulted MSHR");
      errors++;
    end
    drain(1);
    start_flush(1);
    check_flush(1);
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    errors         = 0;
    own_way_misses = 0;
    cross_victims  = 0;
    flush_skips    = 0;
    clear_meets_victim = 0;
    clear_meets_alloc  = 0;
    held_writes    = 0;
    faults_seen    = 0;
    watch_faulted  = 1'b0;
    late_joins     = 0;
    wr_ready_pct   = 70;
    lat_max        = 40;
    wr_hold        = 1'b0;
    split          = 1'b0;
    job_load       = '0;
    job_abort      = '0;
    flush          = '0;
    ctx            = '0;
    ctx[0].bitmap_base = 48'h0001_0000_0000;
    ctx[1].bitmap_base = 48'h0002_0000_0000;
    for (int s = 0; s < NumSlots; s++) begin
      fault_next[s] = 1'b0;
      closed[s]     = 1'b0;
      open_reads[s] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // several offsets of the flush against the misses, until one walk finds
    // its way taken by the other slot
    for (int offset = 0; offset < 24; offset++) begin
      case_flush_meets_allocation(offset);
      if (offset >= 5 && flush_skips != 0) break;
    end
    case_abort_meets_allocation();
    case_split_change();
    case_cross_evictions();
    case_faulted_fill();
    faulted_before = faults_seen;
    case_join_faulted_fill();

    $display("%0d allocations in own ways while split, %0d victims of the other slot", own_way_misses,
             cross_victims);
    $display("%0d cycles of held write-backs, %0d faults, %0d joins to a faulted MSHR", held_writes,
             faults_seen, late_joins);
    $display("%0d flushes found their way taken, %0d victim choices and %0d allocations met a clear",
             flush_skips, clear_meets_victim, clear_meets_alloc);
    if (own_way_misses == 0 || cross_victims == 0 || held_writes == 0 || faults_seen == 0 ||
        clear_meets_victim == 0 || flush_skips == 0 || late_joins == 0) begin
      $error("a case did not reach its condition");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
