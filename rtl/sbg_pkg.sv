// ============================================================================
// sbg_pkg.sv : shared types, formats and configuration
// ============================================================================

// The package also serves the testbench and the register header, so some
// constants have no user in the RTL.
/* verilator lint_off UNUSEDPARAM */
package sbg_pkg;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------

  typedef struct packed {
    int unsigned NumInstances;
    int unsigned NumSlots;
    int unsigned ReadTags;
    int unsigned MaxWrites;
    int unsigned ScanIngestTagCap;
    int unsigned RingDepth;
    int unsigned EgressDepth;
    int unsigned BitmapSets;
    int unsigned BitmapWays;
    int unsigned Mshrs;
    int unsigned PoolEntries;
    int unsigned LiveEntries;
    int unsigned StackEntries;
    int unsigned StackHighMark;
    int unsigned StackLowMark;
    int unsigned StackSplitHighMark;
    int unsigned LiveSplitShare;
    int unsigned DescEntries;
    int unsigned ScanLines;
    int unsigned ScanHeaderReads;
    int unsigned ScanFillReads;
    int unsigned ScanSlotReads;
    int unsigned ChunkSlots;
    int unsigned WorkWidth;
  } sbg_cfg_t;

  localparam sbg_cfg_t SbgDefaultCfg = '{
    NumInstances:       4,
    NumSlots:           2,
    ReadTags:           32,
    MaxWrites:          8,
    ScanIngestTagCap:   22,
    RingDepth:          6,
    EgressDepth:        4,
    BitmapSets:         32,
    BitmapWays:         4,
    Mshrs:              8,
    PoolEntries:        32,
    LiveEntries:        16,
    StackEntries:       512,
    StackHighMark:      496,
    StackLowMark:       80,
    StackSplitHighMark: 240,
    LiveSplitShare:     8,
    DescEntries:        64,
    ScanLines:          16,
    ScanHeaderReads:    13,
    ScanFillReads:      4,
    ScanSlotReads:      8,
    ChunkSlots:         256,
    WorkWidth:          36
  };

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------

  localparam int unsigned AddrWidth     = 48;
  localparam int unsigned DataWidth     = 256;
  localparam int unsigned StrbWidth     = DataWidth / 8;
  localparam int unsigned LineBytes     = 64;
  localparam int unsigned OffsetWidth   = 41;
  localparam int unsigned GranuleWidth  = 36;
  localparam int unsigned RegionWidth   = 20;
  localparam int unsigned InstWidth     = 2;
  localparam int unsigned TagWidth      = 8;
  localparam int unsigned AxiIdWidth    = 5;
  localparam int unsigned ClientIdWidth = 6;
  localparam int unsigned RingMsgWidth  = 72;
  localparam int unsigned LiteAddrWidth = 14;
  localparam int unsigned NumSlots      = 2;
  localparam int unsigned LiteDataWidth = 32;

  typedef logic [AddrWidth-1:0]     addr_t;
  typedef logic [OffsetWidth-1:0]   offset_t;
  typedef logic [GranuleWidth-1:0]  granule_t;
  typedef logic [RegionWidth-1:0]   region_t;
  typedef logic [InstWidth-1:0]     inst_t;
  typedef logic [TagWidth-1:0]      job_tag_t;
  typedef logic [63:0]              ref_t;
  typedef logic [ClientIdWidth-1:0] client_id_t;
  typedef logic [RingMsgWidth-1:0]  ring_msg_t;
  typedef logic                     slot_t;

  // --------------------------------------------------------------------------
  // Memory ranges checked by the guard
  // --------------------------------------------------------------------------

  typedef enum logic [3:0] {
    RngHeap     = 4'd0,
    RngBitmap   = 4'd1,
    RngLive     = 4'd2,
    RngSpill    = 4'd3,
    RngRoot     = 4'd4,
    RngJobRing  = 4'd5,
    RngCplRing  = 4'd6,
    RngSatbRing = 4'd7,
    RngSatbBuf  = 4'd8,
    RngDisc     = 4'd9
  } mem_range_e;

  localparam int unsigned NumRanges = 10;

  typedef struct packed {
    addr_t               base;
    logic [AddrWidth:0]  limit;
  } mem_range_t;

  // --------------------------------------------------------------------------
  // Memory request unit clients
  // --------------------------------------------------------------------------

  localparam int unsigned RdJob    = 0;
  localparam int unsigned RdIngest = 1;
  localparam int unsigned RdScan   = 2;
  localparam int unsigned RdMark   = 3;
  localparam int unsigned RdStack  = 4;
  localparam int unsigned RdLive   = 5;
  localparam int unsigned NumRdClients = 6;

  // Read delivery classes, one room signal each. The scanner has one class
  // per read kind, and the kind travels in the top bits of its read id.
  localparam int unsigned RoomJob        = 0;
  localparam int unsigned RoomIngest     = 1;
  localparam int unsigned RoomMark       = 2;
  localparam int unsigned RoomStack      = 3;
  localparam int unsigned RoomLive       = 4;
  localparam int unsigned RoomScanHeader = 5;
  localparam int unsigned RoomScanFill   = 6;
  localparam int unsigned RoomScanSlot   = 7;
  localparam int unsigned NumRoomClasses = 8;

  typedef enum logic [1:0] {
    ScanReadHeader = 2'd0,
    ScanReadFill   = 2'd1,
    ScanReadSlot   = 2'd2
  } scan_read_e;

  localparam int unsigned NumScanReads = 3;
  localparam int unsigned ScanKindLsb  = 4;

  localparam int unsigned WrJob   = 0;
  localparam int unsigned WrMark  = 1;
  localparam int unsigned WrStack = 2;
  localparam int unsigned WrLive  = 3;
  localparam int unsigned WrList  = 4;
  localparam int unsigned NumWrClients = 5;

  // One read: a 32-byte beat or a 64-byte line, aligned to its size
  typedef struct packed {
    slot_t      slot;
    mem_range_e rng;
    addr_t      addr;
    logic       line;
    client_id_t id;
  } mem_rd_req_t;

  // One beat of read data, beat 0 first
  typedef struct packed {
    logic [DataWidth-1:0] data;
    slot_t                slot;
    client_id_t           id;
    logic                 beat;
    logic                 last;
    logic                 err;
    logic                 poison;
  } mem_rd_rsp_t;

  // One write: a 32-byte beat (data and strobe in the low half) or a line
  typedef struct packed {
    slot_t                  slot;
    mem_range_e             rng;
    addr_t                  addr;
    logic                   line;
    logic [2*DataWidth-1:0] data;
    logic [2*StrbWidth-1:0] strb;
  } mem_wr_req_t;

  typedef enum logic [1:0] {
    FaultSlvErr = 2'd0,
    FaultDecErr = 2'd1,
    FaultPoison = 2'd2,
    FaultRange  = 2'd3
  } mem_fault_e;

  typedef struct packed {
    slot_t      slot;
    mem_fault_e kind;
    addr_t      addr;
    logic       write;
  } mem_fault_t;

  // delivery class of a read, from its client and id bits 5:4
  function automatic int unsigned room_class(int unsigned client, logic [1:0] kind);
    case (client)
      RdJob:    return RoomJob;
      RdIngest: return RoomIngest;
      RdMark:   return RoomMark;
      RdStack:  return RoomStack;
      RdLive:   return RoomLive;
      default: begin
        case (scan_read_e'(kind))
          ScanReadHeader: return RoomScanHeader;
          ScanReadFill:   return RoomScanFill;
          default:        return RoomScanSlot;
        endcase
      end
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Job descriptor (64 bytes, eight little-endian words)
  // --------------------------------------------------------------------------

  localparam int unsigned DescWordHeapVa  = 0;
  localparam int unsigned DescWordHeapPa  = 1;
  localparam int unsigned DescWordLimit   = 2;
  localparam int unsigned DescWordTams    = 3;
  localparam int unsigned DescWordBitmap  = 4;
  localparam int unsigned DescWordLive    = 5;
  localparam int unsigned DescWordSpill   = 6;
  localparam int unsigned DescWordRoot    = 7;

  localparam int unsigned DescFlagCompressed = 48;
  localparam int unsigned DescFlagDiscover   = 49;
  localparam logic [63:0] HeapLimitMax = 64'h100_0000_0000;

  typedef struct packed {
    job_tag_t            tag;
    logic [31:0]         seq;
    logic                compressed;
    logic [63:0]         heap_va_base;
    addr_t               heap_pa_base;
    offset_t             heap_limit;
    offset_t             tams;
    addr_t               bitmap_base;
    addr_t               live_base;
    addr_t               spill_base;
    logic [15:0]         spill_blocks;
    addr_t               root_base;
    logic [15:0]         root_count;
    logic                discover;
    addr_t               disc_base;
    logic [15:0]         disc_blocks;
    logic [63:0]         soft_clock;
  } job_ctx_t;

  // --------------------------------------------------------------------------
  // Object layout
  // --------------------------------------------------------------------------

  // header word: descriptor heap offset in bits 40:0, bits 63:41 ignored
  localparam int unsigned HeaderDescLsb = 0;
  localparam int unsigned HeaderDescMsb = 40;

  // array length word at byte 8, element count in bits 31:0
  localparam int unsigned ArrayLengthOffset = 8;
  localparam int unsigned ArrayDataOffset   = 16;

  localparam logic [7:0] TypeDescCode = 8'hC5;

  typedef enum logic [1:0] {
    KindInstance  = 2'd0,
    KindRefArray  = 2'd1,
    KindPrimArray = 2'd2,
    KindInvalid   = 2'd3
  } obj_kind_e;

  // reference type of an instance, read only in a discovering job
  typedef enum logic [1:0] {
    RefNone    = 2'd0,
    RefSoft    = 2'd1,
    RefWeak    = 2'd2,
    RefInvalid = 2'd3
  } ref_type_e;

  // type descriptor word 0; word 1 is the reference bitmap or list offset
  typedef struct packed {
    logic [24:0] reserved;
    logic [4:0]  referent;
    ref_type_e   ref_type;
    logic [15:0] granules;
    logic [1:0]  reserved_hi;
    logic [1:0]  elem_log2;
    logic        reserved_lo;
    logic        offset_list;
    obj_kind_e   kind;
    logic [7:0]  code;
  } type_desc_t;

  // offset list: 64-byte aligned, first 32-bit word the count, then offsets
  localparam int unsigned OffsetListMax = 4095;

  // --------------------------------------------------------------------------
  // Reference discovery
  // --------------------------------------------------------------------------

  typedef enum logic {
    ListSoft = 1'b0,
    ListWeak = 1'b1
  } ref_list_e;

  localparam int unsigned NumLists        = 2;
  localparam int unsigned ListEntryBytes  = 8;
  localparam int unsigned ListBlockLog2   = 3;
  localparam int unsigned ListIndexWidth  = 19;
  localparam int unsigned OverflowWidth   = 32;
  localparam int unsigned DiscHeaderBytes = 64;

  // header block words: entries and overflows of each list, then the tag
  localparam int unsigned DiscWordSoftEntries   = 0;
  localparam int unsigned DiscWordWeakEntries   = 1;
  localparam int unsigned DiscWordSoftOverflows = 2;
  localparam int unsigned DiscWordWeakOverflows = 3;
  localparam int unsigned DiscWordTag           = 4;

  typedef logic [ListIndexWidth-1:0] list_index_t;
  typedef logic [OverflowWidth-1:0]  list_overflow_t;

  // tag of a slot value that is the referent of a reference to discover
  typedef struct packed {
    logic      valid;
    ref_list_e list;
    granule_t  holder;
  } referent_tag_t;

  // one list entry: the holder's granule at its index in the slot's list
  typedef struct packed {
    slot_t       slot;
    ref_list_e   list;
    list_index_t index;
    granule_t    holder;
  } list_entry_t;

  // a slot's list counts, kept by the filter and written in the header block
  typedef struct packed {
    list_index_t    [NumLists-1:0] entries;
    list_overflow_t [NumLists-1:0] overflows;
  } disc_count_t;

  // --------------------------------------------------------------------------
  // Mark stack entry
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    EntryObject       = 2'd0,
    EntryContinuation = 2'd1
  } entry_kind_e;

  typedef struct packed {
    entry_kind_e kind;
    logic        reserved;
    slot_t       slot;
    logic [23:0] chunk;
    granule_t    granule;
  } stack_entry_t;

  // --------------------------------------------------------------------------
  // Ring messages
  // --------------------------------------------------------------------------

  typedef enum logic [2:0] {
    MsgNone  = 3'd0,
    MsgRef   = 3'd1,
    MsgStart = 3'd2,
    MsgToken = 3'd3,
    MsgDone  = 3'd4,
    MsgAbort = 3'd5
  } msg_type_e;

  // flag: START second pass, TOKEN black
  typedef struct packed {
    msg_type_e   mtype;
    inst_t       src;
    inst_t       dst;
    logic        flag;
    job_tag_t    tag;
    slot_t       slot;
    logic [54:0] body;
  } ring_msg_fields_t;

  // --------------------------------------------------------------------------
  // SATB ring
  // --------------------------------------------------------------------------

  // ring entry (16 bytes): buffer address in word 0, entry count in word 1
  typedef struct packed {
    addr_t       ring_base;
    logic [4:0]  ring_log2;
    logic [31:0] prod;
    logic        closed;
  } satb_cfg_t;

  // --------------------------------------------------------------------------
  // Completion record (32 bytes) and status
  // --------------------------------------------------------------------------

  typedef enum logic [7:0] {
    StatusOk           = 8'h00,
    StatusBadDesc      = 8'h01,
    StatusDescFault    = 8'h02,
    StatusAxiError     = 8'h03,
    StatusPoison       = 8'h04,
    StatusRangeFault   = 8'h05,
    StatusSpillFull    = 8'h06,
    StatusBadSatb      = 8'h07,
    StatusHostAbort    = 8'h08,
    StatusRemoteAbort  = 8'h09,
    StatusLinkDown     = 8'h0A,
    StatusWindow       = 8'h0B
  } job_status_e;

  typedef struct packed {
    logic [63:0] fault_addr;
    logic [63:0] bytes;
    logic [31:0] spills;
    logic [31:0] objects;
    logic [31:0] bad_refs;
    logic [7:0]  reserved_hi;
    job_tag_t    tag;
    logic [6:0]  reserved_lo;
    logic        bitmap_valid;
    job_status_e status;
  } cpl_record_t;

  // --------------------------------------------------------------------------
  // Register map (byte offsets)
  // --------------------------------------------------------------------------

  localparam logic [11:0] RegId           = 12'h000;
  localparam logic [11:0] RegInstance     = 12'h004;
  localparam logic [11:0] RegStatus       = 12'h008;
  localparam logic [11:0] RegCtrl         = 12'h00C;
  localparam logic [11:0] RegJobBaseLo    = 12'h010;
  localparam logic [11:0] RegJobBaseHi    = 12'h014;
  localparam logic [11:0] RegJobSize      = 12'h018;
  localparam logic [11:0] RegJobProd      = 12'h01C;
  localparam logic [11:0] RegJobCons      = 12'h020;
  localparam logic [11:0] RegCplBaseLo    = 12'h024;
  localparam logic [11:0] RegCplBaseHi    = 12'h028;
  localparam logic [11:0] RegCplSize      = 12'h02C;
  localparam logic [11:0] RegCplProd      = 12'h030;
  localparam logic [11:0] RegCplCons      = 12'h034;
  localparam logic [11:0] RegSatbBaseLo   = 12'h040;
  localparam logic [11:0] RegSatbBaseHi   = 12'h044;
  localparam logic [11:0] RegSatbSize     = 12'h048;
  localparam logic [11:0] RegSatbProd     = 12'h04C;
  localparam logic [11:0] RegSatbCons     = 12'h050;
  localparam logic [11:0] RegSatbCtrl     = 12'h054;
  localparam logic [11:0] RegSatbWinLo    = 12'h058;
  localparam logic [11:0] RegSatbWinHi    = 12'h05C;
  localparam logic [11:0] RegSatbWinSzLo  = 12'h060;
  localparam logic [11:0] RegSatbWinSzHi  = 12'h064;
  localparam logic [11:0] RegIrqStatus    = 12'h070;
  localparam logic [11:0] RegIrqEnable    = 12'h074;
  localparam logic [11:0] RegCntObjects   = 12'h080;
  localparam logic [11:0] RegCntBytesLo   = 12'h084;
  localparam logic [11:0] RegCntBytesHi   = 12'h088;
  localparam logic [11:0] RegCntSpills    = 12'h08C;
  localparam logic [11:0] RegCntBadRefs   = 12'h090;
  localparam logic [11:0] RegFaultLo      = 12'h094;
  localparam logic [11:0] RegFaultHi      = 12'h098;
  localparam logic [11:0] RegLastStatus   = 12'h09C;
  localparam logic [11:0] RegDiscBaseLo   = 12'h0A0;
  localparam logic [11:0] RegDiscBaseHi   = 12'h0A4;
  localparam logic [11:0] RegDiscSize     = 12'h0A8;
  localparam logic [11:0] RegSoftClockLo  = 12'h0B0;
  localparam logic [11:0] RegSoftClockHi  = 12'h0B4;

  // register pages: slot 0, slot 1, management
  localparam int unsigned PageLsb  = 12;
  localparam logic [1:0]  PageMgmt = 2'd2;

  // management page, window of slot s at RegWinBase + 16 s
  localparam logic [11:0] RegWinBaseLo    = 12'h010;
  localparam logic [11:0] RegWinBaseHi    = 12'h014;
  localparam logic [11:0] RegWinLimitLo   = 12'h018;
  localparam logic [11:0] RegWinLimitHi   = 12'h01C;
  localparam int unsigned WinStride       = 16;
  localparam int unsigned WinAlignLog2    = 12;

  localparam logic [31:0] BlockId = 32'h5B6C_0300;

  // --------------------------------------------------------------------------
  // Work accounting
  // --------------------------------------------------------------------------

  typedef logic [1:0] work_delta_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
