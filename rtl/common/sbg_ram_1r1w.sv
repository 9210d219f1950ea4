// ============================================================================
// sbg_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module sbg_ram_1r1w #(
    parameter int unsigned Words = 64,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     re_i,
    input  logic [$clog2(Words)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(Words)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i
);

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned MacroWords = 64;
  localparam int unsigned MacroWidth = 64;

  if (Words == MacroWords && Width % MacroWidth == 0 && Width * Words > FlopBits)
  begin : g_fakeregfile

    localparam int unsigned Slices = Width / MacroWidth;

    for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .raddr_in (raddr_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i[slice*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}}),
          .wen_in   (we_i),
          .ren_in   (re_i),
          .rdata_out(rdata_o[slice*MacroWidth+:MacroWidth])
      );
    end

  end else if (Words * Width <= FlopBits) begin : g_flops

    logic [Width-1:0] storage_q[Words];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        storage_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= storage_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_unsupported

    $error("sbg_ram_1r1w: no macro for %0d x %0d", Words, Width);

  end

endmodule
