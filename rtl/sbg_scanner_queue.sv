// ============================================================================
// sbg_scanner_queue.sv : scanner FIFO with a live flag per entry
// ============================================================================

// An entry's live flag is cleared by its slot's abort wherever the entry
// stands, so an entry held behind the other slot's item until its own slot
// has loaded again still leaves as dead. With DropDead a dead head is taken
// at once and never shown. Without it the head is shown with its dead flag,
// for a user that must give back what the entry holds.
/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_scanner_queue
  import sbg_pkg::*;
  import sbg_scanner_pkg::*;
#(
    parameter type         T        = logic,
    parameter int unsigned Depth    = 2,
    parameter bit          DropDead = 1'b1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  slot_set_t                       kill_i,
    input  logic                            in_valid_i,
    input  slot_t                           in_slot_i,
    input  logic                            in_live_i,
    input  T                                in_data_i,
    output logic                            in_ready_o,
    output logic                            out_valid_o,
    output logic                            out_dead_o,
    output slot_t                           out_slot_o,
    output T                                out_data_o,
    input  logic                            out_ready_i,
    output logic      [$clog2(Depth+1)-1:0] count_o
);
  /* verilator lint_on SYNCASYNCNET */

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  localparam ptr_t LastSlot = ptr_t'(Depth - 1);
  localparam count_t FullCount = count_t'(Depth);

  T                   storage_q [Depth];
  slot_t  [Depth-1:0] slot_q;
  logic   [Depth-1:0] live_q;
  ptr_t               head_q;
  ptr_t               tail_q;
  count_t             count_q;

  logic               push;
  logic               pop;
  logic               any;
  logic               head_live;
  logic               head_dead;

  // --------------------------------------------------------------------------
  // Head
  // --------------------------------------------------------------------------

  // The read is decoded entry by entry, so a head code past the last entry
  // of a depth that is not a power of two reads zero and not an unknown.
  always_comb begin
    out_data_o = '0;
    out_slot_o = '0;
    head_live  = 1'b0;
    for (int i = 0; i < Depth; i++) begin
      if (head_q == ptr_t'(i)) begin
        out_data_o = storage_q[i];
        out_slot_o = slot_q[i];
        head_live  = live_q[i];
      end
    end
  end

  assign any        = (count_q != '0);
  assign head_dead  = !head_live || kill_i[out_slot_o];
  assign out_dead_o = any && head_dead;
  assign in_ready_o = (count_q != FullCount);
  assign count_o    = count_q;
  assign push       = in_valid_i && in_ready_o;

  if (DropDead) begin : g_drop
    assign out_valid_o = any && !head_dead;
    assign pop         = out_dead_o || (out_valid_o && out_ready_i);
  end else begin : g_show
    assign out_valid_o = any;
    assign pop         = any && out_ready_i;
  end

  // --------------------------------------------------------------------------
  // Pointers, count and live flags
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      live_q  <= '0;
    end else begin
      if (push) begin
        tail_q <= (tail_q == LastSlot) ? '0 : tail_q + ptr_t'(1);
      end
      if (pop) begin
        head_q <= (head_q == LastSlot) ? '0 : head_q + ptr_t'(1);
      end
      if (push && !pop) begin
        count_q <= count_q + count_t'(1);
      end else if (pop && !push) begin
        count_q <= count_q - count_t'(1);
      end
      for (int i = 0; i < Depth; i++) begin
        if (kill_i[slot_q[i]]) begin
          live_q[i] <= 1'b0;
        end
      end
      if (push) begin
        live_q[tail_q] <= in_live_i && !kill_i[in_slot_i];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[tail_q] <= in_data_i;
      slot_q[tail_q]    <= in_slot_i;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  if ((2 ** CountWidth) - 1 > Depth) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount);
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q == FullCount) |-> !push);

  // a dead entry never becomes live again
  a_dead_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (any && !head_live && !pop) |=> (any && !head_live));

  // nothing of an aborting slot, nor a dead entry, is shown as live
  a_killed_hidden :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o |-> (!DropDead || (head_live && !kill_i[out_slot_o])));

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (kill_i != '0))
                   (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(
      out_data_o
  ) && $stable(
      out_slot_o
  )));
`endif

endmodule
