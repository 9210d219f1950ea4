// ============================================================================
// sbg_stack_top.sv : mark stack top buffer
// ============================================================================

/* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset through disable iff
module sbg_stack_top
  import sbg_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               push_valid_i,
    input  stack_entry_t                       push_entry_i,
    output logic                               push_ready_o,
    input  logic                               cont_valid_i,
    input  stack_entry_t                       cont_entry_i,
    output logic                               cont_ready_o,
    output logic                               top_valid_o,
    output stack_entry_t                       top_entry_o,
    input  logic                               take_i,
    input  logic         [                1:0] reserved_i,
    input  logic         [                1:0] reserved_next_i,
    output logic         [$clog2(Depth+1)-1:0] count_o,
    input  logic         [                1:0] drain_num_i,
    output stack_entry_t [                1:0] drain_entry_o,
    input  logic         [                1:0] land_num_i,
    input  stack_entry_t [                1:0] land_entry_i
);
  /* verilator lint_on SYNCASYNCNET */

  localparam int unsigned SlotWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [SlotWidth-2:0] pair_slot_t;
  typedef logic [CountWidth-1:0] count_t;

  // The reserved field is popped as zero and the slot follows from the
  // buffer, so neither is stored.
  typedef struct packed {
    entry_kind_e kind;
    logic [23:0] chunk;
    granule_t    granule;
  } kept_entry_t;

  function automatic stack_entry_t entry_of(kept_entry_t kept);
    stack_entry_t entry;
    entry         = '0;
    entry.kind    = kept.kind;
    entry.chunk   = kept.chunk;
    entry.granule = kept.granule;
    return entry;
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  kept_entry_t  slot_q        [Depth];
  pair_slot_t   bottom_pair_q;
  pair_slot_t   top_pair_q;
  slot_t        bottom;
  slot_t        top;
  slot_t        top_next;
  count_t       count_q;
  count_t       count_d;
  count_t       count_bound;
  logic         push_ready_q;
  logic         cont_ready_q;

  count_t       free_slots;
  logic         landing;
  logic         push_fire;
  logic         cont_fire;
  logic         take;
  slot_t        top_slot;
  slot_t        write_slot;
  count_t       num_pushed;
  logic         port_write    [    2];
  stack_entry_t port_entry    [    2];
  slot_t        port_slot     [    2];

  // --------------------------------------------------------------------------
  // Space and handshakes
  // --------------------------------------------------------------------------

  // Landing slots are held back until the RAM data arrives. Refill data
  // lands on the top through the push ports, so pushes wait for that cycle.
  // Both readies are flops. They are set from the next reservation and a
  // bound on the next count that leaves out pops, which keeps the scanner's
  // pop ready off their inputs. Drains count, so a shallow buffer still
  // takes a push a cycle while it drains.
  assign free_slots = count_t'(Depth) - count_q - count_t'(reserved_i);
  assign landing = (land_num_i != 2'd0);

  assign push_ready_o = push_ready_q;
  assign cont_ready_o = cont_ready_q;
  assign push_fire = push_valid_i && push_ready_o;
  assign cont_fire = cont_valid_i && cont_ready_o;
  assign num_pushed = count_t'(push_fire) + count_t'(cont_fire);

  assign count_o = count_q;

  // the pop register outside takes the top entry
  assign top_valid_o = (count_q != '0);
  assign top_entry_o = entry_of(slot_q[top_slot]);

  // Drains move pairs, so the bottom is even and the top has the parity of
  // the count. Both pointers keep only their pair index.
  assign bottom = {bottom_pair_q, 1'b0};
  assign top = {top_pair_q, count_q[0]};
  assign top_next = top - slot_t'(take) + slot_t'(num_pushed) + slot_t'(land_num_i);

  assign take = take_i;
  assign top_slot = top - slot_t'(1);
  assign write_slot = top - slot_t'(take);

  assign drain_entry_o[0] = entry_of(slot_q[{bottom_pair_q, 1'b0}]);
  assign drain_entry_o[1] = entry_of(slot_q[{bottom_pair_q, 1'b1}]);

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------

  assign count_d = count_q - count_t'(take) - count_t'(drain_num_i) + num_pushed +
      count_t'(land_num_i);
  assign count_bound = count_q + num_pushed + count_t'(land_num_i) - count_t'(drain_num_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bottom_pair_q <= '0;
      top_pair_q    <= '0;
      count_q       <= '0;
      push_ready_q  <= 1'b1;
      cont_ready_q  <= 1'b1;
    end else if (clear_i) begin
      bottom_pair_q <= '0;
      top_pair_q    <= '0;
      count_q       <= '0;
      push_ready_q  <= 1'b1;
      cont_ready_q  <= 1'b1;
    end else begin
      bottom_pair_q <= bottom_pair_q + pair_slot_t'(drain_num_i >> 1);
      top_pair_q    <= pair_slot_t'(top_next >> 1);
      count_q       <= count_d;
      push_ready_q  <= (reserved_next_i == 2'd0) && (count_bound <= count_t'(Depth - 1));
      cont_ready_q  <= (reserved_next_i == 2'd0) && (count_bound <= count_t'(Depth - 2));
    end
  end

  // --------------------------------------------------------------------------
  // Slot writes
  // --------------------------------------------------------------------------

  assign port_write[0] = landing || push_fire;
  assign port_entry[0] = landing ? land_entry_i[0] : push_entry_i;
  assign port_slot[0]  = write_slot;
  assign port_write[1] = landing ? (land_num_i == 2'd2) : cont_fire;
  assign port_entry[1] = landing ? land_entry_i[1] : cont_entry_i;
  assign port_slot[1]  = write_slot + slot_t'(landing || push_fire);

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 2; p++) begin
      if (port_write[p]) begin
        slot_q[port_slot[p]] <= '{
            kind: port_entry[p].kind,
            chunk: port_entry[p].chunk,
            granule: port_entry[p].granule
        };
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_depth_pow2 :
  assert property (@(posedge clk_i) (Depth & (Depth - 1)) == 0);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (32'(count_q) + 32'(reserved_i)) <= Depth);

  a_drain_clear_of_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   (32'(count_q) >= 32'(drain_num_i) + 32'(take)));

  a_drain_not_landing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   !((drain_num_i != 2'd0) && landing));

  a_drain_pairs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (drain_num_i != 2'd1) &&
                   (land_num_i != 2'd1));

  a_top_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) top == bottom + slot_t'(count_q));

  a_push_ready_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   push_ready_o |-> (!landing && (free_slots >= count_t'(1))));

  a_cont_ready_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   cont_ready_o |-> (!landing && (free_slots >= count_t'(2))));

  a_no_push_while_landing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   landing |-> !(push_fire || cont_fire));

  a_take_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) take_i |-> top_valid_o);
`endif

endmodule
