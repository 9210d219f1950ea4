// ============================================================================
// sbg_scanner_list.sv : offset list walker
// ============================================================================

module sbg_scanner_list
  import sbg_pkg::*;
  import sbg_scanner_pkg::*;
#(
    parameter int unsigned ListReads = 2
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input slot_set_t                kill_i,
    // only the heap limits and modes are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input job_ctx_t  [NumSlots-1:0] ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // list line written, with the record of its read
    input  logic                               line_valid_i,
    input  logic                               line_dead_i,
    input  line_slot_t                         line_i,
    input  logic       [$clog2(ListReads)-1:0] line_id_i,
    input  list_rec_t                          line_rec_i,
    output logic                               line_ready_o,

    // granule reads from line storage
    output logic               read_o,
    output line_slot_t         read_line_o,
    output logic       [  1:0] read_granule_o,
    input  logic               read_grant_i,
    input  logic       [127:0] read_data_i,

    // count check of the first line
    output logic            verdict_valid_o,
    output slot_t           verdict_slot_o,
    output granule_t        verdict_granule_o,
    output logic     [15:0] verdict_granules_o,
    output seq_t            verdict_seq_o,
    output logic            verdict_ok_o,
    input  logic            verdict_ready_i,

    // slot lines found
    output logic      job_valid_o,
    output slot_job_t job_o,
    input  logic      job_ready_i,

    // next list line, on the same read id
    output logic                              next_valid_o,
    output list_rec_t                         next_rec_o,
    output logic      [$clog2(ListReads)-1:0] next_id_o,
    input  logic                              next_ready_i,

    // line given back
    output logic       release_o,
    output line_slot_t release_line_o,
    output logic       done_o,
    output logic       counted_o,
    output slot_t      slot_o,
    output logic       busy_o
);

  typedef logic [$clog2(ListReads)-1:0] list_idx_t;

  // an entry is rounded down to its slot, so its two low bits are never used
  typedef logic [31:2] entry_t;

  typedef enum logic [3:0] {
    WIdle    = 4'd0,
    WCount   = 4'd1,
    WCountData = 4'd2,
    WCheck   = 4'd3,
    WVerdict = 4'd4,
    WRead    = 4'd5,
    WData    = 4'd6,
    WWalk    = 4'd7,
    WFlush   = 4'd8,
    WNext    = 4'd9,
    WRelease = 4'd10
  } walk_e;

  walk_e                         state_q;
  list_start_t                   rec_q;
  line_slot_t                    line_q;
  list_idx_t                     id_q;
  entry_t      [            3:0] data_q;
  logic        [            1:0] granule_q;
  logic        [            1:0] word_q;
  list_count_t                   left_q;
  logic        [  OffsetWidth:2] end_q;
  logic                          ok_q;
  logic                          group_q;
  line_addr_t                    group_line_q;
  word_mask_t                    group_mask_q;

  offset_t                       object;
  logic        [           31:0] entry;
  logic                          in_count;
  logic                          in_object;
  offset_t                       slot;
  line_addr_t                    slot_line;
  logic                          new_group;
  logic                          walk_step;
  logic                          granule_end;
  logic        [           31:0] count_word;
  offset_t                       list_base;
  logic        [OffsetWidth+1:0] list_end;
  entry_t      [            3:0] read_entries;
  logic                          compressed;
  logic                          killed;
  logic        [   NumSlots-1:0] end_ok;

  // A line of an aborted slot, or one whose walk an abort has cut, is
  // given back uncounted, also once its slot has loaded again.
  logic                          stale_q;

  assign compressed = ctx_i[rec_q.slot].compressed;
  assign killed     = (kill_i[rec_q.slot] || stale_q) && (state_q != WIdle);

  // both slots' limits are compared and the slot picks the result
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      end_ok[s] = ({end_q, 2'd0} <= (OffsetWidth + 1)'(ctx_i[s].heap_limit));
    end
  end

  assign object = offset_t'({rec_q.granule, 4'd0});
  assign list_base = line_offset(rec_q.line);
  assign entry = {data_q[word_q], 2'd0};
  assign in_count = (left_q != '0);
  assign in_object = entry < {12'd0, rec_q.granules, 4'd0};
  assign slot       = compressed ? ((object + offset_t'(entry)) & ~offset_t'(3))
                                       : ((object + offset_t'(entry)) & ~offset_t'(7));
  assign slot_line = slot[OffsetWidth-1:6];
  assign new_group = group_q && (group_line_q != slot_line);
  assign count_word = read_data_i[31:0];
  assign list_end = (OffsetWidth + 2)'(list_base) + (OffsetWidth + 2)'(4)
                  + ((OffsetWidth + 2)'(count_word[ListCountWidth-1:0]) << 2);

  always_comb begin
    for (int w = 0; w < 4; w++) begin
      read_entries[w] = read_data_i[32*w+2+:30];
    end
  end

  logic unused_bits;
  assign unused_bits = ^{slot[1:0], list_end[OffsetWidth+1], list_end[1:0]};

  // an entry that opens a new line first hands over the open group
  assign walk_step = (state_q == WWalk) && (!(in_count && in_object && new_group) || job_ready_i);
  assign granule_end = (word_q == 2'd3) || (left_q <= list_count_t'(1));

  assign line_ready_o = (state_q == WIdle);
  assign read_o = (state_q inside {WCount, WRead}) && !killed;
  assign read_line_o = line_q;
  assign read_granule_o = (state_q == WCount) ? 2'd0 : granule_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= WIdle;
      left_q    <= '0;
      group_q   <= 1'b0;
      granule_q <= '0;
      word_q    <= '0;
      ok_q      <= 1'b0;
      stale_q   <= 1'b0;
    end else if (killed && (state_q != WRelease)) begin
      // the line of an aborting slot goes back without its walk
      state_q <= WRelease;
      group_q <= 1'b0;
      stale_q <= 1'b1;
    end else begin
      case (state_q)
        WIdle: begin
          if (line_valid_i) begin
            stale_q   <= line_dead_i;
            left_q    <= line_rec_i.count;
            granule_q <= '0;
            word_q    <= line_rec_i.first ? 2'd1 : 2'd0;
            state_q   <= line_rec_i.first ? WCount : WRead;
          end
        end
        WCount: begin
          if (read_grant_i) begin
            state_q <= WCountData;
          end
        end
        WCountData: begin
          left_q  <= list_count_t'(count_word);
          ok_q    <= (count_word <= 32'(OffsetListMax));
          state_q <= WCheck;
        end
        WCheck: begin
          ok_q    <= ok_q && end_ok[rec_q.slot];
          state_q <= WVerdict;
        end
        WVerdict: begin
          if (verdict_ready_i) begin
            state_q <= ok_q ? WWalk : WRelease;
          end
        end
        WRead: begin
          if (read_grant_i) begin
            state_q <= WData;
          end
        end
        WData: begin
          state_q <= WWalk;
        end
        WWalk: begin
          if (walk_step) begin
            word_q <= word_q + 2'd1;
            if (in_count) begin
              left_q <= left_q - list_count_t'(1);
            end
            if (in_count && in_object) begin
              group_q <= 1'b1;
              if (new_group || !group_q) begin
                group_line_q <= slot_line;
                group_mask_q <= word_mask_t'(1) << slot[5:2];
              end else begin
                group_mask_q[slot[5:2]] <= 1'b1;
              end
            end
            if (granule_end) begin
              granule_q <= granule_q + 2'd1;
              if ((granule_q == 2'd3) || (left_q <= list_count_t'(1))) begin
                state_q <= WFlush;
              end else begin
                state_q <= WRead;
              end
            end
          end
        end
        WFlush: begin
          if (!group_q || job_ready_i) begin
            group_q <= 1'b0;
            state_q <= (left_q != '0) ? WNext : WRelease;
          end
        end
        WNext: begin
          if (next_ready_i) begin
            state_q <= WIdle;
          end
        end
        default: begin
          state_q <= WIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_valid_i && line_ready_o) begin
      rec_q <= '{
          slot: line_rec_i.slot,
          granule: line_rec_i.granule,
          seq: line_rec_i.seq,
          granules: line_rec_i.granules,
          line: line_rec_i.line
      };
      line_q <= line_i;
      id_q <= line_id_i;
    end
    if (state_q == WCountData) begin
      end_q <= list_end[OffsetWidth:2];
    end
    if ((state_q == WData) || (state_q == WCountData)) begin
      data_q <= read_entries;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign verdict_valid_o    = (state_q == WVerdict) && !killed;
  assign verdict_slot_o     = rec_q.slot;
  assign verdict_granule_o  = rec_q.granule;
  assign verdict_granules_o = rec_q.granules;
  assign verdict_seq_o      = rec_q.seq;
  assign verdict_ok_o       = ok_q;

  always_comb begin
    job_o      = '0;
    job_o.slot = rec_q.slot;
    job_o.line = group_line_q;
    job_o.mask = group_mask_q;
  end

  assign job_valid_o = !killed && (((state_q == WWalk) && in_count && in_object && new_group)
                                 || ((state_q == WFlush) && group_q));

  always_comb begin
    next_rec_o = '{
        slot: rec_q.slot,
        first: 1'b0,
        granule: rec_q.granule,
        seq: rec_q.seq,
        granules: rec_q.granules,
        line: rec_q.line + line_addr_t'(1),
        count: left_q
    };
  end

  assign next_valid_o = (state_q == WNext) && !killed;
  assign next_id_o = id_q;

  // the line leaves storage once its words are walked
  assign release_o = (!killed && (state_q == WNext) && next_ready_i) || (state_q == WRelease);
  assign release_line_o = line_q;
  assign done_o = (state_q == WRelease);
  assign counted_o = !stale_q;
  assign slot_o = rec_q.slot;
  assign busy_o = (state_q != WIdle);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_job_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || killed)
                   (job_valid_o && !job_ready_i) |=> (job_valid_o && $stable(
      job_o
  )));

  a_next_in_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni || killed)
                   next_valid_o |-> (left_q != '0));
`endif

endmodule
