// ============================================================================
// sbg_scanner_pkg.sv : object scanner window types
// ============================================================================

package sbg_scanner_pkg;
  import sbg_pkg::*;

  // the line index field allows up to 32 lines
  localparam int unsigned LineIdWidth = 5;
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

  typedef struct packed {
    entry_kind_e            entry;
    granule_t               granule;
    logic [ChunkWidth-1:0]  chunk;
    line_entry_t            header_entry;
    offset_t                desc_offset;
    logic [31:0]            length;
    logic [7:0]             code;
    obj_kind_e              kind;
    logic                   offset_list;
    logic [1:0]             elem_log2;
    logic [15:0]            granules;
    logic [63:0]            word1;
    bytes_t                 size;
    elem_t                  elem_first;
    elem_t                  elem_end;
    logic                   empty;
    logic                   cont_needed;
    logic                   invalid;
    finish_t                finish;
    bytes_t                 range_first;
    bytes_t                 range_last;
    logic [BitmapWidth-1:0] bitmap;
    line_idx_t              line_next;
    mask_t                  header_mask;
  } record_t;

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
