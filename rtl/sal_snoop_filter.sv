// ============================================================================
// sal_snoop_filter.sv : inclusive snoop filter, two banks by set
// ============================================================================

module sal_snoop_filter
  import sal_pkg::*;
#(
    parameter int NUM_CLUSTERS = 4,
    parameter int NUM_PORTS    = 7,
    parameter int NUM_TRACKERS = 64,
    parameter int SF_SETS      = 2048,
    parameter int SF_WAYS      = 16
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    output logic                                                   o_clear_done,
    input  logic                                                   i_broadcast_mode,
    input  logic             [NUM_CLUSTERS-1:0]                    i_in_domain,
    input  logic             [             1:0]                    i_request_valid,
    output logic             [             1:0]                    o_request_ready,
    input  sal_sf_request_t  [             1:0]                    i_request,
    input  logic             [             1:0]                    i_cancel,
    output logic             [             1:0]                    o_lookup_valid,
    output logic             [             1:0][TRACKER_WIDTH-1:0] o_lookup_tracker,
    output logic             [             1:0]                    o_response_valid,
    output sal_sf_response_t [             1:0]                    o_response,
    output logic             [             1:0]                    o_victim_valid,
    output sal_victim_t      [             1:0]                    o_victim,
    input  logic             [             1:0]                    i_victim_grant,
    input  logic             [             1:0]                    i_victim_placed
);

  localparam int NUM_BANKS = 2;

  logic [NUM_BANKS-1:0] clear_done;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    sal_snoop_filter_bank #(
        .NUM_CLUSTERS(NUM_CLUSTERS),
        .NUM_PORTS   (NUM_PORTS),
        .NUM_TRACKERS(NUM_TRACKERS),
        .SF_SETS     (SF_SETS),
        .SF_WAYS     (SF_WAYS),
        .BANK_INDEX  (bank)
    ) u_bank (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .o_clear_done    (clear_done[bank]),
        .i_broadcast_mode(i_broadcast_mode),
        .i_in_domain     (i_in_domain),
        .i_request_valid (i_request_valid[bank]),
        .o_request_ready (o_request_ready[bank]),
        .i_request       (i_request[bank]),
        .i_cancel        (i_cancel[bank]),
        .o_lookup_valid  (o_lookup_valid[bank]),
        .o_lookup_tracker(o_lookup_tracker[bank]),
        .o_response_valid(o_response_valid[bank]),
        .o_response      (o_response[bank]),
        .o_victim_valid  (o_victim_valid[bank]),
        .o_victim        (o_victim[bank]),
        .i_victim_grant  (i_victim_grant[bank]),
        .i_victim_placed (i_victim_placed[bank])
    );
  end

  // Both banks clear in step, so one done flag covers them
  assign o_clear_done = &clear_done;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clear_done |=> o_clear_done)
  else $error("sal_snoop_filter: clear done dropped without reset");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_clear_done |-> i_request_valid == '0 || o_request_ready == '0)
  else $error("sal_snoop_filter: op accepted before the clear finished");
`endif

endmodule
