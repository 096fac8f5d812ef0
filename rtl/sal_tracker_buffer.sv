// ============================================================================
// sal_tracker_buffer.sv : line clears and R streams to the line buffer
// ============================================================================

module sal_tracker_buffer
  import sal_pkg::*;
  import sal_tracker_pkg::*;
#(
    parameter int NUM_TRACKERS = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Line clears
    input  logic                     i_admit_fire,
    input  logic [TRACKER_WIDTH-1:0] i_admit_tracker,
    input  logic [ NUM_TRACKERS-1:0] i_clear_ready,
    output logic                     o_victim_clear,
    output logic [TRACKER_WIDTH-1:0] o_clear_index,
    output logic                     o_line_clear_valid,
    output logic [TRACKER_WIDTH-1:0] o_line_clear_tracker,

    // R streams
    input  logic                                      i_stream_pick_valid,
    input  logic             [NUM_TRACKERS-1:0]       i_stream_grant,
    input  sal_read_stream_t [NUM_TRACKERS-1:0]       i_entry_stream,
    output logic                                      o_stream_load,
    output logic                                      o_stream_accept,
    output logic                                      o_stream_valid,
    input  logic                                      i_stream_ready,
    output sal_read_stream_t                          o_stream
);

  // ==========================================================================
  // Line clears
  // ==========================================================================

  // Admissions clear their line in the next cycle, which is also the first
  // cycle in which W data can reach the buffer, and the buffer applies a
  // clear ahead of a write in the same cycle. Victims get no data before
  // their snoops, so their clears take the cycles without an admission.
  logic [ NUM_TRACKERS-1:0] clear_lowest;
  logic                     line_clear_valid_r;
  logic [TRACKER_WIDTH-1:0] line_clear_tracker_r;

  assign clear_lowest = i_clear_ready & (~i_clear_ready + 1'b1);

  always_comb begin
    o_clear_index = '0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      if (clear_lowest[entry]) begin
        o_clear_index = o_clear_index | TRACKER_WIDTH'(entry);
      end
    end
  end

  assign o_victim_clear = !i_admit_fire && i_clear_ready != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_clear_valid_r <= 1'b0;
    end else begin
      line_clear_valid_r <= i_admit_fire || o_victim_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    line_clear_tracker_r <= i_admit_fire ? i_admit_tracker : o_clear_index;
  end

  assign o_line_clear_valid   = line_clear_valid_r;
  assign o_line_clear_tracker = line_clear_tracker_r;

  // ==========================================================================
  // R streams
  // ==========================================================================

  logic             stream_valid_r;
  sal_read_stream_t stream_r;
  sal_read_stream_t stream_pick;

  assign o_stream_accept = stream_valid_r && i_stream_ready;
  assign o_stream_load   = i_stream_pick_valid && (!stream_valid_r || o_stream_accept);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_valid_r <= 1'b0;
    end else if (o_stream_load) begin
      stream_valid_r <= 1'b1;
    end else if (o_stream_accept) begin
      stream_valid_r <= 1'b0;
    end
  end

  always_comb begin
    stream_pick = '0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      stream_pick = stream_pick |
          (i_entry_stream[entry] & {$bits(sal_read_stream_t) {i_stream_grant[entry]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_stream_load) begin
      stream_r <= stream_pick;
    end
  end

  assign o_stream_valid = stream_valid_r;
  assign o_stream       = stream_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stream_valid && !i_stream_ready |=> o_stream_valid && $stable(
      o_stream
  ))
  else $error("sal_tracker_buffer: stream changed before it was taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_line_clear_valid |-> $past(i_admit_fire || o_victim_clear))
  else $error("sal_tracker_buffer: line clear without an allocation or a victim");
`endif

endmodule
