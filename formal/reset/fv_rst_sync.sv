// ============================================================================
// fv_rst_sync.sv : reset synchronizer against a free reset and clock
// ============================================================================

module fv_rst_sync (
    input logic clk_i,
    input logic rst_ni
);

  logic rst_no;
  logic port_en;
  logic catch;

  fv_rst_sync_tap u_tap (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rst_no    (rst_no),
      .port_en_o(port_en),
      .catch_o   (catch)
  );

  // --------------------------------------------------------------------------
  // Global steps
  // --------------------------------------------------------------------------

  logic past_valid = 1'b0;
  logic clk_q = 1'b0;
  logic held_q = 1'b0;
  logic rst_no_q = 1'b0;
  logic port_en_q = 1'b0;
  logic rise;

  always @($global_clock) begin
    past_valid <= 1'b1;
    clk_q      <= clk_i;
    held_q     <= past_valid && (clk_i == clk_q);
    rst_no_q   <= rst_no;
    port_en_q <= port_en;
  end

  assign rise = past_valid && !clk_q && clk_i;

  // each clock level lasts one or two steps
  always @* begin
    if (past_valid && held_q) begin
      assume (clk_i != clk_q);
    end
  end

  // --------------------------------------------------------------------------
  // Rising edges since a low step of rst_ni
  // --------------------------------------------------------------------------

  // Bit k is set while some step with rst_ni low has exactly k rising edges
  // after it, counting the current step but not the low step itself.
  logic [3:0] low_q = 4'b0000;
  logic [3:0] low;

  assign low[0] = !rst_ni || (!rise && low_q[0]);
  assign low[1] = rise ? low_q[0] : low_q[1];
  assign low[2] = rise ? low_q[1] : low_q[2];
  assign low[3] = rise ? low_q[2] : low_q[3];

  always @($global_clock) begin
    low_q <= low;
  end

  // --------------------------------------------------------------------------
  // Edge count and release history
  // --------------------------------------------------------------------------

  // Every flop of the synchronizer starts unknown, and rst_no follows
  // rst_ni alone from the fourth rising edge on. A fall or a rise of rst_no
  // is judged only from then, because the start state can make either one
  // earlier.
  logic [1:0] edges_q = 2'd0;
  logic       judged;

  assign judged = rise && (edges_q == 2'd3);

  always @($global_clock) begin
    if (rise && (edges_q != 2'd3)) begin
      edges_q <= edges_q + 2'd1;
    end
  end

  // high: rst_ni high at every step since the last rising edge, that edge
  // included. cycles_ok: bit 0 for the cycle that ended at the last rising
  // edge, bit 1 for the cycle before it.
  logic       high_q = 1'b0;
  logic [1:0] cycles_ok_q = 2'b00;
  logic       high;

  assign high = rise ? rst_ni : (high_q && rst_ni);

  always @($global_clock) begin
    high_q <= high;
    if (rise) begin
      cycles_ok_q <= {cycles_ok_q[0], high_q};
    end
  end

  // a judged fall of rst_no, until the next rising edge
  logic fell_q = 1'b0;

  always @($global_clock) begin
    if (rise) begin
      fell_q <= judged && !rst_no && rst_no_q;
    end
  end

  // --------------------------------------------------------------------------
  // Start state of the port enable
  // --------------------------------------------------------------------------

  // From the start the port enable may be high with rst_no low until the
  // first rising edge, and apart from the catch flop and rst_no until the
  // third. A step with rst_ni low ends both windows at once.
  logic low_seen_q = 1'b0;
  logic low_seen;
  logic started;
  logic settled;

  assign low_seen = low_seen_q || !rst_ni;
  assign started  = low_seen || rise || (edges_q != 2'd0);
  assign settled  = low_seen || (rise && edges_q == 2'd2) || (edges_q == 2'd3);

  always @($global_clock) begin
    low_seen_q <= low_seen;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always @* begin
    // port enable low in every step with rst_ni low, the first included
    if (!rst_ni) begin
      a_port_en_low : assert (!port_en);
    end

    if (past_valid) begin
      // changes only in the step of a rising edge
      if (rst_no != rst_no_q) begin
        a_edge_only : assert (rise);
      end

      // low from the second rising edge after any low step to the fourth
      if (low[2] || low[3]) begin
        a_low : assert (!rst_no);
      end

      // a fall lasts two cycles at least
      if (rise && fell_q) begin
        a_two_cycles : assert (!rst_no);
      end

      // released at the fourth edge of two clean high cycles
      if (judged && rst_no && !rst_no_q) begin
        a_release : assert (cycles_ok_q == 2'b11);
      end

      // port enable rises only at an edge, and only with rst_no
      if (port_en && !port_en_q) begin
        a_port_en_edge : assert (rise);
      end
      if (settled && port_en && !port_en_q) begin
        a_port_en_release : assert (rst_no && !rst_no_q);
      end
    end

    // port enable low while rst_no is low
    if (started && !rst_no) begin
      a_port_en_reset : assert (!port_en);
    end

    // port enable equal to the catch flop and rst_no
    if (settled) begin
      a_port_en : assert (port_en == (catch && rst_no));
    end
  end

endmodule
