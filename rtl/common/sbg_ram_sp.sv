// ============================================================================
// sbg_ram_sp.sv : single-port RAM wrapper
// ============================================================================

module sbg_ram_sp #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Words)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned MacroWords = 256;

  if (Words == MacroWords && Width == 256) begin : g_fakeram7_256x256

    fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );

  end else if (Words == MacroWords && Width == 64) begin : g_fakeram_256x64

    fakeram_256x64 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );

  end else if (Words * Width <= FlopBits) begin : g_flops

    logic [Width-1:0] storage_q[Words];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        storage_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= storage_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_unsupported

    $error("sbg_ram_sp: no macro for %0d x %0d", Words, Width);

  end

endmodule
