// ============================================================================
// fv_ram_sp.sv : single-port RAM keeping bit 0 of each word
// ============================================================================

// Stands in for the RAM wrapper in the stack proofs. The harness marks
// entries in bit 0 only, and the stack never looks at the bits of an entry.
module sbg_ram_sp #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Words)-1:0] addr_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [        Width-1:0] wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [        Width-1:0] rdata_o
);

  logic storage_q[Words];
  logic rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      storage_q[addr_i] <= wdata_i[0];
    end
    if (req_i && !we_i) begin
      rdata_q <= storage_q[addr_i];
    end
  end

  always_comb begin
    rdata_o    = '0;
    rdata_o[0] = rdata_q;
  end

endmodule
