// ============================================================================
// sal_tb.sv : top-level testbench for sal_home_node
// ============================================================================

module sal_tb
  import sal_pkg::*;
  import sal_tb_pkg::*;
#(
    parameter int SF_WAYS    = 16,
    parameter bit PROOF_SIZE = 1'b0
);

  // Block configuration, full size or the proof size of Table 1. At proof
  // size only C0, C1 and IO0 reach the block, and the other models see a
  // port that never raises READY or VALID.
  localparam int DUT_CLUSTERS = PROOF_SIZE ? 2 : NUM_CLUSTERS;
  localparam int DUT_IO_PORTS = PROOF_SIZE ? 1 : NUM_IO_PORTS;
  localparam int NUM_TRACKERS = PROOF_SIZE ? 4 : 64;
  localparam int NUM_RESERVED = PROOF_SIZE ? 2 : 8;
  localparam int NUM_VICTIM_RESERVED = PROOF_SIZE ? 1 : 2;
  localparam int SF_SETS = PROOF_SIZE ? 4 : 2048;
  localparam int FILTER_WAYS = PROOF_SIZE ? 2 : SF_WAYS;
  localparam int DUT_SNOOPS = PROOF_SIZE ? 2 : SNOOPS_IN_FLIGHT;
  localparam int MEM_READ_IDS = PROOF_SIZE ? 2 : 32;
  localparam int MEM_WRITE_IDS = PROOF_SIZE ? 2 : 16;
  localparam int WRITEBACK_LIMIT = PROOF_SIZE ? 1 : 6;

  // ==========================================================================
  // Clock and interfaces
  // ==========================================================================

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  sal_tb_sys_if sys_if (.i_clk(clk));
  sal_tb_apb_if apb_if (.i_clk(clk));

  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port
    sal_tb_port_if port_if (.i_clk(clk));
    initial port_vif[index] = port_if;
  end

  for (genvar index = 0; index < NUM_MEM_PORTS; index++) begin : g_mem
    sal_tb_mem_if mem_if (.i_clk(clk));
    initial mem_vif[index] = mem_if;
  end

  // ==========================================================================
  // Port bundles
  // ==========================================================================

  logic        [DUT_CLUSTERS-1:0] cluster_ar_valid;
  logic        [DUT_CLUSTERS-1:0] cluster_ar_ready;
  sal_ar_t     [DUT_CLUSTERS-1:0] cluster_ar;
  logic        [DUT_CLUSTERS-1:0] cluster_r_valid;
  logic        [DUT_CLUSTERS-1:0] cluster_r_ready;
  sal_r_t      [DUT_CLUSTERS-1:0] cluster_r;
  logic        [DUT_CLUSTERS-1:0] cluster_aw_valid;
  logic        [DUT_CLUSTERS-1:0] cluster_aw_ready;
  sal_aw_t     [DUT_CLUSTERS-1:0] cluster_aw;
  logic        [DUT_CLUSTERS-1:0] cluster_w_valid;
  logic        [DUT_CLUSTERS-1:0] cluster_w_ready;
  sal_w_t      [DUT_CLUSTERS-1:0] cluster_w;
  logic        [DUT_CLUSTERS-1:0] cluster_b_valid;
  logic        [DUT_CLUSTERS-1:0] cluster_b_ready;
  sal_b_t      [DUT_CLUSTERS-1:0] cluster_b;
  logic        [DUT_CLUSTERS-1:0] cluster_ac_valid;
  logic        [DUT_CLUSTERS-1:0] cluster_ac_ready;
  sal_ac_t     [DUT_CLUSTERS-1:0] cluster_ac;
  logic        [DUT_CLUSTERS-1:0] cluster_cr_valid;
  logic        [DUT_CLUSTERS-1:0] cluster_cr_ready;
  sal_cr_t     [DUT_CLUSTERS-1:0] cluster_cr;
  logic        [DUT_CLUSTERS-1:0] cluster_cd_valid;
  logic        [DUT_CLUSTERS-1:0] cluster_cd_ready;
  sal_cd_t     [DUT_CLUSTERS-1:0] cluster_cd;
  logic        [DUT_CLUSTERS-1:0] cluster_rack;
  logic        [DUT_CLUSTERS-1:0] cluster_wack;

  logic        [DUT_IO_PORTS-1:0] io_ar_valid;
  logic        [DUT_IO_PORTS-1:0] io_ar_ready;
  sal_ar_t     [DUT_IO_PORTS-1:0] io_ar;
  logic        [DUT_IO_PORTS-1:0] io_r_valid;
  logic        [DUT_IO_PORTS-1:0] io_r_ready;
  sal_r_t      [DUT_IO_PORTS-1:0] io_r;
  logic        [DUT_IO_PORTS-1:0] io_aw_valid;
  logic        [DUT_IO_PORTS-1:0] io_aw_ready;
  sal_aw_t     [DUT_IO_PORTS-1:0] io_aw;
  logic        [DUT_IO_PORTS-1:0] io_w_valid;
  logic        [DUT_IO_PORTS-1:0] io_w_ready;
  sal_w_t      [DUT_IO_PORTS-1:0] io_w;
  logic        [DUT_IO_PORTS-1:0] io_b_valid;
  logic        [DUT_IO_PORTS-1:0] io_b_ready;
  sal_b_t      [DUT_IO_PORTS-1:0] io_b;

  logic        [             1:0] mem_ar_valid;
  logic        [             1:0] mem_ar_ready;
  sal_mem_ar_t [             1:0] mem_ar;
  logic        [             1:0] mem_r_valid;
  logic        [             1:0] mem_r_ready;
  sal_mem_r_t  [             1:0] mem_r;
  logic        [             1:0] mem_aw_valid;
  logic        [             1:0] mem_aw_ready;
  sal_mem_aw_t [             1:0] mem_aw;
  logic        [             1:0] mem_w_valid;
  logic        [             1:0] mem_w_ready;
  sal_mem_w_t  [             1:0] mem_w;
  logic        [             1:0] mem_b_valid;
  logic        [             1:0] mem_b_ready;
  sal_mem_b_t  [             1:0] mem_b;

  for (genvar index = 0; index < DUT_CLUSTERS; index++) begin : g_cluster_wires
    assign cluster_ar_valid[index]        = g_port[index].port_if.ar_valid;
    assign cluster_ar[index]              = g_port[index].port_if.ar;
    assign g_port[index].port_if.ar_ready = cluster_ar_ready[index];
    assign g_port[index].port_if.r_valid  = cluster_r_valid[index];
    assign g_port[index].port_if.r        = cluster_r[index];
    assign cluster_r_ready[index]         = g_port[index].port_if.r_ready;
    assign cluster_aw_valid[index]        = g_port[index].port_if.aw_valid;
    assign cluster_aw[index]              = g_port[index].port_if.aw;
    assign g_port[index].port_if.aw_ready = cluster_aw_ready[index];
    assign cluster_w_valid[index]         = g_port[index].port_if.w_valid;
    assign cluster_w[index]               = g_port[index].port_if.w;
    assign g_port[index].port_if.w_ready  = cluster_w_ready[index];
    assign g_port[index].port_if.b_valid  = cluster_b_valid[index];
    assign g_port[index].port_if.b        = cluster_b[index];
    assign cluster_b_ready[index]         = g_port[index].port_if.b_ready;
    assign g_port[index].port_if.ac_valid = cluster_ac_valid[index];
    assign g_port[index].port_if.ac       = cluster_ac[index];
    assign cluster_ac_ready[index]        = g_port[index].port_if.ac_ready;
    assign cluster_cr_valid[index]        = g_port[index].port_if.cr_valid;
    assign cluster_cr[index]              = g_port[index].port_if.cr;
    assign g_port[index].port_if.cr_ready = cluster_cr_ready[index];
    assign cluster_cd_valid[index]        = g_port[index].port_if.cd_valid;
    assign cluster_cd[index]              = g_port[index].port_if.cd;
    assign g_port[index].port_if.cd_ready = cluster_cd_ready[index];
    assign cluster_rack[index]            = g_port[index].port_if.rack;
    assign cluster_wack[index]            = g_port[index].port_if.wack;
  end

  for (genvar index = 0; index < DUT_IO_PORTS; index++) begin : g_io_wires
    localparam int PORT = NUM_CLUSTERS + index;
    assign io_ar_valid[index]            = g_port[PORT].port_if.ar_valid;
    assign io_ar[index]                  = g_port[PORT].port_if.ar;
    assign g_port[PORT].port_if.ar_ready = io_ar_ready[index];
    assign g_port[PORT].port_if.r_valid  = io_r_valid[index];
    assign g_port[PORT].port_if.r        = io_r[index];
    assign io_r_ready[index]             = g_port[PORT].port_if.r_ready;
    assign io_aw_valid[index]            = g_port[PORT].port_if.aw_valid;
    assign io_aw[index]                  = g_port[PORT].port_if.aw;
    assign g_port[PORT].port_if.aw_ready = io_aw_ready[index];
    assign io_w_valid[index]             = g_port[PORT].port_if.w_valid;
    assign io_w[index]                   = g_port[PORT].port_if.w;
    assign g_port[PORT].port_if.w_ready  = io_w_ready[index];
    assign g_port[PORT].port_if.b_valid  = io_b_valid[index];
    assign g_port[PORT].port_if.b        = io_b[index];
    assign io_b_ready[index]             = g_port[PORT].port_if.b_ready;
    assign g_port[PORT].port_if.ac_valid = 1'b0;
    assign g_port[PORT].port_if.ac       = '0;
    assign g_port[PORT].port_if.cr_ready = 1'b0;
    assign g_port[PORT].port_if.cd_ready = 1'b0;
  end

  // Ports of the testbench that the block does not have at this size
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_absent_wires
    if ((index >= DUT_CLUSTERS && index < NUM_CLUSTERS) || index >= NUM_CLUSTERS + DUT_IO_PORTS)
    begin : g_absent
      assign g_port[index].port_if.ar_ready = 1'b0;
      assign g_port[index].port_if.r_valid  = 1'b0;
      assign g_port[index].port_if.r        = '0;
      assign g_port[index].port_if.aw_ready = 1'b0;
      assign g_port[index].port_if.w_ready  = 1'b0;
      assign g_port[index].port_if.b_valid  = 1'b0;
      assign g_port[index].port_if.b        = '0;
      assign g_port[index].port_if.ac_valid = 1'b0;
      assign g_port[index].port_if.ac       = '0;
      assign g_port[index].port_if.cr_ready = 1'b0;
      assign g_port[index].port_if.cd_ready = 1'b0;
    end
  end

  for (genvar index = 0; index < NUM_MEM_PORTS; index++) begin : g_mem_wires
    assign g_mem[index].mem_if.ar_valid = mem_ar_valid[index];
    assign g_mem[index].mem_if.ar       = mem_ar[index];
    assign mem_ar_ready[index]          = g_mem[index].mem_if.ar_ready;
    assign mem_r_valid[index]           = g_mem[index].mem_if.r_valid;
    assign mem_r[index]                 = g_mem[index].mem_if.r;
    assign g_mem[index].mem_if.r_ready  = mem_r_ready[index];
    assign g_mem[index].mem_if.aw_valid = mem_aw_valid[index];
    assign g_mem[index].mem_if.aw       = mem_aw[index];
    assign mem_aw_ready[index]          = g_mem[index].mem_if.aw_ready;
    assign g_mem[index].mem_if.w_valid  = mem_w_valid[index];
    assign g_mem[index].mem_if.w        = mem_w[index];
    assign mem_w_ready[index]           = g_mem[index].mem_if.w_ready;
    assign mem_b_valid[index]           = g_mem[index].mem_if.b_valid;
    assign mem_b[index]                 = g_mem[index].mem_if.b;
    assign g_mem[index].mem_if.b_ready  = mem_b_ready[index];
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================

  sal_home_node #(
      .NUM_CLUSTERS       (DUT_CLUSTERS),
      .NUM_IO_PORTS       (DUT_IO_PORTS),
      .NUM_TRACKERS       (NUM_TRACKERS),
      .NUM_RESERVED       (NUM_RESERVED),
      .NUM_VICTIM_RESERVED(NUM_VICTIM_RESERVED),
      .SF_SETS            (SF_SETS),
      .SF_WAYS            (FILTER_WAYS),
      .SNOOPS_IN_FLIGHT   (DUT_SNOOPS),
      .MEM_READ_IDS       (MEM_READ_IDS),
      .MEM_WRITE_IDS      (MEM_WRITE_IDS),
      .WRITEBACK_LIMIT    (WRITEBACK_LIMIT)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (sys_if.rst_n),
      .i_cluster_ar_valid(cluster_ar_valid),
      .o_cluster_ar_ready(cluster_ar_ready),
      .i_cluster_ar      (cluster_ar),
      .o_cluster_r_valid (cluster_r_valid),
      .i_cluster_r_ready (cluster_r_ready),
      .o_cluster_r       (cluster_r),
      .i_cluster_aw_valid(cluster_aw_valid),
      .o_cluster_aw_ready(cluster_aw_ready),
      .i_cluster_aw      (cluster_aw),
      .i_cluster_w_valid (cluster_w_valid),
      .o_cluster_w_ready (cluster_w_ready),
      .i_cluster_w       (cluster_w),
      .o_cluster_b_valid (cluster_b_valid),
      .i_cluster_b_ready (cluster_b_ready),
      .o_cluster_b       (cluster_b),
      .o_cluster_ac_valid(cluster_ac_valid),
      .i_cluster_ac_ready(cluster_ac_ready),
      .o_cluster_ac      (cluster_ac),
      .i_cluster_cr_valid(cluster_cr_valid),
      .o_cluster_cr_ready(cluster_cr_ready),
      .i_cluster_cr      (cluster_cr),
      .i_cluster_cd_valid(cluster_cd_valid),
      .o_cluster_cd_ready(cluster_cd_ready),
      .i_cluster_cd      (cluster_cd),
      .i_cluster_rack    (cluster_rack),
      .i_cluster_wack    (cluster_wack),
      .i_io_ar_valid     (io_ar_valid),
      .o_io_ar_ready     (io_ar_ready),
      .i_io_ar           (io_ar),
      .o_io_r_valid      (io_r_valid),
      .i_io_r_ready      (io_r_ready),
      .o_io_r            (io_r),
      .i_io_aw_valid     (io_aw_valid),
      .o_io_aw_ready     (io_aw_ready),
      .i_io_aw           (io_aw),
      .i_io_w_valid      (io_w_valid),
      .o_io_w_ready      (io_w_ready),
      .i_io_w            (io_w),
      .o_io_b_valid      (io_b_valid),
      .i_io_b_ready      (io_b_ready),
      .o_io_b            (io_b),
      .o_mem_ar_valid    (mem_ar_valid),
      .i_mem_ar_ready    (mem_ar_ready),
      .o_mem_ar          (mem_ar),
      .i_mem_r_valid     (mem_r_valid),
      .o_mem_r_ready     (mem_r_ready),
      .i_mem_r           (mem_r),
      .o_mem_aw_valid    (mem_aw_valid),
      .i_mem_aw_ready    (mem_aw_ready),
      .o_mem_aw          (mem_aw),
      .o_mem_w_valid     (mem_w_valid),
      .i_mem_w_ready     (mem_w_ready),
      .o_mem_w           (mem_w),
      .i_mem_b_valid     (mem_b_valid),
      .o_mem_b_ready     (mem_b_ready),
      .i_mem_b           (mem_b),
      .i_apb_psel        (apb_if.psel),
      .i_apb_penable     (apb_if.penable),
      .i_apb_pwrite      (apb_if.pwrite),
      .i_apb_paddr       (apb_if.paddr),
      .i_apb_pwdata      (apb_if.pwdata),
      .o_apb_prdata      (apb_if.prdata),
      .o_apb_pready      (apb_if.pready),
      .o_apb_pslverr     (apb_if.pslverr),
      .o_interrupt       (apb_if.irq)
  );

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    string            test_name;
    bit        [63:0] seed;
    sal_tb_env        env;

    sys_if.rst_n = 1'b0;
    sys_vif      = sys_if;
    apb_vif      = apb_if;
    trace        = $test$plusargs("TRACE");
    if (!$value$plusargs("TEST=%s", test_name)) tb_fail("no +TEST given");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("test %s seed %0d", test_name, seed);

    #1;
    env = new(seed);
    env.apb.drive_idle();
    fork
      env.run();
    join_none
    begin
      bit found;
      sal_progress_test_pkg::run_progress_test(test_name, env, found);
      if (!found) sal_error_test_pkg::run_error_test(test_name, env, found);
      if (!found) sal_review_test_pkg::run_review_test(test_name, env, found);
      if (!found) sal_review2_test_pkg::run_review2_test(test_name, env, found);
      if (!found) sal_review3_test_pkg::run_review3_test(test_name, env, found);
      if (!found) sal_model_test_pkg::run_model_test(test_name, env, found);
      if (!found) sal_mbd_test_pkg::run_mbd_test(test_name, env, found);
      if (!found) sal_system_test_pkg::run_system_test(test_name, env, found);
      if (!found) sal_mem_test_pkg::run_mem_test(test_name, env, found);
      if (!found) sal_coverage_test_pkg::run_coverage_test(test_name, env, found);
      if (!found) sal_mutant_test_pkg::run_mutant_test(test_name, env, found);
      if (!found) sal_stress_test_pkg::run_stress_test(test_name, env, found);
      if (!found) sal_progress_dvm_test_pkg::run_progress_dvm_test(test_name, env, found);
      if (!found) sal_review4_test_pkg::run_review4_test(test_name, env, found);
      if (!found) sal_one_way_test_pkg::run_one_way_test(test_name, env, SF_WAYS, found);
      if (!found) sal_gate_test_pkg::run_gate_test(test_name, env, found);
      if (!found) sal_error_path_test_pkg::run_error_path_test(test_name, env, PROOF_SIZE, found);
      if (!found) sal_test_pkg::run_test(test_name, env);
    end
  end
endmodule
