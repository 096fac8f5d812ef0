// ============================================================================
// sal_tracker_error.sv : tracker error reports and the error log port
// ============================================================================

module sal_tracker_error
  import sal_pkg::*;
  import sal_tracker_pkg::*;
#(
    parameter int NUM_CLUSTERS = 4,
    parameter int NUM_TRACKERS = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Reports of the trackers
    input  logic              [NUM_TRACKERS-1:0]                        i_report,
    input  sal_error_kind_e   [NUM_TRACKERS-1:0]                        i_kind,
    input  logic              [NUM_TRACKERS-1:0][       PORT_WIDTH-1:0] i_port,
    input  logic              [NUM_TRACKERS-1:0][SNOOP_ERROR_WIDTH-1:0] i_count,
    input  sal_tracker_info_t [NUM_TRACKERS-1:0]                        i_info,
    output logic              [NUM_TRACKERS-1:0]                        o_report_grant,

    // Stray acknowledges
    input logic                         i_ack_error_valid,
    input logic [ERROR_COUNT_WIDTH-1:0] i_ack_error_count,
    input sal_error_t                   i_ack_error,

    output logic                         o_error_valid,
    output logic [ERROR_COUNT_WIDTH-1:0] o_error_count,
    output sal_error_t                   o_error
);

  // ==========================================================================
  // Report select
  // ==========================================================================

  // Snoop, memory read and waited-write errors are logged with the line and
  // opcode of the tracker, one per cycle. They are counted beside stray
  // acknowledges, which take the log first.
  logic              [NUM_TRACKERS-1:0] report_lowest;
  logic                                 report_take;
  sal_snoop_errors_t                    tracker_count;
  sal_error_t                           tracker_error;

  assign report_lowest  = i_report & (~i_report + 1'b1);
  assign report_take    = i_report != '0;
  assign o_report_grant = report_take ? report_lowest : '0;

  always_comb begin
    logic [$bits(sal_error_kind_e)-1:0] kind;
    logic [    $bits(sal_opcode_e)-1:0] opcode;
    logic [        LINE_ADDR_WIDTH-1:0] line;

    kind               = '0;
    tracker_error.port = '0;
    tracker_count      = '0;
    opcode             = '0;
    line               = '0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      kind = kind | (i_kind[entry] & {$bits(sal_error_kind_e) {report_lowest[entry]}});
      tracker_error.port = tracker_error.port |
                           (i_port[entry] & {PORT_WIDTH{report_lowest[entry]}});
      tracker_count = tracker_count | (i_count[entry] & {SNOOP_ERROR_WIDTH{report_lowest[entry]}});
      opcode = opcode | (i_info[entry].opcode & {$bits(sal_opcode_e) {report_lowest[entry]}});
      line = line | (i_info[entry].line & {LINE_ADDR_WIDTH{report_lowest[entry]}});
    end
    tracker_error.kind   = sal_error_kind_e'(kind);
    tracker_error.opcode = sal_opcode_e'(opcode);
    tracker_error.addr   = {line, LINE_OFFSET_WIDTH'(0)};
  end

  // ==========================================================================
  // Log port
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_error_valid <= 1'b0;
      o_error_count <= '0;
    end else begin
      o_error_valid <= i_ack_error_valid || report_take;
      o_error_count <= i_ack_error_count + (report_take ? ERROR_COUNT_WIDTH'(tracker_count) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ack_error_valid) begin
      o_error <= i_ack_error;
    end else if (report_take) begin
      o_error <= tracker_error;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (2 * NUM_CLUSTERS + 2 ** SNOOP_ERROR_WIDTH - 1 < 2 ** ERROR_COUNT_WIDTH)
    else $fatal(1, "sal_tracker_error: error count too narrow");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_report_grant))
  else $error("sal_tracker_error: two tracker errors logged in one cycle");
`endif

endmodule
