// ============================================================================
// sal_home_node_gate_tb.sv : block netlist from X through reset
// ============================================================================

`timescale 1ns / 10ps

module sal_home_node_gate_tb;

  localparam int CLUSTERS = 4;
  localparam int IO_PORTS = 3;
  localparam int MEM_PORTS = 2;
  localparam int RESET_CYCLES = 8;
  localparam int KNOWN_CYCLES = 400;

  logic                 clk;
  logic                 rst_n;

  logic [ CLUSTERS-1:0] cluster_ar_ready;
  logic [ CLUSTERS-1:0] cluster_aw_ready;
  logic [ CLUSTERS-1:0] cluster_w_ready;
  logic [ CLUSTERS-1:0] cluster_r_valid;
  logic [ CLUSTERS-1:0] cluster_b_valid;
  logic [ CLUSTERS-1:0] cluster_ac_valid;
  logic [ CLUSTERS-1:0] cluster_cr_ready;
  logic [ CLUSTERS-1:0] cluster_cd_ready;
  logic [ IO_PORTS-1:0] io_ar_ready;
  logic [ IO_PORTS-1:0] io_aw_ready;
  logic [ IO_PORTS-1:0] io_w_ready;
  logic [ IO_PORTS-1:0] io_r_valid;
  logic [ IO_PORTS-1:0] io_b_valid;
  logic [MEM_PORTS-1:0] mem_ar_valid;
  logic [MEM_PORTS-1:0] mem_r_ready;
  logic [MEM_PORTS-1:0] mem_aw_valid;
  logic [MEM_PORTS-1:0] mem_w_valid;
  logic [MEM_PORTS-1:0] mem_b_ready;
  logic                 apb_pready;
  logic                 apb_pslverr;
  logic                 interrupt;

  logic [         31:0] valids;
  logic [         31:0] readies;
  int                   failures;

  // Idle inputs with every READY asserted. Payload outputs are left open.
  sal_home_node u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cluster_ar_valid('0),
      .o_cluster_ar_ready(cluster_ar_ready),
      .i_cluster_ar      ('0),
      .o_cluster_r_valid (cluster_r_valid),
      .i_cluster_r_ready ('1),
      .o_cluster_r       (),
      .i_cluster_aw_valid('0),
      .o_cluster_aw_ready(cluster_aw_ready),
      .i_cluster_aw      ('0),
      .i_cluster_w_valid ('0),
      .o_cluster_w_ready (cluster_w_ready),
      .i_cluster_w       ('0),
      .o_cluster_b_valid (cluster_b_valid),
      .i_cluster_b_ready ('1),
      .o_cluster_b       (),
      .o_cluster_ac_valid(cluster_ac_valid),
      .i_cluster_ac_ready('1),
      .o_cluster_ac      (),
      .i_cluster_cr_valid('0),
      .o_cluster_cr_ready(cluster_cr_ready),
      .i_cluster_cr      ('0),
      .i_cluster_cd_valid('0),
      .o_cluster_cd_ready(cluster_cd_ready),
      .i_cluster_cd      ('0),
      .i_cluster_rack    ('0),
      .i_cluster_wack    ('0),
      .i_io_ar_valid     ('0),
      .o_io_ar_ready     (io_ar_ready),
      .i_io_ar           ('0),
      .o_io_r_valid      (io_r_valid),
      .i_io_r_ready      ('1),
      .o_io_r            (),
      .i_io_aw_valid     ('0),
      .o_io_aw_ready     (io_aw_ready),
      .i_io_aw           ('0),
      .i_io_w_valid      ('0),
      .o_io_w_ready      (io_w_ready),
      .i_io_w            ('0),
      .o_io_b_valid      (io_b_valid),
      .i_io_b_ready      ('1),
      .o_io_b            (),
      .o_mem_ar_valid    (mem_ar_valid),
      .i_mem_ar_ready    ('1),
      .o_mem_ar          (),
      .i_mem_r_valid     ('0),
      .o_mem_r_ready     (mem_r_ready),
      .i_mem_r           ('0),
      .o_mem_aw_valid    (mem_aw_valid),
      .i_mem_aw_ready    ('1),
      .o_mem_aw          (),
      .o_mem_w_valid     (mem_w_valid),
      .i_mem_w_ready     ('1),
      .o_mem_w           (),
      .i_mem_b_valid     ('0),
      .o_mem_b_ready     (mem_b_ready),
      .i_mem_b           ('0),
      .i_apb_psel        (1'b0),
      .i_apb_penable     (1'b0),
      .i_apb_pwrite      (1'b0),
      .i_apb_paddr       ('0),
      .i_apb_pwdata      ('0),
      .o_apb_prdata      (),
      .o_apb_pready      (apb_pready),
      .o_apb_pslverr     (apb_pslverr),
      .o_interrupt       (interrupt)
  );

  initial begin
    clk = 1'b0;
    forever #1.1765 clk = ~clk;
  end

  // Outputs that must be low while every input is idle, and outputs that only
  // need to be known
  assign valids = 32'({
    cluster_r_valid,
    cluster_b_valid,
    cluster_ac_valid,
    io_r_valid,
    io_b_valid,
    mem_ar_valid,
    mem_aw_valid,
    mem_w_valid,
    apb_pslverr,
    interrupt
  });
  assign readies = 32'({
    cluster_ar_ready,
    cluster_aw_ready,
    cluster_w_ready,
    cluster_cr_ready,
    cluster_cd_ready,
    io_ar_ready,
    io_aw_ready,
    io_w_ready,
    mem_r_ready,
    mem_b_ready,
    apb_pready
  });

  // Icarus gives a wrong $isunknown of a concatenation, so an X or Z is found
  // through the reduction instead. The check runs past the filter clear.
  initial begin
    failures = 0;
    rst_n    = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 1; cycle <= KNOWN_CYCLES; cycle++) begin
      @(negedge clk);
      if ((^{valids, readies}) === 1'bx) begin
        if (failures < 10) begin
          $display("FAIL unknown control output %0d cycles after reset", cycle);
          $display("     valids %b readies %b", valids, readies);
        end
        failures++;
      end else if (valids != '0) begin
        if (failures < 10) begin
          $display("FAIL output asserted while every input is idle, %0d cycles after reset", cycle);
          $display("     valids %b", valids);
        end
        failures++;
      end
    end

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", failures);
    $finish;
  end

endmodule
