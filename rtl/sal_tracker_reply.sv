// ============================================================================
// sal_tracker_reply.sv : responses, acknowledge and error reports of a tracker
// ============================================================================

module sal_tracker_reply
  import sal_pkg::*;
  import sal_tracker_pkg::*;
#(
    parameter  int NUM_TRACKERS   = 64,
    parameter  int INDEX          = 0,
    localparam int INDEX_WIDTH    = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1,
    localparam int SEQUENCE_WIDTH = INDEX_WIDTH + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tracker state
    input logic                  i_allocate,
    input logic                  i_valid,
    input logic [PORT_WIDTH-1:0] i_port,

    // Errors of snoops and memory
    input logic                               i_snoop_done,
    input sal_snoop_errors_t                  i_snoop_error_count,
    input logic              [PORT_WIDTH-1:0] i_snoop_error_cluster,
    input logic                               i_mem_read_done,
    input logic                               i_mem_write_done,
    input logic                               i_mem_error,
    input logic                               i_error_reported,

    // Responses and acknowledges
    input logic                      i_stream_pick,
    input logic                      i_stream_issue,
    input logic                      i_read_last,
    input logic                      i_b_pick,
    input logic                      i_b_sent,
    input logic                      i_ack,
    input logic [SEQUENCE_WIDTH-1:0] i_ack_sequence,

    // Response state
    output logic                      o_stream_queued,
    output logic                      o_b_queued,
    output logic                      o_response_issued,
    output logic                      o_response_done,
    output logic                      o_ack,
    output logic [SEQUENCE_WIDTH-1:0] o_ack_sequence,
    output logic                      o_error,

    // Error report
    output logic                               o_error_report,
    output sal_error_kind_e                    o_error_kind,
    output logic              [PORT_WIDTH-1:0] o_error_port,
    output sal_snoop_errors_t                  o_error_count
);

  // ==========================================================================
  // State
  // ==========================================================================

  logic                                   error_r;
  logic                                   report_r;
  logic                                   report_write_r;
  logic                                   snoop_error_r;
  sal_snoop_errors_t                      snoop_report_r;
  logic              [    PORT_WIDTH-1:0] error_cluster_r;

  logic                                   stream_queued_r;
  logic                                   b_queued_r;
  logic                                   response_issued_r;
  logic                                   response_done_r;
  logic                                   ack_r;
  logic              [SEQUENCE_WIDTH-1:0] ack_sequence_r;

  // ==========================================================================
  // Next state
  // ==========================================================================

  logic                                   error_nxt;
  logic                                   report_nxt;
  logic                                   report_write_nxt;
  logic                                   snoop_error_nxt;
  sal_snoop_errors_t                      snoop_report_nxt;
  logic              [    PORT_WIDTH-1:0] error_cluster_nxt;
  logic                                   stream_queued_nxt;
  logic                                   b_queued_nxt;
  logic                                   response_issued_nxt;
  logic                                   response_done_nxt;
  logic                                   ack_nxt;

  always_comb begin
    error_nxt           = error_r;
    report_nxt          = report_r;
    report_write_nxt    = report_write_r;
    snoop_error_nxt     = snoop_error_r;
    snoop_report_nxt    = snoop_report_r;
    error_cluster_nxt   = error_cluster_r;
    stream_queued_nxt   = stream_queued_r;
    b_queued_nxt        = b_queued_r;
    response_issued_nxt = response_issued_r;
    response_done_nxt   = response_done_r;
    ack_nxt             = ack_r;

    // Snoop errors
    if (i_snoop_done) begin
      error_nxt = error_r || i_snoop_error_count != '0;
      if (i_snoop_error_count != '0 && !snoop_error_r) begin
        snoop_error_nxt   = 1'b1;
        error_cluster_nxt = i_snoop_error_cluster;
      end
    end

    // Memory errors
    if (i_mem_read_done || i_mem_write_done) begin
      error_nxt = error_nxt || i_mem_error;
    end
    if ((i_mem_read_done || i_mem_write_done) && i_mem_error) begin
      report_nxt       = 1'b1;
      report_write_nxt = i_mem_write_done;
    end
    if (i_error_reported && snoop_report_r != '0) begin
      snoop_report_nxt = '0;
    end else if (i_error_reported) begin
      report_nxt = 1'b0;
    end

    // Every response with Error is counted, those of a second round too
    if (i_snoop_done) begin
      snoop_report_nxt = snoop_report_nxt + i_snoop_error_count;
    end

    // Responses
    if (i_stream_pick) begin
      stream_queued_nxt = 1'b1;
    end
    if (i_stream_issue) begin
      stream_queued_nxt   = 1'b0;
      response_issued_nxt = 1'b1;
    end
    if (i_b_pick) begin
      b_queued_nxt        = 1'b1;
      response_issued_nxt = 1'b1;
    end
    if (i_read_last || i_b_sent) begin
      response_done_nxt = 1'b1;
    end
    if (i_ack) begin
      ack_nxt = 1'b1;
    end

    // Allocation
    if (i_allocate) begin
      error_nxt = 1'b0;
      report_nxt = 1'b0;
      report_write_nxt = 1'b0;
      snoop_error_nxt = 1'b0;
      snoop_report_nxt = '0;
      error_cluster_nxt = '0;
      stream_queued_nxt = 1'b0;
      b_queued_nxt = 1'b0;
      response_issued_nxt = 1'b0;
      response_done_nxt = 1'b0;
      ack_nxt = 1'b0;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r           <= 1'b0;
      report_r          <= 1'b0;
      report_write_r    <= 1'b0;
      snoop_error_r     <= 1'b0;
      snoop_report_r    <= '0;
      error_cluster_r   <= '0;
      stream_queued_r   <= 1'b0;
      b_queued_r        <= 1'b0;
      response_issued_r <= 1'b0;
      response_done_r   <= 1'b0;
      ack_r             <= 1'b0;
    end else begin
      error_r           <= error_nxt;
      report_r          <= report_nxt;
      report_write_r    <= report_write_nxt;
      snoop_error_r     <= snoop_error_nxt;
      snoop_report_r    <= snoop_report_nxt;
      error_cluster_r   <= error_cluster_nxt;
      stream_queued_r   <= stream_queued_nxt;
      b_queued_r        <= b_queued_nxt;
      response_issued_r <= response_issued_nxt;
      response_done_r   <= response_done_nxt;
      ack_r             <= ack_nxt;
    end
  end

  // Place of the response in its cluster's acknowledge order
  always_ff @(posedge i_clk) begin
    if (i_read_last || i_b_sent) begin
      ack_sequence_r <= i_ack_sequence;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_stream_queued   = stream_queued_r;
  assign o_b_queued        = b_queued_r;
  assign o_response_issued = response_issued_r;
  assign o_response_done   = response_done_r;
  assign o_ack             = ack_r;
  assign o_ack_sequence    = ack_sequence_r;
  assign o_error           = error_r;

  // A snoop error goes out first, because a memory error can only follow it
  always_comb begin
    o_error_report = snoop_report_r != '0 || report_r;
    if (snoop_report_r != '0) begin
      o_error_kind  = ERR_SNOOP_RESPONSE;
      o_error_port  = error_cluster_r;
      o_error_count = snoop_report_r;
    end else begin
      o_error_kind  = report_write_r ? ERR_MEM_WRITE : ERR_MEM_READ;
      o_error_port  = i_port;
      o_error_count = sal_snoop_errors_t'(1);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_stream_pick || i_stream_issue) |-> i_valid && !response_done_r)
  else $error("sal_tracker_reply %0d: stream for a finished tracker", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_error_reported |-> report_r || snoop_report_r != '0)
  else $error("sal_tracker_reply %0d: error reported twice", INDEX);
`endif

endmodule
