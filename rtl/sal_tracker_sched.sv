// ============================================================================
// sal_tracker_sched.sv : tracker scheduler requests and oldest-first picks
// ============================================================================

module sal_tracker_sched
  import sal_pkg::*;
  import sal_tracker_pkg::*;
#(
    parameter int NUM_CLUSTERS = 4,
    parameter int NUM_PORTS    = 7,
    parameter int NUM_TRACKERS = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tracker state
    input logic [NUM_TRACKERS-1:0]                   i_allocate,
    input logic [NUM_TRACKERS-1:0]                   i_filter_ready,
    input logic [NUM_TRACKERS-1:0]                   i_mem_ready,
    input logic [NUM_TRACKERS-1:0]                   i_snoop_ready,
    input logic [NUM_TRACKERS-1:0]                   i_stream_ready,
    input logic [NUM_TRACKERS-1:0]                   i_b_ready,
    input logic [NUM_TRACKERS-1:0]                   i_final,
    input logic [NUM_TRACKERS-1:0]                   i_bank,
    input logic [NUM_TRACKERS-1:0][   NUM_PORTS-1:0] i_port_select,
    input logic [NUM_TRACKERS-1:0][MAX_CLUSTERS-1:0] i_targets,

    // Room downstream
    input  logic [NUM_CLUSTERS-1:0] i_snoop_room,
    input  logic [NUM_CLUSTERS-1:0] i_snoop_room_2,
    output logic [MAX_CLUSTERS-1:0] o_fast_snoop_room,
    input  logic [   NUM_PORTS-1:0] i_stream_room,
    input  logic                    i_mbd_stream_valid,
    input  logic [  PORT_WIDTH-1:0] i_mbd_stream_port,
    input  logic [   NUM_PORTS-1:0] i_b_port_free,

    // Picks
    output logic [   NUM_BANKS-1:0]                    o_filter_valid,
    output logic [   NUM_BANKS-1:0][TRACKER_WIDTH-1:0] o_filter_pick,
    output logic [   NUM_BANKS-1:0][ NUM_TRACKERS-1:0] o_filter_grant,
    output logic [   NUM_BANKS-1:0]                    o_mem_valid,
    output logic [   NUM_BANKS-1:0][ NUM_TRACKERS-1:0] o_mem_grant,
    output logic                                       o_snoop_valid,
    output logic [NUM_TRACKERS-1:0]                    o_snoop_grant,
    output logic                                       o_stream_valid,
    output logic [NUM_TRACKERS-1:0]                    o_stream_grant,
    output logic                                       o_b_valid,
    output logic [TRACKER_WIDTH-1:0]                   o_b_pick,
    output logic [NUM_TRACKERS-1:0]                    o_b_grant
);

  localparam int INDEX_WIDTH = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1;

  // ==========================================================================
  // Snoop room
  // ==========================================================================

  // Absent clusters are always free. A job picked here is offered in the next
  // cycle and needs room for two, a job from a filter response goes out at
  // once and needs room for one.
  logic [MAX_CLUSTERS-1:0] snoop_room;
  logic [MAX_CLUSTERS-1:0] snoop_room_2;
  logic [MAX_CLUSTERS-1:0] reserved_r;
  logic [NUM_TRACKERS-1:0] reserve_owner_r;

  always_comb begin
    snoop_room                     = '1;
    snoop_room_2                   = '1;
    snoop_room[NUM_CLUSTERS-1:0]   = i_snoop_room;
    snoop_room_2[NUM_CLUSTERS-1:0] = i_snoop_room_2;
  end

  assign o_fast_snoop_room = snoop_room & ~reserved_r;

  // ==========================================================================
  // Ready R ports
  // ==========================================================================

  // A response whose last beat still waits for snoops would hold its port's R
  // channel, so it starts only while no other response of the port is ready.
  // The ready ports are registered to keep this off the pick path, which lets
  // at most one such start slip in as another response becomes ready.
  logic [NUM_PORTS-1:0] port_ready_nxt;
  logic [NUM_PORTS-1:0] port_ready_r;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_ready_nxt[port] = i_mbd_stream_valid && i_mbd_stream_port == PORT_WIDTH'(port);
      for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
        if (i_stream_ready[entry] && i_final[entry] && i_port_select[entry][port]) begin
          port_ready_nxt[port] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_ready_r <= '0;
    end else begin
      port_ready_r <= port_ready_nxt;
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  logic [NUM_BANKS-1:0][NUM_TRACKERS-1:0] filter_request;
  logic [NUM_BANKS-1:0][NUM_TRACKERS-1:0] mem_request;
  logic [NUM_TRACKERS-1:0]                snoop_request;
  logic [NUM_TRACKERS-1:0]                stream_request;
  logic [NUM_TRACKERS-1:0]                b_request;

  always_comb begin
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        filter_request[bank][entry] = i_filter_ready[entry] && i_bank[entry] == 1'(bank);
        mem_request[bank][entry]    = i_mem_ready[entry] && i_bank[entry] == 1'(bank);
      end
      snoop_request[entry] = i_snoop_ready[entry] && (i_targets[entry] & ~snoop_room_2) == '0 &&
                             (reserve_owner_r[entry] || (i_targets[entry] & reserved_r) == '0);
      stream_request[entry] = i_stream_ready[entry] &&
                              (i_stream_room & i_port_select[entry]) != '0 &&
                              (i_final[entry] || (port_ready_r & i_port_select[entry]) == '0);
      b_request[entry] = i_b_ready[entry] && (i_b_port_free & i_port_select[entry]) != '0;
    end
  end

  // ==========================================================================
  // Picks in the shared age order
  // ==========================================================================

  localparam int PICK_FILTER = 0;
  localparam int PICK_MEM = PICK_FILTER + NUM_BANKS;
  localparam int PICK_SNOOP = PICK_MEM + NUM_BANKS;
  localparam int PICK_STREAM = PICK_SNOOP + 1;
  localparam int PICK_B = PICK_STREAM + 1;
  localparam int PICK_SNOOP_OLDEST = PICK_B + 1;
  localparam int NUM_PICKS = PICK_SNOOP_OLDEST + 1;

  logic [NUM_PICKS-1:0][NUM_TRACKERS-1:0] pick_request;
  logic [NUM_PICKS-1:0]                   pick_valid;
  logic [NUM_PICKS-1:0][NUM_TRACKERS-1:0] pick_grant;
  logic [NUM_PICKS-1:0][ INDEX_WIDTH-1:0] pick_index;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      pick_request[PICK_FILTER+bank] = filter_request[bank];
      pick_request[PICK_MEM+bank]    = mem_request[bank];
    end
    pick_request[PICK_SNOOP]        = snoop_request;
    pick_request[PICK_STREAM]       = stream_request;
    pick_request[PICK_B]            = b_request;
    pick_request[PICK_SNOOP_OLDEST] = i_snoop_ready;
  end

  sal_tracker_pick #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .NUM_PICKS   (NUM_PICKS)
  ) u_pick (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_allocate(i_allocate),
      .i_ready   (pick_request),
      .o_valid   (pick_valid),
      .o_grant   (pick_grant),
      .o_index   (pick_index)
  );

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_filter_valid[bank] = pick_valid[PICK_FILTER+bank];
      o_filter_pick[bank]  = TRACKER_WIDTH'(pick_index[PICK_FILTER+bank]);
      o_filter_grant[bank] = pick_grant[PICK_FILTER+bank];
      o_mem_valid[bank]    = pick_valid[PICK_MEM+bank];
      o_mem_grant[bank]    = pick_grant[PICK_MEM+bank];
    end
  end

  assign o_snoop_valid  = pick_valid[PICK_SNOOP];
  assign o_snoop_grant  = pick_grant[PICK_SNOOP];
  assign o_stream_valid = pick_valid[PICK_STREAM];
  assign o_stream_grant = pick_grant[PICK_STREAM];
  assign o_b_valid      = pick_valid[PICK_B];
  assign o_b_pick       = TRACKER_WIDTH'(pick_index[PICK_B]);
  assign o_b_grant      = pick_grant[PICK_B];

  // ==========================================================================
  // Snoop room reserve
  // ==========================================================================

  // The oldest snoop job that lacks room reserves its targets in the next
  // cycle, so younger jobs cannot keep taking the slots it waits for
  logic [MAX_CLUSTERS-1:0] oldest_targets;
  logic                    oldest_blocked;

  always_comb begin
    oldest_targets = '0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      oldest_targets = oldest_targets |
          (i_targets[entry] & {MAX_CLUSTERS{pick_grant[PICK_SNOOP_OLDEST][entry]}});
    end
    oldest_blocked = pick_valid[PICK_SNOOP_OLDEST] && (oldest_targets & ~snoop_room_2) != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r      <= '0;
      reserve_owner_r <= '0;
    end else begin
      reserved_r      <= oldest_blocked ? oldest_targets : '0;
      reserve_owner_r <= oldest_blocked ? pick_grant[PICK_SNOOP_OLDEST] : '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(reserve_owner_r))
  else $error("sal_tracker_sched: snoop room reserved for two trackers");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reserve_owner_r != '0 |-> reserved_r != '0)
  else $error("sal_tracker_sched: snoop room reserve without targets");
`endif

endmodule
