// ============================================================================
// tb_common.sv : FIFO, skid buffer, arbiter and reset synchronizer unit test
// ============================================================================

module tb_common;

  localparam int unsigned Depth = 3;
  localparam int unsigned Clients = 5;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned Watchdog = 30000;

  typedef logic [15:0] word_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ==========================================================================
  // FIFO
  // ==========================================================================

  logic                        clear;
  logic                        in_valid;
  word_t                       in_data;
  logic                        in_ready;
  logic                        out_valid;
  word_t                       out_data;
  logic                        out_ready;
  logic  [$clog2(Depth+1)-1:0] count;

  sbg_fifo #(
      .T    (word_t),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .clear_i    (clear),
      .in_valid_i (in_valid),
      .in_data_i  (in_data),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_data_o (out_data),
      .out_ready_i(out_ready),
      .count_o    (count)
  );

  // ==========================================================================
  // Skid buffer
  // ==========================================================================

  logic  skid_clear;
  logic  skid_in_valid;
  word_t skid_in_data;
  logic  skid_in_ready;
  logic  skid_out_valid;
  word_t skid_out_data;
  logic  skid_out_ready;
  logic  skid_spare_valid;
  word_t skid_spare_data;

  sbg_skid #(
      .T(word_t)
  ) u_skid (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .clear_i      (skid_clear),
      .in_valid_i   (skid_in_valid),
      .in_data_i    (skid_in_data),
      .in_ready_o   (skid_in_ready),
      .out_valid_o  (skid_out_valid),
      .out_data_o   (skid_out_data),
      .out_ready_i  (skid_out_ready),
      .spare_valid_o(skid_spare_valid),
      .spare_data_o (skid_spare_data)
  );

  // ==========================================================================
  // Arbiter
  // ==========================================================================

  logic [Clients-1:0] req;
  logic               ack;
  logic [Clients-1:0] gnt;

  sbg_rr_arb #(
      .N(Clients)
  ) u_arb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (req),
      .ack_i (ack),
      .gnt_o (gnt)
  );

  // ==========================================================================
  // Reset synchronizer
  // ==========================================================================

  // Runs on a slower clock of its own, so that a reset edge can be placed at
  // any of SyncPeriod time steps of a cycle.
  localparam int unsigned SyncHalf = 8;
  localparam int unsigned SyncPeriod = 2 * SyncHalf;
  localparam int unsigned SyncPulses = 300;

  logic sync_clk = 1'b0;
  logic pin_rst_n = 1'b1;
  logic internal_rst_n;
  logic port_en;

  always #SyncHalf sync_clk = ~sync_clk;

  sbg_rst_sync u_rst_sync (
      .clk_i     (sync_clk),
      .rst_ni    (pin_rst_n),
      .rst_no    (internal_rst_n),
      .port_en_o(port_en)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  word_t       model           [      $];
  word_t       next_word;
  int unsigned cycle;
  int unsigned errors;
  int unsigned pushes;
  int unsigned pops;
  int unsigned waiting         [Clients];
  int unsigned grants          [Clients];
  word_t       skid_model      [      $];
  word_t       skid_next;
  int unsigned skid_pushes;
  logic        skid_full_rate;
  logic        skid_rate_check;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) $fatal(1, "watchdog expired");
    if (rst_n) begin
      // FIFO: compare with a queue model
      if (count != model.size()) fail("count differs from model");
      if (in_ready != (model.size() < Depth)) fail("in_ready wrong");
      if (out_valid != (model.size() != 0)) fail("out_valid wrong");
      if (out_valid && out_data != model[0]) fail("out_data wrong");
      if (clear) begin
        model.delete();
      end else begin
        if (out_valid && out_ready) begin
          void'(model.pop_front());
          pops++;
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
          pushes++;
          next_word <= next_word + 1'b1;
        end
      end
      clear     <= ($urandom % 500) == 0;
      in_valid  <= ($urandom % 100) < 60;
      in_data   <= (in_valid && in_ready) ? next_word + 1'b1 : next_word;
      out_ready <= ($urandom % 100) < 55;

      // skid buffer: compare with a queue model, the sender holds its word
      if (skid_in_ready != (skid_model.size() < 2)) fail("skid in_ready wrong");
      if (skid_out_valid != (skid_model.size() != 0)) fail("skid out_valid wrong");
      if (skid_out_valid && skid_out_data != skid_model[0]) fail("skid out_data wrong");
      if (skid_spare_valid != (skid_model.size() == 2)) fail("skid spare_valid wrong");
      if (skid_spare_valid && skid_spare_data != skid_model[1]) fail("skid spare_data wrong");
      if (skid_rate_check && skid_in_valid && !skid_in_ready) fail("skid below full rate");
      if (skid_clear) begin
        skid_model.delete();
      end else begin
        if (skid_out_valid && skid_out_ready) void'(skid_model.pop_front());
        if (skid_in_valid && skid_in_ready) begin
          skid_model.push_back(skid_in_data);
          skid_pushes++;
        end
      end
      if (!skid_in_valid || skid_in_ready || skid_clear) begin
        skid_in_valid <= skid_full_rate || ($urandom % 100) < 60;
        skid_in_data  <= skid_next;
        skid_next     <= skid_next + 1'b1;
      end
      skid_clear     <= !skid_full_rate && ($urandom % 500) == 0;
      skid_out_ready <= skid_full_rate || ($urandom % 100) < 55;

      // arbiter: one-hot grant to a requester, no requester waits past N grants
      if (req != '0 && !$onehot(gnt)) fail("grant not one-hot");
      if ((gnt & ~req) != '0) fail("grant without request");
      for (int c = 0; c < Clients; c++) begin
        if (req[c] && !(ack && gnt[c])) waiting[c] += ack ? 1 : 0;
        else waiting[c] = 0;
        if (waiting[c] > Clients) fail($sformatf("requester %0d starved", c));
        if (ack && gnt[c]) grants[c]++;
      end
      for (int c = 0; c < Clients; c++) begin
        if (!req[c] || (ack && gnt[c])) req[c] <= ($urandom % 100) < 50;
      end
      ack <= ($urandom % 100) < 70;
    end else begin
      for (int c = 0; c < Clients; c++) waiting[c] = 0;
      skid_model.delete();
    end
  end

  // ==========================================================================
  // Reset synchronizer cases
  // ==========================================================================

  // Rising edge n of sync_clk is at SyncHalf + n * SyncPeriod. The pin reset
  // is driven with nonblocking assignments, so a change in the time step of
  // an edge comes after the edge, as from a flop on the same clock. A fall in
  // the time step of edge E0 then counts as a fall between E0 and E1 and
  // asserts the internal reset just after E2, and a rise in the time step of
  // an edge is first seen high by the next edge.
  typedef enum int unsigned {
    PulseBetweenEdges,
    PulseShort,
    PulseFallAtEdge,
    PulseRiseAtEdge,
    PulseOneCycle,
    PulseLong,
    PulseKinds
  } pulse_kind_e;

  typedef struct {
    int unsigned fall;
    int unsigned rise;
    bit          closed;
    int unsigned low;
  } pulse_low_t;

  bit          low_at            [int unsigned];
  bit          pulse_open;
  int unsigned open_from;
  pulse_low_t  pulse_lows        [         $];
  int unsigned low_run;
  bit          sync_done;
  int unsigned sync_checks;
  int unsigned sync_low_checks;
  int unsigned pulse_count       [PulseKinds];
  int unsigned unseen_pulses;
  int unsigned back_to_back;
  int unsigned shortest_low;

  bit          fall_before       [int unsigned];
  bit          release_low;
  bit          port_en_model;
  int unsigned port_en_checks;
  int unsigned port_en_rises;
  int unsigned port_en_withheld;

  // first rising edge after time t
  function automatic int unsigned edge_after(time t);
    return (t < SyncHalf) ? 0 : int'((t - SyncHalf) / SyncPeriod) + 1;
  endfunction

  function automatic bit at_edge(time t);
    return t >= SyncHalf && (t - SyncHalf) % SyncPeriod == 0;
  endfunction

  // internal reset expected low after edge n
  function automatic bit expect_low_after(int unsigned n);
    return low_at.exists(n) || (pulse_open && n >= open_from);
  endfunction

  // Internal reset low just after the second edge after a fall, and high
  // again just after the fourth edge after the rise. A fall between E0 and E1
  // therefore keeps it low after E2 and E3 at least, whatever the width.
  task automatic drive_pin(logic value, time at);
    while ($time < at) #1;
    pin_rst_n <= value;
    if (!value) begin
      open_from  = edge_after($time) + 1;
      pulse_open = 1'b1;
      pulse_lows.push_back('{fall: edge_after($time), rise: 0, closed: 1'b0, low: 0});
      fall_before[edge_after($time)] = 1'b1;
    end else begin
      for (int unsigned n = open_from; n <= edge_after($time) + 2; n++) low_at[n] = 1'b1;
      pulse_open = 1'b0;
      if (pulse_lows.size() != 0 && !pulse_lows[$].closed) begin
        pulse_lows[$].rise   = edge_after($time);
        pulse_lows[$].closed = 1'b1;
      end
    end
  endtask

  // first time at or after t that lies offset steps past a rising edge
  function automatic time place(time t, int unsigned offset);
    return t + (2 * SyncPeriod + SyncHalf + offset - t % SyncPeriod) % SyncPeriod;
  endfunction

  // changes only with a rising edge
  always @(internal_rst_n) begin
    if ($time != 0 && !at_edge($time)) begin
      fail($sformatf("internal reset changed between edges at time %0t", $time));
    end
  end

  // value after each edge against the model
  always @(negedge sync_clk) begin
    automatic int unsigned edge_index = edge_after($time) - 1;
    automatic bit expect_low = expect_low_after(edge_index);
    if (edge_index >= 1) begin
      if (internal_rst_n !== !expect_low) begin
        fail($sformatf("internal reset %b after edge %0d", internal_rst_n, edge_index));
      end
      sync_checks++;
      if (expect_low) sync_low_checks++;
    end
    if (low_at.exists(edge_index)) low_at.delete(edge_index);
  end

  // every internal reset lasts two cycles at least
  always @(negedge sync_clk) begin
    automatic int unsigned edge_index = edge_after($time) - 1;
    if (internal_rst_n === 1'b0) begin
      low_run++;
    end else if (internal_rst_n === 1'b1) begin
      if (low_run == 1) fail($sformatf("internal reset low one cycle before edge %0d", edge_index));
      low_run = 0;
    end
  end

  // Each pulse counts the cycles of internal reset from the second edge after
  // its fall until the release, so a pulse that is missed or cut short fails.
  // The release must also come no sooner than just after the fourth edge
  // after the fall and after the rise.
  always @(negedge sync_clk) begin
    automatic int unsigned edge_index = edge_after($time) - 1;
    pulse_low_t pulse;
    while (internal_rst_n === 1'b1 && pulse_lows.size() != 0 && pulse_lows[0].fall < edge_index)
    begin
      pulse = pulse_lows.pop_front();
      if (pulse.low < 2) begin
        fail($sformatf("pulse before edge %0d gave %0d cycles of reset", pulse.fall, pulse.low));
      end
      if (!pulse.closed) begin
        fail($sformatf("internal reset released at edge %0d with the pin low", edge_index));
      end else if (edge_index < pulse.rise + 3 || edge_index < pulse.fall + 3) begin
        fail($sformatf("release at %0d, pulse %0d to %0d", edge_index, pulse.fall, pulse.rise));
      end
      if (pulse.low < shortest_low) shortest_low = pulse.low;
    end
    foreach (pulse_lows[p]) begin
      if (pulse_lows[p].fall < edge_index && internal_rst_n === 1'b0) pulse_lows[p].low++;
    end
  end

  // Port enable at the end of every time step from the first fall of the pin
  //
  // The step clock gives one clocking event a step, and its samples are the
  // settled values of the step before, so the order of events inside a step
  // does not matter. The port enable rises at the edge that releases the
  // internal reset and falls in the step in which the pin falls. A fall of
  // the pin after the edge before the release keeps it low, although the
  // internal reset is still released for one cycle.
  bit step_clk = 1'b0;

  always #1 step_clk = ~step_clk;

  clocking step_cb @(step_clk);
    input pin_rst_n;
    input port_en;
  endclocking

  always @(step_cb) begin
    automatic time step = $time - 1;
    automatic int unsigned edge_index = edge_after(step) - 1;
    automatic bit released;

    // The clocking event can also fire at time 0, before any step
    if ($time >= 1 && at_edge(step)) begin
      released    = release_low && !expect_low_after(edge_index);
      release_low = expect_low_after(edge_index);
      if (released && fall_before.exists(edge_index)) begin
        port_en_withheld++;
      end else if (released && step_cb.pin_rst_n === 1'b1) begin
        port_en_model = 1'b1;
        port_en_rises++;
      end
      if (fall_before.exists(edge_index)) fall_before.delete(edge_index);
    end
    if (step_cb.pin_rst_n !== 1'b1) port_en_model = 1'b0;

    if ($time >= 2) begin
      if (step_cb.port_en !== port_en_model) begin
        fail($sformatf("port enable %b at time %0t", step_cb.port_en, step));
      end
      port_en_checks++;
    end
  end

  // Synchronizer flops start unknown, so its assertions wait for the third edge of the first reset
  initial begin
    $assertoff(0, u_rst_sync);
    repeat (3) @(posedge sync_clk);
    $asserton(0, u_rst_sync);
  end

  initial begin
    pulse_kind_e kind;
    time         fall;
    time         rise;
    time         earliest;
    int unsigned offset;

    sync_done         = 1'b0;
    pulse_open        = 1'b0;
    open_from         = 0;
    sync_checks       = 0;
    sync_low_checks   = 0;
    unseen_pulses     = 0;
    back_to_back      = 0;
    low_run           = 0;
    shortest_low      = '1;

    release_low       = 1'b0;
    port_en_model    = 1'b0;
    port_en_checks   = 0;
    port_en_rises    = 0;
    port_en_withheld = 0;
    for (int k = 0; k < PulseKinds; k++) pulse_count[k] = 0;

    // power-up reset, low at four edges
    drive_pin(1'b0, 1);
    drive_pin(1'b1, place(4 * SyncPeriod, $urandom % SyncPeriod));

    for (int p = 0; p < SyncPulses; p++) begin
      // high time: short enough to fall again before the release, or long
      // enough to see it
      if ($urandom % 3 == 0) begin
        earliest = $time + 1 + $urandom % (3 * SyncPeriod);
        back_to_back++;
      end else begin
        earliest = $time + 5 * SyncPeriod + $urandom % (4 * SyncPeriod);
      end

      kind = pulse_kind_e'($urandom % PulseKinds);
      pulse_count[kind]++;
      case (kind)
        PulseBetweenEdges: begin
          offset = 1 + $urandom % (SyncPeriod - 2);
          fall   = place(earliest, offset);
          rise   = fall + 1 + $urandom % (SyncPeriod - 1 - offset);
        end
        PulseShort: begin
          fall = place(earliest, $urandom % SyncPeriod);
          rise = fall + 1 + $urandom % (SyncPeriod / 4);
        end
        PulseFallAtEdge: begin
          fall = place(earliest, 0);
          rise = fall + 1 + $urandom % (3 * SyncPeriod);
        end
        PulseRiseAtEdge: begin
          offset = 1 + $urandom % (SyncPeriod - 1);
          fall   = place(earliest, offset);
          rise   = fall + (1 + $urandom % 3) * SyncPeriod - offset;
        end
        PulseOneCycle: begin
          fall = place(earliest, $urandom % SyncPeriod);
          rise = fall + SyncPeriod;
        end
        default: begin
          fall = place(earliest, $urandom % SyncPeriod);
          rise = fall + (2 + $urandom % 11) * SyncPeriod + $urandom % SyncPeriod;
        end
      endcase
      if (edge_after(fall) == edge_after(rise)) unseen_pulses++;

      drive_pin(1'b0, fall);
      drive_pin(1'b1, rise);
    end

    // last release
    #(6 * SyncPeriod);
    $display("sync pulses %0d, unseen by an edge %0d, back to back %0d, edges %0d, low %0d",
             SyncPulses, unseen_pulses, back_to_back, sync_checks, sync_low_checks);
    $display("sync shortest pulse response %0d cycles, done at cycle %0d", shortest_low, cycle);
    $display("port enable steps %0d, rises %0d, withheld at a release %0d", port_en_checks,
             port_en_rises, port_en_withheld);
    if (pulse_lows.size() != 0 || low_run != 0) fail("internal reset held after the last pulse");
    for (int k = 0; k < PulseKinds; k++) begin
      kind = pulse_kind_e'(k);
      if (pulse_count[k] == 0) fail($sformatf("no pulse of kind %s", kind.name()));
    end
    if (unseen_pulses == 0) fail("no pulse between edges");
    if (port_en_rises == 0) fail("port enable never released");
    sync_done = 1'b1;
  end

  initial begin
    cycle           = 0;
    errors          = 0;
    pushes          = 0;
    pops            = 0;
    next_word       = '0;
    clear           = 1'b0;
    in_valid        = 1'b0;
    in_data         = '0;
    out_ready       = 1'b0;
    req             = '0;
    ack             = 1'b0;
    skid_clear      = 1'b0;
    skid_in_valid   = 1'b0;
    skid_in_data    = '0;
    skid_out_ready  = 1'b0;
    skid_next       = '0;
    skid_pushes     = 0;
    skid_full_rate  = 1'b0;
    skid_rate_check = 1'b0;
    for (int c = 0; c < Clients; c++) begin
      waiting[c] = 0;
      grants[c]  = 0;
    end
    repeat (3) @(negedge clk);
    rst_n    = 1'b1;
    in_valid = 1'b1;
    req      = '1;
    ack      = 1'b1;
    repeat (Cycles / 2) @(negedge clk);

    // skid buffer at full rate, one word every cycle
    skid_full_rate = 1'b1;
    repeat (4) @(negedge clk);
    skid_rate_check = 1'b1;
    repeat (200) @(negedge clk);
    skid_rate_check = 1'b0;
    skid_full_rate = 1'b0;

    // reset in mid-traffic
    rst_n = 1'b0;
    model.delete();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2) @(negedge clk);
    wait (sync_done);

    $display("fifo pushes %0d pops %0d, grants %0d %0d %0d %0d %0d", pushes, pops, grants[0],
             grants[1], grants[2], grants[3], grants[4]);
    if (pushes < Cycles / 4) fail("too few pushes");
    if (skid_pushes < Cycles / 4) fail("too few skid pushes");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
