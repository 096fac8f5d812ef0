// ============================================================================
// sal_tracker_ack.sv : B output buffers and acknowledge order
// ============================================================================

module sal_tracker_ack
  import sal_pkg::*;
  import sal_tracker_pkg::*;
#(
    parameter int NUM_CLUSTERS = 4,
    parameter int NUM_PORTS    = 7,
    parameter int NUM_TRACKERS = 64,
    localparam int SEQUENCE_WIDTH = (NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1) + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // B from a tracker, picked by the table
    input  logic                       i_pick_valid,
    input  logic   [   PORT_WIDTH-1:0] i_pick_port,
    input  logic   [TRACKER_WIDTH-1:0] i_pick_tracker,
    input  sal_b_t                     i_pick_b,
    output logic   [    NUM_PORTS-1:0] o_port_free,

    // B channels
    output logic   [NUM_PORTS-1:0]                    o_b_valid,
    input  logic   [NUM_PORTS-1:0]                    i_b_ready,
    output sal_b_t [NUM_PORTS-1:0]                    o_b,
    output logic   [NUM_PORTS-1:0]                    o_b_sent,
    output logic   [NUM_PORTS-1:0][TRACKER_WIDTH-1:0] o_b_sent_tracker,

    // B from sal_mbd
    input  logic                [NUM_PORTS-1:0] i_mbd_b_valid,
    output logic                [NUM_PORTS-1:0] o_mbd_b_ready,
    input  sal_write_response_t [NUM_PORTS-1:0] i_mbd_b,
    output logic                [NUM_PORTS-1:0] o_mbd_b_sent,

    // R last handshakes and acknowledges
    input  logic [NUM_CLUSTERS-1:0]                     i_read_done_valid,
    input  logic [NUM_CLUSTERS-1:0]                     i_rack,
    input  logic [NUM_CLUSTERS-1:0]                     i_wack,
    output logic [NUM_CLUSTERS-1:0][SEQUENCE_WIDTH-1:0] o_rack_tail,
    output logic [NUM_CLUSTERS-1:0][SEQUENCE_WIDTH-1:0] o_wack_tail,
    output logic [NUM_CLUSTERS-1:0]                     o_rack,
    output logic [NUM_CLUSTERS-1:0][SEQUENCE_WIDTH-1:0] o_rack_head,
    output logic [NUM_CLUSTERS-1:0]                     o_wack,
    output logic [NUM_CLUSTERS-1:0][SEQUENCE_WIDTH-1:0] o_wack_head,

    output logic                               o_error_valid,
    output logic       [ERROR_COUNT_WIDTH-1:0] o_error_count,
    output sal_error_t                         o_error
);

  // ==========================================================================
  // B output registers
  // ==========================================================================

  // A skid buffer per port keeps the B pick off the requester's BREADY
  logic           [NUM_PORTS-1:0] tracker_load;
  logic           [NUM_PORTS-1:0] mbd_load;
  logic           [NUM_PORTS-1:0] b_handshake;
  sal_tracker_b_t [NUM_PORTS-1:0] b_out;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    sal_tracker_b_t load_entry;

    assign tracker_load[port] = i_pick_valid && 32'(i_pick_port) == port;
    assign mbd_load[port]     = i_mbd_b_valid[port] && o_port_free[port];

    always_comb begin
      if (i_mbd_b_valid[port]) begin
        load_entry.b.id         = i_mbd_b[port].id;
        load_entry.b.resp       = i_mbd_b[port].resp;
        load_entry.from_tracker = 1'b0;
        load_entry.tracker      = '0;
      end else begin
        load_entry.b            = i_pick_b;
        load_entry.from_tracker = 1'b1;
        load_entry.tracker      = i_pick_tracker;
      end
    end

    sal_skid_buffer #(
        .T(sal_tracker_b_t)
    ) u_b_buffer (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(tracker_load[port] || mbd_load[port]),
        .o_ready(o_port_free[port]),
        .i_data (load_entry),
        .o_valid(o_b_valid[port]),
        .i_ready(i_b_ready[port]),
        .o_data (b_out[port])
    );

    assign o_b[port]              = b_out[port].b;
    assign b_handshake[port]      = o_b_valid[port] && i_b_ready[port];
    assign o_b_sent[port]         = b_handshake[port] && b_out[port].from_tracker;
    assign o_b_sent_tracker[port] = b_out[port].tracker;

    // Registered, so that BREADY has no path into sal_mbd
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_mbd_b_sent[port] <= 1'b0;
      end else begin
        o_mbd_b_sent[port] <= b_handshake[port] && !b_out[port].from_tracker;
      end
    end
  end

  assign o_mbd_b_ready = o_port_free;

  // ==========================================================================
  // Acknowledge order per cluster
  // ==========================================================================

  // Every R last and B handshake on a cluster port takes the next sequence
  // number of its channel, and each acknowledge retires the oldest one. A
  // tracker keeps its own number, so no queue of tracker numbers is needed.
  // Two spare bits keep a full count apart from an empty one with the few
  // responses sal_mbd adds.
  logic [NUM_CLUSTERS-1:0] rack_unexpected;
  logic [NUM_CLUSTERS-1:0] wack_unexpected;

  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_cluster
    logic [SEQUENCE_WIDTH-1:0] rack_head_r;
    logic [SEQUENCE_WIDTH-1:0] rack_tail_r;
    logic [SEQUENCE_WIDTH-1:0] wack_head_r;
    logic [SEQUENCE_WIDTH-1:0] wack_tail_r;
    logic                      rack_pending;
    logic                      wack_pending;

    assign rack_pending = rack_head_r != rack_tail_r;
    assign wack_pending = wack_head_r != wack_tail_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rack_head_r <= '0;
        rack_tail_r <= '0;
        wack_head_r <= '0;
        wack_tail_r <= '0;
      end else begin
        if (i_read_done_valid[cluster]) begin
          rack_tail_r <= rack_tail_r + 1'b1;
        end
        if (b_handshake[cluster]) begin
          wack_tail_r <= wack_tail_r + 1'b1;
        end
        if (i_rack[cluster] && rack_pending) begin
          rack_head_r <= rack_head_r + 1'b1;
        end
        if (i_wack[cluster] && wack_pending) begin
          wack_head_r <= wack_head_r + 1'b1;
        end
      end
    end

    assign o_rack_tail[cluster]     = rack_tail_r;
    assign o_wack_tail[cluster]     = wack_tail_r;
    assign o_rack[cluster]          = i_rack[cluster] && rack_pending;
    assign o_rack_head[cluster]     = rack_head_r;
    assign o_wack[cluster]          = i_wack[cluster] && wack_pending;
    assign o_wack_head[cluster]     = wack_head_r;
    assign rack_unexpected[cluster] = i_rack[cluster] && !rack_pending;
    assign wack_unexpected[cluster] = i_wack[cluster] && !wack_pending;

