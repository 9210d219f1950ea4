// ============================================================================
// sbg_scanner_pkg.sv : object scanner window types
// ============================================================================

package sbg_scanner_pkg;
  import sbg_pkg::*;

  // the line index field allows up to 16 lines
  localparam int unsigned LineIdWidth = 4;
  localparam int unsigned ByteWidth = 36;
  localparam int unsigned LineIdxWidth = ByteWidth - 6;
  localparam int unsigned ElemWidth = 33;
  localparam int unsigned BitmapWidth = 80;
  localparam int unsigned FinishWidth = OffsetWidth + 1;
  localparam int unsigned LoSplit = 21;
  localparam int unsigned FinishHiWidth = FinishWidth - LoSplit;
  localparam int unsigned ChunkWidth = 24;

  typedef logic [LineIdWidth-1:0] line_entry_t;
  typedef logic [ByteWidth-1:0] bytes_t;
  typedef logic [LineIdxWidth-1:0] line_idx_t;
  typedef logic [ElemWidth-1:0] elem_t;
  typedef logic [FinishWidth-1:0] finish_t;
  typedef logic [15:0] mask_t;

  typedef enum logic [3:0] {
    StFree       = 4'd0,
    StHeader     = 4'd1,
    StHeaderWait = 4'd2,
    StLookup     = 4'd3,
    StDescWait   = 4'd4,
    StSize       = 4'd5,
    StEnd        = 4'd6,
    StLimit      = 4'd7,
    StBad        = 4'd8,
    StListWait   = 4'd9,
    StLines      = 4'd10,
    StHeaderJob  = 4'd11,
    StDrain      = 4'd12
  } state_e;

  // --------------------------------------------------------------------------
  // Window record, stored as four field arrays
  // --------------------------------------------------------------------------

  // word1 holds the descriptor offset from the header until the lookup hits,
  // and an instance keeps its granule count in the length field
  typedef struct packed {
    entry_kind_e           entry;
    granule_t              granule;
    logic [ChunkWidth-1:0] chunk;
    line_entry_t           header_entry;
    logic [31:0]           length;
    logic [7:0]            code;
    obj_kind_e             kind;
    logic                  offset_list;
    logic [1:0]            elem_log2;
    logic                  empty;
    logic                  cont_needed;
    logic                  invalid;
  } object_t;

  typedef struct packed {
    bytes_t  size;
    finish_t finish;
  } extent_t;

  typedef struct packed {
    logic [3:0] word_first;
    logic       at_first;
    bytes_t     range_last;
    line_idx_t  line_next;
  } cursor_t;

  typedef logic [63:0] word1_t;

  typedef struct packed {
    entry_kind_e           entry;
    granule_t              granule;
    logic [ChunkWidth-1:0] chunk;
    line_entry_t           header_entry;
    word1_t                word1;
    logic [31:0]           length;
    logic [7:0]            code;
    obj_kind_e             kind;
    logic                  offset_list;
    logic [1:0]            elem_log2;
    bytes_t                size;
    logic                  empty;
    logic                  cont_needed;
    logic                  invalid;
    finish_t               finish;
    logic [3:0]            word_first;
    logic                  at_first;
    bytes_t                range_last;
    line_idx_t             line_next;
  } record_t;

  function automatic record_t join_record(object_t object, word1_t word1, extent_t extent,
                                          cursor_t cursor);
    record_t record;
    record.entry        = object.entry;
    record.granule      = object.granule;
    record.chunk        = object.chunk;
    record.header_entry = object.header_entry;
    record.word1        = word1;
    record.length       = object.length;
    record.code         = object.code;
    record.kind         = object.kind;
    record.offset_list  = object.offset_list;
    record.elem_log2    = object.elem_log2;
    record.size         = extent.size;
    record.empty        = object.empty;
    record.cont_needed  = object.cont_needed;
    record.invalid      = object.invalid;
    record.finish       = extent.finish;
    record.word_first   = cursor.word_first;
    record.at_first     = cursor.at_first;
    record.range_last   = cursor.range_last;
    record.line_next    = cursor.line_next;
    return record;
  endfunction

  // each split takes only its own fields of the record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic object_t object_of(record_t record);
    object_t object;
    object.entry        = record.entry;
    object.granule      = record.granule;
    object.chunk        = record.chunk;
    object.header_entry = record.header_entry;
    object.length       = record.length;
    object.code         = record.code;
    object.kind         = record.kind;
    object.offset_list  = record.offset_list;
    object.elem_log2    = record.elem_log2;
    object.empty        = record.empty;
    object.cont_needed  = record.cont_needed;
    object.invalid      = record.invalid;
    return object;
  endfunction

  function automatic extent_t extent_of(record_t record);
    extent_t extent;
    extent.size   = record.size;
    extent.finish = record.finish;
    return extent;
  endfunction

  function automatic cursor_t cursor_of(record_t record);
    cursor_t cursor;
    cursor.word_first = record.word_first;
    cursor.at_first   = record.at_first;
    cursor.range_last = record.range_last;
    cursor.line_next  = record.line_next;
    return cursor;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic hi_lt;
    logic hi_eq;
    logic lo_lt;
  } split_cmp_t;

  function automatic split_cmp_t compare_split(finish_t value, finish_t bound);
    split_cmp_t result;
    result.hi_lt = value[FinishWidth-1:LoSplit] < bound[FinishWidth-1:LoSplit];
    result.hi_eq = value[FinishWidth-1:LoSplit] == bound[FinishWidth-1:LoSplit];
    result.lo_lt = value[LoSplit-1:0] < bound[LoSplit-1:0];
    return result;
  endfunction

  function automatic logic below(split_cmp_t cmp);
    return cmp.hi_lt || (cmp.hi_eq && cmp.lo_lt);
  endfunction

endpackage
