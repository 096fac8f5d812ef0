// ============================================================================
// sal_ram_1r1w.sv : one-read one-write RAM wrapper with bit mask
// ============================================================================

module sal_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 128,
    localparam int ADDRESS_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                     i_clk,
    input  logic                     i_write_enable,
    input  logic [ADDRESS_WIDTH-1:0] i_write_address,
    input  logic [        WIDTH-1:0] i_write_data,
    input  logic [        WIDTH-1:0] i_write_mask,
    input  logic                     i_read_enable,
    input  logic [ADDRESS_WIDTH-1:0] i_read_address,
    output logic [        WIDTH-1:0] o_read_data
);

`ifdef SAL_MACROS
  // Register-file macros start at 2,048 bits, half the flow's memory limit,
  // because a flop array of that size with its read mux costs thousands of cells.
  localparam int MACRO_MIN_BITS = 2048;
  localparam bit USE_MACROS = DEPTH * WIDTH >= MACRO_MIN_BITS;

  // ==========================================================================
  // Macro choice
  // ==========================================================================

  typedef enum int {
    REGFILE_128X64,
    REGFILE_64X64,
    REGFILE_32X46
  } macro_kind_e;

  // Tiles times footprint in 0.001 um2 units, from the macro LEF sizes
  function automatic longint tiling_area(input int macro_depth, input int macro_width,
                                         input longint macro_area);
    return longint'((DEPTH + macro_depth - 1) / macro_depth) *
        longint'((WIDTH + macro_width - 1) / macro_width) * macro_area;
  endfunction

  localparam longint AREA_128X64 = tiling_area(128, 64, 280_896);
  localparam longint AREA_64X64 = tiling_area(64, 64, 234_080);
  localparam longint AREA_32X46 = tiling_area(32, 46, 102_144);

  localparam macro_kind_e KIND =
      AREA_64X64 < AREA_128X64 && AREA_64X64 <= AREA_32X46 ? REGFILE_64X64 :
      AREA_32X46 < AREA_128X64 && AREA_32X46 < AREA_64X64 ? REGFILE_32X46 :
      REGFILE_128X64;

  localparam int MACRO_DEPTH = KIND == REGFILE_128X64 ? 128 : KIND == REGFILE_64X64 ? 64 : 32;
  localparam int MACRO_WIDTH = KIND == REGFILE_32X46 ? 46 : 64;
  localparam int MACRO_ADDRESS_WIDTH = $clog2(MACRO_DEPTH);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros

`ifdef SAL_MACROS
    // ========================================================================
    // Macro tiling
    // ========================================================================

    localparam int ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMN_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int TILE_WIDTH = ROW_TILES > 1 ? $clog2(ROW_TILES) : 1;
    localparam int PADDED_WIDTH = COLUMN_TILES * MACRO_WIDTH;

    logic [MACRO_ADDRESS_WIDTH-1:0] macro_write_address;
    logic [MACRO_ADDRESS_WIDTH-1:0] macro_read_address;
    logic [         TILE_WIDTH-1:0] write_tile;
    logic [         TILE_WIDTH-1:0] read_tile;
    logic [         TILE_WIDTH-1:0] read_tile_r;
    logic [       PADDED_WIDTH-1:0] padded_write_data;
    logic [       PADDED_WIDTH-1:0] padded_write_mask;
    logic [       PADDED_WIDTH-1:0] tile_read_data      [ROW_TILES];

    assign macro_write_address = MACRO_ADDRESS_WIDTH'(i_write_address);
    assign macro_read_address  = MACRO_ADDRESS_WIDTH'(i_read_address);
    assign padded_write_data   = PADDED_WIDTH'(i_write_data);
    assign padded_write_mask   = PADDED_WIDTH'(i_write_mask);

    if (ROW_TILES > 1) begin : g_tile_select
      assign write_tile = i_write_address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
      assign read_tile  = i_read_address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
    end else begin : g_one_tile
      assign write_tile = '0;
      assign read_tile  = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_read_enable) begin
        read_tile_r <= read_tile;
      end
    end

    assign o_read_data = tile_read_data[read_tile_r][WIDTH-1:0];

    // The Liberty view does not give the mask polarity. It is taken as active
    // high (a set bit writes), which a gate-level run must confirm.
    for (genvar row = 0; row < ROW_TILES; row++) begin : g_row
      for (genvar column = 0; column < COLUMN_TILES; column++) begin : g_column
        logic                   write_enable;
        logic                   read_enable;
        logic [MACRO_WIDTH-1:0] write_data;
        logic [MACRO_WIDTH-1:0] write_mask;
        logic [MACRO_WIDTH-1:0] read_data;

        assign write_enable = i_write_enable && write_tile == TILE_WIDTH'(row);
        assign read_enable = i_read_enable && read_tile == TILE_WIDTH'(row);
        assign write_data = padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign write_mask = padded_write_mask[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign tile_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH] = read_data;

        if (KIND == REGFILE_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (write_enable),
              .waddr_in (macro_write_address),
              .wdata_in (write_data),
              .wmask_in (write_mask),
              .rclk     (i_clk),
              .ren_in   (read_enable),
              .raddr_in (macro_read_address),
              .rdata_out(read_data)
          );
        end else if (KIND == REGFILE_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (write_enable),
              .waddr_in (macro_write_address),
              .wdata_in (write_data),
              .wmask_in (write_mask),
              .rclk     (i_clk),
              .ren_in   (read_enable),
              .raddr_in (macro_read_address),
              .rdata_out(read_data)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (i_clk),
              .wen_in   (write_enable),
              .waddr_in (macro_write_address),
              .wdata_in (write_data),
              .wmask_in (write_mask),
              .rclk     (i_clk),
              .ren_in   (read_enable),
              .raddr_in (macro_read_address),
              .rdata_out(read_data)
          );
        end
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
      if (i_write_enable) begin
        for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
          if (i_write_mask[bit_index]) begin
            memory_r[i_write_address][bit_index] <= i_write_data[bit_index];
          end
        end
      end
    end

    // Same-row read returns the old row. Idle cycles scramble the read data.
    always_ff @(posedge i_clk) begin
      if (i_read_enable) begin
        read_data_r <= memory_r[i_read_address];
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
  assert property (@(posedge i_clk) i_write_enable |-> 32'(i_write_address) < DEPTH)
  else $error("sal_ram_1r1w: write address %0d beyond depth %0d", i_write_address, DEPTH);

  assert property (@(posedge i_clk) i_read_enable |-> 32'(i_read_address) < DEPTH)
  else $error("sal_ram_1r1w: read address %0d beyond depth %0d", i_read_address, DEPTH);
`endif

endmodule
