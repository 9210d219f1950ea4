// ============================================================================
// tb_scanner.sv : object scanner unit testbench
// ============================================================================

module tb_scanner;
  import sbg_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam time         ClockPeriod      = 2ns;

  // heap layout
  localparam logic [47:0] PaBase           = 48'h0123_4560_0000;
  localparam logic [63:0] VaBase           = 64'h0000_7F12_3400_0000;
  localparam longint      HeapSize         = 64'h0400_0000;
  localparam longint      DescArea         = 64'h0000_1000;
  localparam longint      DescHigh         = 64'h000C_0000;
  localparam longint      DescSlots        = 2048;
  localparam longint      ListArea         = 64'h0004_0000;
  localparam longint      ObjectArea       = 64'h0010_0000;
  localparam longint      ChunkElements    = 256;
  localparam logic [47:0] PaBase1          = 48'h0456_7800_0000;
  localparam logic [63:0] VaBase1          = 64'h0000_3E45_6700_0000;
  localparam int unsigned AbortDelay       = 3;

  // limits and timing of the cases
  localparam int unsigned ReadCap          = 22;
  localparam int unsigned StallLimit       = 10_000;
  localparam int unsigned JobLimit         = 400_000;
  localparam int unsigned QuietCycles      = 64;
  localparam int unsigned HoldStart        = 1_000;
  localparam int unsigned HoldCycles       = 4_000;
  localparam int unsigned HoldGrace        = 1_000;
  localparam int unsigned ReloadClosed     = 5_000;
  localparam int unsigned ThroughputTarget = 60;
  localparam int unsigned ErrorLimit       = 200;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                           clk = 1'b0;
  logic                           rst_n;
  job_ctx_t                       ctx;
  job_ctx_t                       ctx1;
  logic                           job_load;
  logic                           job_abort;
  logic                           load1;
  logic                           abort1;
  logic                           split;
  logic                           pop_valid;
  stack_entry_t                   pop_entry;
  logic                           pop_ready;
  logic                           cont_valid;
  stack_entry_t                   cont_entry;
  logic                           cont_ready;
  logic                           ref_valid;
  slot_t                          ref_slot;
  ref_t                           ref_value;
  referent_tag_t                  ref_tag;
  logic                           ref_ready;
  logic                           clear_valid;
  slot_t                          clear_slot;
  granule_t                       clear_granule;
  logic                           clear_ready;
  logic                           live_split;
  logic                           alloc_valid;
  slot_t                          alloc_slot;
  region_t                        alloc_region;
  logic                           alloc_ready;
  logic                           add_valid;
  slot_t                          add_slot;
  region_t                        add_region;
  logic        [            35:0] add_bytes;
  logic                           add_ok;
  logic                           add_ready;
  logic                           rd_req_valid;
  mem_rd_req_t                    rd_req;
  logic                           rd_req_ready;
  logic                           rd_rsp_valid;
  mem_rd_rsp_t                    rd_rsp;
  logic        [NumScanReads-1:0] rd_room;
  addr_t                          fault_addr;
  logic                           bad_valid;
  slot_t                          bad_slot;
  ref_t                           bad_ref;
  work_delta_t [NumSlots-1:0]     work_inc;
  work_delta_t [NumSlots-1:0]     work_dec;

  always #(ClockPeriod / 2) clk = !clk;

  sbg_scanner u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .ctx_i              ({ctx1, ctx}),
      .job_load_i         ({load1, job_load}),
      .job_abort_i        ({abort1, job_abort}),
      .split_i            (split),
      .pop_valid_i        (pop_valid),
      .pop_entry_i        (pop_entry),
      .pop_ready_o        (pop_ready),
      .cont_valid_o       (cont_valid),
      .cont_entry_o       (cont_entry),
      .cont_ready_i       (cont_ready),
      .ref_valid_o        (ref_valid),
      .ref_slot_o         (ref_slot),
      .ref_o              (ref_value),
      .ref_tag_o          (ref_tag),
      .ref_ready_i        (ref_ready),
      .clear_valid_o      (clear_valid),
      .clear_slot_o       (clear_slot),
      .clear_granule_o    (clear_granule),
      .clear_ready_i      (clear_ready),
      .live_split_o       (live_split),
      .live_alloc_valid_o (alloc_valid),
      .live_alloc_slot_o  (alloc_slot),
      .live_alloc_region_o(alloc_region),
      .live_alloc_ready_i (alloc_ready),
      .live_add_valid_o   (add_valid),
      .live_add_slot_o    (add_slot),
      .live_add_region_o  (add_region),
      .live_add_bytes_o   (add_bytes),
      .live_add_ok_o      (add_ok),
      .live_add_ready_i   (add_ready),
      .rd_req_valid_o     (rd_req_valid),
      .rd_req_o           (rd_req),
      .rd_req_ready_i     (rd_req_ready),
      .rd_rsp_valid_i     (rd_rsp_valid),
      .rd_rsp_i           (rd_rsp),
      .rd_room_o          (rd_room),
      .rd_fault_addr_o    (fault_addr),
      .bad_valid_o        (bad_valid),
      .bad_slot_o         (bad_slot),
      .bad_ref_o          (bad_ref),
      .work_inc_o         (work_inc),
      .work_dec_o         (work_dec)
  );

  // ==========================================================================
  // Errors
  // ==========================================================================

  longint      cycle;
  int unsigned errors;
  string       case_name;

  function automatic void fail(string text);
    errors++;
    if (errors <= ErrorLimit) $error("%s, cycle %0d: %s", case_name, cycle, text);
    if (errors == ErrorLimit) $fatal(1, "TEST FAILED: too many errors");
  endfunction

  // ==========================================================================
  // Heap image
  // ==========================================================================

  // one image per slot, the one in use named by cur
  logic [63:0] heap        [NumSlots][longint unsigned];
  int unsigned slot_bytes;
  int unsigned cur;

  function automatic job_ctx_t ctx_of(int unsigned slot);
    return (slot != 0) ? ctx1 : ctx;
  endfunction

  // scoreboard key of a value of a slot, with the slot of every key kept
  logic key_slot[logic [63:0]];

  function automatic logic [63:0] key(int unsigned slot, logic [63:0] value);
    logic [63:0] result;
    result = {value[63] ^ (slot != 0), value[62:0]};
    key_slot[result] = (slot != 0);
    return result;
  endfunction

  // unwritten words read as a pattern of their own offset
  function automatic logic [63:0] read64(longint unsigned offset);
    return heap[cur].exists(offset) ? heap[cur][offset]
                                    : {offset[31:0] ^ 32'hA5A5_0F0F, 32'hDEAD_0000 | 32'(offset[15:0])};
  endfunction

  function automatic logic [31:0] read32(longint unsigned offset);
    logic [63:0] word;
    word = read64(offset & ~64'd7);
    return offset[2] ? word[63:32] : word[31:0];
  endfunction

  function automatic void write64(longint unsigned offset, logic [63:0] value);
    heap[cur][offset] = value;
  endfunction

  function automatic void write32(longint unsigned offset, logic [31:0] value);
    logic [63:0] word;
    word = read64(offset & ~64'd7);
    if (offset[2]) word[63:32] = value;
    else word[31:0] = value;
    heap[cur][offset&~64'd7] = word;
  endfunction

  function automatic logic [63:0] read_slot(longint unsigned offset);
    return (slot_bytes == 8) ? read64(offset) : 64'(read32(offset));
  endfunction

  function automatic void write_slot(longint unsigned offset, logic [63:0] value);
    if (slot_bytes == 8) write64(offset, value);
    else write32(offset, value[31:0]);
  endfunction

  // reference to a heap offset in the job's format
  function automatic ref_t make_ref(longint unsigned offset);
    return ctx_of(cur).compressed ? ref_t'(offset >> 3) : ctx_of(cur).heap_va_base + offset;
  endfunction

  // ==========================================================================
  // Heap generation
  // ==========================================================================

  longint unsigned heap_limit;
  longint unsigned region_skip;
  longint unsigned desc_area       [2];
  longint unsigned objects         [$];
  longint unsigned objects1        [$];
  logic            own_heap1;
  longint unsigned object_index    [longint unsigned];
  longint unsigned object_next;
  longint unsigned list_next;
  int unsigned     desc_used       [longint unsigned];
  longint unsigned instance_types  [$];
  longint unsigned ref_array_types [$];
  longint unsigned prim_types      [4][$];
  int unsigned     null_rate;

  function automatic logic [63:0] random_slot();
    logic [63:0] value;
    value = {$urandom, $urandom};
    if (slot_bytes == 4) value[63:32] = '0;
    if (($urandom % 100) < null_rate) value = '0;
    return value;
  endfunction

  function automatic void fill_slots(longint unsigned at, longint unsigned first,
                                     longint unsigned last);
    for (longint unsigned b = first; b < last; b += slot_bytes) write_slot(at + b, random_slot());
  endfunction

  // word 0 of a descriptor, fields the kind ignores filled at random
  function automatic logic [63:0] desc_word(logic [7:0] code, obj_kind_e kind, logic list,
                                            logic [1:0] elem_log2, logic [15:0] granules);
    logic [63:0] word;
    word        = {$urandom, $urandom};
    word[7:0]   = code;
    word[9:8]   = kind;
    word[13:12] = elem_log2;
    if (kind == KindInstance) begin
      word[10]    = list;
      word[31:16] = granules;
    end
    return word;
  endfunction

  function automatic longint unsigned new_desc(logic [63:0] word0, logic [63:0] word1);
    longint unsigned at;
    do begin
      at = desc_area[$urandom_range(0, 1)] + 16 * longint'($urandom_range(0, DescSlots - 1));
    end while (desc_used.exists(at));
    desc_used[at] = 1;
    write64(at, word0);
    write64(at + 8, word1);
    return at;
  endfunction

  function automatic void put_desc(longint unsigned at, logic [63:0] word0, logic [63:0] word1);
    desc_used[at] = 1;
    write64(at, word0);
    write64(at + 8, word1);
  endfunction

  // header at the next free offset, then move on, sometimes to a new region
  function automatic longint unsigned place(longint unsigned desc, logic [31:0] length,
                                            longint unsigned size);
    longint unsigned at;
    at = object_next;
    write64(at, {23'($urandom), 41'(desc)});
    write64(at + 8, {$urandom, length});
    objects.push_back(at);
    object_index[at] = 1;
    object_next = at + ((size + 15) & ~64'd15) + 16 * longint'($urandom_range(0, 3));
    if (($urandom % 16) == 0) begin
      object_next = ((object_next >> 20) + 1 + longint'($urandom_range(0, 32'(region_skip)))) << 20;
      object_next += 16 * longint'($urandom_range(0, 4000));
    end
    return at;
  endfunction

  function automatic void place_at(longint unsigned at, longint unsigned desc, longint unsigned size);
    write64(at, {23'($urandom), 41'(desc)});
    fill_slots(at, 8, size);
    objects.push_back(at);
    object_index[at] = 1;
  endfunction

  function automatic logic [63:0] random_bitmap();
    logic [63:0] bitmap;
    bitmap = {$urandom, $urandom};
    if (($urandom % 4) == 0) bitmap &= {$urandom, $urandom};
    bitmap[0] = 1'b0;
    if (slot_bytes == 4) bitmap[1] = 1'b0;
    return bitmap;
  endfunction

  function automatic longint unsigned new_list(logic [31:0] count, longint unsigned size);
    longint unsigned at;
    int unsigned     taken   [longint unsigned];
    at = list_next;
    write32(at, count);
    for (longint unsigned k = 0; k < longint'(count); k++) begin
      longint unsigned entry;
      // distinct slots, unsorted, some at or past the size, some with low bits set
      if (($urandom % 5) == 0 || taken.size() + 8 / slot_bytes >= size / slot_bytes) begin
        entry = size + slot_bytes * longint'($urandom_range(0, 200));
        if (($urandom % 8) == 0) entry = 64'hFFFF_FFF8;
      end else begin
        do entry = slot_bytes * longint'($urandom_range(8 / slot_bytes, size / slot_bytes - 1));
        while (taken.exists(entry));
        taken[entry] = 1;
      end
      if (($urandom % 4) == 0) entry |= longint'($urandom_range(0, slot_bytes - 1));
      write32(at + 4 + 4 * k, 32'(entry));
    end
    list_next = (at + 4 * (longint'(count) + 1) + 63 + 64 * longint'($urandom_range(0, 2))) & ~64'd63;
    return at;
  endfunction

  function automatic longint unsigned make_instance(logic use_list, int unsigned count = 0,
                                                    logic new_type = 1'b0);
    logic            [15:0] granules;
    longint unsigned        desc;
    longint unsigned        at;
    if (!use_list && !new_type && instance_types.size() > 0 && ($urandom % 3) == 0) begin
      desc     = instance_types[$urandom_range(0, instance_types.size() - 1)];
      granules = read64(desc) [31:16];
    end else begin
      granules = 16'($urandom_range(1, 40));
      if (($urandom % 10) == 0) granules = 16'($urandom_range(100, 300));
      if (use_list) begin
        if (granules < 4) granules = 4;
        if (count > 24 && 16 * granules < count * slot_bytes) granules = 16'(count * slot_bytes / 16 + 8);
        desc = new_desc(desc_word(TypeDescCode, KindInstance, 1'b1, 2'($urandom), granules),
                        new_list(count, 16 * longint'(granules)));
      end else begin
        desc = new_desc(desc_word(TypeDescCode, KindInstance, 1'b0, 2'($urandom), granules),
                        random_bitmap());
        instance_types.push_back(desc);
      end
    end
    at = place(desc, $urandom, 16 * longint'(granules));
    fill_slots(at, 8, 16 * longint'(granules));
    return at;
  endfunction

  function automatic longint unsigned make_ref_array(logic [31:0] length);
    longint unsigned desc;
    longint unsigned at;
    if (ref_array_types.size() == 0 || ($urandom % 4) == 0) begin
      desc = new_desc(desc_word(TypeDescCode, KindRefArray, 1'($urandom), 2'($urandom), 16'($urandom)),
                      {$urandom, $urandom});
      ref_array_types.push_back(desc);
    end else begin
      desc = ref_array_types[$urandom_range(0, ref_array_types.size() - 1)];
    end
    at = place(desc, length, 16 + longint'(length) * slot_bytes);
    fill_slots(at, 16, 16 + longint'(length) * slot_bytes);
    return at;
  endfunction

  function automatic longint unsigned make_prim_array(logic [1:0] elem_log2, logic [31:0] length,
                                                     longint unsigned reserve = 0);
    longint unsigned desc;
    if (prim_types[elem_log2].size() == 0 || ($urandom % 3) == 0) begin
      desc = new_desc(desc_word(TypeDescCode, KindPrimArray, 1'($urandom), elem_log2, 16'($urandom)),
                      {$urandom, $urandom});
      prim_types[elem_log2].push_back(desc);
    end else begin
      desc = prim_types[elem_log2][$urandom_range(0, prim_types[elem_log2].size() - 1)];
    end
    if (reserve == 0) reserve = 16 + (longint'(length) << elem_log2);
    return place(desc, length, reserve);
  endfunction

  // one of the invalid headers of the object format
  function automatic void make_invalid(int unsigned which);
    longint unsigned desc;
    longint unsigned list;
    logic   [  63:0] word0;
    word0 = desc_word(TypeDescCode, KindInstance, 1'b0, 2'd0, 16'd4);
    case (which)
      0: desc = DescArea + 16 * longint'($urandom_range(0, 100)) + longint'($urandom_range(1, 15));
      1: desc = heap_limit + 16 * longint'($urandom_range(0, 3));
      2: desc = 64'h1FF_FFFF_FFF0;
      3: begin
        word0[7:0] = TypeDescCode ^ 8'(1 << $urandom_range(0, 7));
        desc = new_desc(word0, random_bitmap());
      end
      4: begin
        word0[9:8] = KindInvalid;
        desc = new_desc(word0, random_bitmap());
      end
      5: begin
        word0[31:16] = '0;
        word0[10]    = 1'($urandom);
        desc         = new_desc(word0, random_bitmap());
      end
      6: begin
        word0[10] = 1'b1;
        list = new_list(3, 64) + 16 * longint'($urandom_range(1, 3));
        desc = new_desc(word0, list);
      end
      7: begin
        word0[10] = 1'b1;
        list = list_next;
        write32(list, (($urandom % 2) != 0) ? 32'd4096 : 32'hFFFF_FFFF - 32'($urandom_range(0, 9)));
        list_next += 128;
        desc = new_desc(word0, list);
      end
      8: begin
        // list count word below the limit, entries past it
        word0[10] = 1'b1;
        list = heap_limit - 128;
        write32(list, 32'($urandom_range(32, 60)));
        desc = new_desc(word0, list);
      end
      default: begin
        word0[10] = 1'b1;
        desc = new_desc(word0, heap_limit + 64 * longint'($urandom_range(0, 2)));
      end
    endcase
    void'(place(desc, $urandom, 64));
  endfunction

  function automatic void reset_heap(logic compressed, logic wide = 1'b0);
    int unsigned pick;
    cur = 0;
    heap[0].delete();
    objects.delete();
    object_index.delete();
    desc_used.delete();
    instance_types.delete();
    ref_array_types.delete();
    for (int e = 0; e < 4; e++) prim_types[e].delete();
    slot_bytes       = compressed ? 4 : 8;
    ctx              = '0;
    ctx.compressed   = compressed;
    heap_limit       = wide ? (compressed ? 64'h8_0000_0000 : 64'h100_0000_0000) : HeapSize;
    region_skip      = wide ? (heap_limit >> 20) / 64 : 0;
    desc_area[0]     = DescArea;
    desc_area[1]     = wide ? heap_limit / 2 + (64'($urandom) * 64'h1_0000) % (heap_limit / 2 - 64'h20_0000)
                            : DescHigh;

    // Device and host-virtual bases, sometimes ending exactly at the top. Each
    // random pick is taken once before its case, because a simulator may
    // evaluate the case expression again for every item.
    pick = $urandom % 3;
    case (pick)
      0:       ctx.heap_pa_base = PaBase;
      1:       ctx.heap_pa_base = 48'(64'h1_0000_0000_0000 - heap_limit);
      default: ctx.heap_pa_base = 48'(({$urandom, $urandom} % (64'h1_0000_0000_0000 - heap_limit)) & ~64'd63);
    endcase
    pick = $urandom % 3;
    case (pick)
      0:       ctx.heap_va_base = VaBase;
      1:       ctx.heap_va_base = 64'(-heap_limit);
      default: ctx.heap_va_base = {$urandom, $urandom} % (64'(-heap_limit)) & ~64'd15;
    endcase
    ctx.heap_limit   = offset_t'(heap_limit);
    object_next      = ObjectArea + 16 * longint'($urandom_range(0, 3));
    list_next        = ListArea;
    null_rate        = 12;
  endfunction

  // TAMS just past the heap, or through the last object
  function automatic void close_heap(logic last_past_tams);
    if (last_past_tams) begin
      longint unsigned at;
      at = make_ref_array(32'($urandom_range(20, 60)));
      ctx.tams = offset_t'(at + 16 * longint'($urandom_range(1, 2)));
    end else begin
      longint unsigned at;
      at = make_instance(1'b0, 0, 1'b1);
      ctx.tams = offset_t'(at + 16 * longint'(read64(read64(at) [40:0]) [31:16]));
    end
  endfunction

  // directed objects of every kind, size and invalid header
  function automatic void add_directed();
    logic [63:0] word0;
    void'(make_ref_array(0));
    void'(make_ref_array(1));
    void'(make_ref_array(255));
    void'(make_ref_array(256));
    void'(make_ref_array(257));
    void'(make_ref_array(32'($urandom_range(3000, 5000))));
    for (int e = 0; e < 4; e++) begin
      void'(make_prim_array(2'(e), 0));
      void'(make_prim_array(2'(e), 32'($urandom_range(1, 300))));
    end
    void'(make_prim_array(2'd3, 32'($urandom_range(10_000, 20_000))));
    void'(make_instance(1'b1, 0));
    void'(make_instance(1'b1, 1));
    void'(make_instance(1'b1, 300));
    void'(make_instance(1'b1, 32'($urandom_range(100, 250))));
    void'(make_instance(1'b1, OffsetListMax));

    // the first line of the heap, granule 0 only in 64-bit mode
    word0 = desc_word(TypeDescCode, KindInstance, 1'b0, 2'd0, 16'd3);
    if (slot_bytes == 8) place_at(0, new_desc(word0, random_bitmap()), 48);
    place_at(48, new_desc(word0, random_bitmap()), 48);

    // a descriptor or a list that ends exactly at the limit
    word0 = desc_word(TypeDescCode, KindInstance, 1'b0, 2'd0, 16'd6);
    if (slot_bytes == 8) begin
      put_desc(heap_limit - 16, word0, random_bitmap());
      fill_slots(place(heap_limit - 16, $urandom, 96), 8, 96);
    end else begin
      word0[10] = 1'b1;
      write32(heap_limit - 64, 32'd15);
      for (int k = 0; k < 15; k++) write32(heap_limit - 60 + 4 * k, 32'(8 + 4 * k));
      fill_slots(place(new_desc(word0, heap_limit - 64), $urandom, 96), 8, 96);
    end

    for (int unsigned which = 0; which < 10; which++) make_invalid(which);

    // Sizes that only fit 36 bits end past TAMS, except in a wide heap, where
    // the primitive array is valid and the reference array is left out because
    // its 2^24 chunks would take too long.
    if (region_skip == 0) void'(make_ref_array_huge());
    void'(make_prim_array(2'd3, 32'hFFFF_FFFF, 64));
  endfunction

  function automatic longint unsigned make_ref_array_huge();
    longint unsigned desc;
    desc = new_desc(desc_word(TypeDescCode, KindRefArray, 1'b0, 2'd0, 16'd0), '0);
    return place(desc, 32'hFFFF_FFFF, 64);
  endfunction

  function automatic void add_random(int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned pick;
      pick = $urandom % 20;
      case (pick)
        0, 1, 2, 3, 4, 5, 6: void'(make_instance(1'b0));
        7, 8:                void'(make_instance(1'b1, ($urandom % 6 == 0) ?
                                                     $urandom_range(60, 300) : $urandom_range(0, 24)));
        9, 10, 11, 12, 13:   void'(make_ref_array(($urandom % 8 == 0) ?
                                                  $urandom_range(250, 1300) : $urandom_range(0, 40)));
        14, 15, 16:          void'(make_prim_array(2'($urandom), $urandom_range(0, 200)));
        default:             make_invalid($urandom_range(0, 9));
      endcase
    end
  endfunction

  // Small instances with one to five references and twelve types, whose
  // descriptors sit side by side as in a type table, so no two share a cache
  // index.
  function automatic void build_throughput(int unsigned count);
    longint unsigned types[$];
    reset_heap(1'b0);
    null_rate = 0;
    for (int unsigned t = 0; t < 12; t++) begin
      logic [15:0] granules;
      logic [63:0] bitmap;
      granules = 16'(2 + t % 3);
      bitmap   = '0;
      for (int unsigned r = 0; r < 1 + t % 5; r++) begin
        bitmap[$urandom_range(1, 32'(granules) * 2 - 1)] = 1'b1;
      end
      types.push_back(DescArea + 16 * t);
      put_desc(types[t], desc_word(TypeDescCode, KindInstance, 1'b0, 2'd0, granules), bitmap);
    end
    for (int unsigned k = 0; k < count; k++) begin
      longint unsigned desc;
      longint unsigned at;
      longint unsigned size;
      desc = types[$urandom_range(0, types.size() - 1)];
      size = 16 * longint'(read64(desc) [31:16]);
      at   = object_next;
      void'(place(desc, $urandom, size));
      fill_slots(at, 8, size);
      object_next = at + size;
    end
    ctx.tams = offset_t'(object_next);
  endfunction

  function automatic void build_mixed(logic compressed, int unsigned count, logic wide = 1'b0);
    reset_heap(compressed, wide);
    add_directed();
    add_random(count);
    objects.shuffle();
    close_heap(!compressed);
  endfunction

  // offset-list instances, each of a type of its own
  function automatic void build_lists(logic compressed, int unsigned count);
    reset_heap(compressed);
    for (int unsigned k = 0; k < count; k++) begin
      void'(make_instance(1'b1, $urandom_range(1, 40)));
    end
    close_heap(1'b0);
  endfunction

  // instances of many types whose descriptors share one cache index
  function automatic void build_thrash(logic compressed, int unsigned count, int unsigned types);
    longint unsigned descs[$];
    reset_heap(compressed);
    for (int unsigned t = 0; t < types; t++) begin
      logic [15:0] granules;
      granules = 16'($urandom_range(1, 12));
      descs.push_back(desc_area[t % 2] + 64'h400 * t + 64'h2A0);
      put_desc(descs[t], desc_word(TypeDescCode, KindInstance, 1'b0, 2'($urandom), granules),
               random_bitmap());
    end
    for (int unsigned k = 0; k < count; k++) begin
      longint unsigned desc;
      longint unsigned at;
      desc = descs[$urandom_range(0, types - 1)];
      at   = place(desc, $urandom, 16 * longint'(read64(desc) [31:16]));
      fill_slots(at, 8, 16 * longint'(read64(desc) [31:16]));
    end
    close_heap(1'b0);
  endfunction

  // long arrays whose elements are arrays, marked as the filter would
  function automatic void build_nested(logic compressed, int unsigned roots, int unsigned children);
    longint unsigned all[$];
    longint unsigned top[$];
    reset_heap(compressed);
    for (int unsigned k = 0; k < roots; k++) top.push_back(make_ref_array($urandom_range(1200, 2400)));
    for (int unsigned k = 0; k < children; k++) begin
      all.push_back(make_ref_array(($urandom % 4 == 0) ? $urandom_range(256, 900) : $urandom_range(0, 255)));
    end
    foreach (top[k]) all.push_back(top[k]);
    foreach (all[k]) begin
      logic [31:0] length;
      length = read32(all[k] + 8);
      for (longint unsigned e = 0; e < longint'(length); e++) begin
        if (($urandom % 100) < 85) write_slot(all[k] + 16 + e * slot_bytes, make_ref(all[$urandom_range(0, all.size() - 1)]));
      end
    end
    objects = top;
    close_heap(1'b0);
  endfunction

  // ==========================================================================
  // Reference objects
  // ==========================================================================

  // kinds of reference object built, by header place, referent line and timestamp
  int unsigned built_kinds[string];

  // word 0 of an instance type with a reference type and referent granule
  function automatic logic [63:0] reference_word(ref_type_e kind, int unsigned g,
                                                 logic [15:0] granules, logic list = 1'b0);
    logic [63:0] word;
    word        = desc_word(TypeDescCode, KindInstance, list, 2'($urandom), granules);
    word[33:32] = kind;
    word[38:34] = 5'(g);
    return word;
  endfunction

  // bitmap bit of the slot at byte 16 g
  function automatic int unsigned referent_bit(int unsigned g);
    return (slot_bytes == 8) ? 2 * g : 4 * g;
  endfunction

  // A timestamp on one side of the soft clock: below, equal and above, and
  // with the upper halves equal or apart while the lower halves go the
  // other way.
  localparam int unsigned StampKinds = 9;

  function automatic logic [63:0] make_stamp(int unsigned pick, output string side);
    logic [63:0] clock;
    clock = ctx.soft_clock;
    case (pick)
      0: begin
        side = "below";
        return {$urandom, $urandom} % clock;
      end
      1: begin
        side = "below";
        return clock - 1;
      end
      2: begin
        side = "equal";
        return clock;
      end
      3: begin
        side = "above";
        return clock + 1;
      end
      4: begin
        side = "below";
        return {clock[63:32], clock[31:0] - 32'($urandom_range(1, 1000))};
      end
      5: begin
        side = "below";
        return {clock[63:32] - 32'd1, 32'hFFFF_FFFF};
      end
      6: begin
        side = "above";
        return {clock[63:32], 32'hFFFF_FFFF};
      end
      7: begin
        side = "above";
        return {clock[63:32] + 32'd1, 32'd0};
      end
      default: begin
        side = "above";
        return clock + 1 + ({$urandom, $urandom} % (~clock));
      end
    endcase
  endfunction

  // a reference object whose header is granule pos of its line
  function automatic longint unsigned make_reference(ref_type_e kind, int unsigned pos, int unsigned g,
                                                     int unsigned stamp);
    logic            [15:0] granules;
    logic            [63:0] bitmap;
    longint unsigned        desc;
    longint unsigned        at;
    string                  side;
    granules = 16'(g + 1 + $urandom_range(0, 6));
    bitmap   = random_bitmap();
    bitmap[referent_bit(g)] = 1'b1;
    desc = new_desc(reference_word(kind, g, granules), bitmap);
    object_next = ((object_next + 63) & ~64'd63) + 16 * longint'(pos);
    at = place(desc, $urandom, 16 * longint'(granules));
    fill_slots(at, 8, 16 * longint'(granules));
    write64(at + 16 * g + 8, make_stamp(stamp, side));
    if (kind == RefWeak) side = "weak";
    built_kinds[$sformatf("%s, header at granule %0d, referent in line %0d", side, pos,
                          (pos + g) / 4)]++;
    return at;
  endfunction

  // a reference type whose header is invalid in a discovering job
  function automatic void make_bad_reference(int unsigned which);
    logic            [15:0] granules;
    logic            [63:0] bitmap;
    logic            [63:0] word0;
    longint unsigned        desc;
    longint unsigned        at;
    ref_type_e              kind;
    int unsigned            g;
    kind     = ($urandom_range(0, 1) != 0) ? RefWeak : RefSoft;
    g        = $urandom_range(2, (slot_bytes == 8) ? 20 : 12);
    granules = 16'(g + 1 + $urandom_range(0, 4));
    bitmap   = random_bitmap();
    bitmap[referent_bit(g)] = 1'b1;
    case (which)
      0: word0 = reference_word(RefInvalid, g, granules);
      1: word0 = reference_word(kind, g, granules, 1'b1);
      2: word0 = reference_word(kind, 0, granules);
      3: word0 = reference_word(kind, g, 16'(g));
      4: word0 = reference_word(kind, g, 16'($urandom_range(1, g - 1)));
      5: begin
        bitmap[referent_bit(g)] = 1'b0;
        word0 = reference_word(kind, g, granules);
      end
      default: begin
        // g of 16 or more, which the compressed bitmap cannot name
        g        = $urandom_range(16, 31);
        granules = 16'(g + 1 + $urandom_range(0, 4));
        bitmap   = {$urandom, $urandom} | 64'h5555_5555_5555_5554;
        word0    = reference_word(kind, g, granules);
      end
    endcase
    if (which == 1) desc = new_desc(word0, new_list(3, 16 * longint'(granules)));
    else desc = new_desc(word0, bitmap);
    granules = read64(desc) [31:16];
    at = place(desc, $urandom, 16 * longint'(granules));
    fill_slots(at, 8, 16 * longint'(granules));
  endfunction

  // Reference objects of both kinds at every header place and referent line,
  // timestamps on every side of the clock, every invalid reference header,
  // and other objects between them, whose types carry random reference
  // fields.
  function automatic void build_references(logic compressed, int unsigned rounds, int unsigned others);
    int unsigned most;
    reset_heap(compressed);
    built_kinds.delete();
    ctx.soft_clock = {$urandom_range(2, 32'hFFFF_FFFD), $urandom_range(1001, 32'hFFFF_FFFD)};
    most = compressed ? 15 : 31;
    for (int unsigned r = 0; r < rounds; r++) begin
      for (int unsigned pos = 0; pos < 4; pos++) begin
        for (int unsigned line = 0; line < 3; line++) begin
          int unsigned g;
          // the referent in the header line, the next line, or further on
          if (line == 0 && pos == 3) continue;
          case (line)
            0:       g = $urandom_range(1, 3 - pos);
            1:       g = $urandom_range(4 - pos, 7 - pos);
            default: g = $urandom_range(8 - pos, most);
          endcase
          void'(make_reference(RefWeak, pos, g, $urandom_range(0, StampKinds - 1)));
          void'(make_reference(RefSoft, pos, g, (r * 12 + pos * 3 + line) % StampKinds));
        end
      end
    end
    for (int unsigned which = 0; which < 7; which++) begin
      for (int unsigned k = 0; k < 3; k++) make_bad_reference(which);
    end
    add_random(others);
    objects.shuffle();
    close_heap(1'b0);
  endfunction

  // ==========================================================================
  // Expected results
  // ==========================================================================

  int unsigned expect_refs   [logic [63:0]];
  int unsigned expect_clears [logic [63:0]];
  int unsigned expect_bad    [logic [63:0]];
  int unsigned expect_adds   [string];
  int unsigned expect_conts  [logic [63:0]];
  int unsigned expect_allocs [logic [63:0]];
  int unsigned got_refs      [logic [63:0]];
  int unsigned got_clears    [logic [63:0]];
  int unsigned got_bad       [logic [63:0]];
  int unsigned got_adds      [string];
  int unsigned got_conts     [logic [63:0]];
  int unsigned got_allocs    [logic [63:0]];
  int unsigned expect_tags   [string];
  int unsigned got_tags      [string];
  int unsigned tag_count;
  int unsigned adds_seen     [logic [63:0]];
  int unsigned header_lines  [longint unsigned];
  int unsigned object_pops;
  int unsigned cont_pops;
  int unsigned add_count;
  int unsigned ref_count;
  int unsigned valid_objects;

  function automatic string add_key(int unsigned slot, region_t region, logic [35:0] bytes, logic ok);
    return ok ? $sformatf("slot %0d region %h, %0d bytes", slot, region, bytes)
              : $sformatf("slot %0d region %h, bad", slot, region);
  endfunction

  function automatic logic [63:0] cont_key(int unsigned slot, logic [23:0] chunk, granule_t granule);
    return key(slot, {4'd0, chunk, granule});
  endfunction

  function automatic string tag_key(int unsigned slot, logic [63:0] value, ref_list_e list,
                                    granule_t holder);
    return $sformatf("slot %0d value %h, %s list, holder %h", slot, value,
                     (list == ListWeak) ? "weak" : "soft", holder);
  endfunction

  // The referent of a weak reference is tagged, and that of a soft one while
  // its timestamp is below the soft clock. Otherwise it is an ordinary slot.
  function automatic void expect_referent(longint unsigned offset, int unsigned g, ref_type_e kind);
    logic [63:0] stamp;
    string       name;
    stamp = read64(offset + 16 * g + 8);
    if (kind == RefWeak || stamp < ctx_of(cur).soft_clock) begin
      name = tag_key(cur, read_slot(offset + 16 * g), (kind == RefWeak) ? ListWeak : ListSoft,
                     granule_t'(offset >> 4));
      expect_tags[name]++;
    end else begin
      expect_slot(offset + 16 * g);
    end
  endfunction

  function automatic void expect_slot(longint unsigned offset);
    logic [63:0] value;
    value = read_slot(offset);
    if (value != '0) expect_refs[key(cur, value)]++;
  endfunction

  function automatic void expect_chunk(longint unsigned offset, logic [31:0] length, longint unsigned chunk);
    longint unsigned first;
    longint unsigned last;
    first = chunk * ChunkElements;
    last  = first + ChunkElements;
    if (last > longint'(length)) last = longint'(length);
    for (longint unsigned k = first; k < last; k++) expect_slot(offset + 16 + k * slot_bytes);
    if (longint'(length) > last) expect_conts[cont_key(cur, 24'(chunk + 1), granule_t'(offset >> 4))]++;
  endfunction

  // the object checks and slots of the object format, for one popped object
  function automatic void expect_object(longint unsigned offset);
    logic            [63:0] header;
    longint unsigned        desc;
    logic            [63:0] word0;
    logic            [63:0] word1;
    logic            [31:0] length;
    logic            [31:0] count;
    longint unsigned        size;
    longint unsigned        limit;
    logic                   bad;
    obj_kind_e              kind;
    region_t                region;
    ref_type_e              ref_kind;
    int unsigned            g;

    limit  = longint'(ctx_of(cur).heap_limit);
    region = region_t'(offset >> 20);
    header = read64(offset);
    length = read64(offset + 8) [31:0];
    desc   = longint'(header[40:0]);
    bad    = (desc[3:0] != 0) || (desc + 16 > limit);
    word0  = bad ? '0 : read64(desc);
    word1  = bad ? '0 : read64(desc + 8);
    kind   = obj_kind_e'(word0[9:8]);
    // reference fields count only for an instance in a discovering job
    ref_kind = RefNone;
    g        = int'(word0[38:34]);
    if (ctx_of(cur).discover && kind == KindInstance) ref_kind = ref_type_e'(word0[33:32]);
    count  = '0;
    size   = 0;
    expect_allocs[key(cur, 64'(region))]++;
    if (!bad) begin
      bad = (word0[7:0] != TypeDescCode) || (kind == KindInvalid)
            || (kind == KindInstance && word0[31:16] == '0);
    end
    if (!bad && ref_kind == RefInvalid) bad = 1'b1;
    if (!bad && ref_kind inside {RefSoft, RefWeak}) begin
      bad = word0[10] || (g == 0) || (g >= int'(word0[31:16]))
            || ((slot_bytes == 4) ? ((g > 15) || !word1[4*g]) : !word1[2*g]);
    end
    if (!bad && kind == KindInstance && word0[10]) begin
      bad = (word1[5:0] != '0) || (word1 + 4 > limit);
      if (!bad) begin
        count = read32(word1);
        bad   = (count > OffsetListMax) || (word1 + 4 + 4 * longint'(count) > limit);
      end
    end
    if (!bad) begin
      case (kind)
        KindInstance: size = 16 * longint'(word0[31:16]);
        KindRefArray: size = (16 + longint'(length) * slot_bytes + 15) & ~64'd15;
        default:      size = (16 + (longint'(length) << word0[13:12]) + 15) & ~64'd15;
      endcase
      bad = (offset + size > longint'(ctx_of(cur).tams));
    end
    if (bad) begin
      expect_clears[key(cur, 64'(offset >> 4))]++;
      expect_bad[key(cur, make_ref(offset))]++;
      expect_adds[add_key(cur, region, '0, 1'b0)]++;
      return;
    end
    valid_objects++;
    expect_adds[add_key(cur, region, 36'(size), 1'b1)]++;
    if (kind == KindInstance && !word0[10]) begin
      for (int unsigned i = 0; i < 64; i++) begin
        if (word1[i] && longint'(i) * slot_bytes < size) begin
          if (ref_kind inside {RefSoft, RefWeak} && i * slot_bytes == 16 * g) begin
            expect_referent(offset, g, ref_kind);
          end else begin
            expect_slot(offset + i * slot_bytes);
          end
        end
      end
    end else if (kind == KindInstance) begin
      for (longint unsigned j = 1; j <= longint'(count); j++) begin
        longint unsigned entry;
        entry = longint'(read32(word1 + 4 * j));
        if (entry < size) expect_slot(offset + (entry & ~longint'(slot_bytes - 1)));
      end
    end else if (kind == KindRefArray) begin
      expect_chunk(offset, length, 0);
    end
  endfunction

  function automatic void expect_entry(stack_entry_t entry);
    longint unsigned offset;
    int unsigned     keep_bytes;
    cur        = int'(entry.slot);
    keep_bytes = slot_bytes;
    slot_bytes = ctx_of(cur).compressed ? 4 : 8;
    offset     = longint'(entry.granule) << 4;
    header_lines[offset&~64'd63] = 1;
    if (entry.kind == EntryObject) begin
      object_pops++;
      expect_object(offset);
    end else begin
      cont_pops++;
      expect_chunk(offset, read32(offset + 8), longint'(entry.chunk));
    end
    cur        = 0;
    slot_bytes = keep_bytes;
  endfunction

  function automatic void clear_results();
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
    expect_tags.delete();
    got_tags.delete();
    tag_count = 0;
    adds_seen.delete();
    header_lines.delete();
    object_pops   = 0;
    cont_pops     = 0;
    add_count     = 0;
    ref_count     = 0;
    valid_objects = 0;
  endfunction

  // ==========================================================================
  // Memory model
  // ==========================================================================

  typedef struct {
    mem_rd_req_t req;
    longint      due;
    logic        err;
  } read_t;

  typedef struct {
    mem_rd_req_t req;
    longint      start;
    logic        err;
  } line_t;

  read_t       stored       [$];
  line_t       current;
  logic        id_busy      [64];
  int unsigned in_flight;
  int unsigned max_in_flight;
  int unsigned reads        [NumScanReads];
  longint      delivered    [NumScanReads];
  int unsigned req_rate;
  int unsigned min_latency;
  int unsigned max_latency;
  int unsigned start_gap;
  logic        hold         [NumScanReads];
  int unsigned slot_flight  [NumSlots];

  // A slot is dropped from its abort on, and the memory then delivers its
  // reads at once, without waiting for room, as the memory unit does.
  logic        dropped      [NumSlots];
  int          fault_kind;
  int unsigned fault_slot;
  int unsigned fault_rate;
  int unsigned faults;
  longint      fault_at;
  int          fault_poison;
  logic        fault_check  [3];
  addr_t       fault_expect [3];

  function automatic void memory_clear();
    stored.delete();
    in_flight = 0;
    for (int s = 0; s < NumSlots; s++) slot_flight[s] = 0;
    for (int i = 0; i < 64; i++) id_busy[i] = 1'b0;
  endfunction

  function automatic logic [255:0] beat_data(mem_rd_req_t req, longint unsigned delta);
    logic [255:0]    data;
    longint unsigned offset;
    int unsigned     keep;
    keep   = cur;
    cur    = int'(req.slot);
    offset = longint'(req.addr) - longint'(ctx_of(cur).heap_pa_base) + delta;
    for (int w = 0; w < 4; w++) data[64*w+:64] = read64(offset + 8 * w);
    cur = keep;
    return data;
  endfunction

  function automatic void check_request();
    longint unsigned offset;
    int unsigned     kind;
    job_ctx_t        job;
    job    = ctx_of(int'(rd_req.slot));
    kind   = int'(rd_req.id[5:4]);
    offset = longint'(rd_req.addr) - longint'(job.heap_pa_base);
    if (dropped[rd_req.slot]) fail($sformatf("read %h of a dropped slot", rd_req.addr));
    if (rd_req.rng != RngHeap) fail($sformatf("read %h of range class %0d", rd_req.addr, rd_req.rng));
    if (rd_req.addr < job.heap_pa_base || offset >= longint'(job.heap_limit)) begin
      fail($sformatf("read %h outside the heap of slot %0d", rd_req.addr, rd_req.slot));
    end
    if (rd_req.line ? (rd_req.addr[5:0] != '0) : (rd_req.addr[4:0] != '0)) begin
      fail($sformatf("read %h not aligned to its size", rd_req.addr));
    end
    if (kind >= NumScanReads) fail($sformatf("read id %h of no read kind", rd_req.id));
    if (kind == ScanReadHeader && !rd_req.line) fail("header read of 32 bytes");
    if (kind == ScanReadHeader && !header_lines.exists(offset)) begin
      fail($sformatf("header read %h of no popped entry", rd_req.addr));
    end
    if (id_busy[rd_req.id]) fail($sformatf("read id %h already in flight", rd_req.id));
    if (in_flight + 1 > ReadCap) fail($sformatf("%0d reads in flight", in_flight + 1));
  endfunction

  // one cycle of requests, stored lines, selection and beats
  function automatic void memory_step(logic [NumScanReads-1:0] room);
    int unsigned eligible[$];

    if (rd_req_valid && rd_req_ready) begin
      int   latency;
      logic err;
      check_request();
      latency = $urandom_range(min_latency, max_latency);
      err = (fault_kind == int'(rd_req.id[5:4])) && (fault_slot == int'(rd_req.slot))
            && (faults > 0) && ($urandom_range(0, 99) < fault_rate);
      if (err) faults--;
      stored.push_back('{req: rd_req, due: cycle + latency, err: err});
      id_busy[rd_req.id] = 1'b1;
      in_flight++;
      slot_flight[rd_req.slot]++;
      if (in_flight > max_in_flight) max_in_flight = in_flight;
      reads[rd_req.id[5:4]]++;
    end

    if (rd_rsp_valid && rd_rsp.last) begin
      id_busy[rd_rsp.id] = 1'b0;
      in_flight--;
      slot_flight[rd_rsp.slot]--;
    end

    // A line starts in a cycle in which its class has room and presents its
    // first beat in the next cycle. No line starts while the line whose first
    // beat is presented now still has its second beat to come.
    if (rd_rsp_valid && !rd_rsp.last) begin
      rd_rsp_valid <= 1'b1;
      rd_rsp.beat  <= 1'b1;
      rd_rsp.last  <= 1'b1;
      rd_rsp.slot  <= current.req.slot;
      rd_rsp.data  <= beat_data(current.req, 32);
      return;
    end

    // a faulted read, or one of a dropped slot, goes first and needs no room
    foreach (stored[i]) begin
      if (dropped[stored[i].req.slot] || (stored[i].err && stored[i].due <= cycle)) begin
        start_line(i);
        return;
      end
    end

    for (int k = 0; k < NumScanReads; k++) begin
      if (room[k] && !hold[k] && $urandom_range(0, 99) >= start_gap) begin
        foreach (stored[i]) begin
          if (stored[i].due <= cycle && stored[i].req.id[5:4] == 2'(k)) begin
            eligible.push_back(k);
            break;
          end
        end
      end
    end
    if (eligible.size() > 0) begin
      int unsigned k;
      int unsigned pick[$];
      int unsigned i;
      k = eligible[$urandom_range(0, eligible.size() - 1)];
      foreach (stored[j]) if (stored[j].due <= cycle && stored[j].req.id[5:4] == 2'(k)) pick.push_back(j);
      i = pick[$urandom_range(0, pick.size() - 1)];
      start_line(i);
    end else begin
      rd_rsp_valid <= 1'b0;
    end
  endfunction

  // first beat of a stored read; a faulted read has err or poison on every beat
  function automatic void start_line(int unsigned i);
    logic poison;
    current = '{req: stored[i].req, start: cycle, err: stored[i].err};
    stored.delete(i);
    delivered[current.req.id[5:4]]++;
    poison = current.err && ((fault_poison < 0) ? ($urandom_range(0, 1) != 0) : (fault_poison != 0));
    rd_rsp_valid  <= 1'b1;
    rd_rsp.id     <= current.req.id;
    rd_rsp.slot   <= current.req.slot;
    rd_rsp.beat   <= 1'b0;
    rd_rsp.last   <= !current.req.line;
    rd_rsp.err    <= current.err && !poison;
    rd_rsp.poison <= poison;
    rd_rsp.data   <= beat_data(current.req, 0);
    if (current.err) begin
      $display("%s: cycle %0d, %s read %h of slot %0d delivered with %s", case_name, cycle,
               kind_name(int'(current.req.id[5:4])), current.req.addr, current.req.slot,
               poison ? "poison" : "an error");
      fault_check[0]  = 1'b1;
      fault_expect[0] = current.req.addr;
      if (fault_at < 0) fault_at = cycle;
    end
  endfunction

  // lines of classes above the held one must not wait behind it
  longint hold_since;
  int     hold_class;

  function automatic void check_hold_progress();
    foreach (stored[i]) begin
      int unsigned k;
      k = int'(stored[i].req.id[5:4]);
      if (k > hold_class && stored[i].due + HoldGrace < cycle) begin
        fail($sformatf("line %h of read kind %0d waited %0d cycles while kind %0d was held",
                       stored[i].req.addr, k, cycle - stored[i].due, hold_class));
        break;
      end
    end
  endfunction

  // ==========================================================================
  // Stack model and sinks
  // ==========================================================================

  stack_entry_t stack        [$];
  logic         stack_on;
  logic         follow;
  int unsigned  pop_rate;
  int unsigned  sink_rate;
  logic         bursts;
  int unsigned  closed       [6];
  logic         alloc_open;
  logic         marked       [longint unsigned];

  function automatic stack_entry_t object_entry(longint unsigned offset);
    stack_entry_t entry;
    entry         = '0;
    entry.kind    = EntryObject;
    entry.granule = granule_t'(offset >> 4);
    return entry;
  endfunction

  // a slot that names an unmarked object of the heap is marked and pushed
  function automatic void follow_ref(ref_t value);
    longint unsigned offset;
    if (ctx.compressed) offset = longint'(value[31:0]) << 3;
    else offset = value - ctx.heap_va_base;
    if (object_index.exists(offset) && !marked.exists(offset)) begin
      marked[offset] = 1'b1;
      stack.push_back(object_entry(offset));
    end
  endfunction

  function automatic void stack_step(logic popped);
    if (!stack_on) begin
      pop_valid <= 1'b0;
    end else if (popped || !pop_valid) begin
      if (stack.size() > 0 && ($urandom % 100) < pop_rate) begin
        int unsigned i;
        i = $urandom_range(0, stack.size() - 1);
        pop_valid <= 1'b1;
        pop_entry <= stack[i];
        stack.delete(i);
      end else begin
        pop_valid <= 1'b0;
      end
    end
  endfunction

  // with bursts, a side also closes for 20 to 400 cycles now and then
  function automatic logic open_side(int side, int unsigned rate);
    if (closed[side] > 0) begin
      closed[side]--;
      return 1'b0;
    end
    if (bursts && ($urandom % 1000) < 4) closed[side] = $urandom_range(20, 400);
    return ($urandom % 100) < rate;
  endfunction

  // the live-byte unit takes no allocation in a cycle with an add offered
  assign alloc_ready = alloc_open && !add_valid;

  function automatic void sinks_step();
    cont_ready   <= open_side(0, sink_rate);
    ref_ready    <= open_side(1, sink_rate);
    clear_ready  <= open_side(2, sink_rate);
    alloc_open   <= open_side(3, sink_rate);
    add_ready    <= open_side(4, sink_rate);
    rd_req_ready <= open_side(5, req_rate);
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================

  longint      work;
  logic        running;
  logic        aborted;
  logic        two_slot;
  int unsigned fault_seen;
  int unsigned abort_cycles;
  longint      last_progress;
  longint      first_pop;
  longint      last_add;
  logic        held_ref;
  logic        held_cont;
  logic        held_clear;
  logic        held_alloc;
  logic        held_add;
  logic        held_req;
  ref_t        last_ref;
  stack_entry_t last_cont;
  granule_t    last_clear;
  region_t     last_alloc;
  logic [56:0] last_add_fields;
  mem_rd_req_t last_req;

  function automatic logic any_output();
    return ref_valid || cont_valid || clear_valid || add_valid || alloc_valid || bad_valid
           || rd_req_valid;
  endfunction

  // valid held and payload stable until ready
  function automatic void check_channels();
    // an item of a dropped slot may be withdrawn
    if (held_ref && !dropped[ref_slot] && !(ref_valid && ref_value == last_ref)) fail("reference withdrawn or changed");
    if (held_cont && !dropped[last_cont.slot] && !(cont_valid && cont_entry == last_cont)) fail("continuation withdrawn or changed");
    if (held_clear && !dropped[clear_slot] && !(clear_valid && clear_granule == last_clear)) fail("clear withdrawn or changed");
    if (held_alloc && !dropped[alloc_slot] && !(alloc_valid && alloc_region == last_alloc)) fail("live allocation withdrawn or changed");
    if (held_add && !dropped[add_slot] && !(add_valid && {add_region, add_bytes, add_ok} == last_add_fields)) begin
      fail("live add withdrawn or changed");
    end
    if (held_req && !dropped[last_req.slot] && !(rd_req_valid && rd_req == last_req)) fail("read request withdrawn or changed");
    held_ref        = ref_valid && !ref_ready;
    held_cont       = cont_valid && !cont_ready;
    held_clear      = clear_valid && !clear_ready;
    held_alloc      = alloc_valid && !alloc_ready;
    held_add        = add_valid && !add_ready;
    held_req        = rd_req_valid && !rd_req_ready;
    last_ref        = ref_value;
    last_cont       = cont_entry;
    last_clear      = clear_granule;
    last_alloc      = alloc_region;
    last_add_fields = {add_region, add_bytes, add_ok};
    last_req        = rd_req;
  endfunction

  function automatic void clear_channels();
    held_ref   = 1'b0;
    held_cont  = 1'b0;
    held_clear = 1'b0;
    held_alloc = 1'b0;
    held_add   = 1'b0;
    held_req   = 1'b0;
  endfunction

  function automatic void check_unknown();
    if ($isunknown({pop_ready, cont_valid, ref_valid, clear_valid, alloc_valid, add_valid,
                    rd_req_valid, rd_room, bad_valid, work_inc, work_dec})) begin
      fail("control output unknown");
    end
  endfunction

  // outputs of a cycle into the scoreboard and the work count
  int unsigned drop_age     [NumSlots];
  longint      slot_work    [NumSlots];
  int unsigned slot_pops    [NumSlots];
  int unsigned slot_adds    [NumSlots];

  // nothing of a slot leaves the scanner from the cycle after its abort
  function automatic void check_dropped(logic valid, slot_t slot, string what);
    if (valid && dropped[slot] && drop_age[slot] > 1) begin
      fail($sformatf("%s of slot %0d after its abort", what, slot));
    end
  endfunction

  function automatic void capture();
    longint adds;
    longint removes;
    logic   pop_done;
    logic   busy;

    check_dropped(ref_valid, ref_slot, "reference");
    check_dropped(cont_valid, cont_entry.slot, "continuation");
    check_dropped(clear_valid, clear_slot, "clear");
    check_dropped(alloc_valid, alloc_slot, "live allocation");
    check_dropped(add_valid, add_slot, "live add");
    check_dropped(bad_valid, bad_slot, "bad reference");
    check_dropped(rd_req_valid, rd_req.slot, "read");
    for (int s = 0; s < NumSlots; s++) begin
      if (dropped[s] && drop_age[s] > 1 && (work_inc[s] != '0 || work_dec[s] != '0)) begin
        fail($sformatf("work counted for slot %0d after its abort", s));
      end
    end

    pop_done = pop_valid && pop_ready;
    if (pop_done && !dropped[pop_entry.slot]) begin
      expect_entry(pop_entry);
      slot_pops[pop_entry.slot] += (pop_entry.kind == EntryObject);
      if (first_pop < 0) first_pop = cycle;
    end
    if (ref_valid && ref_ready) begin
      if (ctx_of(ref_slot).compressed && ref_value[63:32] != '0) begin
        fail($sformatf("compressed reference %h", ref_value));
      end
      if (ref_tag.valid) begin
        string name;
        if (!ctx_of(ref_slot).discover) fail($sformatf("referent %h tagged in a job that does not discover", ref_value));
        name = tag_key(ref_slot, ref_value, ref_tag.list, ref_tag.holder);
        got_tags[name]++;
        tag_count++;
      end else if (ref_value != '0) begin
        got_refs[key(ref_slot, ref_value)]++;
      end
      ref_count++;
      if (follow) follow_ref(ref_value);
    end
    if (cont_valid && cont_ready) begin
      if (cont_entry.kind != EntryContinuation || cont_entry.chunk == '0) begin
        fail($sformatf("pushed entry %h is not a continuation", cont_entry));
      end
      got_conts[cont_key(cont_entry.slot, cont_entry.chunk, cont_entry.granule)]++;
      stack.push_back(cont_entry);
    end
    if (clear_valid && clear_ready) got_clears[key(clear_slot, 64'(clear_granule))]++;
    if (bad_valid) got_bad[key(bad_slot, bad_ref)]++;
    if (alloc_valid && alloc_ready) got_allocs[key(alloc_slot, 64'(alloc_region))]++;
    if (add_valid && add_ready) begin
      logic [63:0] region_key;
      region_key = key(add_slot, 64'(add_region));
      if (!got_allocs.exists(region_key)
          || (adds_seen.exists(region_key) && adds_seen[region_key] >= got_allocs[region_key])) begin
        fail($sformatf("live add for region %h of slot %0d ahead of its allocation", add_region, add_slot));
      end
      adds_seen[region_key]++;
      got_adds[add_key(add_slot, add_region, add_bytes, add_ok)]++;
      add_count++;
      slot_adds[add_slot]++;
      last_add = cycle;
    end

    // A continuation held by the stack is outside the scanner, so it leaves the
    // count when the stack takes it and comes back when it is popped. A
    // dropped slot's count starts again at its load.
    busy = ref_valid || cont_valid || clear_valid || add_valid || bad_valid || rd_req_valid;
    for (int s = 0; s < NumSlots; s++) begin
      busy = busy || (slot_flight[s] > 0 && !dropped[s]);
    end
    adds = 0;
    for (int s = 0; s < NumSlots; s++) begin
      longint slot_adds_now;
      longint slot_removes;
      if (dropped[s]) begin
        slot_work[s] = 0;
        continue;
      end
      slot_adds_now = longint'(pop_done && pop_entry.slot == slot_t'(s)) + longint'(work_inc[s]);
      slot_removes  = longint'(work_dec[s]) + longint'(add_valid && add_ready && add_slot == slot_t'(s))
                    + longint'(clear_valid && clear_ready && clear_slot == slot_t'(s))
                    + longint'(cont_valid && cont_ready && cont_entry.slot == slot_t'(s));
      adds += slot_work[s] + slot_adds_now;
      slot_work[s] += slot_adds_now - slot_removes;
      if (slot_work[s] < 0) begin
        fail($sformatf("work count %0d of slot %0d", slot_work[s], s));
        slot_work[s] = 0;
      end
    end
    if (busy && adds == 0) fail("work count zero while the scanner is busy");
    work = slot_work[0] + slot_work[1];
    removes = 0;

    if (pop_done || (ref_valid && ref_ready) || (cont_valid && cont_ready)
        || (clear_valid && clear_ready) || (alloc_valid && alloc_ready) || (add_valid && add_ready)
        || (rd_req_valid && rd_req_ready) || rd_rsp_valid || bad_valid) begin
      last_progress = cycle;
    end
  endfunction

  // The fault address of a faulted read is taken three cycles after its first
  // beat is driven, as the memory unit takes it in the cycle after it
  // reports the fault.
  function automatic void check_fault();
    if (fault_check[2] && fault_addr != fault_expect[2]) begin
      fail($sformatf("fault address %h, read issued at %h", fault_addr, fault_expect[2]));
    end
    if (fault_check[2]) fault_seen++;
    fault_check[2]  = fault_check[1];
    fault_expect[2] = fault_expect[1];
    fault_check[1]  = fault_check[0];
    fault_expect[1] = fault_expect[0];
    fault_check[0]  = 1'b0;
  endfunction

  // a faulted slot is aborted a few cycles after its first fault, as the job unit would
  function automatic void fault_abort();
    if (fault_at >= 0 && cycle - fault_at >= AbortDelay && !dropped[fault_slot]) begin
      drop_slot(fault_slot);
    end
  endfunction

  // the abort is driven after the clock edge, so the design sees it from the next one
  function automatic void drop_slot(int unsigned slot);
    dropped[slot]  = 1'b1;
    drop_age[slot] = 0;
    if (slot == 0) job_abort <= 1'b1;
    else abort1 <= 1'b1;
    for (int i = stack.size() - 1; i >= 0; i--) begin
      if (int'(stack[i].slot) == slot) stack.delete(i);
    end
  endfunction

  always @(posedge clk) begin
    logic popped;
    cycle++;
    popped = pop_valid && pop_ready && rst_n;
    for (int s = 0; s < NumSlots; s++) if (dropped[s]) drop_age[s]++;
    if (!rst_n) begin
      memory_clear();
      clear_channels();
      rd_rsp_valid <= 1'b0;
      stack_step(1'b0);
    end else if ((job_abort || job_load) && !two_slot) begin
      // Nothing of a dropped job is delivered or counted. Its reads in flight
      // are delivered and dropped.
      if (job_abort) begin
        abort_cycles++;
        if (abort_cycles > 1 && !pop_ready) fail("pop not ready during an abort");
        if (abort_cycles > 1 && any_output()) fail("output during an abort");
        dropped[0] = 1'b1;
        memory_step(rd_room);
      end else begin
        memory_clear();
        rd_rsp_valid <= 1'b0;
      end
      clear_channels();
      work = 0;
      stack_step(popped);
    end else begin
      check_unknown();
      abort_cycles = 0;
      if (aborted) begin
        if (any_output()) fail("output after an abort");
        memory_step(rd_room);
        stack_step(popped);
      end else begin
        check_channels();
        capture();
        check_fault();
        memory_step(rd_room);
        stack_step(popped);
        fault_abort();
        if (hold_class >= 0 && cycle - hold_since > HoldGrace) check_hold_progress();
      end
      if (running && cycle - last_progress > StallLimit) begin
        fail($sformatf("no progress for %0d cycles", StallLimit));
        running = 1'b0;
      end
    end
    sinks_step();
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  function automatic void compare(string what, int unsigned want[logic [63:0]],
                                  int unsigned got[logic [63:0]]);
    int unsigned shown;
    int unsigned want_total;
    int unsigned got_total;
    shown      = 0;
    want_total = 0;
    got_total  = 0;
    foreach (want[k]) begin
      want_total += want[k];
      if (!got.exists(k) || got[k] != want[k]) begin
        if (shown++ < 4) fail($sformatf("%s %h: %0d expected, %0d seen", what, k, want[k], got.exists(k) ? got[k] : 0));
      end
    end
    foreach (got[k]) begin
      got_total += got[k];
      if (!want.exists(k)) begin
        if (shown++ < 4) fail($sformatf("%s %h: none expected, %0d seen", what, k, got[k]));
      end
    end
    if (shown > 0) fail($sformatf("%s: %0d expected, %0d seen, %0d values differ", what, want_total, got_total, shown));
  endfunction

  function automatic void compare_adds();
    int unsigned shown;
    shown = 0;
    foreach (expect_adds[k]) begin
      if (!got_adds.exists(k) || got_adds[k] != expect_adds[k]) begin
        if (shown++ < 4) fail($sformatf("live add %s: %0d expected, %0d seen", k, expect_adds[k], got_adds.exists(k) ? got_adds[k] : 0));
      end
    end
    foreach (got_adds[k]) begin
      if (!expect_adds.exists(k)) begin
        if (shown++ < 4) fail($sformatf("live add %s: none expected, %0d seen", k, got_adds[k]));
      end
    end
  endfunction

  function automatic void compare_tags();
    int unsigned shown;
    shown = 0;
    foreach (expect_tags[k]) begin
      if (!got_tags.exists(k) || got_tags[k] != expect_tags[k]) begin
        if (shown++ < 4) fail($sformatf("tagged %s: %0d expected, %0d seen", k, expect_tags[k], got_tags.exists(k) ? got_tags[k] : 0));
      end
    end
    foreach (got_tags[k]) begin
      if (!expect_tags.exists(k)) begin
        if (shown++ < 4) fail($sformatf("tagged %s: none expected, %0d seen", k, got_tags[k]));
      end
    end
  endfunction

  // the present heap becomes slot 1's own job, at its own device base
  function automatic void move_heap_to_slot1();
    ctx1              = ctx;
    ctx1.heap_pa_base = PaBase1;
    heap[1]           = heap[0];
    objects1          = objects;
    own_heap1         = 1'b1;
  endfunction

  // the results of a dropped slot are not compared
  function automatic void forget_slot(int unsigned slot, ref int unsigned counts[logic [63:0]]);
    logic [63:0] keys[$];
    foreach (counts[k]) if (key_slot.exists(k) && key_slot[k] == (slot != 0)) keys.push_back(k);
    foreach (keys[i]) counts.delete(keys[i]);
  endfunction

  function automatic void check_job();
    for (int s = 0; s < NumSlots; s++) begin
      if (dropped[s] && two_slot) begin
        string names[$];
        forget_slot(s, expect_refs);
        forget_slot(s, got_refs);
        forget_slot(s, expect_clears);
        forget_slot(s, got_clears);
        forget_slot(s, expect_bad);
        forget_slot(s, got_bad);
        forget_slot(s, expect_conts);
        forget_slot(s, got_conts);
        forget_slot(s, expect_allocs);
        forget_slot(s, got_allocs);
        foreach (expect_adds[k]) if (k.substr(0, 6) == $sformatf("slot %0d ", s)) names.push_back(k);
        foreach (got_adds[k]) if (k.substr(0, 6) == $sformatf("slot %0d ", s)) names.push_back(k);
        foreach (names[i]) begin
          expect_adds.delete(names[i]);
          got_adds.delete(names[i]);
        end
        names.delete();
        foreach (expect_tags[k]) if (k.substr(0, 6) == $sformatf("slot %0d ", s)) names.push_back(k);
        foreach (got_tags[k]) if (k.substr(0, 6) == $sformatf("slot %0d ", s)) names.push_back(k);
        foreach (names[i]) begin
          expect_tags.delete(names[i]);
          got_tags.delete(names[i]);
        end
      end
    end
    compare("slot reference", expect_refs, got_refs);
    compare("continuation", expect_conts, got_conts);
    compare("clear", expect_clears, got_clears);
    compare("bad reference", expect_bad, got_bad);
    compare("live allocation", expect_allocs, got_allocs);
    compare_adds();
    compare_tags();
    if (work != 0) fail($sformatf("work count %0d at idle", work));
    if (in_flight != 0) fail($sformatf("%0d reads in flight at idle", in_flight));
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  function automatic void set_timing(int unsigned requests, int unsigned sinks, int unsigned pops,
                                     int unsigned low, int unsigned high, int unsigned gap);
    req_rate     = requests;
    sink_rate    = sinks;
    pop_rate     = pops;
    min_latency  = low;
    max_latency  = high;
    start_gap    = gap;
  endfunction

  function automatic string kind_name(int unsigned kind);
    case (kind)
      ScanReadHeader: return "header";
      ScanReadFill:   return "fill";
      default:        return "slot";
    endcase
  endfunction

  // scoreboard, stack and memory counters for a new job
  function automatic void prepare_job(string name);
    case_name = name;
    clear_results();
    key_slot.delete();
    stack.delete();
    marked.delete();
    foreach (objects[k]) begin
      stack.push_back(object_entry(objects[k]));
      marked[objects[k]] = 1'b1;
    end
    for (int k = 0; k < NumScanReads; k++) begin
      reads[k]     = 0;
      delivered[k] = 0;
      hold[k]      = 1'b0;
    end
    hold_class    = -1;
    max_in_flight = 0;
    first_pop     = -1;
    last_add      = 0;
    work          = 0;
    aborted       = 1'b0;
    fault_at      = -1;
    fault_seen    = 0;
    for (int s = 0; s < NumSlots; s++) begin
      dropped[s]   = 1'b0;
      drop_age[s]  = 0;
      slot_work[s] = 0;
      slot_pops[s] = 0;
      slot_adds[s] = 0;
    end
    // the second slot runs a copy of the job in its own image, or a job of its own
    if (two_slot) begin
      if (!own_heap1) objects1 = objects;
      foreach (objects1[k]) begin
        stack_entry_t entry;
        entry      = object_entry(objects1[k]);
        entry.slot = 1'b1;
        stack.insert($urandom_range(0, stack.size()), entry);
      end
    end
  endfunction

  // Slot 1 gets a copy of slot 0's heap at its own bases, with a new
  // reference bitmap in every bitmap descriptor, so that a descriptor of one
  // slot taken for the other shows up in the references.
  function automatic void copy_heap_to_slot1();
    own_heap1         = 1'b0;
    ctx1              = ctx;
    ctx1.heap_pa_base = PaBase1;
    ctx1.heap_va_base = VaBase1;
    heap[1]           = heap[0];
    cur               = 1;
    foreach (desc_used[at]) begin
      logic [63:0] word0;
      word0 = read64(at);
      if (word0[9:8] == KindInstance && !word0[10]) write64(at + 8, random_bitmap());
    end
    cur = 0;
  endfunction

  task automatic load_job(string name);
    @(negedge clk);
    stack_on  = 1'b0;
    job_abort = 1'b0;
    abort1    = 1'b0;
    @(negedge clk);
    prepare_job(name);
    $display("%s: cycle %0d, device base %h, host-virtual base %h, limit %h, TAMS %h", name, cycle,
             ctx.heap_pa_base, ctx.heap_va_base, ctx.heap_limit, ctx.tams);
    if (in_flight != 0) fail($sformatf("%0d reads of the last job still in flight at the load", in_flight));
    job_abort = 1'b0;
    abort1    = 1'b0;
    job_load  = 1'b1;
    load1     = two_slot;
    @(negedge clk);
    job_load      = 1'b0;
    load1         = 1'b0;
    stack_on      = 1'b1;
    running       = 1'b1;
    last_progress = cycle;
  endtask

  function automatic logic job_idle();
    logic idle;
    idle = stack.size() == 0 && !pop_valid && !any_output();
    for (int s = 0; s < NumSlots; s++) begin
      if (!dropped[s]) idle = idle && slot_adds[s] == slot_pops[s] && slot_flight[s] == 0;
    end
    return idle;
  endfunction

  task automatic finish_job();
    int unsigned quiet;
    longint      start;
    quiet = 0;
    start = cycle;
    while (running && quiet < QuietCycles) begin
      @(negedge clk);
      quiet = job_idle() ? quiet + 1 : 0;
      if (cycle - start > JobLimit) begin
        fail($sformatf("job not finished after %0d cycles", JobLimit));
        running = 1'b0;
      end
    end
    if (!running) begin
      // a hung job is reset, so the cases after it still run
      fail($sformatf("job stopped: %0d of %0d live adds, %0d entries on the stack, %0d reads in flight",
                     add_count, object_pops, stack.size(), in_flight));
      foreach (stored[i]) begin
        $display("  stored read %h id %h due %0d, room %b", stored[i].req.addr, stored[i].req.id,
                 stored[i].due, rd_room);
      end
      stack_on = 1'b0;
      rst_n    = 1'b0;
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      @(negedge clk);
      return;
    end
    running = 1'b0;
    check_job();
    $display("%s: %0d objects (%0d valid), %0d types, %0d continuations, %0d references, reads %0d/%0d/%0d, %0d in flight at most, %0d cycles",
             case_name, object_pops, valid_objects, desc_used.size(), cont_pops, ref_count,
             reads[ScanReadHeader], reads[ScanReadFill], reads[ScanReadSlot], max_in_flight,
             last_add - first_pop);
  endtask

  task automatic run_hold(int unsigned kind);
    longint at_start[NumScanReads];
    repeat (HoldStart) @(negedge clk);
    for (int k = 0; k < NumScanReads; k++) at_start[k] = delivered[k];
    hold[kind] = 1'b1;
    hold_class = kind;
    hold_since = cycle;
    repeat (HoldCycles) @(negedge clk);
    if (delivered[kind] != at_start[kind]) fail($sformatf("%s line delivered while held", kind_name(kind)));
    $display("%s: lines delivered while held: %0d header, %0d fill, %0d slot", case_name,
             delivered[ScanReadHeader] - at_start[ScanReadHeader],
             delivered[ScanReadFill] - at_start[ScanReadFill],
             delivered[ScanReadSlot] - at_start[ScanReadSlot]);
    hold[kind] = 1'b0;
    hold_class = -1;
  endtask

  // The stack keeps offering entries during a long abort, and stops before
  // the abort ends so that no entry is popped after it.
  task automatic run_abort(string name, logic compressed, int unsigned delay, int unsigned length);
    build_mixed(compressed, 150);
    load_job(name);
    repeat (delay) @(negedge clk);
    running   = 1'b0;
    job_abort = 1'b1;
    if (length > 4) repeat (length - 4) @(negedge clk);
    stack_on = 1'b0;
    repeat ((length > 4) ? 4 : length) @(negedge clk);
    stack.delete();
    job_abort = 1'b0;
    aborted   = 1'b1;
    repeat (300) @(negedge clk);
  endtask

  // One job of reference objects in one mode, discovering and then not on
  // the same heap, and with the soft clock at both ends.
  task automatic run_references(logic compressed);
    string mode;
    mode = compressed ? "compressed" : "64-bit";
    set_timing(70, 70, 80, 2, 200, 25);
    build_references(compressed, 3, 80);
    foreach (built_kinds[k]) $display("references %s: %0d built, %s", mode, built_kinds[k], k);
    ctx.discover = 1'b1;
    load_job($sformatf("references %s", mode));
    finish_job();
    if (expect_tags.size() == 0) fail("no referent to tag");
    $display("%s: %0d referents tagged", case_name, tag_count);
    ctx.discover = 1'b0;
    load_job($sformatf("references %s, not discovering", mode));
    finish_job();
    ctx.discover   = 1'b1;
    ctx.soft_clock = '0;
    load_job($sformatf("references %s, soft clock zero", mode));
    finish_job();
    ctx.soft_clock = '1;
    load_job($sformatf("references %s, soft clock at the top", mode));
    finish_job();
  endtask

  // a faulted slot line of each slot, delivered with poison and with an error
  task automatic run_slot_faults();
    two_slot = 1'b1;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      for (int unsigned poison = 0; poison < 2; poison++) begin
        set_timing(80, 80, 80, 20, 150, 10);
        build_mixed(slot[0], 100);
        copy_heap_to_slot1();
        fault_kind   = int'(ScanReadSlot);
        fault_slot   = slot;
        fault_rate   = 20;
        faults       = 1;
        fault_poison = int'(poison);
        load_job($sformatf("two slots, slot line of slot %0d %s", slot, (poison != 0) ? "poisoned" : "with an error"));
        finish_job();
        if (fault_seen == 0) fail("no faulted read was delivered");
        fault_kind   = -1;
        faults       = 0;
        fault_poison = -1;
      end
    end
    two_slot = 1'b0;
  endtask

  // slot 0 not discovering on a heap of its own while slot 1 discovers
  task automatic run_references_two_slots();
    two_slot = 1'b1;
    set_timing(70, 70, 80, 2, 200, 25);
    build_references(1'b1, 2, 40);
    ctx.discover = 1'b1;
    move_heap_to_slot1();
    build_mixed(1'b0, 120);
    load_job("two slots, slot 1 discovers");
    finish_job();
    if (expect_tags.size() == 0) fail("no referent to tag");
    two_slot = 1'b0;
  endtask

  int unsigned throughput;

  initial begin
    cycle        = 0;
    errors       = 0;
    case_name    = "reset";
    rst_n        = 1'b0;
    job_load     = 1'b0;
    job_abort    = 1'b0;
    ctx          = '0;
    ctx1         = '0;
    load1        = 1'b0;
    abort1       = 1'b0;
    split        = 1'b0;
    two_slot     = 1'b0;
    own_heap1    = 1'b0;
    fault_kind   = -1;
    fault_slot   = 0;
    fault_rate   = 0;
    faults       = 0;
    fault_at     = -1;
    fault_seen   = 0;
    cur          = 0;
    fault_poison = -1;
    for (int k = 0; k < 3; k++) fault_check[k] = 1'b0;
    for (int k = 0; k < NumSlots; k++) begin
      dropped[k]   = 1'b0;
      drop_age[k]  = 0;
      slot_work[k] = 0;
    end
    pop_valid    = 1'b0;
    pop_entry    = '0;
    rd_rsp_valid = 1'b0;
    rd_rsp       = '0;
    rd_req_ready = 1'b0;
    cont_ready   = 1'b0;
    ref_ready    = 1'b0;
    clear_ready  = 1'b0;
    alloc_open   = 1'b0;
    add_ready    = 1'b0;
    stack_on     = 1'b0;
    follow       = 1'b0;
    bursts       = 1'b0;
    running      = 1'b0;
    aborted      = 1'b0;
    abort_cycles = 0;
    hold_class   = -1;
    hold_since   = 0;
    slot_bytes   = 8;
    work         = 0;
    for (int k = 0; k < NumScanReads; k++) hold[k] = 1'b0;
    for (int side = 0; side < 6; side++) closed[side] = 0;
    memory_clear();
    clear_channels();
    clear_results();
    set_timing(100, 100, 100, 120, 120, 0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // with +references, only the discovery and slot line fault cases run
    if ($test$plusargs("references")) begin
      run_references(1'b0);
      run_references(1'b1);
      run_references_two_slots();
      run_slot_faults();
      if (errors == 0) $display("TEST PASSED");
      else $fatal(1, "TEST FAILED with %0d errors", errors);
      $finish;
    end

    // throughput: small instances, fixed latency, no backpressure
    build_throughput(2000);
    load_job("throughput");
    finish_job();
    throughput = 1000 * valid_objects / 32'(last_add - first_pop + 1);
    $display("throughput: %0d objects per 1000 cycles (target %0d)", throughput, ThroughputTarget);
    if (throughput < ThroughputTarget) fail($sformatf("%0d objects per 1000 cycles", throughput));

    // every kind in both modes, random timing
    set_timing(70, 70, 70, 2, 150, 0);
    build_mixed(1'b0, 150);
    load_job("mixed 64-bit");
    finish_job();
    set_timing(60, 50, 60, 2, 300, 50);
    build_mixed(1'b1, 150);
    load_job("mixed compressed");
    finish_job();

    // one read kind without room for thousands of cycles
    for (int unsigned kind = 0; kind < NumScanReads; kind++) begin
      set_timing(80, 70, 90, 20, 200, 25);
      build_mixed(kind[0], 250);
      load_job($sformatf("hold %s", kind_name(kind)));
      run_hold(kind);
      finish_job();
    end

    // offset lists of uncached types popped together under backpressure
    set_timing(30, 60, 100, 100, 300, 25);
    build_lists(1'b0, 60);
    load_job("lists 64-bit");
    finish_job();
    build_lists(1'b1, 60);
    load_job("lists compressed");
    finish_job();

    // one cache index shared by many types, short and long latency
    set_timing(90, 90, 100, 2, 40, 0);
    build_thrash(1'b0, 300, 24);
    load_job("thrash short latency");
    finish_job();
    set_timing(70, 80, 100, 100, 250, 25);
    build_thrash(1'b1, 300, 24);
    load_job("thrash long latency");
    finish_job();

    // long arrays of arrays, followed as the filter and mark-bit unit would
    follow = 1'b1;
    set_timing(40, 80, 90, 10, 250, 0);
    build_nested(1'b0, 4, 40);
    load_job("nested arrays 64-bit");
    finish_job();
    build_nested(1'b1, 4, 40);
    load_job("nested arrays compressed");
    finish_job();
    follow = 1'b0;

    // entries far apart, so the scanner drains between most of them
    set_timing(90, 90, 2, 2, 150, 0);
    build_mixed(1'b0, 60);
    load_job("trickle");
    finish_job();

    // heap offsets up to the largest limit of each mode
    set_timing(70, 70, 80, 2, 200, 25);
    build_mixed(1'b0, 150, 1'b1);
    load_job("wide 64-bit");
    finish_job();
    build_mixed(1'b1, 150, 1'b1);
    load_job("wide compressed");
    finish_job();

    // every side closed now and then for hundreds of cycles
    bursts = 1'b1;
    set_timing(80, 80, 80, 2, 200, 50);
    build_mixed(1'b0, 150);
    load_job("bursts 64-bit");
    finish_job();
    build_mixed(1'b1, 150);
    load_job("bursts compressed");
    finish_job();
    bursts = 1'b0;
    for (int side = 0; side < 6; side++) closed[side] = 0;

    // aborts early, in mid-job and late, each followed by a clean job
    set_timing(80, 70, 80, 2, 150, 25);
    run_abort("abort early", 1'b0, 40, 1);
    build_mixed(1'b1, 100);
    load_job("after early abort");
    finish_job();
    run_abort("abort", 1'b1, 1500, 20);
    build_mixed(1'b0, 100);
    load_job("after abort");
    finish_job();
    run_abort("abort late", 1'b0, $urandom_range(3000, 6000), 60);
    build_mixed(1'b1, 100);
    load_job("after late abort");
    finish_job();

    // reset in mid-job, a pop offered in the first cycle after it
    build_mixed(1'b1, 150);
    load_job("reset");
    repeat (1200) @(negedge clk);
    running  = 1'b0;
    rst_n    = 1'b0;
    stack_on = 1'b0;
    @(negedge clk);
    build_mixed(1'b0, 100);
    prepare_job("after reset");
    pop_rate = 100;
    stack_on = 1'b1;
    repeat (3) @(negedge clk);
    if (!pop_valid) fail("no pop offered across the reset");
    rst_n         = 1'b1;
    running       = 1'b1;
    last_progress = cycle;
    @(negedge clk);
    if (first_pop < 0) $display("after reset: the pop was not taken in the first cycle");
    pop_rate = 80;
    finish_job();

    // Two slots: the same job in two images at once, entries of both slots
    // interleaved on the stack, each slot's results compared on their own.
    two_slot = 1'b1;
    set_timing(70, 70, 80, 2, 200, 25);
    build_mixed(1'b0, 120);
    copy_heap_to_slot1();
    load_job("two slots 64-bit");
    finish_job();
    build_mixed(1'b1, 120);
    copy_heap_to_slot1();
    load_job("two slots compressed");
    finish_job();

    // each slot in its own reference mode, on a heap of its own
    for (int unsigned mode = 0; mode < 2; mode++) begin
      set_timing(70, 70, 80, 2, 200, 25);
      build_mixed(mode[0], 120);
      move_heap_to_slot1();
      build_mixed(!mode[0], 120);
      load_job($sformatf("two slots, slot 1 %s", mode[0] ? "compressed" : "64-bit"));
      finish_job();
    end

    // the index rule changes under entries of both slots sharing indexes
    set_timing(90, 90, 100, 2, 100, 0);
    build_thrash(1'b0, 200, 24);
    copy_heap_to_slot1();
    load_job("two slots split changing");
    fork
      begin
        while (running) begin
          repeat ($urandom_range(20, 300)) @(negedge clk);
          split = !split;
        end
      end
    join_none
    finish_job();
    split = 1'b0;

    // one slot aborts while the other's lines are in flight
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      set_timing(80, 70, 80, 20, 200, 25);
      build_mixed(slot[0], 150);
      copy_heap_to_slot1();
      load_job($sformatf("two slots, slot %0d aborts", slot));
      repeat ($urandom_range(400, 1500)) @(negedge clk);
      if (slot_flight[1 - slot] == 0) $display("%s: no read of the other slot in flight at the abort", case_name);
      drop_slot(slot);
      finish_job();
    end

    // Slot 1 aborts and loads again while every output is closed, so its
    // items wait behind slot 0's in the scanner's queues. Its new job gets
    // no entries, and nothing of the old one may leave or be counted.
    for (int unsigned round = 0; round < 3; round++) begin
      set_timing(80, 70, 80, 20, 200, 25);
      build_mixed(round[0], 150);
      copy_heap_to_slot1();
      load_job($sformatf("slot 1 loads again behind slot 0, round %0d", round));
      repeat ($urandom_range(300, 900)) @(negedge clk);
      for (int side = 0; side < 6; side++) closed[side] = ReloadClosed;
      repeat ($urandom_range(100, 300)) @(negedge clk);
      drop_slot(1);
      repeat (2) @(negedge clk);
      while (slot_flight[1] != 0) @(negedge clk);
      abort1 = 1'b0;
      load1  = 1'b1;
      @(negedge clk);
      load1 = 1'b0;
      repeat ($urandom_range(1, 20)) @(negedge clk);
      for (int side = 0; side < 6; side++) closed[side] = 0;
      finish_job();
    end

    // a faulted read of each kind in each slot, the slot aborted after it
    for (int unsigned kind = 0; kind < NumScanReads; kind++) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        set_timing(80, 80, 80, 20, 150, 10);
        if (kind == ScanReadFill) build_lists(slot[0], 60);
        else build_mixed(slot[0], 100);
        copy_heap_to_slot1();
        fault_kind = int'(kind);
        fault_slot = slot;
        fault_rate = 20;
        faults     = 1;
        load_job($sformatf("two slots, %s read of slot %0d faulted", kind_name(kind), slot));
        finish_job();
        if (fault_seen == 0) fail("no faulted read was delivered");
        fault_kind = -1;
        faults     = 0;
      end
    end
    two_slot = 1'b0;

    // weak and soft references, and a faulted slot line of each slot
    run_references(1'b0);
    run_references(1'b1);
    run_references_two_slots();
    run_slot_faults();

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
