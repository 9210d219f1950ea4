// ============================================================================
// sbg_scanner_step.sv : one step of an object in the scanner window
// ============================================================================

module sbg_scanner_step
  import sbg_pkg::*;
  import sbg_scanner_pkg::*;
#(
    parameter int unsigned ChunkLog2  = 8,
    parameter int unsigned FillIdBase = 24,
    parameter int unsigned LineWidth  = 5,
    parameter int unsigned FillWidth  = 2
) (
    // entry in the last pipeline stage
    input logic                         valid_i,
    input state_e                       state_i,
    input record_t                      record_i,
    input split_cmp_t                   limit_cmp_i,
    input split_cmp_t                   tams_cmp_i,
    input logic       [    LoSplit-1:0] finish_lo_i,
    input logic                         finish_carry_i,
    input elem_t                        elem_first_i,
    input elem_t                        elem_end_i,
    input logic       [BitmapWidth-1:0] bitmap_i,
    input offset_t                      object_offset_i,
    input logic                         compressed_i,
    input logic       [            1:0] slot_log2_i,

    // resources
    input logic                  header_ok_i,
    input logic                  line_ok_i,
    input logic  [LineWidth-1:0] line_entry_i,
    input logic                  step_req_ready_i,
    input logic                  desc_hit_i,
    input logic  [        127:0] desc_data_i,
    input logic                  desc_retry_i,
    input logic                  desc_pending_i,
    input logic                  fill_grant_i,
    input logic  [FillWidth-1:0] fill_id_i,
    input logic                  cont_in_ready_i,
    input logic                  clear_in_ready_i,
    input logic                  add_in_ready_i,
    input logic                  alloc_pending_i,
    input logic                  list_start_ready_i,
    input mask_t                 header_job_mask_i,

    // next record and actions
    output record_t    next_o,
    output state_e     next_state_o,
    output logic       step_req_valid_o,
    output offset_t    step_req_offset_o,
    output logic       step_req_line_o,
    output client_id_t step_req_id_o,
    output logic       line_alloc_o,
    output logic       line_alloc_header_o,
    output mask_t      line_alloc_mask_o,
    output logic       header_release_o,
    output mask_t      header_release_mask_o,
    output logic       fill_req_o,
    output logic       cont_push_o,
    output logic       clear_push_o,
    output logic       add_push_o,
    output logic       add_ok_o,
    output logic       bad_push_o,
    output logic       cont_retire_o,
    output logic       list_start_o,
    output logic       outstanding_inc_o
);

  // descriptor word 0 fields
  localparam int unsigned DescCodeLsb = 0;
  localparam int unsigned DescKindLsb = 8;
  localparam int unsigned DescListBit = 10;
  localparam int unsigned DescElemLsb = 12;
  localparam int unsigned DescGranulesLsb = 16;
  localparam int unsigned DescWord1Lsb = 64;

  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam offset_t LineSize = offset_t'(LineBytes);
  localparam offset_t BeatSize = offset_t'(BeatBytes);

  // ==========================================================================
  // Checks, size and slot range
  // ==========================================================================

  bytes_t                        object_pos;
  logic                          desc_ok;
  logic                          desc_valid;
  obj_kind_e                     desc_kind;
  logic      [             15:0] desc_granules;
  bytes_t                        size;
  elem_t                         elem_first;
  elem_t                         elem_next;
  bytes_t                        shifted_length;
  bytes_t                        range_first;
  bytes_t                        range_end;
  bytes_t                        bitmap_span;
  finish_t                       finish;
  logic      [FinishHiWidth-1:0] finish_hi;
  line_idx_t                     line_first;
  line_idx_t                     line_last;
  logic      [              3:0] word_first;
  logic      [              3:0] word_last;
  mask_t                         range_mask;
  mask_t                         bitmap_mask;
  mask_t                         line_mask;
  logic      [             15:0] bitmap_bits;

  assign object_pos = bytes_t'({record_i.granule[1:0], 4'd0});
  assign line_first = line_idx_t'(range_first >> 6);
  assign line_last  = line_idx_t'(record_i.range_last >> 6);

  always_comb begin
    next_o = record_i;
    next_state_o = state_i;

    step_req_valid_o = 1'b0;
    step_req_offset_o = '0;
    step_req_line_o = 1'b1;
    step_req_id_o = '0;
    line_alloc_o = 1'b0;
    line_alloc_header_o = 1'b0;
    line_alloc_mask_o = '0;
    header_release_o = 1'b0;
    header_release_mask_o = '0;
    fill_req_o = 1'b0;
    cont_push_o = 1'b0;
    clear_push_o = 1'b0;
    add_push_o = 1'b0;
    add_ok_o = 1'b0;
    bad_push_o = 1'b0;
    cont_retire_o = 1'b0;
    list_start_o = 1'b0;
    outstanding_inc_o = 1'b0;

    // descriptor checks
    desc_ok = (record_i.word1[3:0] == '0) && below(limit_cmp_i);
    desc_kind = obj_kind_e'(desc_data_i[DescKindLsb+:2]);
    desc_granules = desc_data_i[DescGranulesLsb+:16];
    desc_valid = (record_i.code == TypeDescCode) && (record_i.kind != KindInvalid)
                 && ((record_i.kind != KindInstance) || (record_i.length[15:0] != '0))
                 && ((record_i.kind != KindInstance) || !record_i.offset_list
                     || (record_i.word1[5:0] == '0));

    // size in bytes
    if (record_i.kind == KindPrimArray) begin
      shifted_length = bytes_t'(record_i.length) << record_i.elem_log2;
    end else begin
      shifted_length = bytes_t'(record_i.length) << slot_log2_i;
    end
    if (record_i.kind == KindInstance) begin
      size = bytes_t'({record_i.length[15:0], 4'd0});
    end else begin
      size = (shifted_length + bytes_t'(31)) & ~bytes_t'(15);
    end

    // chunk bounds
    // the chunk after the last one of a 2^32-element array needs bit 32
    elem_first = elem_t'(record_i.chunk) << ChunkLog2;
    elem_next = (elem_t'(record_i.chunk) + elem_t'(1)) << ChunkLog2;

    // slot byte range from the header line base
    bitmap_span = (record_i.size > (bytes_t'(64) << slot_log2_i))
                ? (bytes_t'(64) << slot_log2_i) : record_i.size;
    if (record_i.kind == KindInstance) begin
      range_first = object_pos;
      range_end   = object_pos + bitmap_span;
    end else begin
      range_first = object_pos + bytes_t'(ArrayDataOffset)
                  + (bytes_t'(elem_first_i) << slot_log2_i);
      range_end = object_pos + bytes_t'(ArrayDataOffset) + (bytes_t'(elem_end_i) << slot_log2_i);
    end
    finish_hi = FinishHiWidth'(object_offset_i[OffsetWidth-1:LoSplit])
              + FinishHiWidth'(record_i.size[ByteWidth-1:LoSplit])
              + FinishHiWidth'(finish_carry_i);
    finish = {finish_hi, finish_lo_i};

    // words of this line that hold slots
    word_first = record_i.at_first ? record_i.word_first : 4'd0;
    word_last = (record_i.line_next == line_last) ? record_i.range_last[5:2] : 4'd15;
    for (int w = 0; w < 16; w++) begin
      range_mask[w] = (4'(w) >= word_first) && (4'(w) <= word_last);
    end
    if (compressed_i) begin
      bitmap_bits = (record_i.line_next < line_idx_t'(5))
                  ? bitmap_i[16*record_i.line_next[2:0]+:16] : '0;
      bitmap_mask = bitmap_bits;
    end else begin
      bitmap_bits = (record_i.line_next < line_idx_t'(10))
                  ? {8'd0, bitmap_i[8*record_i.line_next[3:0]+:8]} : '0;
      for (int w = 0; w < 8; w++) begin
        bitmap_mask[2*w]   = bitmap_bits[w];
        bitmap_mask[2*w+1] = 1'b0;
      end
    end
    if (record_i.kind != KindInstance) begin
      bitmap_mask = compressed_i ? '1 : 16'h5555;
    end
    line_mask = range_mask & bitmap_mask;

    // actions of the entry's state
    if (valid_i) begin
      case (state_i)

        // header line read
        StHeader: begin
          if (header_ok_i && step_req_ready_i) begin
            line_alloc_o        = 1'b1;
            line_alloc_header_o = 1'b1;
            step_req_valid_o    = 1'b1;
            step_req_offset_o   = object_offset_i & ~(LineSize - offset_t'(1));
            step_req_id_o       = client_id_t'(line_entry_i);
            next_o.header_entry = line_entry_t'(line_entry_i);
            next_state_o        = StHeaderWait;
          end
        end

        // descriptor lookup
        StLookup: begin
          if (!desc_ok) begin
            next_o.invalid = 1'b1;
            next_state_o   = StBad;
          end else if (desc_hit_i) begin
            next_o.code        = desc_data_i[DescCodeLsb+:8];
            next_o.kind        = desc_kind;
            next_o.offset_list = desc_data_i[DescListBit];
            next_o.elem_log2   = desc_data_i[DescElemLsb+:2];
            next_o.word1       = desc_data_i[DescWord1Lsb+:64];
            if (desc_kind == KindInstance) begin
              next_o.length = 32'(desc_granules);
            end
            next_state_o = StSize;
          end else if (desc_retry_i) begin
            next_state_o = StLookup;
          end else if (desc_pending_i) begin
            next_state_o = StDescWait;
          end else if (step_req_ready_i) begin
            fill_req_o = 1'b1;
            if (fill_grant_i) begin
              step_req_valid_o  = 1'b1;
              step_req_line_o   = 1'b0;
              step_req_offset_o = record_i.word1[OffsetWidth-1:0] & ~(BeatSize - offset_t'(1));
              step_req_id_o     = client_id_t'(FillIdBase) + client_id_t'(fill_id_i);
              next_state_o      = StDescWait;
            end
          end
        end

        // size, descriptor fields and chunk bounds
        StSize: begin
          next_o.size = size;
          if (record_i.entry == EntryObject) begin
            next_o.invalid = !desc_valid;
          end
          next_o.cont_needed = (record_i.kind == KindRefArray)
                             && (elem_t'(record_i.length) > elem_next);
          next_o.empty       = (record_i.kind == KindPrimArray)
                             || (record_i.kind == KindInstance && record_i.offset_list)
                             || (elem_t'(record_i.length) <= elem_first
                                 && record_i.kind == KindRefArray);
          next_state_o = StEnd;
        end

        // object end and slot range
        StEnd: begin
          next_o.finish     = finish;
          next_o.line_next  = line_first;
          next_o.word_first = range_first[5:2];
          next_o.at_first   = 1'b1;
          next_o.range_last = range_end - bytes_t'(1);
          next_state_o      = StLimit;
        end

        // limit checks, continuation push
        StLimit: begin
          if ((record_i.entry == EntryObject) && (record_i.invalid || below(
                  tams_cmp_i
              ) || (record_i.kind == KindInstance && record_i.offset_list &&
                    ((record_i.word1[63:OffsetWidth] != '0) || !below(
                  limit_cmp_i
              ))))) begin
            next_state_o = StBad;
          end else if (!record_i.cont_needed || cont_in_ready_i) begin
            cont_push_o = record_i.cont_needed;
            // the header line is released as early as its slots are known
            if (record_i.kind == KindInstance && record_i.offset_list) begin
              if (list_start_ready_i) begin
                list_start_o = 1'b1;
                next_state_o = StListWait;
              end
            end else if (record_i.empty || below(tams_cmp_i)) begin
              header_release_o      = 1'b1;
              header_release_mask_o = '0;
              next_state_o          = StDrain;
            end else begin
              header_release_o      = (record_i.line_next != '0);
              header_release_mask_o = '0;
              next_state_o          = StLines;
            end
          end
        end

        // invalid header
        StBad: begin
          if (clear_in_ready_i && add_in_ready_i && !alloc_pending_i) begin
            clear_push_o          = 1'b1;
            add_push_o            = 1'b1;
            bad_push_o            = 1'b1;
            header_release_o      = 1'b1;
            header_release_mask_o = '0;
            next_state_o          = StFree;
          end
        end

        // one line of slots
        StLines: begin
          if (record_i.line_next == '0) begin
            header_release_o      = 1'b1;
            header_release_mask_o = line_mask;
            outstanding_inc_o     = (line_mask != '0);
          end else if (line_mask != '0) begin
            if (line_ok_i && step_req_ready_i) begin
              line_alloc_o = 1'b1;
              line_alloc_mask_o = line_mask;
              step_req_valid_o = 1'b1;
              step_req_offset_o = (object_offset_i & ~(LineSize - offset_t'(1)))
                              + offset_t'({record_i.line_next, 6'd0});
              step_req_id_o = client_id_t'(line_entry_i);
              outstanding_inc_o = 1'b1;
            end
          end
          if ((record_i.line_next == '0) || (line_mask == '0) || line_alloc_o) begin
            next_o.line_next = record_i.line_next + 1'b1;
            next_o.at_first  = 1'b0;
            if (record_i.line_next == line_last) begin
              next_state_o = StDrain;
            end
          end
        end

        // header line slots found by the list walker
        StHeaderJob: begin
          header_release_o      = 1'b1;
          header_release_mask_o = header_job_mask_i;
          outstanding_inc_o     = (header_job_mask_i != '0);
          next_state_o          = StDrain;
        end

        // retire
        StDrain: begin
          if (record_i.entry == EntryContinuation) begin
            cont_retire_o = 1'b1;
            next_state_o  = StFree;
          end else if (add_in_ready_i) begin
            add_push_o   = 1'b1;
            add_ok_o     = 1'b1;
            next_state_o = StFree;
          end
        end

        default: begin
        end
      endcase
    end

  end

endmodule
