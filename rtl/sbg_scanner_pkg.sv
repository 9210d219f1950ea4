// ============================================================================
// sbg_scanner_pkg.sv : object scanner types and sizes
// ============================================================================

package sbg_scanner_pkg;
  import sbg_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned LineAddrWidth = OffsetWidth - 6;
  localparam int unsigned ChunkWidth = 24;
  localparam int unsigned SizeWidth = 36;
  localparam int unsigned WordsPerLine = 16;
  localparam int unsigned SlotIdxWidth = 4;
  localparam int unsigned ReadIdxWidth = 4;
  localparam int unsigned SpanLines = 6;
  localparam int unsigned BitmapSlots = 64 + 12;
  localparam int unsigned ListCountWidth = 12;
  localparam int unsigned SeqWidth = 6;
  localparam int unsigned ReferentWidth = 5;
  localparam int unsigned ReferentLineWidth = 4;

  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [ChunkWidth-1:0] chunk_t;
  typedef logic [SizeWidth-1:0] size_t;
  typedef logic [WordsPerLine-1:0] word_mask_t;
  typedef logic [SlotIdxWidth-1:0] line_slot_t;
  typedef logic [ReadIdxWidth-1:0] read_idx_t;
  typedef logic [SpanLines-1:0] span_t;
  typedef logic [ListCountWidth-1:0] list_count_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [NumSlots-1:0] slot_set_t;
  typedef logic [ReferentWidth-1:0] referent_g_t;
  typedef logic [ReferentLineWidth-1:0] referent_line_t;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------

  // popped entry, kept by its header read id, with the count of object
  // entries popped before it, and whether its slot aborted since the pop
  typedef struct packed {
    slot_t    slot;
    logic     continuation;
    granule_t granule;
    chunk_t   chunk;
    seq_t     seq;
    logic     stale;
  } header_rec_t;

  // Type descriptor word 0 as the descriptor cache keeps it, in 32 bits: the
  // code's byte holds the result of its check, the reference type and the
  // referent granule, and the other fields keep their places.
  typedef struct packed {
    logic [15:0] granules;
    logic [1:0]  unused_hi;
    logic [1:0]  elem_log2;
    logic        unused_lo;
    logic        offset_list;
    obj_kind_e   kind;
    referent_g_t referent;
    ref_type_e   ref_type;
    logic        code_ok;
  } desc_kept_t;

  // descriptor offset of a header, kept from bit 4, with a flag for set
  // bits 3:0, which make the header invalid
  typedef struct packed {
    logic [OffsetWidth-1:4] offset;
    logic                   misaligned;
  } desc_ref_t;

  // Object entering the lookup pipeline. Only a header holds a line and a
  // read id, and its misaligned flag is kept apart, as only stage 1 reads it.
  typedef enum logic [1:0] {
    ObjHeader  = 2'd0,
    ObjListOk  = 2'd2,
    ObjListBad = 2'd3
  } obj_source_e;

  typedef struct packed {
    obj_source_e            source;
    header_rec_t            entry;
    logic [OffsetWidth-1:4] desc;
    logic [31:0]            length;
    line_slot_t             line;
    read_idx_t              id;
  } obj_in_t;

  // An instance's reference bitmap and an array's continuation never occur
  // together, so they share one field of the range.
  typedef struct packed {
    logic [GranuleWidth-1:2] granule;
    chunk_t                  next_chunk;
  } range_cont_t;

  typedef union packed {
    logic [63:0] bitmap;
    struct packed {
      logic [63-$bits(range_cont_t):0] unused;
      range_cont_t                     cont;
    } array;
  } range_payload_t;

  // Referent of a reference object to tag, as a line's record carries it.
  // The word is the referent's granule in its line, and g its granule in
  // the object, so the holder is the line's granule plus word less g.
  typedef struct packed {
    logic        valid;
    ref_list_e   list;
    logic [1:0]  word;
    referent_g_t g;
  } line_referent_t;

  // slot range handed to the line generator, with the referent's line
  // counted from the first line of the range
  typedef struct packed {
    slot_t          slot;
    line_referent_t referent;
    referent_line_t referent_line;
    line_addr_t     first;
    span_t          lines;
    logic [3:2]     word_first;
    logic [3:0]     word_last;
    logic           use_bitmap;
    logic [1:0]     position;
    range_payload_t payload;
    logic           skip;
    logic           cont_valid;
  } range_t;

  // offset list read, kept by its fill or list read id
  typedef struct packed {
    slot_t       slot;
    logic        first;
    granule_t    granule;
    seq_t        seq;
    logic [15:0] granules;
    line_addr_t  line;
    list_count_t count;
  } list_rec_t;

  // offset list start, before its first line is read
  typedef struct packed {
    slot_t       slot;
    granule_t    granule;
    seq_t        seq;
    logic [15:0] granules;
    line_addr_t  line;
  } list_start_t;

  // one line of slots to read
  typedef struct packed {
    slot_t          slot;
    line_addr_t     line;
    word_mask_t     mask;
    line_referent_t referent;
  } slot_job_t;

  // read request before translation, a line or the half line in bit 5
  typedef struct packed {
    slot_t      slot;
    line_addr_t addr;
    logic       half;
    logic       line;
    client_id_t id;
  } scan_req_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function automatic client_id_t read_id(scan_read_e kind, read_idx_t index);
    return client_id_t'({kind, index});
  endfunction

  function automatic offset_t line_offset(line_addr_t line);
    return offset_t'({line, 6'd0});
  endfunction

endpackage
