// ============================================================================
// sbg_flop_ram.sv : small flop array with a combinational read
// ============================================================================

module sbg_flop_ram #(
    parameter int unsigned Words = 4,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic [$clog2(Words)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(Words)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i
);

  // Only for arrays that stay flops. A reader that needs a registered read
  // uses sbg_ram_1r1w, which can map to a macro.
  localparam int unsigned FlopBits = 4096;

  if (Words * Width <= FlopBits) begin : g_flops

    // The words are stored inverted. The library's flops drive only an
    // inverted output, so the read then needs no inverter on each bit.
    logic [Width-1:0] storage_n_q[Words];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        storage_n_q[waddr_i] <= ~wdata_i;
      end
    end

    assign rdata_o = ~storage_n_q[raddr_i];

  end else begin : g_unsupported

    $error("sbg_flop_ram: %0d x %0d is too large for flops", Words, Width);

  end

endmodule
