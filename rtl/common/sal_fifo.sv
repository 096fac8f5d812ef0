// ============================================================================
// sal_fifo.sv : synchronous FIFO with valid/ready ports
// ============================================================================

module sal_fifo #(
    parameter type T = logic [7:0],
    parameter int DEPTH = 2
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    output logic                       o_ready,
    input  T                           i_data,
    output logic                       o_valid,
    input  logic                       i_ready,
    output T                           o_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int POINTER_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam logic [POINTER_WIDTH-1:0] LAST_SLOT = POINTER_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  if (DEPTH < 1) begin : g_size_check
    $error("sal_fifo: DEPTH must be at least 1");
  end

  // ==========================================================================
  // State
  // ==========================================================================

  T                         storage_r       [DEPTH];
  logic [POINTER_WIDTH-1:0] write_pointer_r;
  logic [POINTER_WIDTH-1:0] read_pointer_r;
  logic [  COUNT_WIDTH-1:0] count_r;
  logic                     push;
  logic                     pop;

  assign o_ready = count_r != FULL_COUNT;
  assign o_valid = count_r != '0;
  assign o_data  = storage_r[read_pointer_r];
  assign o_count = count_r;

  assign push    = i_valid && o_ready;
  assign pop     = o_valid && i_ready;

  // ==========================================================================
  // Pointers and count
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pointer_r <= '0;
      read_pointer_r  <= '0;
      count_r         <= '0;
    end else begin
      if (push) begin
        write_pointer_r <= write_pointer_r == LAST_SLOT ? '0 : write_pointer_r + 1'b1;
      end
      if (pop) begin
        read_pointer_r <= read_pointer_r == LAST_SLOT ? '0 : read_pointer_r + 1'b1;
      end
      if (push && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  // Storage is not reset
  always_ff @(posedge i_clk) begin
    if (push) begin
      storage_r[write_pointer_r] <= i_data;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH)
  else $error("sal_fifo: count above depth");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid)
  else $error("sal_fifo: valid dropped before the head entry was taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> $stable(o_data))
  else $error("sal_fifo: head entry changed before it was taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (write_pointer_r == read_pointer_r) == (count_r == '0 || count_r == FULL_COUNT))
  else $error("sal_fifo: pointers disagree with count");
`endif

endmodule
