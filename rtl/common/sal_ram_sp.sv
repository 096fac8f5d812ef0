// ============================================================================
// sal_ram_sp.sv : one-port RAM wrapper
// ============================================================================

module sal_ram_sp #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 448,
    localparam int ADDRESS_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                     i_clk,
    input  logic                     i_enable,
    input  logic                     i_write,
    input  logic [ADDRESS_WIDTH-1:0] i_address,
    input  logic [        WIDTH-1:0] i_write_data,
    output logic [        WIDTH-1:0] o_read_data
);

`ifdef SAL_MACROS
  // Arrays above the flow's memory limit go to fakeram7_256x256 tiles
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACROS = DEPTH * WIDTH > FLOP_MAX_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros

    // ========================================================================
    // Macro tiling
    // ========================================================================

`ifdef SAL_MACROS
    localparam int MACRO_DEPTH = 256;
    localparam int MACRO_WIDTH = 256;
    localparam int MACRO_ADDRESS_WIDTH = 8;
    localparam int ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMN_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int TILE_WIDTH = ROW_TILES > 1 ? $clog2(ROW_TILES) : 1;
    localparam int PADDED_WIDTH = COLUMN_TILES * MACRO_WIDTH;

    logic [MACRO_ADDRESS_WIDTH-1:0] macro_address;
    logic [         TILE_WIDTH-1:0] tile;
    logic [         TILE_WIDTH-1:0] read_tile_r;
    logic [       PADDED_WIDTH-1:0] padded_write_data;
    logic [       PADDED_WIDTH-1:0] tile_read_data    [ROW_TILES];

    assign macro_address     = MACRO_ADDRESS_WIDTH'(i_address);
    assign padded_write_data = PADDED_WIDTH'(i_write_data);

    if (ROW_TILES > 1) begin : g_tile_select
      assign tile = i_address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
    end else begin : g_one_tile
      assign tile = '0;
    end

    // Read data comes from the tile addressed in the previous cycle
    always_ff @(posedge i_clk) begin
      if (i_enable && !i_write) begin
        read_tile_r <= tile;
      end
    end

    assign o_read_data = tile_read_data[read_tile_r][WIDTH-1:0];

    for (genvar row = 0; row < ROW_TILES; row++) begin : g_row
      for (genvar column = 0; column < COLUMN_TILES; column++) begin : g_column
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_enable && tile == TILE_WIDTH'(row)),
            .we_in  (i_write),
            .addr_in(macro_address),
            .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (tile_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
`endif

  end else begin : g_array

    // ========================================================================
    // Behavioural array
    // ========================================================================

    logic [WIDTH-1:0] memory_r   [DEPTH];
    logic [WIDTH-1:0] read_data_r;

    always_ff @(posedge i_clk) begin
      if (i_enable && i_write) begin
        memory_r[i_address] <= i_write_data;
      end
    end

    // Read data is scrambled after a write or an idle cycle, so a user that
    // relies on it holding fails in simulation.
    always_ff @(posedge i_clk) begin
      if (i_enable && !i_write) begin
        read_data_r <= memory_r[i_address];
      end else begin
        read_data_r <= 'x;
      end
    end

    assign o_read_data = read_data_r;

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) i_enable |-> 32'(i_address) < DEPTH)
  else $error("sal_ram_sp: address %0d beyond depth %0d", i_address, DEPTH);
`endif

endmodule
