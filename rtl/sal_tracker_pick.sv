// ============================================================================
// sal_tracker_pick.sv : oldest-first picks over one tracker age order
// ============================================================================

module sal_tracker_pick #(
    parameter int NUM_TRACKERS = 64,
    parameter int NUM_PICKS    = 1,
    localparam int INDEX_WIDTH = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic [NUM_TRACKERS-1:0]                   i_allocate,
    input  logic [   NUM_PICKS-1:0][NUM_TRACKERS-1:0] i_ready,
    output logic [   NUM_PICKS-1:0]                   o_valid,
    output logic [   NUM_PICKS-1:0][NUM_TRACKERS-1:0] o_grant,
    output logic [   NUM_PICKS-1:0][ INDEX_WIDTH-1:0] o_index
);

  // Every scheduler sees the same allocations, so one order serves them all
  logic [NUM_PICKS-1:0][NUM_TRACKERS-1:0] oldest;
  logic [NUM_TRACKERS-1:0][NUM_TRACKERS-1:0] order;
  logic unused_order;

  sal_age_matrix #(
      .N       (NUM_TRACKERS),
      .REQUESTS(NUM_PICKS)
  ) u_age (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_allocate(i_allocate),
      .i_request (i_ready),
      .o_oldest  (oldest),
      .o_older   (order)
  );

  assign unused_order = ^order;
  assign o_grant      = oldest;

  always_comb begin
    for (int pick = 0; pick < NUM_PICKS; pick++) begin
      o_index[pick] = '0;
      for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
        if (oldest[pick][entry]) begin
          o_index[pick] = o_index[pick] | INDEX_WIDTH'(entry);
        end
      end
      o_valid[pick] = i_ready[pick] != '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar pick = 0; pick < NUM_PICKS; pick++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid[pick] |-> i_ready[pick][o_index[pick]])
    else $error("sal_tracker_pick: pick %0d is not ready", pick);
  end
`endif

endmodule