`ifndef SYNTHESIS
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_done_valid[cluster] |-> SEQUENCE_WIDTH'(rack_tail_r + 1'b1) != rack_head_r)
    else $error("sal_tracker_ack: RACK order of cluster %0d wraps", cluster);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_handshake[cluster] |-> SEQUENCE_WIDTH'(wack_tail_r + 1'b1) != wack_head_r)
    else $error("sal_tracker_ack: WACK order of cluster %0d wraps", cluster);
`endif
  end

  // ==========================================================================
  // Unexpected acknowledges
  // ==========================================================================

  // Each stray counts, and the lowest RACK, else the lowest WACK, is logged
  logic [ERROR_COUNT_WIDTH-1:0] stray_count;

  always_comb begin
    stray_count = '0;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      stray_count = stray_count + ERROR_COUNT_WIDTH'(rack_unexpected[cluster]) +
          ERROR_COUNT_WIDTH'(wack_unexpected[cluster]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_error_valid <= 1'b0;
      o_error_count <= '0;
    end else begin
      o_error_valid <= rack_unexpected != '0 || wack_unexpected != '0;
      o_error_count <= stray_count;
    end
  end

  always_ff @(posedge i_clk) begin
    o_error.kind   <= ERR_UNEXPECTED_ACK;
    o_error.addr   <= '0;
    o_error.port   <= '0;
    o_error.opcode <= OP_READ_NO_SNOOP;
    for (int cluster = NUM_CLUSTERS - 1; cluster >= 0; cluster--) begin
      if (wack_unexpected[cluster]) begin
        o_error.port   <= PORT_WIDTH'(cluster);
        o_error.opcode <= OP_WRITE_NO_SNOOP;
      end
    end
    for (int cluster = NUM_CLUSTERS - 1; cluster >= 0; cluster--) begin
      if (rack_unexpected[cluster]) begin
        o_error.port   <= PORT_WIDTH'(cluster);
        o_error.opcode <= OP_READ_NO_SNOOP;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (2 * NUM_CLUSTERS < 2 ** ERROR_COUNT_WIDTH)
    else $fatal(1, "sal_tracker_ack: error count too narrow");
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_b_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_b_valid[port] && !i_b_ready[port] |=> o_b_valid[port] && $stable(
        o_b[port]
    ))
    else $error("sal_tracker_ack: B on port %0d changed before it was taken", port);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(tracker_load[port] && !o_port_free[port]))
    else $error("sal_tracker_ack: B loaded into a full buffer on port %0d", port);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(tracker_load[port] && i_mbd_b_valid[port]))
    else $error("sal_tracker_ack: tracker B and sal_mbd B loaded together on port %0d", port);
  end
`endif

endmodule
