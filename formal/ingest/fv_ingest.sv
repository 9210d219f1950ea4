// ============================================================================
// fv_ingest.sv : ingest read ranges and reference order
// ============================================================================

module fv_ingest
  import sbg_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic  [ NumSlots-1:0]              load_i,
    input logic  [ NumSlots-1:0]              abort_i,
    input logic  [ NumSlots-1:0]              go_i,
    input addr_t [ NumSlots-1:0]              root_base_i,
    input logic  [ NumSlots-1:0][       15:0] root_count_i,
    input logic  [ NumSlots-1:0]              compressed_i,
    input addr_t [ NumSlots-1:0]              ring_base_i,
    input logic  [ NumSlots-1:0][        4:0] ring_log2_i,
    input logic  [ NumSlots-1:0][       31:0] prod_i,
    input logic  [ NumSlots-1:0]              closed_i,
    input addr_t [ NumSlots-1:0]              window_base_i,
    input logic  [ NumSlots-1:0][AddrWidth:0] window_limit_i,
    input logic                               req_ready_i,
    input logic                               rsp_go_i,
    input logic                               rsp_slot_i,
    input logic  [          1:0]              rsp_id_i,
    input logic  [DataWidth-1:0]              entry_data_i,
    input logic  [DataWidth-1:0]              line_data_i,
    input logic                               rsp_bad_i,
    input logic                               ref_ready_i
);

  // ==========================================================================
  // Reset and jobs
  // ==========================================================================

  // Each slot loads, goes and aborts on its own. A slot's go comes after its
  // load and stays up until its next load, and its abort stays up once
  // raised, as the job unit holds it until the slot has drained.
  localparam int unsigned MaxRoots = 4;
  localparam int unsigned Ids = 3;

  typedef logic [AddrWidth:0] limit_t;

  logic past_valid = 1'b0;

  always_ff @(posedge clk_i) past_valid <= 1'b1;

  always_comb begin
    if (!past_valid) assume (!rst_ni);
  end

  logic      [NumSlots-1:0]       active_q;
  logic      [NumSlots-1:0]       abort_q;
  logic      [NumSlots-1:0]       go_q;
  addr_t     [NumSlots-1:0]       root_base_q;
  logic      [NumSlots-1:0][15:0] root_count_q;
  logic      [NumSlots-1:0]       compressed_q;
  addr_t     [NumSlots-1:0]       ring_base_q;
  logic      [NumSlots-1:0][ 4:0] ring_log2_q;
  addr_t     [NumSlots-1:0]       window_base_q;
  limit_t    [NumSlots-1:0]       window_limit_q;
  job_ctx_t  [NumSlots-1:0]       ctx;
  satb_cfg_t [NumSlots-1:0]       satb_cfg;
  logic      [NumSlots-1:0]       job_abort;
  logic      [NumSlots-1:0]       job_active;
  logic      [NumSlots-1:0]       go;

  for (genvar s = 0; s < NumSlots; s++) begin : g_job
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[s]       <= 1'b0;
        abort_q[s]        <= 1'b0;
        go_q[s]           <= 1'b0;
        root_base_q[s]    <= '0;
        root_count_q[s]   <= '0;
        compressed_q[s]   <= 1'b0;
        ring_base_q[s]    <= '0;
        ring_log2_q[s]    <= '0;
        window_base_q[s]  <= '0;
        window_limit_q[s] <= '0;
      end else begin
        ring_base_q[s]    <= ring_base_i[s];
        ring_log2_q[s]    <= ring_log2_i[s];
        window_base_q[s]  <= window_base_i[s];
        window_limit_q[s] <= window_limit_i[s];
        if (load_i[s]) begin
          active_q[s]     <= 1'b1;
          abort_q[s]      <= 1'b0;
          go_q[s]         <= 1'b0;
          root_base_q[s]  <= root_base_i[s];
          root_count_q[s] <= root_count_i[s];
          compressed_q[s] <= compressed_i[s];
        end else begin
          if (abort_i[s] && active_q[s]) begin
            abort_q[s] <= 1'b1;
          end
          if (go_i[s] && active_q[s]) begin
            go_q[s] <= 1'b1;
          end
        end
      end
    end

    assign job_abort[s]  = abort_q[s] || (abort_i[s] && active_q[s] && !load_i[s]);
    assign job_active[s] = active_q[s] || load_i[s];
    assign go[s]         = go_q[s] || (go_i[s] && active_q[s] && !load_i[s]);

    // a descriptor check has passed: aligned and small, and the ring and
    // window stay put through the job; the order proof runs the roots alone
    always_comb begin
