// ============================================================================
// sbg_scanner_store.sv : scanner line storage and slot extractor
// ============================================================================

module sbg_scanner_store
  import sbg_pkg::*;
  import sbg_scanner_pkg::*;
#(
    parameter type         rd_rsp_t    = mem_rd_rsp_t,
    parameter int unsigned HeaderLines = 6,
    parameter int unsigned ListLines   = 2,
    parameter int unsigned SlotLines   = 8,
    parameter int unsigned HeaderReads = 13,
    parameter int unsigned ListReads   = 2,
    parameter int unsigned SlotReads   = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input slot_set_t kill_i,
    input slot_set_t compressed_i,
    input logic [NumSlots-1:0][63:0] soft_clock_i,

    // read data and room per read kind
    input  logic                       rsp_valid_i,
    input  rd_rsp_t                    rsp_i,
    input  logic    [   ListReads-1:0] fill_is_list_i,
    input  logic    [             1:0] header_pos_i,
    output logic    [NumScanReads-1:0] room_o,

    // slot masks written when a read is issued
    input logic           slot_issue_i,
    input read_idx_t      slot_issue_idx_i,
    input word_mask_t     slot_issue_mask_i,
    input line_referent_t slot_issue_referent_i,

    // line address of the slot read at the head of the slot lines
    output read_idx_t  slot_job_id_o,
    input  line_addr_t slot_job_line_i,

    // descriptor fill beats, ok unless faulted or of an aborting slot
    output logic      fill_valid_o,
    output logic      fill_ok_o,
    output read_idx_t fill_idx_o,

    // list reads dropped as they arrive
    output logic      list_drop_o,
    output read_idx_t list_drop_idx_o,

    // header lines written
    output logic              header_valid_o,
    output line_slot_t        header_line_o,
    output read_idx_t         header_id_o,
    output desc_ref_t         header_desc_o,
    output logic       [31:0] header_length_o,
    input  logic              header_ready_i,

    // lines of parked objects read again once woken
    input  logic       wake_valid_i,
    input  line_slot_t wake_line_i,
    output logic       wake_taken_o,
    output logic       header_woken_o,

    // list lines written, dead once their slot has aborted
    output logic       list_valid_o,
    output logic       list_dead_o,
    output line_slot_t list_line_o,
    output read_idx_t  list_id_o,
    input  logic       list_ready_i,

    // list line word reads
    input  logic               list_read_i,
    input  line_slot_t         list_read_line_i,
    input  logic       [  1:0] list_read_granule_i,
    output logic               list_read_grant_o,
    output logic       [127:0] list_data_o,

    // line releases
    input logic       header_release_i,
    input line_slot_t header_release_line_i,
    input read_idx_t  header_release_id_i,
    input logic       list_release_i,
    input line_slot_t list_release_line_i,

    // header line slots from dispatch
    input  logic                 job_valid_i,
    input  slot_t                job_slot_i,
    input  line_slot_t           job_line_i,
    input  word_mask_t           job_mask_i,
    input  line_referent_t       job_referent_i,
    input  granule_t             job_holder_i,
    output logic           [2:0] job_free_o,

    // read ids whose lines left storage
    output logic [HeaderReads-1:0] header_free_o,
    output logic [  SlotReads-1:0] slot_free_o,

    // slot values
    output logic          ref_valid_o,
    output slot_t         ref_slot_o,
    output ref_t          ref_o,
    output referent_tag_t ref_tag_o,
    input  logic          ref_ready_i,
    output logic          slot_done_o,

    // lines and jobs held, for work accounting
    output logic busy_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Lines = HeaderLines + ListLines + SlotLines;
  localparam int unsigned ListBase = HeaderLines;
  localparam int unsigned SlotBase = HeaderLines + ListLines;
  localparam int unsigned Granules = 4;
  localparam int unsigned RamWords = Lines * Granules;
  localparam int unsigned RamAddrWidth = $clog2(RamWords);
  localparam int unsigned GranuleBits = 128;
  localparam int unsigned BeatBits = 2 * GranuleBits;
  localparam int unsigned JobDepth = 2;

  localparam int unsigned SlotIdxWidth2 = $clog2(SlotReads);

  typedef logic [SlotIdxWidth2-1:0] slot_read_t;
  typedef logic [RamAddrWidth-1:0] ram_addr_t;
  typedef logic [GranuleBits-1:0] granule_data_t;
  typedef logic [BeatBits-1:0] beat_data_t;
  typedef logic [Lines-1:0] line_set_t;

  typedef struct packed {
    line_slot_t line;
    logic       beat;
    logic       last;
  } beat_tag_t;

  // the holder of a header line's referent is the object itself
  typedef struct packed {
    line_slot_t line;
    word_mask_t mask;
    logic       referent;
    ref_list_e  list;
    logic [1:0] word;
    granule_t   holder;
  } header_job_t;

  typedef struct packed {
    slot_t      slot;
    line_slot_t line;
    logic       header;
  } extract_job_t;

  logic             unused_ready_1;
  logic             unused_ready_2;
  logic             unused_ready_3;
  logic             unused_ready_4;
  logic       [1:0] ref_count;

  // ==========================================================================
  // Line allocation at the first beat
  // ==========================================================================

  line_set_t        free_q;
  line_set_t        alloc_set;
  line_set_t        release_set;
  scan_read_e       rsp_kind;
  read_idx_t        rsp_idx;
  logic             rsp_take;
  logic             rsp_fill;
  logic             rsp_line_first;
  line_slot_t       alloc_line;
  line_slot_t       beat_line_q;
  line_slot_t       beat_line;

  // A line's fate is set by its first beat. A faulted beat, or a beat of an
  // aborting slot, is taken without room and goes no further, and the last
  // beat of such a read frees its id.
  logic             rsp_fault;
  logic             rsp_drop;
  logic             keep_q;
  logic             drop_last;

  assign rsp_kind  = scan_read_e'(rsp_i.id[ScanKindLsb+:2]);
  assign rsp_idx   = read_idx_t'(rsp_i.id);
  assign rsp_fault = rsp_i.err || rsp_i.poison || kill_i[rsp_i.slot];
  assign rsp_drop  = rsp_i.beat ? !keep_q : rsp_fault;
  assign rsp_take  = rsp_valid_i && !rsp_drop;
  assign drop_last = rsp_valid_i && rsp_drop && rsp_i.last && !rsp_fill;
  // only the lowest fill ids can carry a list line
  always_comb begin
    rsp_fill = (rsp_kind == ScanReadFill);
    for (int i = 0; i < ListReads; i++) begin
      if ((rsp_idx == read_idx_t'(i)) && fill_is_list_i[i]) begin
        rsp_fill = 1'b0;
      end
    end
  end

  assign rsp_line_first = rsp_take && !rsp_fill && (rsp_i.beat == 1'b0);

  function automatic line_slot_t lowest_free(line_set_t set, int unsigned base, int unsigned count);
    line_slot_t result = line_slot_t'(base);
    for (int i = base + count - 1; i >= int'(base); i--) begin
      if (set[i]) begin
        result = line_slot_t'(i);
      end
    end
    return result;
  endfunction

  always_comb begin
    case (rsp_kind)
      ScanReadHeader: alloc_line = lowest_free(free_q, 0, HeaderLines);
      ScanReadFill:   alloc_line = lowest_free(free_q, ListBase, ListLines);
      default:        alloc_line = lowest_free(free_q, SlotBase, SlotLines);
    endcase
  end

  assign beat_line = rsp_line_first ? alloc_line : beat_line_q;

  always_comb begin
    alloc_set = '0;
    if (rsp_line_first) begin
      alloc_set[alloc_line] = 1'b1;
    end
  end

  // the read id and slot of every stored line, the id also giving its kind
  read_idx_t line_id_q    [Lines];
  slot_t     line_owner_q [Lines];

  // A line whose slot aborts while it is written goes to its queue as dead,
  // as the slot may load again before the line is written.
  line_set_t line_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_stale_q <= '0;
    end else begin
      for (int l = 0; l < Lines; l++) begin
        if (kill_i[line_owner_q[l]]) begin
          line_stale_q[l] <= 1'b1;
        end
      end
      if (rsp_line_first) begin
        line_stale_q[alloc_line] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_line_first) begin
      line_id_q[alloc_line]    <= rsp_idx;
      line_owner_q[alloc_line] <= rsp_i.slot;
    end
  end

  function automatic scan_read_e kind_of(line_slot_t line);
    if (line < line_slot_t'(ListBase)) begin
      return ScanReadHeader;
    end else if (line < line_slot_t'(SlotBase)) begin
      return ScanReadFill;
    end
    return ScanReadSlot;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q      <= '1;
      beat_line_q <= '0;
      keep_q      <= 1'b0;
    end else begin
      free_q <= (free_q & ~alloc_set) | release_set;
      if (rsp_line_first) begin
        beat_line_q <= alloc_line;
      end
      if (rsp_valid_i && !rsp_i.beat && !rsp_fill) begin
        keep_q <= !rsp_fault;
      end
    end
  end

  assign fill_valid_o    = rsp_valid_i && rsp_fill;
  assign fill_ok_o       = !rsp_fault;
  assign fill_idx_o      = rsp_idx;
  assign list_drop_o     = drop_last && (rsp_kind == ScanReadFill);
  assign list_drop_idx_o = rsp_idx;

  // ==========================================================================
  // Room per read kind
  // ==========================================================================

  // One free line is enough. A line started in the cycle in which room is
  // computed is not seen until its first beat, but every stored line has two
  // beats, so no other line can start in the cycle after it.
  //
  // Every kind also loses room unless the write buffer will be empty in the
  // next cycle. A line can then still bring two beats, and the second finds
  // only the high granule of the first waiting.

  logic      [1:0] buffer_count_q;
  logic            buffer_push;
  logic            buffer_clear;
  line_set_t       free_after;
  logic            header_line_free;
  logic            list_line_free;
  logic            slot_line_free;

  assign buffer_clear     = !buffer_push && (buffer_count_q <= 2'd1);
  assign free_after       = free_q & ~alloc_set;
  assign header_line_free = (free_after[0+:HeaderLines] != '0);
  assign list_line_free   = (free_after[ListBase+:ListLines] != '0);
  assign slot_line_free   = (free_after[SlotBase+:SlotLines] != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_o <= '0;
    end else begin
      room_o[ScanReadHeader] <= buffer_clear && header_line_free;
      room_o[ScanReadFill]   <= buffer_clear && list_line_free;
      room_o[ScanReadSlot]   <= buffer_clear && slot_line_free;
    end
  end

  // ==========================================================================
  // Header granule place
  // ==========================================================================

  // the place of the header granule in its line, read back at the lookup
  logic [1:0] header_pos_q[HeaderLines];

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < HeaderLines; l++) begin
      if (rsp_line_first && (alloc_line == line_slot_t'(l))) begin
        header_pos_q[l] <= header_pos_i;
      end
    end
  end

  // ==========================================================================
  // Write buffer, one beat in and one granule out per cycle
  // ==========================================================================

  // The macro takes one granule a cycle. The low granule of a beat that finds
  // the buffer empty is written at once, and what is left of the beat waits
  // in the buffer. buffer_count_q counts the granules waiting.
  beat_data_t    buffer_data_q;
  beat_tag_t     buffer_tag_q;
  logic          buffer_write;
  logic          direct_write;
  logic          ram_we;
  ram_addr_t     write_addr;
  granule_data_t write_data;

  assign buffer_push  = rsp_take && !rsp_fill;
  assign buffer_write = (buffer_count_q != '0);
  assign direct_write = buffer_push && (buffer_count_q == '0);
  assign ram_we       = buffer_write || direct_write;

  always_comb begin
    if (buffer_write) begin
      write_addr = ram_addr_t'({buffer_tag_q.line, buffer_tag_q.beat, buffer_count_q == 2'd1});
      write_data = (buffer_count_q == 2'd1) ? buffer_data_q[GranuleBits+:GranuleBits]
                                            : buffer_data_q[0+:GranuleBits];
    end else begin
      write_addr = ram_addr_t'({beat_line, rsp_i.beat, 1'b0});
      write_data = rsp_i.data[0+:GranuleBits];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_count_q <= '0;
    end else if (buffer_push) begin
      buffer_count_q <= (buffer_count_q == '0) ? 2'd1 : 2'd2;
    end else if (buffer_write) begin
      buffer_count_q <= buffer_count_q - 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (buffer_push) begin
      buffer_data_q <= rsp_i.data;
      buffer_tag_q  <= '{line: beat_line, beat: rsp_i.beat, last: rsp_i.last};
    end
  end

  // ==========================================================================
  // Lines written
  // ==========================================================================

  logic       written_q;
  line_slot_t written_line_q;
  scan_read_e written_kind;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q      <= 1'b0;
      written_line_q <= '0;
    end else begin
      written_q      <= buffer_write && (buffer_count_q == 2'd1) && buffer_tag_q.last;
      written_line_q <= buffer_tag_q.line;
    end
  end

  assign written_kind = kind_of(written_line_q);

  // header lines wait for the lookup pipeline in arrival order
  // The queue depth is a power of two, so the read of its head cannot pass
  // the end of its storage.
  localparam int unsigned HeaderQueue = 2 ** $clog2(HeaderLines);

  logic       [$clog2(HeaderQueue+1)-1:0] header_count;
  line_slot_t                             header_head;
  logic                                   header_head_valid;
  logic                                   header_read;
  logic                                   header_take_head;

  sbg_fifo #(
      .T    (line_slot_t),
      .Depth(HeaderQueue)
  ) u_header_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (written_q && (written_kind == ScanReadHeader)),
      .in_data_i  (written_line_q),
      .in_ready_o (unused_ready_1),
      .out_valid_o(header_head_valid),
      .out_data_o (header_head),
      .out_ready_i(header_take_head),
      .count_o    (header_count)
  );

  // The header and length words of a line are read from the line RAM into
  // one stage ahead of the lookup. Only the header granule is read, which
  // holds both words. The line of a woken parked object goes first, then a
  // line that made way for one, then the head of the queue.
  granule_data_t        ram_rdata;
  logic                 ram_re;
  ram_addr_t            ram_raddr;
  logic                 header_read_q;
  line_slot_t           header_read_line_q;
  logic                 header_stage_q;
  line_slot_t           header_stage_line_q;
  desc_ref_t            header_desc_q;
  logic          [31:0] header_length_q;
  logic                 header_port;
  logic          [ 1:0] header_pos_padded    [Lines];
  offset_t              header_word;
  logic                 header_held_q;
  line_slot_t           header_held_line_q;
  logic                 header_read_woken_q;
  logic                 header_stage_woken_q;
  logic                 header_displace;
  logic                 header_read_any;
  logic                 header_take_held;
  line_slot_t           header_read_line;

  always_comb begin
    for (int l = 0; l < Lines; l++) begin
      header_pos_padded[l] = (l < HeaderLines) ? header_pos_q[l] : '0;
    end
  end

  // A new header line in the stage makes way for a woken object, because
  // with every parking place taken the woken object may be all that can
  // enter the lookup. The line waits aside and is read again after it.
  assign header_displace = header_stage_q && !header_stage_woken_q && !header_ready_i
                        && wake_valid_i;
  assign header_read_any = header_port && !header_read_q
                        && (!header_stage_q || header_ready_i || header_displace);
  assign wake_taken_o = header_read_any && wake_valid_i;
  assign header_take_held = header_read_any && !wake_valid_i && header_held_q;
  assign header_take_head = header_read_any && !wake_valid_i && !header_held_q && header_head_valid;
  assign header_read = wake_taken_o || header_take_held || header_take_head;

  always_comb begin
    if (wake_valid_i) begin
      header_read_line = wake_line_i;
    end else if (header_held_q) begin
      header_read_line = header_held_line_q;
    end else begin
      header_read_line = header_head;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_read_q  <= 1'b0;
      header_stage_q <= 1'b0;
      header_held_q  <= 1'b0;
    end else begin
      header_read_q <= header_read;
      if (header_read_q) begin
        header_stage_q <= 1'b1;
      end else if (header_ready_i || header_displace) begin
        header_stage_q <= 1'b0;
      end
      if (header_displace) begin
        header_held_q <= 1'b1;
      end else if (header_take_held) begin
        header_held_q <= 1'b0;
      end
    end
  end

  assign header_word = ram_rdata[0+:OffsetWidth];

  always_ff @(posedge clk_i) begin
    if (header_read) begin
      header_read_line_q  <= header_read_line;
      header_read_woken_q <= wake_valid_i;
    end
    if (header_displace) begin
      header_held_line_q <= header_stage_line_q;
    end
    if (header_read_q) begin
      header_stage_line_q <= header_read_line_q;
      header_stage_woken_q <= header_read_woken_q;
      header_desc_q <= '{
          offset: header_word[OffsetWidth-1:4],
          misaligned: (header_word[3:0] != '0)
      };
      header_length_q <= ram_rdata[64+:32];
    end
  end

  assign header_valid_o  = header_stage_q;
  assign header_woken_o  = header_stage_woken_q;
  assign header_line_o   = header_stage_line_q;
  assign header_id_o     = line_id_q[header_stage_line_q];
  assign header_desc_o   = header_desc_q;
  assign header_length_o = header_length_q;

  line_slot_t                           list_head;
  slot_t                                list_slot;
  logic       [$clog2(ListLines+1)-1:0] list_count;
  slot_t                                written_owner;

  assign written_owner = line_owner_q[written_line_q];

  sbg_scanner_queue #(
      .T       (line_slot_t),
      .Depth   (ListLines),
      .DropDead(1'b0)
  ) u_list_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill_i),
      .in_valid_i (written_q && (written_kind == ScanReadFill)),
      .in_slot_i  (written_owner),
      .in_live_i  (!line_stale_q[written_line_q]),
      .in_data_i  (written_line_q),
      .in_ready_o (unused_ready_2),
      .out_valid_o(list_valid_o),
      .out_dead_o (list_dead_o),
      .out_slot_o (list_slot),
      .out_data_o (list_head),
      .out_ready_i(list_ready_i),
      .count_o    (list_count)
  );

  assign list_line_o = list_head;
  assign list_id_o   = line_id_q[list_head];

  // slot lines go to the extractor with the mask and referent of their read
  word_mask_t     slot_mask_q    [SlotReads];
  line_referent_t slot_referent_q[SlotReads];

  always_ff @(posedge clk_i) begin
    if (slot_issue_i) begin
      slot_mask_q[slot_read_t'(slot_issue_idx_i)]     <= slot_issue_mask_i;
      slot_referent_q[slot_read_t'(slot_issue_idx_i)] <= slot_issue_referent_i;
    end
  end

  line_slot_t                           slot_job_head;
  slot_t                                slot_job_slot;
  logic                                 slot_job_dead;
  logic                                 slot_job_valid;
  logic                                 slot_job_take;
  logic       [$clog2(SlotLines+1)-1:0] slot_job_count;

  sbg_scanner_queue #(
      .T       (line_slot_t),
      .Depth   (SlotLines),
      .DropDead(1'b0)
  ) u_slot_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill_i),
      .in_valid_i (written_q && (written_kind == ScanReadSlot)),
      .in_slot_i  (written_owner),
      .in_live_i  (!line_stale_q[written_line_q]),
      .in_data_i  (written_line_q),
      .in_ready_o (unused_ready_3),
      .out_valid_o(slot_job_valid),
      .out_dead_o (slot_job_dead),
      .out_slot_o (slot_job_slot),
      .out_data_o (slot_job_head),
      .out_ready_i(slot_job_take),
      .count_o    (slot_job_count)
  );

  header_job_t                          header_job_in;
  header_job_t                          header_job_head;
  slot_t                                header_job_slot;
  logic                                 header_job_dead;
  logic                                 header_job_valid;
  logic                                 header_job_take;
  logic        [$clog2(JobDepth+1)-1:0] header_job_count;

  assign header_job_in = '{
          line: job_line_i,
          mask: job_mask_i,
          referent: job_referent_i.valid,
          list: job_referent_i.list,
          word: job_referent_i.word,
          holder: job_holder_i
      };

  sbg_scanner_queue #(
      .T       (header_job_t),
      .Depth   (JobDepth),
      .DropDead(1'b0)
  ) u_header_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill_i),
      .in_valid_i (job_valid_i),
      .in_slot_i  (job_slot_i),
      .in_live_i  (1'b1),
      .in_data_i  (header_job_in),
      .in_ready_o (unused_ready_4),
      .out_valid_o(header_job_valid),
      .out_dead_o (header_job_dead),
      .out_slot_o (header_job_slot),
      .out_data_o (header_job_head),
      .out_ready_i(header_job_take),
      .count_o    (header_job_count)
  );

  assign job_free_o = 3'(JobDepth) - 3'(header_job_count);

  // ==========================================================================
  // Extractor
  // ==========================================================================

  typedef enum logic [1:0] {
    ExIdle  = 2'd0,
    ExFetch = 2'd1,
    ExWait  = 2'd2,
    ExEmit  = 2'd3
  } extract_e;

  typedef struct packed {
    ref_t          value;
    referent_tag_t tag;
    logic          last;
  } ref_item_t;

  extract_e             ex_state_q;
  extract_job_t         ex_job_q;
  word_mask_t           ex_left_q;
  logic           [3:0] ex_words_q;
  granule_data_t        ex_data_q;
  logic                 ex_turn_q;
  logic                 ex_pick_header;
  logic           [1:0] ex_granule;
  logic           [1:0] ex_word;
  logic           [3:0] ex_words_after;
  logic                 ex_emit;
  logic                 ex_done;
  logic                 ref_in_ready;
  ref_item_t            ref_in;
  ref_item_t            ref_out;

  extract_job_t         slot_job_full;
  extract_job_t         header_job_full;
  read_idx_t            ex_id;

  word_mask_t           slot_job_mask;
  line_referent_t       slot_job_referent;
  read_idx_t            slot_job_id;

  logic                 ex_killed;
  logic                 ex_compressed;
  logic                 job_killed;

  assign slot_job_id = line_id_q[slot_job_head];
  assign slot_job_id_o = slot_job_id;
  assign slot_job_mask = slot_mask_q[slot_read_t'(slot_job_id)];
  assign slot_job_referent = slot_referent_q[slot_read_t'(slot_job_id)];
  assign slot_job_full = '{slot: slot_job_slot, line: slot_job_head, header: 1'b0};
  assign header_job_full = '{slot: header_job_slot, line: header_job_head.line, header: 1'b1};
  assign ex_id = line_id_q[ex_job_q.line];
  assign ex_killed = kill_i[ex_job_q.slot] && (ex_state_q != ExIdle);
  assign ex_compressed = compressed_i[ex_job_q.slot];

  assign ex_pick_header = header_job_valid && (!slot_job_valid || ex_turn_q);
  assign header_job_take = (ex_state_q == ExIdle) && ex_pick_header;
  assign slot_job_take = (ex_state_q == ExIdle) && !ex_pick_header && slot_job_valid;
  // a job of an aborted slot only gives its line back
  assign job_killed = header_job_take ? header_job_dead : slot_job_dead;

  always_comb begin
    ex_granule = 2'd3;
    for (int g = Granules - 1; g >= 0; g--) begin
      if (ex_left_q[4*g+:4] != '0) begin
        ex_granule = 2'(g);
      end
    end
    ex_word = 2'd3;
    for (int w = 3; w >= 0; w--) begin
      if (ex_words_q[w]) begin
        ex_word = 2'(w);
      end
    end
    ex_words_after = ex_words_q;
    ex_words_after[ex_word] = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Referent tag
  // --------------------------------------------------------------------------

  // The referent is word 0 of its granule and the timestamp the upper half of
  // the same RAM word. The timestamp is compared with the soft clock in two
  // stages: the halves as the word is read, and their results as the
  // referent leaves.
  localparam int unsigned ClockHalf = 32;
  localparam int unsigned HolderLowWidth = ReferentWidth + 1;

  logic                         ex_referent_q;
  ref_list_e                    ex_list_q;
  logic      [             1:0] ex_referent_word_q;
  granule_t                     ex_holder_q;
  logic                         ex_borrow_q;
  logic                         ex_here_q;
  logic                         ex_high_below_q;
  logic                         ex_high_equal_q;
  logic                         ex_low_below_q;
  logic      [            63:0] ex_stamp;
  logic      [            63:0] ex_clock;
  logic      [HolderLowWidth:0] slot_job_low;
  logic                         ex_tagged;

  assign ex_stamp = ram_rdata[64+:64];
  assign ex_clock = soft_clock_i[ex_job_q.slot];

  // The holder of a slot line's referent is its line's granule plus the
  // referent's word less g. The low bits and the borrow are found as the job
  // is taken, and the borrow is taken from the high bits in the next cycle,
  // well before the referent can leave.
  assign slot_job_low = {1'b0, slot_job_line_i[HolderLowWidth-3:0], slot_job_referent.word}
                      - (HolderLowWidth + 1)'(slot_job_referent.g);

  always_ff @(posedge clk_i) begin
    if (header_job_take || slot_job_take) begin
      if (header_job_take) begin
        ex_referent_q      <= header_job_head.referent;
        ex_list_q          <= header_job_head.list;
        ex_referent_word_q <= header_job_head.word;
        ex_holder_q        <= header_job_head.holder;
        ex_borrow_q        <= 1'b0;
      end else begin
        ex_referent_q <= slot_job_referent.valid;
        ex_list_q <= slot_job_referent.list;
        ex_referent_word_q <= slot_job_referent.word;
        ex_holder_q <= {
          slot_job_line_i[GranuleWidth-3:HolderLowWidth-2], slot_job_low[HolderLowWidth-1:0]
        };
        ex_borrow_q <= slot_job_low[HolderLowWidth];
      end
    end else if (ex_borrow_q) begin
      ex_holder_q[GranuleWidth-1:HolderLowWidth] <= ex_holder_q[GranuleWidth-1:HolderLowWidth]
                                                  - (GranuleWidth - HolderLowWidth)'(1);
      ex_borrow_q <= 1'b0;
    end
    if (ex_state_q == ExFetch) begin
      ex_here_q <= ex_referent_q && (ex_granule == ex_referent_word_q);
    end
    if (ex_state_q == ExWait) begin
      ex_high_below_q <= ex_stamp[ClockHalf+:ClockHalf] < ex_clock[ClockHalf+:ClockHalf];
      ex_high_equal_q <= ex_stamp[ClockHalf+:ClockHalf] == ex_clock[ClockHalf+:ClockHalf];
      ex_low_below_q  <= ex_stamp[0+:ClockHalf] < ex_clock[0+:ClockHalf];
    end
  end

  // a weak referent is always tagged, a soft one while its timestamp is below
  assign ex_tagged = ex_here_q && (ex_word == 2'd0)
                  && ((ex_list_q == ListWeak) || ex_high_below_q
                      || (ex_high_equal_q && ex_low_below_q));

  always_comb begin
    ref_in.value = ex_compressed ? ref_t'(ex_data_q[32*ex_word+:32])
                                 : ref_t'(ex_data_q[64*ex_word[1]+:64]);
    ref_in.tag = '{valid: ex_tagged, list: ex_list_q, holder: ex_holder_q};
    ref_in.last = (ex_words_after == '0) && (ex_left_q == '0);
  end

  assign ex_emit = (ex_state_q == ExEmit) && ref_in_ready && !ex_killed;
  assign ex_done = (ex_emit && ref_in.last) || ((ex_state_q == ExFetch) && (ex_left_q == '0));

  // a job with an empty mask only gives its line back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_state_q <= ExIdle;
      ex_job_q   <= '0;
      ex_left_q  <= '0;
      ex_words_q <= '0;
      ex_turn_q  <= 1'b0;
    end else if (ex_killed && !((ex_state_q == ExFetch) && (ex_left_q == '0))) begin
      ex_state_q <= ExFetch;
      ex_left_q  <= '0;
      ex_words_q <= '0;
    end else begin
      case (ex_state_q)
        ExIdle: begin
          if (header_job_take || slot_job_take) begin
            ex_job_q <= header_job_take ? header_job_full : slot_job_full;
            if (job_killed) begin
              ex_left_q <= '0;
            end else begin
              ex_left_q <= header_job_take ? header_job_head.mask : slot_job_mask;
            end
            ex_turn_q  <= !header_job_take;
            ex_state_q <= ExFetch;
          end
        end
        ExFetch: begin
          if (ex_left_q == '0) begin
            ex_state_q <= ExIdle;
          end else begin
            ex_words_q                 <= ex_left_q[4*ex_granule+:4];
            ex_left_q[4*ex_granule+:4] <= '0;
            ex_state_q                 <= ExWait;
          end
        end
        ExWait: begin
          ex_state_q <= ExEmit;
        end
        default: begin
          if (ex_emit) begin
            ex_words_q <= ex_words_after;
            if (ex_words_after == '0) begin
              ex_state_q <= (ex_left_q == '0) ? ExIdle : ExFetch;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (ex_state_q == ExWait) begin
      ex_data_q <= ram_rdata;
    end
  end

  logic ref_head_valid;
  logic ref_drop;

  sbg_scanner_queue #(
      .T    (ref_item_t),
      .Depth(2)
  ) u_ref_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill_i),
      .in_valid_i (ex_emit),
      .in_slot_i  (ex_job_q.slot),
      .in_live_i  (1'b1),
      .in_data_i  (ref_in),
      .in_ready_o (ref_in_ready),
      .out_valid_o(ref_valid_o),
      .out_dead_o (ref_drop),
      .out_slot_o (ref_slot_o),
      .out_data_o (ref_out),
      .out_ready_i(ref_ready_i),
      .count_o    (ref_count)
  );

  assign ref_head_valid = ref_valid_o || ref_drop;
  assign ref_o = ref_out.value;
  assign ref_tag_o = ref_out.tag;
  assign slot_done_o = ref_valid_o && ref_ready_i && ref_out.last;

  // ==========================================================================
  // Line RAM, extractor ahead of the list walker
  // ==========================================================================

  // the extractor goes first, then the list walker, then the header words
  logic ex_read;

  assign ex_read = (ex_state_q == ExFetch) && (ex_left_q != '0);
  assign list_read_grant_o = list_read_i && !ex_read;
  assign header_port = !ex_read && !list_read_i;
  assign ram_re = ex_read || list_read_grant_o || header_read;

  always_comb begin
    if (list_read_grant_o) begin
      ram_raddr = ram_addr_t'({list_read_line_i, list_read_granule_i});
    end else if (header_read) begin
      ram_raddr = ram_addr_t'({header_read_line, header_pos_padded[header_read_line]});
    end else begin
      ram_raddr = ram_addr_t'({ex_job_q.line, ex_granule});
    end
  end

  assign list_data_o = ram_rdata;

  sbg_ram_1r1w #(
      .Words(RamWords),
      .Width(GranuleBits)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(write_addr),
      .wdata_i(write_data)
  );

  // ==========================================================================
  // Releases
  // ==========================================================================

  always_comb begin
    release_set   = '0;
    header_free_o = '0;
    slot_free_o   = '0;
    if (header_release_i) begin
      release_set[header_release_line_i] = 1'b1;
      header_free_o[header_release_id_i] = 1'b1;
    end
    if (list_release_i) begin
      release_set[list_release_line_i] = 1'b1;
    end
    if (ex_done) begin
      release_set[ex_job_q.line] = 1'b1;
      if (ex_job_q.header) begin
        header_free_o[ex_id] = 1'b1;
      end else begin
        slot_free_o[slot_read_t'(ex_id)] = 1'b1;
      end
    end
    if (drop_last && (rsp_kind == ScanReadHeader)) begin
      header_free_o[rsp_idx] = 1'b1;
    end
    if (drop_last && (rsp_kind == ScanReadSlot)) begin
      slot_free_o[slot_read_t'(rsp_idx)] = 1'b1;
    end
  end

  assign busy_o = (free_q != '1) || (buffer_count_q != '0) || written_q || ref_head_valid
               || (ex_state_q != ExIdle);

  logic unused_bits;
  assign unused_bits = ^{header_count, list_count, slot_job_count, list_slot,
                         ref_count, slot_issue_idx_i, slot_job_line_i[LineAddrWidth-1],
                         job_referent_i.g,
                         unused_ready_1, unused_ready_2, unused_ready_3, unused_ready_4};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_header_line_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   header_read |-> (header_read_line < line_slot_t'(HeaderLines)));

  a_list_id_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   list_valid_o |-> ({1'b0, list_id_o} < (ReadIdxWidth + 1)'(ListReads)));

  a_buffer_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buffer_push |-> (buffer_count_q <= 2'd1));

  a_room_buffer_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (room_o != '0) |-> $past(buffer_clear));

  a_line_two_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_line_first |-> !rsp_i.last);

  a_line_free_on_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_line_first |-> free_q[alloc_line]);

  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (release_set & free_q) == '0);

  a_beats_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rsp_take && !rsp_fill && rsp_i.beat) |-> $past(
      rsp_line_first
  ));

  a_ref_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill_i != '0))
                   (ref_valid_o && !ref_ready_i) |=> (ref_valid_o && $stable(
      ref_o
  )));

  // a soft referent is tagged exactly while its timestamp is below the clock
  a_tag_soft_clock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (ex_emit && ex_here_q && (ex_word == 2'd0))
                   |-> (ref_in.tag.valid == ((ex_list_q == ListWeak)
                                             || (ex_data_q[64+:64] < soft_clock_i[ex_job_q.slot]))));

  a_tag_at_referent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (ex_emit && ref_in.tag.valid) |-> (ex_here_q && (ex_word == 2'd0)));

  a_header_line_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   header_ready_i |-> (header_stage_q && !free_q[header_stage_line_q]));

  a_job_line_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i |-> !free_q[job_line_i]);

  a_slot_line_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_job_take |-> !free_q[slot_job_head]);

  // a line keeps the slot of its read, and its slots leave under that slot
  a_line_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rsp_take && rsp_i.beat) |-> (line_owner_q[beat_line_q] == rsp_i.slot));

  a_extract_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ex_emit |-> (ex_job_q.slot == line_owner_q[ex_job_q.line]));

  // a faulted line, or one of an aborting slot, takes no storage
  a_fault_not_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rsp_valid_i && !rsp_i.beat && rsp_fault) |-> !rsp_take);

  // two held lines of one kind never carry the same read id
  for (genvar a = 0; a < Lines; a++) begin : g_line_a
    for (genvar b = a + 1; b < Lines; b++) begin : g_line_b
      if (kind_of(line_slot_t'(a)) == kind_of(line_slot_t'(b))) begin : g_same_kind
        a_line_id_unique :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
                         (!free_q[a] && !free_q[b]) |-> (line_id_q[a] != line_id_q[b]));
      end
    end
  end
`endif

endmodule
