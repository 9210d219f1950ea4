// ============================================================================
// tb_scanner.sv : object scanner unit testbench
// ============================================================================

module tb_scanner;
  import sbg_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam time ClockPeriod = 2ns;
  localparam int unsigned Watchdog = 2_000_000;
  localparam int unsigned JobTimeout = 400_000;
  localparam logic [47:0] PaBase = 48'h0123_4560_0000;
  localparam logic [63:0] VaBase = 64'h0000_7f12_3400_0000;
  localparam int unsigned DescArea = 32'h0000_1000;
  localparam int unsigned ListArea = 32'h0000_8000;
  localparam int unsigned ObjectArea = 32'h0002_0000;
  localparam int unsigned TagCap = 22;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                clk = 1'b0;
  logic                rst_n;
  job_ctx_t            ctx;
  logic                job_load;
  logic                job_abort;
  logic                pop_valid;
  stack_entry_t        pop_entry;
  logic                pop_ready;
  logic                cont_valid;
  stack_entry_t        cont_entry;
  logic                cont_ready;
  logic                ref_valid;
  ref_t                ref_value;
  logic                ref_ready;
  logic                clear_valid;
  granule_t            clear_granule;
  logic                clear_ready;
  logic                alloc_valid;
  region_t             alloc_region;
  logic                alloc_ready;
  logic                add_valid;
  region_t             add_region;
  logic         [35:0] add_bytes;
  logic                add_ok;
  logic                add_ready;
  logic                rd_req_valid;
  mem_rd_req_t         rd_req;
  logic                rd_req_ready;
  logic                rd_rsp_valid;
  mem_rd_rsp_t         rd_rsp;
  logic                rd_rsp_ready;
  logic                bad_valid;
  ref_t                bad_ref;
  work_delta_t         work_inc;
  work_delta_t         work_dec;

  always #(ClockPeriod / 2) clk = !clk;

  sbg_scanner u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .ctx_i              (ctx),
      .job_load_i         (job_load),
      .job_abort_i        (job_abort),
      .pop_valid_i        (pop_valid),
      .pop_entry_i        (pop_entry),
      .pop_ready_o        (pop_ready),
      .cont_valid_o       (cont_valid),
      .cont_entry_o       (cont_entry),
      .cont_ready_i       (cont_ready),
      .ref_valid_o        (ref_valid),
      .ref_o              (ref_value),
      .ref_ready_i        (ref_ready),
      .clear_valid_o      (clear_valid),
      .clear_granule_o    (clear_granule),
      .clear_ready_i      (clear_ready),
      .live_alloc_valid_o (alloc_valid),
      .live_alloc_region_o(alloc_region),
      .live_alloc_ready_i (alloc_ready),
      .live_add_valid_o   (add_valid),
      .live_add_region_o  (add_region),
      .live_add_bytes_o   (add_bytes),
      .live_add_ok_o      (add_ok),
      .live_add_ready_i   (add_ready),
      .rd_req_valid_o     (rd_req_valid),
      .rd_req_o           (rd_req),
      .rd_req_ready_i     (rd_req_ready),
      .rd_rsp_valid_i     (rd_rsp_valid),
      .rd_rsp_i           (rd_rsp),
      .rd_rsp_ready_o     (rd_rsp_ready),
      .bad_valid_o        (bad_valid),
      .bad_ref_o          (bad_ref),
      .work_inc_o         (work_inc),
      .work_dec_o         (work_dec)
  );

  // ==========================================================================
  // Heap image
  // ==========================================================================

  logic [63:0] heap[longint unsigned];

  function automatic logic [63:0] filler(longint unsigned offset);
    return {offset[31:0] ^ 32'hA5A5_0F0F, 32'hDEAD_0000 | offset[15:0]};
  endfunction

  function automatic logic [63:0] read64(longint unsigned offset);
    return heap.exists(offset) ? heap[offset] : filler(offset);
  endfunction

  function automatic logic [31:0] read32(longint unsigned offset);
    logic [63:0] word;
    word = read64(offset & ~64'd7);
    return offset[2] ? word[63:32] : word[31:0];
  endfunction

  function automatic void write64(longint unsigned offset, logic [63:0] value);
    heap[offset] = value;
  endfunction

  function automatic void write32(longint unsigned offset, logic [31:0] value);
    logic [63:0] word;
    word = read64(offset & ~64'd7);
    if (offset[2]) word[63:32] = value;
    else word[31:0] = value;
    heap[offset&~64'd7] = word;
  endfunction

  // ==========================================================================
  // Heap generation
  // ==========================================================================

  typedef struct {
    longint unsigned offset;
    logic            straddle;
  } object_t;

  object_t         objects     [$];
  longint unsigned desc_next;
  longint unsigned list_next;
  longint unsigned object_next;
  longint unsigned descs       [$];
  int unsigned     slot_bytes;

  function automatic logic [63:0] random_slot();
    logic [63:0] value;
    value = {$urandom, $urandom};
    if (slot_bytes == 4) value[63:32] = '0;
    if (($urandom % 8) == 0) value = '0;
    return value;
  endfunction

  task automatic write_slot(longint unsigned offset, logic [63:0] value);
    if (slot_bytes == 8) write64(offset, value);
    else write32(offset, value[31:0]);
  endtask

  function automatic logic [63:0] read_slot(longint unsigned offset);
    return (slot_bytes == 8) ? read64(offset) : 64'(read32(offset));
  endfunction

  function automatic longint unsigned new_desc(logic [63:0] word0, logic [63:0] word1);
    longint unsigned at;
    at = desc_next;
    desc_next += 16;
    // every fifth descriptor lands on the index of an earlier one
    if (($urandom % 5) == 0) at = desc_next + 1024 * ($urandom_range(1, 4)) - 16;
    write64(at, word0);
    write64(at + 8, word1);
    descs.push_back(at);
    return at;
  endfunction

  function automatic logic [63:0] desc_word(logic [7:0] code, logic [1:0] kind, logic list,
                                            logic [1:0] elem_log2, logic [15:0] granules);
    logic [63:0] word;
    word        = {$urandom, 32'd0};
    word[7:0]   = code;
    word[9:8]   = kind;
    word[10]    = list;
    word[13:12] = elem_log2;
    word[31:16] = granules;
    return word;
  endfunction

  task automatic place(longint unsigned desc, logic [31:0] length, longint unsigned size);
    longint unsigned at;
    at = object_next;
    write64(at, {$urandom, 9'd0, 14'd0} | {23'($urandom), 41'(desc)});
    write64(at, {read64(at) [63:41], 41'(desc)});
    write64(at + 8, {$urandom, length});
    objects.push_back('{offset: at, straddle: 1'b0});
    object_next = at + ((size + 15) & ~64'd15) + 16 * $urandom_range(0, 3);
  endtask

  task automatic fill_slots(longint unsigned at, longint unsigned first, longint unsigned last);
    for (longint unsigned b = first; b < last; b += slot_bytes) begin
      write_slot(at + b, random_slot());
    end
  endtask

  task automatic make_instance(logic use_list);
    logic            [15:0] granules;
    logic            [63:0] bitmap;
    longint unsigned        desc;
    longint unsigned        list;
    longint unsigned        at;
    int unsigned            count;
    int unsigned            offsets  [$];
    granules = 16'($urandom_range(1, 40));
    if (($urandom % 10) == 0) granules = 16'($urandom_range(100, 300));
    bitmap = {$urandom, $urandom};
    if (use_list) begin
      list  = list_next;
      count = ($urandom % 6 == 0) ? $urandom_range(60, 300) : $urandom_range(0, 24);
      offsets.delete();
      for (int unsigned k = 0; k < count; k++) begin
        // distinct slot offsets, some at or past the size
        int unsigned pick;
        pick = $urandom_range(0, 32'(granules) * 16 / slot_bytes + 4) * slot_bytes;
        if (pick inside {offsets}) pick = 32'(granules) * 16 + 64 * k;
        offsets.push_back(pick);
      end
      write32(list, count);
      foreach (offsets[k]) write32(list + 4 * (k + 1), offsets[k]);
      list_next = (list + 4 * (count + 1) + 63 + 64 * $urandom_range(0, 2)) & ~64'd63;
      desc = new_desc(desc_word(TypeDescCode, KindInstance, 1'b1, 2'd0, granules), list);
    end else begin
      desc = new_desc(desc_word(TypeDescCode, KindInstance, 1'b0, 2'd0, granules), bitmap);
    end
    at = object_next;
    place(desc, $urandom, 64'(granules) * 16);
    fill_slots(at, 16, 64'(granules) * 16);
    // bitmap slots may include the header and length words
  endtask

  task automatic make_ref_array();
    longint unsigned        desc;
    longint unsigned        at;
    logic            [31:0] length;
    int unsigned            choice;
    choice = $urandom % 10;
    length = (choice < 5) ? 32'($urandom_range(0, 40)) : (choice < 7) ?
        32'($urandom_range(250, 260)) : 32'($urandom_range(500, 1300));
    desc = descs[0];
    at = object_next;
    place(desc, length, 16 + 64'(length) * slot_bytes);
    fill_slots(at, 16, 16 + 64'(length) * slot_bytes);
  endtask

  task automatic make_prim_array();
    longint unsigned        desc;
    logic            [ 1:0] elem_log2;
    logic            [31:0] length;
    elem_log2 = 2'($urandom);
    length = 32'($urandom_range(0, 100));
    desc = new_desc(desc_word(TypeDescCode, KindPrimArray, 1'b0, elem_log2, 16'($urandom)), '0);
    place(desc, length, 16 + (64'(length) << elem_log2));
  endtask

  task automatic make_invalid();
    longint unsigned desc;
    case ($urandom % 7)
      0: desc = new_desc(desc_word(8'hC4, KindInstance, 1'b0, 2'd0, 16'd4), '1);
      1: desc = new_desc(desc_word(TypeDescCode, KindInvalid, 1'b0, 2'd0, 16'd4), '1);
      2: desc = new_desc(desc_word(TypeDescCode, KindInstance, 1'b0, 2'd0, 16'd0), '1);
      3: desc = descs[0] + 8;
      4: desc = 64'(ctx.heap_limit) + 16 * $urandom_range(0, 100);
      5: desc = new_desc(desc_word(TypeDescCode, KindInstance, 1'b1, 2'd0, 16'd4), 64'h4020);
      default:
      desc = new_desc(desc_word(TypeDescCode, KindInstance, 1'b1, 2'd0, 16'd4),
                      64'(ctx.heap_limit) + 64);
    endcase
    place(desc, $urandom, 64);
  endtask

  // small instances with three references on average, few types
  task automatic build_bench_heap(int unsigned count);
    longint unsigned types[$];
    heap.delete();
    objects.delete();
    descs.delete();
    desc_next   = DescArea;
    list_next   = ListArea;
    object_next = ObjectArea;
    for (int unsigned t = 0; t < 12; t++) begin
      logic [15:0] granules;
      logic [63:0] bitmap;
      int unsigned slots;
      granules = 16'(2 + t % 3);
      slots    = 32'(granules) * 16 / slot_bytes;
      bitmap   = '0;
      for (int unsigned r = 0; r < 1 + t % 5; r++) bitmap[$urandom_range(2, slots-1)] = 1'b1;
      types.push_back(new_desc(desc_word(TypeDescCode, KindInstance, 1'b0, 2'd0, granules), bitmap
                      ));
    end
    for (int unsigned k = 0; k < count; k++) begin
      longint unsigned desc;
      longint unsigned at;
      desc = types[$urandom_range(0, types.size()-1)];
      at   = object_next;
      place(desc, $urandom, 64'(read64(desc) [31:16]) * 16);
      fill_slots(at, 16, 64'(read64(desc) [31:16]) * 16);
      object_next = at + 64'(read64(desc) [31:16]) * 16;
    end
    ctx.tams       = offset_t'(object_next);
    ctx.heap_limit = offset_t'(object_next + 64'h1_0000);
  endtask

  task automatic build_heap(int unsigned count);
    heap.delete();
    objects.delete();
    descs.delete();
    desc_next   = DescArea;
    list_next   = ListArea;
    object_next = ObjectArea + 16 * $urandom_range(0, 3);
    void'(new_desc(desc_word(TypeDescCode, KindRefArray, 1'b0, 2'd0, 16'($urandom)), '0));
    for (int unsigned k = 0; k < count; k++) begin
      case ($urandom % 10)
        0, 1, 2: make_instance(1'b0);
        3:       make_instance(1'b1);
        4, 5, 6: make_ref_array();
        7:       make_prim_array();
        default: make_invalid();
      endcase
    end
    // the last object ends past TAMS
    make_instance(1'b0);
    ctx.tams       = offset_t'(objects[$].offset + 16);
    ctx.heap_limit = offset_t'(object_next + 64'h1_0000);
  endtask

  // ==========================================================================
  // Expected results
  // ==========================================================================

  int unsigned expect_refs        [logic           [63:0]];
  int unsigned expect_clears      [    granule_t];
  int unsigned expect_bad         [        ref_t];
  int unsigned expect_adds        [string];
  int unsigned expect_conts       [stack_entry_t];
  int unsigned expect_allocs      [     region_t];
  int unsigned expected_add_count;

  function automatic string add_key(region_t region, logic [35:0] bytes, logic ok);
    return $sformatf("%h/%h/%b", region, bytes, ok);
  endfunction

  task automatic expect_slot(longint unsigned offset);
    logic [63:0] value;
    value = read_slot(offset);
    if (value != '0) expect_refs[value]++;
  endtask

  task automatic model_object(longint unsigned offset);
    logic            [63:0] header;
    longint unsigned        desc;
    logic            [63:0] word0;
    logic            [63:0] word1;
    logic            [31:0] length;
    longint unsigned        size;
    logic                   bad;
    logic            [ 1:0] kind;
    region_t                region;
    granule_t               granule;
    longint unsigned        limit;

    limit   = 64'(ctx.heap_limit);
    granule = granule_t'(offset >> 4);
    region  = granule[35:16];
    header  = read64(offset);
    length  = read64(offset + 8) [31:0];
    desc    = 64'(header[40:0]);
    bad     = (desc % 16 != 0) || (desc + 16 > limit);
    word0   = bad ? '0 : read64(desc);
    word1   = bad ? '0 : read64(desc + 8);
    kind    = word0[9:8];
    size    = 0;
    if (!bad) begin
      bad = (word0[7:0] != 8'hC5) || (kind == 2'd3)
            || (kind == 2'd0 && word0[31:16] == 0)
            || (kind == 2'd0 && word0[10] && (word1 % 64 != 0 || word1 >= limit));
    end
    if (!bad) begin
      case (kind)
        2'd0:    size = 64'(word0[31:16]) * 16;
        2'd1:    size = (16 + 64'(length) * slot_bytes + 15) & ~64'd15;
        default: size = (16 + (64'(length) << word0[13:12]) + 15) & ~64'd15;
      endcase
      bad = (offset + size > 64'(ctx.tams));
    end
    expect_allocs[region]++;
    expected_add_count++;
    if (bad) begin
      expect_clears[granule]++;
      expect_bad[ctx.compressed?ref_t'(offset>>3) : VaBase+offset]++;
      expect_adds[add_key(region, '0, 1'b0)]++;
      return;
    end
    expect_adds[add_key(region, 36'(size), 1'b1)]++;
    if (kind == 2'd0 && !word0[10]) begin
      for (int unsigned i = 0; i < 64; i++) begin
        if (word1[i] && (i * slot_bytes < size)) expect_slot(offset + i * slot_bytes);
      end
    end else if (kind == 2'd0) begin
      int unsigned count;
      count = read32(word1);
      if (count > OffsetListMax) count = OffsetListMax;
      for (int unsigned j = 1; j <= count; j++) begin
        logic [31:0] entry;
        entry = read32(word1 + 4 * j);
        if (64'(entry) < size) expect_slot(offset + (64'(entry) & ~64'(slot_bytes - 1)));
      end
    end else if (kind == 2'd1) begin
      for (longint unsigned k = 0; k < length; k++) begin
        expect_slot(offset + 16 + k * slot_bytes);
      end
      for (longint unsigned c = 1; c * 256 < length; c++) begin
        stack_entry_t entry;
        entry         = '0;
        entry.kind    = EntryContinuation;
        entry.chunk   = 24'(c);
        entry.granule = granule;
        expect_conts[entry]++;
      end
    end
  endtask

  // ==========================================================================
  // Memory model
  // ==========================================================================

  typedef struct {
    longint unsigned due;
    mem_rd_req_t     req;
  } pending_t;

  pending_t    in_flight      [$];
  longint      now;
  int unsigned mem_ready_rate;
  int unsigned max_latency;
  int unsigned min_latency;
  int unsigned beat_q;
  logic        sending;
  pending_t    current;
  int unsigned reads;
  int unsigned max_in_flight;

  function automatic logic [255:0] beat_data(longint unsigned offset);
    logic [255:0] data;
    for (int w = 0; w < 4; w++) data[64*w+:64] = read64(offset + 8 * w);
    return data;
  endfunction

  always @(posedge clk) begin
    now++;
    if (!rst_n || job_abort) begin
      in_flight.delete();
      sending = 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        longint unsigned offset;
        reads++;
        if (rd_req.rng != RngHeap) $error("read outside the heap class");
        if (rd_req.addr < PaBase || rd_req.addr >= PaBase + 48'(ctx.heap_limit)) begin
          $error("read address %h outside the heap", rd_req.addr);
        end
        offset = 64'(rd_req.addr - PaBase);
        in_flight.push_back('{due: now + $urandom_range(min_latency, max_latency), req: rd_req});
        if (in_flight.size() > max_in_flight) max_in_flight = in_flight.size();
      end
      if (rd_rsp_valid && rd_rsp_ready) begin
        if (rd_rsp.last) sending = 1'b0;
        else beat_q++;
      end
    end
  end

  always @(negedge clk) begin
    // the memory unit lets the scanner and ingest hold at most 22 tags
    rd_req_ready <= (($urandom % 100) < mem_ready_rate)
                    && (in_flight.size() + 32'(sending) + 32'(rd_req_valid && rd_req_ready)
                        < TagCap);
    if (!sending) begin
      rd_rsp_valid <= 1'b0;
      foreach (in_flight[k]) begin
        if (in_flight[k].due <= now) begin
          current = in_flight[k];
          in_flight.delete(k);
          sending = 1'b1;
          beat_q  = 0;
          break;
        end
      end
    end
    if (sending && rst_n && !job_abort) begin
      longint unsigned offset;
      offset = 64'(current.req.addr - PaBase);
      rd_rsp_valid  <= 1'b1;
      rd_rsp.id     <= current.req.id;
      rd_rsp.beat   <= 1'(beat_q);
      rd_rsp.last   <= !current.req.line || (beat_q == 1);
      rd_rsp.err    <= 1'b0;
      rd_rsp.poison <= 1'b0;
      rd_rsp.data   <= beat_data(offset + 32 * beat_q);
    end else begin
      rd_rsp_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Stack, filter and live-byte models
  // ==========================================================================

  stack_entry_t stack      [$];
  int unsigned  pop_rate;
  logic         restart;
  int unsigned  ready_rate;
  int unsigned  pops;
  logic         popped;

  always @(posedge clk) begin
    popped <= pop_valid && pop_ready;
  end

  always @(negedge clk) begin
    // the stack front is held on the port until it is popped
    if (!rst_n || restart) begin
      pop_valid <= 1'b0;
      restart   <= 1'b0;
    end else if (!pop_valid || popped) begin
      if (popped) void'(stack.pop_front());
      if (stack.size() > 0 && ($urandom % 100) < pop_rate) begin
        pop_valid <= 1'b1;
        pop_entry <= stack[0];
      end else begin
        pop_valid <= 1'b0;
      end
    end
    cont_ready  <= ($urandom % 100) < ready_rate;
    ref_ready   <= ($urandom % 100) < ready_rate;
    clear_ready <= ($urandom % 100) < ready_rate;
    alloc_ready <= ($urandom % 100) < ready_rate;
    add_ready   <= ($urandom % 100) < ready_rate;
  end

  int unsigned got_refs  [logic           [63:0]];
  int unsigned got_clears[    granule_t];
  int unsigned got_bad   [        ref_t];
  int unsigned got_adds  [string];
  int unsigned got_conts [stack_entry_t];
  int unsigned got_allocs[     region_t];
  int unsigned add_count;
  int unsigned ref_count;
  longint      work;
  int unsigned errors;
  logic        checking;

  always @(posedge clk) begin
    if (rst_n && !job_abort && !job_load) begin
      if (ref_valid && ref_ready) begin
        got_refs[ref_value]++;
        ref_count++;
      end
      if (clear_valid && clear_ready) got_clears[clear_granule]++;
      if (bad_valid) got_bad[bad_ref]++;
      if (add_valid && add_ready) begin
        got_adds[add_key(add_region, add_bytes, add_ok)]++;
        add_count++;
      end
      if (alloc_valid && alloc_ready) got_allocs[alloc_region]++;
      if (cont_valid && cont_ready) begin
        got_conts[cont_entry]++;
        stack.push_back(cont_entry);
      end
      work += longint'(work_inc) - longint'(work_dec);
      if (work < 0) begin
        $error("continuation retired before it was pushed");
        errors++;
      end
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic compare_counts(string what, int unsigned got_total, int unsigned want_total,
                                int unsigned mismatches);
    if (mismatches != 0 || got_total != want_total) begin
      $error("%s: %0d received, %0d expected, %0d values differ", what, got_total, want_total,
             mismatches);
      errors++;
    end
  endtask

  task automatic check_job(string name);
    int unsigned diff;
    int unsigned got_total;
    int unsigned want_total;

    diff = 0;
    got_total = 0;
    want_total = 0;
    foreach (expect_refs[k]) begin
      want_total += expect_refs[k];
      if (!got_refs.exists(k) || got_refs[k] != expect_refs[k]) diff++;
    end
    foreach (got_refs[k]) begin
      got_total += got_refs[k];
      if (!expect_refs.exists(k)) diff++;
    end
    compare_counts({name, " slot references"}, got_total, want_total, diff);

    diff = 0;
    got_total = 0;
    want_total = 0;
    foreach (expect_clears[k]) begin
      want_total += expect_clears[k];
      if (!got_clears.exists(k) || got_clears[k] != expect_clears[k]) diff++;
    end
    foreach (got_clears[k]) got_total += got_clears[k];
    compare_counts({name, " clears"}, got_total, want_total, diff);

    diff = 0;
    got_total = 0;
    want_total = 0;
    foreach (expect_bad[k]) begin
      want_total += expect_bad[k];
      if (!got_bad.exists(k) || got_bad[k] != expect_bad[k]) diff++;
    end
    foreach (got_bad[k]) got_total += got_bad[k];
    compare_counts({name, " bad references"}, got_total, want_total, diff);

    diff = 0;
    got_total = 0;
    want_total = 0;
    foreach (expect_adds[k]) begin
      want_total += expect_adds[k];
      if (!got_adds.exists(k) || got_adds[k] != expect_adds[k]) diff++;
    end
    foreach (got_adds[k]) got_total += got_adds[k];
    compare_counts({name, " live adds"}, got_total, want_total, diff);

    diff = 0;
    got_total = 0;
    want_total = 0;
    foreach (expect_allocs[k]) begin
      want_total += expect_allocs[k];
      if (!got_allocs.exists(k) || got_allocs[k] != expect_allocs[k]) diff++;
    end
    foreach (got_allocs[k]) got_total += got_allocs[k];
    compare_counts({name, " live allocations"}, got_total, want_total, diff);

    diff = 0;
    got_total = 0;
    want_total = 0;
    foreach (expect_conts[k]) begin
      want_total += expect_conts[k];
      if (!got_conts.exists(k) || got_conts[k] != expect_conts[k]) diff++;
    end
    foreach (got_conts[k]) got_total += got_conts[k];
    compare_counts({name, " continuations"}, got_total, want_total, diff);

    if (work != 0) begin
      $error("%s: %0d continuations never retired", name, work);
      errors++;
    end
  endtask

  task automatic clear_results();
    expect_refs.delete();
    expect_clears.delete();
    expect_bad.delete();
    expect_adds.delete();
    expect_conts.delete();
    expect_allocs.delete();
    got_refs.delete();
    got_clears.delete();
    got_bad.delete();
    got_adds.delete();
    got_conts.delete();
    got_allocs.delete();
    expected_add_count = 0;
    add_count          = 0;
    work               = 0;
    stack.delete();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic bench;

  task automatic load_job(logic compressed, int unsigned count);
    @(negedge clk);
    clear_results();
    slot_bytes       = compressed ? 4 : 8;
    ctx              = '0;
    ctx.compressed   = compressed;
    ctx.heap_va_base = VaBase;
    ctx.heap_pa_base = PaBase;
    ctx.heap_limit   = offset_t'(64'h10_0000);
    if (bench) build_bench_heap(count);
    else build_heap(count);
    foreach (objects[k]) begin
      stack_entry_t entry;
      entry         = '0;
      entry.kind    = EntryObject;
      entry.granule = granule_t'(objects[k].offset >> 4);
      stack.push_back(entry);
      model_object(objects[k].offset);
    end
    stack.shuffle();
    restart  = 1'b1;
    job_load = 1'b1;
    @(negedge clk);
    job_load = 1'b0;
  endtask

  int unsigned rate_milli;

  task automatic run_job(string name, logic compressed, int unsigned count);
    longint start;
    longint finish;
    load_job(compressed, count);
    start = now;
    while (!(add_count == expected_add_count && stack.size() == 0 && work == 0 && !pop_valid)) begin
      @(negedge clk);
      if (now - start > JobTimeout) begin
        $error("%s: job did not finish (%0d of %0d objects, %0d entries on the stack)", name,
               add_count, expected_add_count, stack.size());
        errors++;
        break;
      end
    end
    finish = now;
    repeat (200) @(negedge clk);
    check_job(name);
    rate_milli = 1000 * expected_add_count / (finish - start);
    $display(
        "%s: %0d objects, %0d references, %0d reads, %0d cycles (%0d objects per 1000), %0d reads in flight at most",
        name, expected_add_count, ref_count, reads, finish - start, rate_milli, max_in_flight);
    ref_count     = 0;
    reads         = 0;
    max_in_flight = 0;
  endtask

  initial begin
    rst_n          = 1'b0;
    job_load       = 1'b0;
    job_abort      = 1'b0;
    ctx            = '0;
    pop_valid      = 1'b0;
    rd_rsp_valid   = 1'b0;
    mem_ready_rate = 100;
    max_latency    = 150;
    min_latency    = 2;
    bench          = 1'b0;
    ready_rate     = 100;
    pop_rate       = 80;
    restart        = 1'b0;
    slot_bytes     = 8;
    repeat (4) @(negedge clk);
    rst_n       = 1'b1;

    // throughput on small objects, fixed latency, no backpressure
    bench       = 1'b1;
    min_latency = 120;
    max_latency = 120;
    pop_rate    = 100;
    run_job("benchmark", 1'b0, 2000);
    if (rate_milli < 60) begin
      $error("benchmark: %0d objects per 1000 cycles", rate_milli);
      errors++;
    end
    bench       = 1'b0;
    min_latency = 2;
    max_latency = 150;
    pop_rate    = 80;

    // free-running, both modes
    run_job("64-bit", 1'b0, 120);
    run_job("compressed", 1'b1, 120);

    // backpressure everywhere, short and long latency
    mem_ready_rate = 60;
    ready_rate     = 50;
    max_latency    = 20;
    run_job("64-bit backpressure", 1'b0, 150);
    max_latency = 300;
    run_job("compressed backpressure", 1'b1, 150);

    // abort in mid-job, then a clean job
    mem_ready_rate = 90;
    ready_rate     = 80;
    max_latency    = 150;
    load_job(1'b0, 100);
    repeat (1500) @(negedge clk);
    job_abort = 1'b1;
    repeat (5) @(negedge clk);
    if (!pop_ready) begin
      $error("pop not ready during an abort");
      errors++;
    end
    job_abort = 1'b0;
    run_job("after abort", 1'b1, 100);

    // reset in mid-job, a pop in the first cycle after it
    load_job(1'b1, 100);
    repeat (1200) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    clear_results();
    load_job(1'b0, 100);
    pop_rate = 100;
    @(posedge clk);
    #0.5ns;
    rst_n = 1'b1;
    @(posedge clk);
    #0.1ns;
    pop_rate = 80;
    if (!(pop_valid && pop_ready)) begin
      $error("no pop in the first cycle after reset");
      errors++;
    end
    begin
      longint start;
      start = now;
      while (!(add_count == expected_add_count && stack.size() == 0 && work == 0
               && !pop_valid) && (now - start < JobTimeout))
      @(negedge clk);
      repeat (200) @(negedge clk);
      check_job("after reset");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(ClockPeriod * Watchdog);
    $fatal(1, "watchdog expired");
  end

endmodule
