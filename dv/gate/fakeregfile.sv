// ============================================================================
// fakeregfile.sv : simulation models of the register-file macros
// ============================================================================

// Read data is registered and held while the read port is idle. A read of the
// row written in the same cycle returns the old row, and a set mask bit writes.
// The netlist names each macro size as its own module, so one body is
// expanded once per size.
`define SAL_FAKEREGFILE(NAME, ROWS, ADDRESS_BITS, WIDTH)                        \
  module NAME (                                                                \
      input  logic                    wclk,                                    \
      input  logic                    wen_in,                                  \
      input  logic [ADDRESS_BITS-1:0] waddr_in,                                \
      input  logic [       WIDTH-1:0] wdata_in,                                \
      input  logic [       WIDTH-1:0] wmask_in,                                \
      input  logic                    rclk,                                    \
      input  logic                    ren_in,                                  \
      input  logic [ADDRESS_BITS-1:0] raddr_in,                                \
      output logic [       WIDTH-1:0] rdata_out                                \
  );                                                                           \
                                                                               \
    logic [WIDTH-1:0] memory_r[ROWS];                                          \
                                                                               \
    always @(posedge wclk) begin                                               \
      if (wen_in) begin                                                        \
        memory_r[waddr_in] <= (memory_r[waddr_in] & ~wmask_in)                 \
                              | (wdata_in & wmask_in);                         \
      end                                                                      \
    end                                                                        \
                                                                               \
    always @(posedge rclk) begin                                               \
      if (ren_in) begin                                                        \
        rdata_out <= memory_r[raddr_in];                                       \
      end                                                                      \
    end                                                                        \
                                                                               \
  endmodule

`SAL_FAKEREGFILE(fakeregfile_128x64, 128, 7, 64)
`SAL_FAKEREGFILE(fakeregfile_64x64, 64, 6, 64)
`SAL_FAKEREGFILE(fakeregfile_32x46, 32, 5, 46)

`undef SAL_FAKEREGFILE
