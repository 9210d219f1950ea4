// ============================================================================
// tb_ring_stub.sv : abstract work source for one ring node
// ============================================================================

module tb_ring_stub
  import sbg_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  inst_t       instance_id_i,
    input  logic        load_i,
    input  logic        active_i,
    input  logic        abort_i,
    input  int unsigned roots_i,
    input  int unsigned children_i,
    input  int unsigned remote_pct_i,
    input  int unsigned ready_pct_i,
    input  logic        hold_i,
    output logic        ref_valid_o,
    output inst_t       ref_dst_o,
    output granule_t    ref_granule_o,
    input  logic        ref_ready_i,
    input  logic        local_valid_i,
    input  granule_t    local_granule_i,
    output logic        local_ready_o,
    output work_delta_t filter_inc_o,
    output work_delta_t filter_dec_o,
    output work_delta_t mark_dec_o,
    output work_delta_t scan_inc_o,
    output work_delta_t scan_dec_o,
    output work_delta_t live_dec_o,
    output logic        ingest_idle_o,
    output logic        mem_rd_idle_o,
    output int          live_o,
    output int          roots_left_o
);

  localparam int unsigned QueueMax = 8;
  localparam int unsigned SeqBits = 16;

  int                     items;
  int                     roots_left;
  int                     children_left;
  int                     read_tail;
  inst_t                  queue_dst     [$];
  granule_t               queue_granule [$];
  logic     [SeqBits-1:0] seq_out       [4];
  logic     [SeqBits-1:0] seq_in        [4];
  logic                   ready_q;
  logic                   mem_busy_q;

  // granule: source in bits 33:32, owner in bits 17:16 as the filter places
  // it, sequence per source and destination below
  function automatic granule_t make_granule(inst_t src, inst_t dst, logic [SeqBits-1:0] seq);
    return granule_t'({src, 14'h0, dst, seq});
  endfunction

  always_comb begin
    ref_valid_o   = (queue_dst.size() != 0) && active_i && !abort_i;
    ref_dst_o     = '0;
    ref_granule_o = '0;
    if (queue_dst.size() != 0) begin
      ref_dst_o     = queue_dst[0];
      ref_granule_o = queue_granule[0];
    end
  end

  assign local_ready_o = ready_q;
  assign ingest_idle_o = roots_left == 0;
  assign mem_rd_idle_o = !mem_busy_q && (read_tail == 0);
  assign live_o        = items + queue_dst.size();
  assign roots_left_o  = roots_left;

  // --------------------------------------------------------------------------
  // Work events, one cycle at a time
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    int f_inc, f_dec, m_dec, s_inc, s_dec, l_dec;
    if (!rst_ni) begin
      items         <= 0;
      roots_left    <= 0;
      children_left <= 0;
      read_tail     <= 0;
      ready_q       <= 1'b0;
      mem_busy_q    <= 1'b0;
      filter_inc_o  <= '0;
      filter_dec_o  <= '0;
      mark_dec_o    <= '0;
      scan_inc_o    <= '0;
      scan_dec_o    <= '0;
      live_dec_o    <= '0;
      queue_dst.delete();
      queue_granule.delete();
      for (int i = 0; i < 4; i++) begin
        seq_out[i] <= '0;
        seq_in[i]  <= '0;
      end
    end else begin
      f_inc = 0;
      f_dec = 0;
      m_dec = 0;
      s_inc = 0;
      s_dec = 0;
      l_dec = 0;
      ready_q    <= ($urandom_range(0, 99) < ready_pct_i);
      mem_busy_q <= (items > 0) && ($urandom_range(0, 99) < 30);
      if (read_tail > 0) begin
        read_tail <= read_tail - 1;
      end

      if (load_i) begin
        items         <= 0;
        roots_left    <= roots_i;
        children_left <= children_i;
        queue_dst.delete();
        queue_granule.delete();
        for (int i = 0; i < 4; i++) begin
          seq_out[i] <= '0;
          seq_in[i]  <= '0;
        end
      end else if (abort_i) begin
        items      <= 0;
        roots_left <= 0;
        queue_dst.delete();
        queue_granule.delete();
      end else if (active_i) begin
        automatic int next_items = items;

        // delivered REF, checked for order per source
        if (local_valid_i && ready_q) begin
          automatic inst_t src = inst_t'(local_granule_i[33:32]);
          if (local_granule_i[SeqBits-1:0] != seq_in[src]) begin
            $error("node %0d: REF from %0d out of order, got %0d expected %0d", instance_id_i, src,
                   local_granule_i[SeqBits-1:0], seq_in[src]);
          end
          seq_in[src] <= local_granule_i[SeqBits-1:0] + 1'b1;
          next_items++;
        end

        // root from the ingest side
        if ((roots_left > 0) && ($urandom_range(0, 99) < 40)) begin
          roots_left <= roots_left - 1;
          f_inc++;
          next_items++;
        end

        // retire an item, children first, keeping the last one while held
        if ((items > (hold_i ? 1 : 0)) && ($urandom_range(0, 99) < 25)) begin
          if ((children_left > 0) && ($urandom_range(0, 99) < 60)) begin
            children_left <= children_left - 1;
            if (($urandom_range(0, 99) < remote_pct_i) && (queue_dst.size() < QueueMax)) begin
              automatic inst_t dst = inst_t'(instance_id_i + inst_t'($urandom_range(1, 3)));
              queue_dst.push_back(dst);
              queue_granule.push_back(make_granule(instance_id_i, dst, seq_out[dst]));
              seq_out[dst] <= seq_out[dst] + 1'b1;
              s_inc++;
            end else begin
              s_inc++;
              next_items++;
            end
          end
          case ($urandom_range(
              0, 2
          ))
            0: m_dec++;
            1: l_dec++;
            default: s_dec++;
          endcase
          next_items--;
          if (next_items == 0) begin
            read_tail <= $urandom_range(0, 8);
          end
        end

        // REF handed to the egress
        if (ref_valid_o && ref_ready_i) begin
          void'(queue_dst.pop_front());
          void'(queue_granule.pop_front());
          f_dec++;
        end
        items <= next_items;
      end

      filter_inc_o <= work_delta_t'(f_inc);
      filter_dec_o <= work_delta_t'(f_dec);
      mark_dec_o   <= work_delta_t'(m_dec);
      scan_inc_o   <= work_delta_t'(s_inc);
      scan_dec_o   <= work_delta_t'(s_dec);
      live_dec_o   <= work_delta_t'(l_dec);
    end
  end

endmodule
