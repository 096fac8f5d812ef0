// ============================================================================
// fakeregfile_64x64.sv : simulation model of the register-file macro
// ============================================================================

// Read data is registered and held while the read port is idle. A read of the
// row written in the same cycle returns the old row, and a set mask bit writes.
module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] memory_r[64];

  always @(posedge wclk) begin
    if (wen_in) begin
      memory_r[waddr_in] <= (memory_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory_r[raddr_in];
    end
  end

endmodule
