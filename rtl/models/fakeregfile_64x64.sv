// ============================================================================
// fakeregfile_64x64.sv : behavioral simulation model of the macro
// ============================================================================

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic [ 5:0] raddr_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        wen_in,
    input  logic        ren_in,
    output logic [63:0] rdata_out
);

  logic [63:0] storage[64];

  // write mask is per bit, a set bit writes
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage[raddr_in];
    end
  end

endmodule
