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

  logic clk;
  logic rst_n;

  // Each control output drives its own field, so the checked vectors take
  // their widths from the ports and no bit can be cut off.

  // Outputs that must be low while every input is idle
  struct packed {
    logic [CLUSTERS-1:0]  cluster_r;
    logic [CLUSTERS-1:0]  cluster_b;
    logic [CLUSTERS-1:0]  cluster_ac;
    logic [IO_PORTS-1:0]  io_r;
    logic [IO_PORTS-1:0]  io_b;
    logic [MEM_PORTS-1:0] mem_ar;
    logic [MEM_PORTS-1:0] mem_aw;
    logic [MEM_PORTS-1:0] mem_w;
    logic                 apb_pslverr;
    logic                 interrupt;
  } valids;

  // Outputs that only need to be known
  struct packed {
    logic [CLUSTERS-1:0]  cluster_ar;
    logic [CLUSTERS-1:0]  cluster_aw;
    logic [CLUSTERS-1:0]  cluster_w;
    logic [CLUSTERS-1:0]  cluster_cr;
    logic [CLUSTERS-1:0]  cluster_cd;
    logic [IO_PORTS-1:0]  io_ar;
    logic [IO_PORTS-1:0]  io_aw;
    logic [IO_PORTS-1:0]  io_w;
    logic [MEM_PORTS-1:0] mem_r;
    logic [MEM_PORTS-1:0] mem_b;
    logic                 apb_pready;
  } readies;

  int failures;

  // Idle inputs with every READY asserted. Payload outputs are left open.
  sal_home_node u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cluster_ar_valid('0),
      .o_cluster_ar_ready(readies.cluster_ar),
      .i_cluster_ar      ('0),
      .o_cluster_r_valid (valids.cluster_r),
      .i_cluster_r_ready ('1),
      .o_cluster_r       (),
      .i_cluster_aw_valid('0),
      .o_cluster_aw_ready(readies.cluster_aw),
      .i_cluster_aw      ('0),
      .i_cluster_w_valid ('0),
      .o_cluster_w_ready (readies.cluster_w),
      .i_cluster_w       ('0),
      .o_cluster_b_valid (valids.cluster_b),
      .i_cluster_b_ready ('1),
      .o_cluster_b       (),
      .o_cluster_ac_valid(valids.cluster_ac),
      .i_cluster_ac_ready('1),
      .o_cluster_ac      (),
      .i_cluster_cr_valid('0),
      .o_cluster_cr_ready(readies.cluster_cr),
      .i_cluster_cr      ('0),
      .i_cluster_cd_valid('0),
      .o_cluster_cd_ready(readies.cluster_cd),
      .i_cluster_cd      ('0),
      .i_cluster_rack    ('0),
      .i_cluster_wack    ('0),
      .i_io_ar_valid     ('0),
      .o_io_ar_ready     (readies.io_ar),
      .i_io_ar           ('0),
      .o_io_r_valid      (valids.io_r),
      .i_io_r_ready      ('1),
      .o_io_r            (),
      .i_io_aw_valid     ('0),
      .o_io_aw_ready     (readies.io_aw),
      .i_io_aw           ('0),
      .i_io_w_valid      ('0),
      .o_io_w_ready      (readies.io_w),
      .i_io_w            ('0),
      .o_io_b_valid      (valids.io_b),
      .i_io_b_ready      ('1),
      .o_io_b            (),
      .o_mem_ar_valid    (valids.mem_ar),
      .i_mem_ar_ready    ('1),
      .o_mem_ar          (),
      .i_mem_r_valid     ('0),
      .o_mem_r_ready     (readies.mem_r),
      .i_mem_r           ('0),
      .o_mem_aw_valid    (valids.mem_aw),
      .i_mem_aw_ready    ('1),
      .o_mem_aw          (),
      .o_mem_w_valid     (valids.mem_w),
      .i_mem_w_ready     ('1),
      .o_mem_w           (),
      .i_mem_b_valid     ('0),
      .o_mem_b_ready     (readies.mem_b),
      .i_mem_b           ('0),
      .i_apb_psel        (1'b0),
      .i_apb_penable     (1'b0),
      .i_apb_pwrite      (1'b0),
      .i_apb_paddr       ('0),
      .i_apb_pwdata      ('0),
      .o_apb_prdata      (),
      .o_apb_pready      (readies.apb_pready),
      .o_apb_pslverr     (valids.apb_pslverr),
      .o_interrupt       (valids.interrupt)
  );

  initial begin
    clk = 1'b0;
    forever #1.1765 clk = ~clk;
  end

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
