// ============================================================================
// tb_filter.sv : reference filter unit testbench
// ============================================================================

module tb_filter;
  import sbg_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam time ClockPeriod = 2ns;
  localparam int unsigned Watchdog = 400_000;
  localparam int unsigned RefsPerJob = 3_000;
  localparam logic [63:0] OneTiB = 64'h100_0000_0000;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                         clk = 1'b0;
  logic                         rst_n;
  inst_t                        instance_id;
  job_ctx_t      [NumSlots-1:0] ctx;
  logic          [NumSlots-1:0] job_load;
  logic          [NumSlots-1:0] job_abort;
  logic                         ingest_valid;
  slot_t                        ingest_slot;
  ref_t                         ingest_ref;
  logic                         ingest_ready;
  logic                         scan_valid;
  slot_t                        scan_slot;
  ref_t                         scan_ref;
  referent_tag_t                scan_tag;
  logic                         scan_ready;
  logic                         local_valid;
  slot_t                        local_slot;
  granule_t                     local_granule;
  logic                         local_ready;
  logic                         remote_valid;
  slot_t                        remote_slot;
  inst_t                        remote_dst;
  granule_t                     remote_granule;
  logic                         remote_ready;
  logic                         bad_valid;
  slot_t                        bad_slot;
  ref_t                         bad_ref;
  logic                         list_valid;
  list_entry_t                  list_entry;
  logic                         list_ready;
  disc_count_t   [NumSlots-1:0] list_count;
  work_delta_t   [NumSlots-1:0] work_inc;
  work_delta_t   [NumSlots-1:0] work_dec;

  always #(ClockPeriod / 2) clk = !clk;

  sbg_filter u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .instance_id_i   (instance_id),
      .ctx_i           (ctx),
      .job_load_i      (job_load),
      .job_abort_i     (job_abort),
      .ingest_valid_i  (ingest_valid),
      .ingest_slot_i   (ingest_slot),
      .ingest_ref_i    (ingest_ref),
      .ingest_ready_o  (ingest_ready),
      .scan_valid_i    (scan_valid),
      .scan_slot_i     (scan_slot),
      .scan_ref_i      (scan_ref),
      .scan_tag_i      (scan_tag),
      .scan_ready_o    (scan_ready),
      .local_valid_o   (local_valid),
      .local_slot_o    (local_slot),
      .local_granule_o (local_granule),
      .local_ready_i   (local_ready),
      .remote_valid_o  (remote_valid),
      .remote_slot_o   (remote_slot),
      .remote_dst_o    (remote_dst),
      .remote_granule_o(remote_granule),
      .remote_ready_i  (remote_ready),
      .bad_valid_o     (bad_valid),
      .bad_slot_o      (bad_slot),
      .bad_ref_o       (bad_ref),
      .list_valid_o    (list_valid),
      .list_entry_o    (list_entry),
      .list_ready_i    (list_ready),
      .list_count_o    (list_count),
      .work_inc_o      (work_inc),
      .work_dec_o      (work_dec)
  );

  // ==========================================================================
  // Model
  // ==========================================================================

  typedef enum int {
    KindNull,
    KindBad,
    KindTams,
    KindLocal,
    KindRemote,
    KindList
  } kind_e;

  // a tagged referent keeps its list and holder
  typedef struct {
    kind_e     kind;
    granule_t  granule;
    inst_t     owner;
    ref_t      raw;
    logic      tag_valid;
    ref_list_e list;
    granule_t  holder;
  } expect_t;

  function automatic expect_t decode(slot_t slot, ref_t value, referent_tag_t tag);
    expect_t         result;
    logic     [64:0] diff;
    logic     [63:0] offset;
    logic            bad;
    job_ctx_t        ctx;
    ctx = tb_filter.ctx[slot];
    result.raw = ctx.compressed ? {32'd0, value[31:0]} : value;
    if (ctx.compressed) begin
      offset = {29'd0, value[31:0], 3'd0};
      bad    = 1'b0;
    end else begin
      diff   = {1'b0, value} - {1'b0, ctx.heap_va_base};
      offset = diff[63:0];
      bad    = diff[64] || (offset >= OneTiB);
    end
    bad            = bad || (offset >= 64'(ctx.heap_limit)) || (offset[3:0] != 4'd0);
    result.granule = offset[39:4];
    result.owner   = offset[21:20];
    if (result.raw == '0) result.kind = KindNull;
    else if (bad) result.kind = KindBad;
    else if (offset >= 64'(ctx.tams)) result.kind = KindTams;
    else if (result.owner == instance_id) result.kind = KindLocal;
    else result.kind = KindRemote;
    result.tag_valid = tag.valid && ctx.discover;
    result.list = tag.list;
    result.holder = tag.holder;
    return result;
  endfunction

  function automatic string list_name(int list);
    return (list == int'(ListWeak)) ? "weak" : "soft";
  endfunction

  // room of a slot's list, from its size in blocks of eight entries
  function automatic longint list_room(int slot);
    return longint'(ctx[slot].disc_blocks) * 8;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int unsigned ingest_rate;
  int unsigned scan_rate;
  int unsigned local_rate;
  int unsigned remote_rate;
  int unsigned list_rate;
  int unsigned tag_rate;
  logic        ingest_fired;
  logic        scan_fired;
  logic        both_slots;

  function automatic logic [63:0] pick_offset(job_ctx_t ctx);
    logic [63:0] limit;
    logic [63:0] tams;
    logic [63:0] aligned;
    limit   = 64'(ctx.heap_limit);
    tams    = 64'(ctx.tams);
    aligned = {$urandom, $urandom} % (tams == 0 ? limit : tams);
    aligned[3:0] = 4'd0;
    case ($urandom % 24)
      0: return 64'd0;
      1: return 64'd16;
      2: return tams - 16;
      3: return tams;
      4: return tams + 16;
      5: return limit - 16;
      6: return limit;
      7: return limit + 16;
      8: return OneTiB;
      9: return OneTiB - 16;
      10: return -64'd16;
      11: return -OneTiB;
      12: return OneTiB + aligned;
      13: return aligned | 64'($urandom_range(1, 15));
      14: return {$urandom, $urandom};
      15: return aligned | 64'd8;
      default: return aligned;
    endcase
  endfunction

  function automatic referent_tag_t make_tag();
    referent_tag_t tag;
    tag.valid  = ($urandom % 100) < tag_rate;
    tag.list   = ref_list_e'($urandom % 2);
    tag.holder = granule_t'({$urandom, $urandom});
    return tag;
  endfunction

  // directed scanner items, sent in order ahead of random ones
  typedef struct {
    slot_t         slot;
    ref_t          value;
    referent_tag_t tag;
  } item_t;

  item_t script[$];

  function automatic ref_t make_ref(slot_t slot);
    logic [63:0] offset;
    job_ctx_t    ctx;
    ctx    = tb_filter.ctx[slot];
    offset = pick_offset(ctx);
    if (($urandom % 40) == 0) return '0;
    if (ctx.compressed) begin
      case ($urandom % 8)
        0: return {32'd0, $urandom};
        1: return {32'd0, offset[34:3]} | 64'($urandom % 2);
        default: return {32'd0, offset[34:3]};
      endcase
    end
    return ctx.heap_va_base + offset;
  endfunction

  always @(posedge clk) begin
    ingest_fired <= ingest_valid && ingest_ready;
    scan_fired   <= scan_valid && scan_ready;
  end

  // drivers hold valid and payload until the transfer
  always @(negedge clk) begin
    slot_t slot;
    if (!rst_n) begin
      ingest_valid <= 1'b0;
      scan_valid   <= 1'b0;
    end else begin
      if (!ingest_valid || ingest_fired) begin
        slot = both_slots ? slot_t'($urandom % 2) : '0;
        ingest_valid <= ($urandom % 100) < ingest_rate;
        ingest_slot  <= slot;
        ingest_ref   <= make_ref(slot);
      end
      if (!scan_valid || scan_fired) begin
        if (script.size() != 0) begin
          scan_valid <= 1'b1;
          scan_slot  <= script[0].slot;
          scan_ref   <= script[0].value;
          scan_tag   <= script[0].tag;
          void'(script.pop_front());
        end else begin
          slot = both_slots ? slot_t'($urandom % 2) : '0;
          scan_valid <= ($urandom % 100) < scan_rate;
          scan_slot  <= slot;
          scan_ref   <= make_ref(slot);
          scan_tag   <= make_tag();
        end
      end
    end
    local_ready  <= ($urandom % 100) < local_rate;
    remote_ready <= ($urandom % 100) < remote_rate;
    list_ready   <= ($urandom % 100) < list_rate;
  end

  // ==========================================================================
  // Checker
  // ==========================================================================

  typedef enum int {
    TagNull,
    TagBad,
    TagTams,
    TagListed,
    TagOverflow
  } outcome_e;

  expect_t     pending       [NumSlots] [       $];
  int unsigned seen          [       6];
  int unsigned seen_slot     [NumSlots];
  // outcomes of tagged referents, per slot and list
  int unsigned tag_seen      [NumSlots] [NumLists] [5];
  // list counts as the rules give them, known from a load until an abort
  longint      model_entries [NumSlots] [NumLists];
  longint      model_overflow[NumSlots] [NumLists];
  logic        counts_known  [NumSlots];
  longint      work_count    [NumSlots];
  int unsigned errors;
  int unsigned accepted;
  int unsigned cycles;

  // Dropped references leave from the last stage and may pass references that
  // wait in the output queue, so each group of a slot is checked in its own
  // order.
  function automatic logic dropped_kind(kind_e kind);
    return kind inside {KindNull, KindBad, KindTams};
  endfunction

  task automatic retire_check(int slot, kind_e kind, granule_t granule, inst_t owner, ref_t raw,
                              list_entry_t entry);
    expect_t head;
    int      index;
    logic    candidate;
    logic    listed;
    longint  list_index;
    index = -1;
    for (int i = 0; i < pending[slot].size(); i++) begin
      if (dropped_kind(pending[slot][i].kind) == dropped_kind(kind)) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      $error("slot %0d: retire of kind %s with no such reference in flight", slot, kind.name());
      errors++;
      return;
    end
    head = pending[slot][index];
    pending[slot].delete(index);

    // Kept references leave the queue in the order the filter decides on
    // them, so each tagged candidate is decided here against its list's room.
    candidate  = head.tag_valid && (head.kind inside {KindLocal, KindRemote});
    listed     = 1'b0;
    list_index = -1;
    if (candidate && counts_known[slot]) begin
      if (model_entries[slot][head.list] < list_room(slot)) begin
        listed     = 1'b1;
        list_index = model_entries[slot][head.list];
        model_entries[slot][head.list]++;
      end else if (model_overflow[slot][head.list] < 64'hFFFF_FFFF) begin
        model_overflow[slot][head.list]++;
      end
    end
    if (head.tag_valid) begin
      case (head.kind)
        KindNull: tag_seen[slot][head.list][TagNull]++;
        KindBad:  tag_seen[slot][head.list][TagBad]++;
        KindTams: tag_seen[slot][head.list][TagTams]++;
        default:  tag_seen[slot][head.list][(kind==KindList)?TagListed : TagOverflow]++;
      endcase
    end
    if (kind == KindList) begin
      seen[KindList]++;
      seen_slot[slot]++;
      if (!candidate) begin
        $error("slot %0d: list entry %p for a referent that is no tagged candidate (%s)", slot,
               entry, head.kind.name());
        errors++;
      end else if (counts_known[slot] && !listed) begin
        $error("slot %0d: list entry %p while the %s list is full", slot, entry, head.list.name());
        errors++;
      end else if ((entry.list != head.list) || (entry.holder != head.holder) ||
                   (counts_known[slot] && (longint'(entry.index) != list_index))) begin
        $error("slot %0d: list entry %p, expected list %s index %0d holder %h", slot, entry,
               head.list.name(), list_index, head.holder);
        errors++;
      end
      return;
    end
    if (listed) begin
      $error("slot %0d: tagged referent %h left as a reference while its %s list has room", slot,
             head.raw, head.list.name());
      errors++;
    end
    if ((kind == KindNull) ? !(head.kind inside {KindNull, KindTams}) : (head.kind != kind)) begin
      $error("slot %0d: reference %h: kind %s, expected %s", slot, head.raw, kind.name(),
             head.kind.name());
      errors++;
    end else if ((kind == KindBad) && (raw != head.raw)) begin
      $error("slot %0d: bad reference %h, expected %h", slot, raw, head.raw);
      errors++;
    end else if ((kind inside {KindLocal, KindRemote}) && (granule != head.granule)) begin
      $error("slot %0d: reference %h: granule %h, expected %h", slot, head.raw, granule,
             head.granule);
      errors++;
    end else if ((kind == KindRemote) && (owner != head.owner)) begin
      $error("slot %0d: reference %h: owner %0d, expected %0d", slot, head.raw, owner, head.owner);
      errors++;
    end
    seen[head.kind]++;
    seen_slot[slot]++;
  endtask

  always @(posedge clk) begin
    int   drops;
    logic local_fire;
    logic remote_fire;
    logic list_fire;
    cycles++;
    local_fire  = local_valid && local_ready;
    remote_fire = remote_valid && remote_ready;
    list_fire   = list_valid && list_ready;
    for (int s = 0; s < NumSlots; s++) begin
      if (!rst_n) begin
        continue;
      end
      if (job_abort[s]) begin
        counts_known[s] = 1'b0;
      end
      if (job_abort[s] || job_load[s]) begin
        // a killed slot shows no output and no work event
        if ((local_fire && (local_slot == slot_t'(s))) ||
            (remote_fire && (remote_slot == slot_t'(s))) ||
            (list_fire && (list_entry.slot == slot_t'(s))) ||
            (bad_valid && (bad_slot == slot_t'(s))) || (work_inc[s] != '0) ||
            (work_dec[s] != '0)) begin
          $error("slot %0d: output or work event while its job is aborted or loaded", s);
          errors++;
        end
        continue;
      end
      drops = int'(work_dec[s]) - int'(remote_fire && (remote_slot == slot_t'(s))) -
              int'(list_fire && (list_entry.slot == slot_t'(s)));
      if (local_fire && (local_slot == slot_t'(s))) begin
        retire_check(s, KindLocal, local_granule, '0, '0, '0);
      end
      if (remote_fire && (remote_slot == slot_t'(s))) begin
        retire_check(s, KindRemote, remote_granule, remote_dst, '0, '0);
      end
      if (list_fire && (list_entry.slot == slot_t'(s))) begin
        retire_check(s, KindList, '0, '0, '0, list_entry);
      end
      if (bad_valid && (bad_slot == slot_t'(s))) begin
        retire_check(s, KindBad, '0, '0, bad_ref, '0);
      end else if (drops != 0) begin
        retire_check(s, KindNull, '0, '0, '0, '0);
      end
      if (bad_valid && (bad_slot == slot_t'(s)) && (drops != 1)) begin
        $error("slot %0d: bad reference without its work retire", s);
        errors++;
      end
      if (drops > 1) begin
        $error("slot %0d: %0d references dropped in one cycle", s, drops);
        errors++;
      end
      if (ingest_valid && ingest_ready && (ingest_slot == slot_t'(s))) begin
        pending[s].push_back(decode(ingest_slot, ingest_ref, '0));
        accepted++;
      end
      if (scan_valid && scan_ready && (scan_slot == slot_t'(s))) begin
        pending[s].push_back(decode(scan_slot, scan_ref, scan_tag));
        accepted++;
      end
      work_count[s] += longint'(work_inc[s]) - longint'(work_dec[s]) -
                       longint'(local_fire && (local_slot == slot_t'(s)));
      if (work_count[s] != longint'(pending[s].size())) begin
        $error("slot %0d: work count %0d with %0d in flight", s, work_count[s], pending[s].size());
        errors++;
        work_count[s] = longint'(pending[s].size());
      end
    end
    if (cycles > Watchdog) begin
      $fatal(1, "watchdog expired");
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic load_job(int slot, logic compressed, logic [63:0] base, logic [63:0] limit,
                          logic [63:0] tams, logic discover = 1'b0, int unsigned blocks = 0);
    @(negedge clk);
    ctx[slot]              = '0;
    ctx[slot].compressed   = compressed;
    ctx[slot].heap_va_base = base;
    ctx[slot].heap_limit   = offset_t'(limit);
    ctx[slot].tams         = offset_t'(tams);
    ctx[slot].discover     = discover;
    ctx[slot].disc_blocks  = 16'(blocks);
    job_load[slot]         = 1'b1;
    @(negedge clk);
    job_load[slot] = 1'b0;
    pending[slot].delete();
    work_count[slot] = 0;
    clear_counts(slot);
  endtask

  function automatic void clear_counts(int slot);
    counts_known[slot] = 1'b1;
    for (int l = 0; l < NumLists; l++) begin
      model_entries[slot][l]  = 0;
      model_overflow[slot][l] = 0;
    end
  endfunction

  // the filter's counts of each slot whose counts are known, once drained
  task automatic check_counts();
    for (int s = 0; s < NumSlots; s++) begin
      if (!counts_known[s]) continue;
      for (int l = 0; l < NumLists; l++) begin
        if ((longint'(list_count[s].entries[l]) != model_entries[s][l]) ||
            (longint'(list_count[s].overflows[l]) != model_overflow[s][l])) begin
          $error("slot %0d %s list: %0d entries and %0d overflows, expected %0d and %0d", s,
                 list_name(l), list_count[s].entries[l], list_count[s].overflows[l],
                 model_entries[s][l], model_overflow[s][l]);
          errors++;
        end
      end
    end
  endtask

  task automatic wait_refs(int unsigned count);
    int unsigned start;
    start = accepted;
    while (accepted - start < count) @(negedge clk);
  endtask

  task automatic drain();
    ingest_rate = 0;
    scan_rate   = 0;
    local_rate  = 100;
    remote_rate = 100;
    list_rate   = 100;
    wait (script.size() == 0);
    repeat (20) @(negedge clk);
    for (int s = 0; s < NumSlots; s++) begin
      if (pending[s].size() != 0) begin
        $error("slot %0d: %0d references stuck in the filter", s, pending[s].size());
        errors++;
      end
    end
    check_counts();
  endtask

  task automatic set_rates(int unsigned in_rate, int unsigned out_rate);
    ingest_rate = in_rate;
    scan_rate   = in_rate;
    local_rate  = out_rate;
    remote_rate = out_rate;
    list_rate   = out_rate;
  endtask

  task automatic run_traffic();
    set_rates(100, 100);
    wait_refs(RefsPerJob);
    set_rates(70, 60);
    wait_refs(RefsPerJob);
    set_rates(90, 20);
    ingest_rate = 30;
    wait_refs(RefsPerJob / 2);
    drain();
  endtask

  // one job in slot 0, as a lone job
  task automatic run_job(logic compressed, logic [63:0] base, logic [63:0] limit,
                         logic [63:0] tams);
    both_slots = 1'b0;
    load_job(0, compressed, base, limit, tams);
    run_traffic();
  endtask

  // a boundary case in each slot, references of the two interleaved
  typedef struct {
    logic        compressed;
    logic [63:0] base;
    logic [63:0] limit;
    logic [63:0] tams;
  } heap_t;

  task automatic run_pair(heap_t first, heap_t second);
    both_slots = 1'b0;
    load_job(0, first.compressed, first.base, first.limit, first.tams);
    load_job(1, second.compressed, second.base, second.limit, second.tams);
    both_slots = 1'b1;
    run_traffic();
  endtask

  task automatic full_rate_check();
    int unsigned start;
    set_rates(100, 100);
    repeat (10) @(negedge clk);
    start = accepted;
    repeat (200) @(negedge clk);
    if (accepted - start != 200) begin
      $error("%0d references in 200 cycles at full rate", accepted - start);
      errors++;
    end
  endtask

  // abort one slot in mid-traffic while the other runs on and stays checked
  task automatic abort_one(int slot);
    int unsigned retired;
    both_slots = 1'b1;
    set_rates(90, 40);
    wait_refs(500);
    @(negedge clk);
    job_abort[slot] = 1'b1;
    retired = seen_slot[1-slot];
    repeat (7) begin
      @(negedge clk);
      if ((ingest_valid && (ingest_slot == slot_t'(slot)) && !ingest_ready) ||
          (scan_valid && (scan_slot == slot_t'(slot)) && !scan_ready)) begin
        $error("slot %0d: input not ready during its abort", slot);
        errors++;
      end
    end
    repeat (40) @(negedge clk);
    if (seen_slot[1-slot] == retired) begin
      $error("slot %0d: no retire while slot %0d aborted", 1 - slot, slot);
      errors++;
    end
    job_abort[slot] = 1'b0;
    pending[slot].delete();
    work_count[slot] = 0;
    drain();
  endtask

  // ==========================================================================
  // Discovery cases
  // ==========================================================================

  localparam logic [63:0] DiscBase = 64'h0000_5000_0000_0000;
  localparam logic [63:0] DiscLimit = 64'h400_0000;
  localparam logic [63:0] DiscTams = 64'h300_0000;

  function automatic item_t scan_item(int slot, ref_t value, logic with_tag, ref_list_e list);
    item_t item;
    item.slot       = slot_t'(slot);
    item.value      = value;
    item.tag.valid  = with_tag;
    item.tag.list   = list;
    item.tag.holder = granule_t'({$urandom, $urandom});
    return item;
  endfunction

  // a reference below TAMS owned by the given instance, in the job's format
  function automatic ref_t owned_ref(int slot, inst_t owner);
    logic [63:0] offset;
    offset        = 64'($urandom % 32'h200_0000);
    offset[3:0]   = 4'd0;
    offset[21:20] = owner;
    return ctx[slot].compressed ? {32'd0, offset[34:3]} : ctx[slot].heap_va_base + offset;
  endfunction

  // the reference of a heap offset in the job's format
  function automatic ref_t offset_ref(int slot, logic [63:0] offset);
    return ctx[slot].compressed ? {32'd0, offset[34:3]} : ctx[slot].heap_va_base + offset;
  endfunction

  // Every outcome of a tagged referent in one slot and list: null, each kind
  // of bad reference, at and above TAMS, then candidates of every owner with
  // untagged references between them. The counts of the list follow from the
  // rules: entries up to the room, and an overflow for each candidate beyond.
  task automatic tagged_outcomes(int slot, ref_list_e list, logic compressed, int unsigned blocks,
                                 int unsigned candidates, int unsigned ingest = 0);
    int unsigned start_seen[5];
    int unsigned other     [2];
    int unsigned room;
    int unsigned bad_refs;
    longint      entries;
    longint      overflows;
    both_slots = 1'b0;
    load_job(slot, compressed, DiscBase, DiscLimit, DiscTams, 1'b1, blocks);
    foreach (start_seen[k]) start_seen[k] = tag_seen[slot][list][k];
    room = blocks * 8;
    script.push_back(scan_item(slot, '0, 1'b1, list));
    if (compressed) begin
      script.push_back(scan_item(slot, offset_ref(slot, DiscLimit), 1'b1, list));
      script.push_back(scan_item(slot, offset_ref(slot, 64'h100) | 64'd1, 1'b1, list));
      bad_refs = 2;
    end else begin
      script.push_back(scan_item(slot, DiscBase - 64'd16, 1'b1, list));
      script.push_back(scan_item(slot, DiscBase + OneTiB + 64'h100, 1'b1, list));
      script.push_back(scan_item(slot, DiscBase + DiscLimit, 1'b1, list));
      script.push_back(scan_item(slot, DiscBase + 64'h108, 1'b1, list));
      bad_refs = 4;
    end
    script.push_back(scan_item(slot, offset_ref(slot, DiscTams), 1'b1, list));
    script.push_back(scan_item(slot, offset_ref(slot, DiscTams + 64'h40), 1'b1, list));
    for (int unsigned k = 0; k < candidates; k++) begin
      script.push_back(scan_item(slot, owned_ref(slot, inst_t'(k)), 1'b1, list));
      // the candidates around the last place of the list come back to back
      if (((k % 3) == 1) && (k + 2 < room)) begin
        script.push_back(scan_item(slot, owned_ref(slot, inst_t'(k + 1)), 1'b0, list));
      end
    end
    ingest_rate = ingest;
    scan_rate   = 0;
    local_rate  = 80;
    remote_rate = 80;
    list_rate   = 70;
    drain();
    entries   = (candidates < room) ? candidates : room;
    overflows = candidates - entries;
    if ((longint'(list_count[slot].entries[list]) != entries) ||
        (longint'(list_count[slot].overflows[list]) != overflows) ||
        (list_count[slot].entries[1-list] != '0) || (list_count[slot].overflows[1-list] != '0)) begin
      $error(
          "slot %0d %s list of room %0d, %0d candidates: %0d entries and %0d overflows, expected %0d and %0d",
          slot, list.name(), room, candidates, list_count[slot].entries[list],
          list_count[slot].overflows[list], entries, overflows);
      errors++;
    end
    if ((tag_seen[slot][list][TagNull] - start_seen[TagNull] != 1) ||
        (tag_seen[slot][list][TagBad] - start_seen[TagBad] != bad_refs) ||
        (tag_seen[slot][list][TagTams] - start_seen[TagTams] != 2) ||
        (tag_seen[slot][list][TagListed] - start_seen[TagListed] != entries) ||
        (tag_seen[slot][list][TagOverflow] - start_seen[TagOverflow] != overflows)) begin
      $error("slot %0d %s list: tagged outcomes null %0d bad %0d tams %0d listed %0d overflow %0d",
             slot, list.name(), tag_seen[slot][list][TagNull] - start_seen[TagNull],
             tag_seen[slot][list][TagBad] - start_seen[TagBad],
             tag_seen[slot][list][TagTams] - start_seen[TagTams],
             tag_seen[slot][list][TagListed] - start_seen[TagListed],
             tag_seen[slot][list][TagOverflow] - start_seen[TagOverflow]);
      errors++;
    end
  endtask

  // The list writer holds its ready low while candidates keep coming. The
  // filter stops taking references once its queue is reserved, keeps the
  // head entry, and gives every entry in order once the ready returns.
  task automatic list_backpressure(int slot);
    int unsigned held;
    both_slots = 1'b0;
    load_job(slot, 1'b0, DiscBase, DiscLimit, DiscTams, 1'b1, 4);
    for (int k = 0; k < 20; k++) begin
      script.push_back(scan_item(slot, owned_ref(slot, inst_t'(k)), 1'b1, ref_list_e'(k % 2)));
    end
    ingest_rate = 0;
    scan_rate   = 0;
    local_rate  = 100;
    remote_rate = 100;
    list_rate   = 0;
    repeat (60) @(negedge clk);
    held = pending[slot].size();
    if ((held != 6) || !list_valid || scan_ready) begin
      $error("slot %0d: %0d entries held behind the list writer, list valid %b, scan ready %b",
             slot, held, list_valid, scan_ready);
      errors++;
    end
    drain();
    if ((list_count[slot].entries[ListSoft] != 10) || (list_count[slot].entries[ListWeak] != 10)) begin
      $error("slot %0d: %0d soft and %0d weak entries after backpressure, expected 10 and 10",
             slot, list_count[slot].entries[ListSoft], list_count[slot].entries[ListWeak]);
      errors++;
    end
  endtask

  // An abort drops the slot's waiting entries and leaves the other slot's
  // counts alone. The next load clears the aborted slot's counts.
  task automatic abort_clears(int slot);
    disc_count_t other;
    tagged_outcomes(1 - slot, ListWeak, 1'b0, 1, 3);
    other = list_count[1-slot];
    load_job(slot, 1'b0, DiscBase, DiscLimit, DiscTams, 1'b1, 1);
    for (int k = 0; k < 12; k++) begin
      script.push_back(scan_item(slot, owned_ref(slot, inst_t'(k)), 1'b1, ref_list_e'(k % 2)));
    end
    ingest_rate = 0;
    scan_rate   = 0;
    list_rate   = 0;
    repeat (40) @(negedge clk);
    if (!list_valid || (list_entry.slot != slot_t'(slot))) begin
      $error("slot %0d: no list entry waiting before the abort", slot);
      errors++;
    end
    list_rate = 100;
    repeat (2) @(negedge clk);
    job_abort[slot] = 1'b1;
    repeat (5) @(negedge clk);
    job_abort[slot] = 1'b0;
    pending[slot].delete();
    work_count[slot] = 0;
    drain();
    if (list_count[1-slot] != other) begin
      $error("slot %0d: counts changed by the abort of slot %0d", 1 - slot, slot);
      errors++;
    end
    load_job(slot, 1'b0, DiscBase, DiscLimit, DiscTams, 1'b1, 1);
    if (list_count[slot] != '0) begin
      $error("slot %0d: counts not cleared by the load", slot);
      errors++;
    end
    if (list_count[1-slot] != other) begin
      $error("slot %0d: counts changed by the load of slot %0d", 1 - slot, slot);
      errors++;
    end
  endtask

  // random traffic with tags in both slots, small lists so that they fill
  task automatic run_discover_pair(heap_t first, heap_t second, int unsigned first_blocks,
                                   int unsigned second_blocks);
    both_slots = 1'b0;
    load_job(0, first.compressed, first.base, first.limit, first.tams, 1'b1, first_blocks);
    load_job(1, second.compressed, second.base, second.limit, second.tams, 1'b1, second_blocks);
    both_slots = 1'b1;
    run_traffic();
  endtask

  heap_t heaps[7];

  initial begin
    rst_n        = 1'b0;
    job_load     = '0;
    job_abort    = '0;
    instance_id  = 2'd1;
    ctx          = '0;
    ingest_valid = 1'b0;
    scan_valid   = 1'b0;
    ingest_slot  = '0;
    scan_slot    = '0;
    scan_tag     = '0;
    both_slots   = 1'b0;
    tag_rate     = 30;
    clear_counts(0);
    clear_counts(1);
    set_rates(0, 100);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // ---- release 1.0 cases, a lone job in slot 0
    // 1 TiB heap, 64-bit references
    run_job(1'b0, 64'h0000_7f00_0000_0000, OneTiB, OneTiB - 64'h10_0000);
    full_rate_check();
    drain();

    // heap at the top of the host-virtual space
    run_job(1'b0, -OneTiB, OneTiB, 64'h80_0000_0000);

    // small heap with a low base, so many references borrow
    run_job(1'b0, 64'h0000_0000_0010_0000, 64'h400_0000, 64'h300_0010);

    // TAMS equal to the limit
    run_job(1'b0, 64'h0000_1234_5678_9ab0, 64'h800_0000, 64'h800_0000);

    // compressed, 32 GiB and 4 MiB heaps
    run_job(1'b1, 64'h0000_7000_0000_0000, 64'h8_0000_0000, 64'h6_0000_0000);
    run_job(1'b1, 64'h0000_7000_0000_0000, 64'h40_0000, 64'h3f_fff0);
    run_job(1'b1, 64'h0, OneTiB, OneTiB);
    full_rate_check();
    drain();

    // abort in mid-traffic, then a new job
    set_rates(90, 40);
    wait_refs(500);
    @(negedge clk);
    job_abort[0] = 1'b1;
    repeat (7) @(negedge clk);
    if (!ingest_ready || !scan_ready) begin
      $error("inputs not ready during an abort");
      errors++;
    end
    job_abort[0] = 1'b0;
    run_job(1'b0, 64'h0000_0040_0000_0000, OneTiB, 64'h40_0000);

    // reset in mid-traffic, traffic in the first cycle after it
    set_rates(90, 50);
    wait_refs(700);
    @(negedge clk);
    rst_n = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      pending[s].delete();
      work_count[s] = 0;
      clear_counts(s);
    end
    repeat (3) @(negedge clk);
    instance_id = 2'd3;
    set_rates(100, 100);
    rst_n = 1'b1;
    @(posedge clk);
    #0.1ns;
    if (!(ingest_valid && ingest_ready) && !(scan_valid && scan_ready)) begin
      $error("no transfer in the first cycle after reset");
      errors++;
    end
    wait_refs(RefsPerJob);
    drain();
    run_job(1'b1, 64'h0000_0001_0000_0000, 64'h1_0000_0000, 64'h8000_0000);

    // ---- two slots with different contexts, interleaved reference by reference
    heaps[0] = '{1'b0, 64'h0000_7f00_0000_0000, OneTiB, OneTiB - 64'h10_0000};
    heaps[1] = '{1'b0, -OneTiB, OneTiB, 64'h80_0000_0000};
    heaps[2] = '{1'b0, 64'h0000_0000_0010_0000, 64'h400_0000, 64'h300_0010};
    heaps[3] = '{1'b0, 64'h0000_1234_5678_9ab0, 64'h800_0000, 64'h800_0000};
    heaps[4] = '{1'b1, 64'h0000_7000_0000_0000, 64'h8_0000_0000, 64'h6_0000_0000};
    heaps[5] = '{1'b1, 64'h0000_7000_0000_0000, 64'h40_0000, 64'h3f_fff0};
    heaps[6] = '{1'b1, 64'h0, OneTiB, OneTiB};
    for (int k = 0; k < 7; k++) begin
      run_pair(heaps[k], heaps[(k+3)%7]);
    end
    run_pair(heaps[4], heaps[0]);
    full_rate_check();
    drain();

    // abort of one slot while the other runs
    run_pair(heaps[2], heaps[5]);
    abort_one(1);
    abort_one(0);
    run_pair(heaps[1], heaps[6]);

    // ---- discovery
    for (int slot = 0; slot < NumSlots; slot++) begin
      for (int list = 0; list < NumLists; list++) begin
        tagged_outcomes(slot, ref_list_e'(list), 1'b0, 1, 10);
      end
    end
    tagged_outcomes(1, ListWeak, 1'b1, 1, 9, 50);
    tagged_outcomes(0, ListSoft, 1'b1, 2, 16, 50);
    tagged_outcomes(1, ListSoft, 1'b0, 0, 5, 50);
    tagged_outcomes(0, ListWeak, 1'b0, 3, 24, 50);
    tagged_outcomes(1, ListWeak, 1'b0, 2, 21);
    list_backpressure(0);
    list_backpressure(1);
    abort_clears(0);
    abort_clears(1);

    // tags at full rate between untagged references, lists with ample room
    tag_rate = 50;
    run_discover_pair(heaps[0], heaps[4], 1000, 1000);
    full_rate_check();
    drain();
    tag_rate = 30;
    run_discover_pair(heaps[2], heaps[5], 1, 2);
    run_discover_pair(heaps[6], heaps[3], 0, 4);
    run_discover_pair(heaps[1], heaps[2], 40, 40);

    foreach (seen[k]) begin
      if (seen[k] == 0) begin
        $error("no reference of kind %s", kind_e'(k));
        errors++;
      end
    end
    for (int slot = 0; slot < NumSlots; slot++) begin
      for (int list = 0; list < NumLists; list++) begin
        for (int k = 0; k < 5; k++) begin
          if (tag_seen[slot][list][k] == 0) begin
            $error("slot %0d %s list: no tagged referent with outcome %s", slot, list_name(list),
                   outcome_e'(k));
            errors++;
          end
        end
      end
    end
    $display("filter: %0d references, null %0d bad %0d tams %0d local %0d remote %0d", accepted,
             seen[KindNull], seen[KindBad], seen[KindTams], seen[KindLocal], seen[KindRemote]);
    $display("filter: slot 0 %0d, slot 1 %0d retired, %0d list entries", seen_slot[0],
             seen_slot[1], seen[KindList]);
    for (int slot = 0; slot < NumSlots; slot++) begin
      for (int list = 0; list < NumLists; list++) begin
        $display("filter: slot %0d %s tagged null %0d bad %0d tams %0d listed %0d overflow %0d",
                 slot, list_name(list), tag_seen[slot][list][TagNull],
                 tag_seen[slot][list][TagBad], tag_seen[slot][list][TagTams],
                 tag_seen[slot][list][TagListed], tag_seen[slot][list][TagOverflow]);
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
