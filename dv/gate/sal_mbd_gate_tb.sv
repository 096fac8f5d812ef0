// ============================================================================
// sal_mbd_gate_tb.sv : barrier and DVM netlist from X through reset
// ============================================================================

`timescale 1ns / 10ps

module sal_mbd_gate_tb;

  localparam int CLUSTERS = 4;
  localparam int PORTS = 7;
  localparam int TRACKERS = 16;
  localparam int WRITE_IDS = 16;
  localparam int REQUEST_WIDTH = 65;
  localparam int DVM_JOB_WIDTH = 51;
  localparam int DVM_DONE_WIDTH = 8;
  localparam int STREAM_WIDTH = 35;
  localparam int B_WIDTH = 10;
  localparam int READ_DONE_WIDTH = 7;
  localparam int ERROR_WIDTH = 52;
  localparam int ERROR_COUNT_WIDTH = 4;
  localparam int TRACKER_WIDTH = 6;
  localparam int RESET_CYCLES = 4;
  localparam int KNOWN_CYCLES = 32;

  logic                         clk;
  logic                         rst_n;
  logic                         request_ready;
  logic [            PORTS-1:0] port_ready;
  logic                         dvm_job_valid;
  logic [    DVM_JOB_WIDTH-1:0] dvm_job;
  logic                         stream_valid;
  logic [     STREAM_WIDTH-1:0] stream;
  logic [            PORTS-1:0] b_valid;
  logic [    PORTS*B_WIDTH-1:0] b;
  logic [         CLUSTERS-1:0] cluster_busy;
  logic                         error_valid;
  logic [ERROR_COUNT_WIDTH-1:0] error_count;
  logic [      ERROR_WIDTH-1:0] error;
  int                           failures;

  // Idle inputs, every ready asserted
  sal_mbd u_mbd (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_in_domain           ({CLUSTERS{1'b1}}),
      .i_request_valid       (1'b0),
      .o_request_ready       (request_ready),
      .i_request             ({REQUEST_WIDTH{1'b0}}),
      .o_port_ready          (port_ready),
      .i_port_pending        ({PORTS * TRACKERS{1'b0}}),
      .i_posted_owed         ({TRACKERS{1'b0}}),
      .i_posted_pending      ({2 * WRITE_IDS{1'b0}}),
      .i_posted_issue        ({2 * WRITE_IDS{1'b0}}),
      .i_posted_issue_tracker({2 * TRACKER_WIDTH{1'b0}}),
      .i_read_done_valid     ({PORTS{1'b0}}),
      .i_read_done           ({PORTS * READ_DONE_WIDTH{1'b0}}),
      .o_dvm_job_valid       (dvm_job_valid),
      .i_dvm_job_ready       (1'b1),
      .o_dvm_job             (dvm_job),
      .i_dvm_done_valid      (1'b0),
      .i_dvm_done            ({DVM_DONE_WIDTH{1'b0}}),
      .i_dvm_complete_cr     ({CLUSTERS{1'b0}}),
      .o_stream_valid        (stream_valid),
      .i_stream_ready        (1'b1),
      .i_stream_room         ({PORTS{1'b1}}),
      .o_stream              (stream),
      .o_b_valid             (b_valid),
      .i_b_ready             ({PORTS{1'b1}}),
      .o_b                   (b),
      .i_b_sent              ({PORTS{1'b0}}),
      .o_cluster_busy        (cluster_busy),
      .o_error_valid         (error_valid),
      .o_error_count         (error_count),
      .o_error               (error)
  );

  initial begin
    clk = 1'b0;
    forever #1.1765 clk = ~clk;
  end

  // Payloads may stay X while their valid is low, so only control outputs are
  // checked. Icarus gives a wrong $isunknown of a concatenation, so an X or Z
  // is found through the reduction instead.
  initial begin
    failures = 0;
    rst_n    = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 1; cycle <= KNOWN_CYCLES; cycle++) begin
      @(negedge clk);
      if ((^{request_ready, port_ready, dvm_job_valid, stream_valid, b_valid, cluster_busy,
             error_valid, error_count}) === 1'bx) begin
        $display("FAIL unknown control output %0d cycles after reset", cycle);
        $display("     request_ready %b port_ready %b dvm_job_valid %b stream_valid %b b_valid %b",
                 request_ready, port_ready, dvm_job_valid, stream_valid, b_valid);
        $display("     cluster_busy %b error_valid %b error_count %b", cluster_busy, error_valid,
                 error_count);
        failures++;
      end else if ({dvm_job_valid, stream_valid, b_valid, error_valid} != '0) begin
        $display("FAIL output valid while every input is idle, %0d cycles after reset", cycle);
        failures++;
      end
    end

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", failures);
    $finish;
  end

endmodule