`ifdef ORDER
      assume (prod_i[s] == '0);
`endif
      if (load_i[s]) begin
        assume (root_count_i[s] <= 16'(MaxRoots));
        assume (root_base_i[s][1:0] == '0 && (compressed_i[s] || !root_base_i[s][2]));
        assume (root_base_i[s] <= 48'hFFFF_FFFF_FF00);
      end
      assume (ring_base_i[s][3:0] == '0);
      assume (ring_log2_i[s] <= 5'd15);
      assume (limit_t'(ring_base_i[s]) + (limit_t'(16) << ring_log2_i[s])
              <= limit_t'(1) << AddrWidth);
      assume (window_base_i[s][3:0] == '0 && window_limit_i[s][3:0] == '0);
      assume (limit_t'(window_base_i[s]) <= window_limit_i[s]);
      assume (window_limit_i[s] <= limit_t'(1) << AddrWidth);
      if (active_q[s] && !load_i[s]) begin
        assume (ring_base_i[s] == ring_base_q[s]);
        assume (ring_log2_i[s] == ring_log2_q[s]);
        assume (window_base_i[s] == window_base_q[s]);
        assume (window_limit_i[s] == window_limit_q[s]);
      end
    end

    always_comb begin
      ctx[s]                = '0;
      ctx[s].compressed     = load_i[s] ? compressed_i[s] : compressed_q[s];
      ctx[s].root_base      = load_i[s] ? root_base_i[s] : root_base_q[s];
      ctx[s].root_count     = load_i[s] ? root_count_i[s] : root_count_q[s];
      satb_cfg[s]           = '0;
      satb_cfg[s].ring_base = ring_base_i[s];
      satb_cfg[s].ring_log2 = ring_log2_i[s];
      satb_cfg[s].prod      = prod_i[s];
      satb_cfg[s].closed    = closed_i[s];
    end
  end

  // A load of a slot comes only once its previous job has ended, idle or
  // aborted, and its reads are back, as the job unit's drain ensures.
  logic [NumSlots-1:0][Ids-1:0] open_q;
  logic [NumSlots-1:0]          idle;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      if (load_i[s]) begin
        assume (open_q[s] == '0);
        assume (!active_q[s] || abort_q[s] || idle[s]);
      end
    end
  end

  mem_range_t [NumSlots-1:0][NumRanges-1:0] ranges;

  always_comb begin
    // widened to lines with the exact edge bits, as the job unit gives it
    ranges = '0;
    for (int s = 0; s < NumSlots; s++) begin
      ranges[s][RngSatbBuf].base = {window_base_i[s][AddrWidth-1:6], 6'd0};
      ranges[s][RngSatbBuf].limit = ((window_limit_i[s] + limit_t'(63)) & ~limit_t'(63))
                                    | limit_t'({window_base_i[s][5:4], window_limit_i[s][5:4]});
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                             rd_req_valid;
  mem_rd_req_t                      rd_req;
  logic                             rd_rsp_valid;
  mem_rd_rsp_t                      rd_rsp;
  logic                             rd_room;
  addr_t                            rd_fault_addr;
  logic                             ref_valid;
  slot_t                            ref_slot;
  ref_t                             ref_value;
  logic                             fault_valid;
  slot_t                            fault_slot;
  addr_t                            fault_addr;
  logic        [NumSlots-1:0][31:0] satb_cons;

  sbg_ingest u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctx_i             (ctx),
      .ranges_i          (ranges),
      .satb_cfg_i        (satb_cfg),
      .satb_cons_o       (satb_cons),
      .job_load_i        (load_i),
      .job_active_i      (job_active),
      .job_abort_i       (job_abort),
      .go_i              (go),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_o          (rd_req),
      .rd_req_ready_i    (req_ready_i),
      .rd_rsp_valid_i    (rd_rsp_valid),
      .rd_rsp_i          (rd_rsp),
      .rd_room_o         (rd_room),
      .rd_fault_addr_o   (rd_fault_addr),
      .ref_valid_o       (ref_valid),
      .ref_slot_o        (ref_slot),
      .ref_o             (ref_value),
      .ref_ready_i       (ref_ready_i),
      .idle_o            (idle),
      .satb_fault_valid_o(fault_valid),
      .satb_fault_slot_o (fault_slot),
      .satb_fault_addr_o (fault_addr)
  );

  // ==========================================================================
  // Memory
  // ==========================================================================

  // Reads are held per slot and id, since an aborted slot's read may still
  // be out when the other slot reuses its id. In the order proof lines are
  // tagged with their addresses, and otherwise line and entry data are free.
  logic  [NumSlots-1:0][Ids-1:0] beat_q;
  addr_t                         addr_q        [NumSlots][Ids];
  logic  [NumSlots-1:0][Ids-1:0] line_q;
  logic                          rsp_take;
  logic                          rsp_bad;
  addr_t                         beat_addr;
  addr_t                         issued_q;
  logic                          fault_check_q;

  // Each word holds the low ten bits of its own address, which tells every
  // word of a few lines apart and keeps the data mostly constant.
  function automatic logic [DataWidth-1:0] line_data(input addr_t addr, input logic mode);
    logic  [DataWidth-1:0] data;
    addr_t                 word_addr;
    data = '0;
    for (int word = 0; word < 4; word++) begin
      word_addr = addr + addr_t'(word * 8);
      if (mode) begin
        data[word*64+:10]    = word_addr[9:0];
        data[word*64+32+:10] = word_addr[9:0] + 10'd4;
      end else begin
        data[word*64+:10] = word_addr[9:0];
      end
    end
    return data;
  endfunction

  assign rsp_take = rsp_go_i && (rsp_id_i < 2'(Ids)) && open_q[rsp_slot_i][rsp_id_i];
  assign beat_addr = addr_q[rsp_slot_i][rsp_id_i] + (beat_q[rsp_slot_i][rsp_id_i] ? addr_t'(32)
                                                                                   : addr_t'(0));
`ifdef ORDER
  assign rsp_bad = 1'b0;
`else
  assign rsp_bad = rsp_bad_i;
`endif

  always_comb begin
    rd_rsp_valid = rsp_take;
    rd_rsp       = '0;
    rd_rsp.slot  = rsp_slot_i;
    rd_rsp.id    = client_id_t'(rsp_id_i);
    rd_rsp.beat  = beat_q[rsp_slot_i][rsp_id_i];
    rd_rsp.last  = !line_q[rsp_slot_i][rsp_id_i] || beat_q[rsp_slot_i][rsp_id_i];
    rd_rsp.err   = rsp_bad;
`ifdef ORDER
    rd_rsp.data = line_data(beat_addr, compressed_q[rsp_slot_i]);
`else
    rd_rsp.data = (rsp_id_i == 2'(Ids - 1)) ? entry_data_i : line_data_i;
`endif
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= '0;
      beat_q        <= '0;
      line_q        <= '0;
      fault_check_q <= 1'b0;
      for (int s = 0; s < NumSlots; s++) begin
        for (int id = 0; id < Ids; id++) addr_q[s][id] <= '0;
      end
    end else begin
      if (rsp_take) begin
        beat_q[rsp_slot_i][rsp_id_i] <= 1'b1;
        if (rd_rsp.last) open_q[rsp_slot_i][rsp_id_i] <= 1'b0;
      end
      if (rd_req_valid && req_ready_i) begin
        open_q[rd_req.slot][rd_req.id[1:0]] <= 1'b1;
        beat_q[rd_req.slot][rd_req.id[1:0]] <= 1'b0;
        line_q[rd_req.slot][rd_req.id[1:0]] <= rd_req.line;
        addr_q[rd_req.slot][rd_req.id[1:0]] <= rd_req.addr;
      end
      fault_check_q <= rsp_take && rsp_bad && !job_abort[rsp_slot_i];
    end
  end

  always_ff @(posedge clk_i) begin
    issued_q <= addr_q[rsp_slot_i][rsp_id_i];
  end

  // ==========================================================================
  // Reference order
  // ==========================================================================

  logic  [NumSlots-1:0][15:0] emitted_q;
  ref_t  [NumSlots-1:0]       expect_ref;
  addr_t [NumSlots-1:0]       expect_addr;

  for (genvar s = 0; s < NumSlots; s++) begin : g_order
    assign expect_addr[s] = root_base_q[s] + (compressed_q[s] ? addr_t'({emitted_q[s], 2'b00})
                                                              : addr_t'({emitted_q[s], 3'b000}));
    assign expect_ref[s] = ref_t'(expect_addr[s][9:0]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        emitted_q[s] <= '0;
      end else if (load_i[s]) begin
        emitted_q[s] <= '0;
      end else if (ref_valid && ref_ready_i && ref_slot == slot_t'(s) && !job_abort[s]
                   && emitted_q[s] != 16'hFFFF) begin
        emitted_q[s] <= emitted_q[s] + 16'd1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  limit_t root_low;
  limit_t root_high;
  limit_t ring_low;
  limit_t ring_high;
  limit_t window_low;
  limit_t window_high;
  limit_t req_end;
  slot_t  req_slot;

  assign req_slot = rd_req.slot;
  assign root_low = limit_t'({root_base_q[req_slot][AddrWidth-1:6], 6'd0});
  assign root_high = (limit_t'(root_base_q[req_slot])
                      + (compressed_q[req_slot] ? limit_t'({root_count_q[req_slot], 2'b00})
                                                : limit_t'({root_count_q[req_slot], 3'b000}))
                      + limit_t'(63)) & ~limit_t'(63);
  assign ring_low = limit_t'({ring_base_i[req_slot][AddrWidth-1:5], 5'd0});
  assign ring_high = (limit_t'(ring_base_i[req_slot]) + (limit_t'(16) << ring_log2_i[req_slot])
                      + limit_t'(31)) & ~limit_t'(31);
  assign window_low = limit_t'({window_base_i[req_slot][AddrWidth-1:6], 6'd0});
  assign window_high = (window_limit_i[req_slot] + limit_t'(63)) & ~limit_t'(63);
  assign req_end = limit_t'(rd_req.addr) + (rd_req.line ? limit_t'(64) : limit_t'(32));

  always_comb begin
    if (rst_ni && past_valid) begin
      // a slot reads only its own ranges, only after its go and never after
      // the first cycle of its abort
      if (rd_req_valid) begin
        assert (!abort_q[req_slot]);
        if (!load_i[req_slot]) begin
          assert (active_q[req_slot] && go[req_slot]);
          if (rd_req.rng == RngRoot) begin
            assert (rd_req.line && limit_t'(rd_req.addr) >= root_low && req_end <= root_high);
          end else if (rd_req.rng == RngSatbRing) begin
            assert (!rd_req.line && limit_t'(rd_req.addr) >= ring_low && req_end <= ring_high);
          end else begin
            assert (rd_req.rng == RngSatbBuf);
            assert (rd_req.line && limit_t'(rd_req.addr) >= window_low && req_end <= window_high);
          end
        end
      end

      // a reference leaves only after its slot's go
      if (ref_valid) assert (go[ref_slot]);

      // a faulted beat of a slot that is not aborting gives the address its
      // read was issued with
      if (fault_check_q) assert (rd_fault_addr == issued_q);

      // a SATB fault names a slot that has gone
      if (fault_valid) assert (go[fault_slot] || load_i[fault_slot]);

`ifndef ORDER
      // no SATB entry is read once the slot's ring has drained, until its
      // next load
      if (rd_req_valid && rd_req.rng == RngSatbRing && !load_i[req_slot]) begin
        assert (!u_dut.drained_q[req_slot]);
      end

      for (int s = 0; s < NumSlots; s++) begin
        // the drain is taken with the ring closed, every handed-over entry
        // fetched and done, and no entry read open
        if (u_dut.drain_now[s] && active_q[s] && !job_abort[s] && !load_i[s]) begin
          assert (closed_i[s] && satb_cons[s] == prod_i[s] && !open_q[s][Ids-1]);
        end

        // a slot is never idle with an entry read open or an entry's
        // buffer unread
        if (idle[s] && active_q[s] && !job_abort[s] && !load_i[s]) begin
          assert (!open_q[s][Ids-1] && satb_cons[s] == u_dut.fetch_index_q[s]);
        end
      end
`endif

      // reachability, checked in cover mode
`ifdef ORDER
      cover (idle[0] && idle[1] && active_q == '1 && root_count_q[0] == 16'(MaxRoots)
             && root_count_q[1] != '0 && job_abort == '0 && emitted_q[1] == root_count_q[1]);
`else
      cover (rd_req_valid && rd_req.rng == RngSatbBuf && rd_req.slot && !job_abort[1]);
`endif

`ifdef ORDER
      for (int s = 0; s < NumSlots; s++) begin
        // the root references of each slot leave first, each once and in
        // order, with their slot
        if (active_q[s] && !job_abort[s] && ref_valid && ref_slot == slot_t'(s)
            && emitted_q[s] < root_count_q[s]) begin
          assert (ref_value == expect_ref[s]);
        end

        // idle only once every root reference of the slot has left
        if (active_q[s] && !job_abort[s] && !load_i[s] && idle[s]) begin
          assert (emitted_q[s] >= root_count_q[s]);
        end
      end
`endif
    end
  end

endmodule
