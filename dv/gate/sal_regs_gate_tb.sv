// ============================================================================
// sal_regs_gate_tb.sv : register file netlist from X through reset
// ============================================================================

`timescale 1ns / 10ps

module sal_regs_gate_tb;

  localparam int ADDR_WIDTH = 12;
  localparam int DATA_WIDTH = 32;
  localparam int CLUSTERS = 4;
  localparam int PORTS = 7;
  localparam int ERROR_SOURCES = 6;
  localparam int ERROR_WIDTH = 52;
  localparam int ERROR_COUNT_WIDTH = 4;
  localparam int RESET_CYCLES = 4;
  localparam int KNOWN_CYCLES = 16;

  // Register map and reset values at layout size
  localparam logic [ADDR_WIDTH-1:0] ID_OFFSET = 12'h000;
  localparam logic [ADDR_WIDTH-1:0] CONFIG_OFFSET = 12'h004;
  localparam logic [ADDR_WIDTH-1:0] MODE_OFFSET = 12'h008;
  localparam logic [ADDR_WIDTH-1:0] CLUSTER_EN_OFFSET = 12'h00C;
  localparam logic [ADDR_WIDTH-1:0] DRAINED_OFFSET = 12'h010;
  localparam logic [ADDR_WIDTH-1:0] ERROR_INFO_OFFSET = 12'h020;
  localparam logic [ADDR_WIDTH-1:0] ERROR_COUNT_OFFSET = 12'h02C;
  localparam logic [ADDR_WIDTH-1:0] IRQ_STATUS_OFFSET = 12'h034;
  localparam logic [ADDR_WIDTH-1:0] UNMAPPED_OFFSET = 12'h100;

  localparam logic [DATA_WIDTH-1:0] ID_VALUE = 32'h5341_0100;
  localparam logic [DATA_WIDTH-1:0] CONFIG_VALUE = {3'd0, 5'd16, 3'd0, 5'd8, 8'd16, 4'd3, 4'd4};

  logic                                 clk;
  logic                                 rst_n;
  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  logic [               ADDR_WIDTH-1:0] paddr;
  logic [               DATA_WIDTH-1:0] pwdata;
  logic [               DATA_WIDTH-1:0] prdata;
  logic                                 pready;
  logic                                 pslverr;
  logic                                 interrupt;
  logic                                 broadcast_mode;
  logic [                 CLUSTERS-1:0] coherence_enable;
  logic [                 CLUSTERS-1:0] in_domain;
  logic [            ERROR_SOURCES-1:0] error_valid;
  logic [ERROR_SOURCES*ERROR_WIDTH-1:0] error;
  int                                   failures;

  sal_regs u_regs (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_apb_psel            (psel),
      .i_apb_penable         (penable),
      .i_apb_pwrite          (pwrite),
      .i_apb_paddr           (paddr),
      .i_apb_pwdata          (pwdata),
      .o_apb_prdata          (prdata),
      .o_apb_pready          (pready),
      .o_apb_pslverr         (pslverr),
      .o_interrupt           (interrupt),
      .o_broadcast_mode      (broadcast_mode),
      .o_coherence_enable    (coherence_enable),
      .o_in_domain           (in_domain),
      .i_port_idle           ({PORTS{1'b1}}),
      .i_cluster_tracker_busy({CLUSTERS{1'b0}}),
      .i_cluster_snoop_idle  ({CLUSTERS{1'b1}}),
      .i_cluster_mbd_busy    ({CLUSTERS{1'b0}}),
      .i_error_valid         (error_valid),
      .i_error_count         ({ERROR_SOURCES * ERROR_COUNT_WIDTH{1'b0}}),
      .i_error               (error)
  );

  initial begin
    clk = 1'b0;
    forever #1.1765 clk = ~clk;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic check(input string what, input logic [DATA_WIDTH-1:0] seen,
                       input logic [DATA_WIDTH-1:0] expected);
    if (seen !== expected) begin
      $display("FAIL %s: expected %h, seen %h", what, expected, seen);
      failures++;
    end
  endtask

  // An X or Z on any output bit makes the reduction X. Icarus gives a wrong
  // $isunknown of a concatenation, so the reduction is used instead.
  task automatic check_known(input int cycle);
    if ((^{prdata, pready, pslverr, interrupt, broadcast_mode, coherence_enable,
           in_domain}) === 1'bx) begin
      $display("FAIL unknown output %0d cycles after reset: prdata %h pready %b pslverr %b", cycle,
               prdata, pready, pslverr);
      $display("     interrupt %b broadcast %b enable %b in_domain %b", interrupt, broadcast_mode,
               coherence_enable, in_domain);
      failures++;
    end
  endtask

  // ==========================================================================
  // APB transfers
  // ==========================================================================

  // Inputs change on the falling edge, away from the flops' sampling edge
  task automatic transfer(input logic write, input logic [ADDR_WIDTH-1:0] address,
                          input logic [DATA_WIDTH-1:0] data,
                          output logic [DATA_WIDTH-1:0] read_data, output logic error_seen);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    while (pready !== 1'b1) @(negedge clk);
    read_data  = prdata;
    error_seen = pslverr;
    @(posedge clk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic read_check(input string what, input logic [ADDR_WIDTH-1:0] address,
                            input logic [DATA_WIDTH-1:0] expected);
    logic [DATA_WIDTH-1:0] data;
    logic                  error_seen;
    transfer(1'b0, address, '0, data, error_seen);
    check({what, " PRDATA"}, data, expected);
    check({what, " PSLVERR"}, DATA_WIDTH'(error_seen), '0);
  endtask

  task automatic write_check(input string what, input logic [ADDR_WIDTH-1:0] address,
                             input logic [DATA_WIDTH-1:0] data, input logic error_expected);
    logic [DATA_WIDTH-1:0] unused;
    logic                  error_seen;
    transfer(1'b1, address, data, unused, error_seen);
    check({what, " PSLVERR"}, DATA_WIDTH'(error_seen), DATA_WIDTH'(error_expected));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    logic [DATA_WIDTH-1:0] data;
    logic                  error_seen;

    failures    = 0;
    rst_n       = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    error_valid = '0;
    error       = '0;

    // Reset from X
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= KNOWN_CYCLES; cycle++) begin
      @(negedge clk);
      check_known(cycle);
    end

    // Reset values
    read_check("ID", ID_OFFSET, ID_VALUE);
    read_check("CONFIG", CONFIG_OFFSET, CONFIG_VALUE);
    read_check("MODE", MODE_OFFSET, '0);
    read_check("CLUSTER_EN", CLUSTER_EN_OFFSET, 32'hF);
    read_check("DRAINED", DRAINED_OFFSET, '0);
    read_check("ERROR_INFO", ERROR_INFO_OFFSET, '0);
    read_check("ERROR_COUNT", ERROR_COUNT_OFFSET, '0);
    read_check("IRQ_STATUS", IRQ_STATUS_OFFSET, '0);
    check("o_broadcast_mode", DATA_WIDTH'(broadcast_mode), '0);
    check("o_coherence_enable", DATA_WIDTH'(coherence_enable), 32'hF);
    check("o_interrupt", DATA_WIDTH'(interrupt), '0);

    // Writes
    write_check("MODE write", MODE_OFFSET, 32'h1, 1'b0);
    read_check("MODE after write", MODE_OFFSET, 32'h1);
    check("o_broadcast_mode after write", DATA_WIDTH'(broadcast_mode), 32'h1);
    write_check("CLUSTER_EN write", CLUSTER_EN_OFFSET, 32'hE, 1'b0);
    read_check("CLUSTER_EN after write", CLUSTER_EN_OFFSET, 32'hE);
    check("o_coherence_enable after write", DATA_WIDTH'(coherence_enable), 32'hE);

    // Refused accesses
    write_check("ID write", ID_OFFSET, 32'hFFFF_FFFF, 1'b1);
    read_check("ID after write", ID_OFFSET, ID_VALUE);
    transfer(1'b0, UNMAPPED_OFFSET, '0, data, error_seen);
    check("unmapped PRDATA", data, '0);
    check("unmapped PSLVERR", DATA_WIDTH'(error_seen), 32'h1);

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", failures);
    $finish;
  end

endmodule
