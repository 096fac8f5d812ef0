// ============================================================================
// fakeram7_256x256.sv : simulation model of the one-port RAM macro
// ============================================================================

// A read registers the addressed row and a write leaves the output alone
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] memory_r[256];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      memory_r[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= memory_r[addr_in];
    end
  end

endmodule
