// ============================================================================
// sal_home_node.sv : top-level shell around the block netlist
// ============================================================================

// The testbench sets the parameters, which the netlist has built in at
// layout size, so they are accepted here and not used.
module sal_home_node
  import sal_pkg::*;
#(
    parameter int NUM_CLUSTERS        = 4,
    parameter int NUM_IO_PORTS        = 3,
    parameter int NUM_TRACKERS        = 64,
    parameter int NUM_RESERVED        = 8,
    parameter int NUM_VICTIM_RESERVED = 2,
    parameter int SF_SETS             = 2048,
    parameter int SF_WAYS             = 16,
    parameter int SNOOPS_IN_FLIGHT    = 8,
    parameter int MEM_READ_IDS        = 32,
    parameter int MEM_WRITE_IDS       = 16,
    parameter int WRITEBACK_LIMIT     = 6,
    parameter int IO_LINE_LIMIT       = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // ==========================================================================
    // Cluster ports
    // ==========================================================================

    input  logic    [NUM_CLUSTERS-1:0] i_cluster_ar_valid,
    output logic    [NUM_CLUSTERS-1:0] o_cluster_ar_ready,
    input  sal_ar_t [NUM_CLUSTERS-1:0] i_cluster_ar,
    output logic    [NUM_CLUSTERS-1:0] o_cluster_r_valid,
    input  logic    [NUM_CLUSTERS-1:0] i_cluster_r_ready,
    output sal_r_t  [NUM_CLUSTERS-1:0] o_cluster_r,
    input  logic    [NUM_CLUSTERS-1:0] i_cluster_aw_valid,
    output logic    [NUM_CLUSTERS-1:0] o_cluster_aw_ready,
    input  sal_aw_t [NUM_CLUSTERS-1:0] i_cluster_aw,
    input  logic    [NUM_CLUSTERS-1:0] i_cluster_w_valid,
    output logic    [NUM_CLUSTERS-1:0] o_cluster_w_ready,
    input  sal_w_t  [NUM_CLUSTERS-1:0] i_cluster_w,
    output logic    [NUM_CLUSTERS-1:0] o_cluster_b_valid,
    input  logic    [NUM_CLUSTERS-1:0] i_cluster_b_ready,
    output sal_b_t  [NUM_CLUSTERS-1:0] o_cluster_b,
    output logic    [NUM_CLUSTERS-1:0] o_cluster_ac_valid,
    input  logic    [NUM_CLUSTERS-1:0] i_cluster_ac_ready,
    output sal_ac_t [NUM_CLUSTERS-1:0] o_cluster_ac,
    input  logic    [NUM_CLUSTERS-1:0] i_cluster_cr_valid,
    output logic    [NUM_CLUSTERS-1:0] o_cluster_cr_ready,
    input  sal_cr_t [NUM_CLUSTERS-1:0] i_cluster_cr,
    input  logic    [NUM_CLUSTERS-1:0] i_cluster_cd_valid,
    output logic    [NUM_CLUSTERS-1:0] o_cluster_cd_ready,
    input  sal_cd_t [NUM_CLUSTERS-1:0] i_cluster_cd,
    input  logic    [NUM_CLUSTERS-1:0] i_cluster_rack,
    input  logic    [NUM_CLUSTERS-1:0] i_cluster_wack,

    // ==========================================================================
    // I/O-coherent ports
    // ==========================================================================

    input  logic    [NUM_IO_PORTS-1:0] i_io_ar_valid,
    output logic    [NUM_IO_PORTS-1:0] o_io_ar_ready,
    input  sal_ar_t [NUM_IO_PORTS-1:0] i_io_ar,
    output logic    [NUM_IO_PORTS-1:0] o_io_r_valid,
    input  logic    [NUM_IO_PORTS-1:0] i_io_r_ready,
    output sal_r_t  [NUM_IO_PORTS-1:0] o_io_r,
    input  logic    [NUM_IO_PORTS-1:0] i_io_aw_valid,
    output logic    [NUM_IO_PORTS-1:0] o_io_aw_ready,
    input  sal_aw_t [NUM_IO_PORTS-1:0] i_io_aw,
    input  logic    [NUM_IO_PORTS-1:0] i_io_w_valid,
    output logic    [NUM_IO_PORTS-1:0] o_io_w_ready,
    input  sal_w_t  [NUM_IO_PORTS-1:0] i_io_w,
    output logic    [NUM_IO_PORTS-1:0] o_io_b_valid,
    input  logic    [NUM_IO_PORTS-1:0] i_io_b_ready,
    output sal_b_t  [NUM_IO_PORTS-1:0] o_io_b,

    // ==========================================================================
    // Memory ports, interleaved by line address bit 0
    // ==========================================================================

    output logic        [1:0] o_mem_ar_valid,
    input  logic        [1:0] i_mem_ar_ready,
    output sal_mem_ar_t [1:0] o_mem_ar,
    input  logic        [1:0] i_mem_r_valid,
    output logic        [1:0] o_mem_r_ready,
    input  sal_mem_r_t  [1:0] i_mem_r,
    output logic        [1:0] o_mem_aw_valid,
    input  logic        [1:0] i_mem_aw_ready,
    output sal_mem_aw_t [1:0] o_mem_aw,
    output logic        [1:0] o_mem_w_valid,
    input  logic        [1:0] i_mem_w_ready,
    output sal_mem_w_t  [1:0] o_mem_w,
    input  logic        [1:0] i_mem_b_valid,
    output logic        [1:0] o_mem_b_ready,
    input  sal_mem_b_t  [1:0] i_mem_b,

    // ==========================================================================
    // APB register slave and interrupt
    // ==========================================================================

    input  logic                      i_apb_psel,
    input  logic                      i_apb_penable,
    input  logic                      i_apb_pwrite,
    input  logic [APB_ADDR_WIDTH-1:0] i_apb_paddr,
    input  logic [APB_DATA_WIDTH-1:0] i_apb_pwdata,
    output logic [APB_DATA_WIDTH-1:0] o_apb_prdata,
    output logic                      o_apb_pready,
    output logic                      o_apb_pslverr,
    output logic                      o_interrupt
);

  sal_home_node_netlist u_netlist (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cluster_ar_valid(i_cluster_ar_valid),
      .o_cluster_ar_ready(o_cluster_ar_ready),
      .i_cluster_ar      (i_cluster_ar),
      .o_cluster_r_valid (o_cluster_r_valid),
      .i_cluster_r_ready (i_cluster_r_ready),
      .o_cluster_r       (o_cluster_r),
      .i_cluster_aw_valid(i_cluster_aw_valid),
      .o_cluster_aw_ready(o_cluster_aw_ready),
      .i_cluster_aw      (i_cluster_aw),
      .i_cluster_w_valid (i_cluster_w_valid),
      .o_cluster_w_ready (o_cluster_w_ready),
      .i_cluster_w       (i_cluster_w),
      .o_cluster_b_valid (o_cluster_b_valid),
      .i_cluster_b_ready (i_cluster_b_ready),
      .o_cluster_b       (o_cluster_b),
      .o_cluster_ac_valid(o_cluster_ac_valid),
      .i_cluster_ac_ready(i_cluster_ac_ready),
      .o_cluster_ac      (o_cluster_ac),
      .i_cluster_cr_valid(i_cluster_cr_valid),
      .o_cluster_cr_ready(o_cluster_cr_ready),
      .i_cluster_cr      (i_cluster_cr),
      .i_cluster_cd_valid(i_cluster_cd_valid),
      .o_cluster_cd_ready(o_cluster_cd_ready),
      .i_cluster_cd      (i_cluster_cd),
      .i_cluster_rack    (i_cluster_rack),
      .i_cluster_wack    (i_cluster_wack),
      .i_io_ar_valid     (i_io_ar_valid),
      .o_io_ar_ready     (o_io_ar_ready),
      .i_io_ar           (i_io_ar),
      .o_io_r_valid      (o_io_r_valid),
      .i_io_r_ready      (i_io_r_ready),
      .o_io_r            (o_io_r),
      .i_io_aw_valid     (i_io_aw_valid),
      .o_io_aw_ready     (o_io_aw_ready),
      .i_io_aw           (i_io_aw),
      .i_io_w_valid      (i_io_w_valid),
      .o_io_w_ready      (o_io_w_ready),
      .i_io_w            (i_io_w),
      .o_io_b_valid      (o_io_b_valid),
      .i_io_b_ready      (i_io_b_ready),
      .o_io_b            (o_io_b),
      .o_mem_ar_valid    (o_mem_ar_valid),
      .i_mem_ar_ready    (i_mem_ar_ready),
      .o_mem_ar          (o_mem_ar),
      .i_mem_r_valid     (i_mem_r_valid),
      .o_mem_r_ready     (o_mem_r_ready),
      .i_mem_r           (i_mem_r),
      .o_mem_aw_valid    (o_mem_aw_valid),
      .i_mem_aw_ready    (i_mem_aw_ready),
      .o_mem_aw          (o_mem_aw),
      .o_mem_w_valid     (o_mem_w_valid),
      .i_mem_w_ready     (i_mem_w_ready),
      .o_mem_w           (o_mem_w),
      .i_mem_b_valid     (i_mem_b_valid),
      .o_mem_b_ready     (o_mem_b_ready),
      .i_mem_b           (i_mem_b),
      .i_apb_psel        (i_apb_psel),
      .i_apb_penable     (i_apb_penable),
      .i_apb_pwrite      (i_apb_pwrite),
      .i_apb_paddr       (i_apb_paddr),
      .i_apb_pwdata      (i_apb_pwdata),
      .o_apb_prdata      (o_apb_prdata),
      .o_apb_pready      (o_apb_pready),
      .o_apb_pslverr     (o_apb_pslverr),
      .o_interrupt       (o_interrupt)
  );

endmodule
