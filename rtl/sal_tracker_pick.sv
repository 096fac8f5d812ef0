// ============================================================================
// sal_tracker_pick.sv : oldest-first pick among ready trackers
// ============================================================================

module sal_tracker_pick
  import sal_pkg::*;
#(
    parameter int NUM_TRACKERS = 64
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic [ NUM_TRACKERS-1:0] i_allocate,
    input  logic [ NUM_TRACKERS-1:0] i_ready,
    output logic                     o_valid,
    output logic [TRACKER_WIDTH-1:0] o_index
);

  localparam int INDEX_WIDTH = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1;

  logic [NUM_TRACKERS-1:0] oldest;

  sal_age_matrix #(
      .N(NUM_TRACKERS)
  ) u_age (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_allocate(i_allocate),
      .i_request (i_ready),
      .o_oldest  (oldest)
  );

  always_comb begin
    o_index = '0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      if (oldest[entry]) begin
        o_index = o_index | TRACKER_WIDTH'(entry);
      end
    end
  end

  assign o_valid = i_ready != '0;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(oldest))
  else $error("sal_tracker_pick: grant not one-hot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_ready[o_index[INDEX_WIDTH-1:0]])
  else $error("sal_tracker_pick: picked tracker is not ready");
`endif

endmodule
