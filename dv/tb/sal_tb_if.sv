// ============================================================================
// sal_tb_if.sv : testbench interfaces for requester, memory and APB
// ============================================================================

// Every DUT output is copied at the clock edge, so the models read what the
// edge saw and drive their own signals from the falling edge.

// ============================================================================
// Clock and reset
// ============================================================================

interface sal_tb_sys_if (
    input logic i_clk
);
  logic rst_n;
  logic rst_n_q;

  always_ff @(posedge i_clk) rst_n_q <= rst_n;
endinterface

// ============================================================================
// Requester port (snoop channels unused on I/O ports)
// ============================================================================

interface sal_tb_port_if
  import sal_pkg::*;
(
    input logic i_clk
);
  logic    ar_valid;
  logic    ar_ready;
  sal_ar_t ar;
  logic    r_valid;
  logic    r_ready;
  sal_r_t  r;
  logic    aw_valid;
  logic    aw_ready;
  sal_aw_t aw;
  logic    w_valid;
  logic    w_ready;
  sal_w_t  w;
  logic    b_valid;
  logic    b_ready;
  sal_b_t  b;
  logic    ac_valid;
  logic    ac_ready;
  sal_ac_t ac;
  logic    cr_valid;
  logic    cr_ready;
  sal_cr_t cr;
  logic    cd_valid;
  logic    cd_ready;
  sal_cd_t cd;
  logic    rack;
  logic    wack;

  // Edge copies
  logic    ar_valid_q;
  logic    ar_ready_q;
  logic    r_valid_q;
  logic    r_ready_q;
  sal_r_t  r_q;
  logic    aw_valid_q;
  logic    aw_ready_q;
  logic    w_valid_q;
  logic    w_ready_q;
  logic    b_valid_q;
  logic    b_ready_q;
  sal_b_t  b_q;
  logic    ac_valid_q;
  logic    ac_ready_q;
  sal_ac_t ac_q;
  logic    cr_valid_q;
  logic    cr_ready_q;
  logic    cd_valid_q;
  logic    cd_ready_q;

  always_ff @(posedge i_clk) begin
    ar_valid_q <= ar_valid;
    ar_ready_q <= ar_ready;
    r_valid_q  <= r_valid;
    r_ready_q  <= r_ready;
    r_q        <= r;
    aw_valid_q <= aw_valid;
    aw_ready_q <= aw_ready;
    w_valid_q  <= w_valid;
    w_ready_q  <= w_ready;
    b_valid_q  <= b_valid;
    b_ready_q  <= b_ready;
    b_q        <= b;
    ac_valid_q <= ac_valid;
    ac_ready_q <= ac_ready;
    ac_q       <= ac;
    cr_valid_q <= cr_valid;
    cr_ready_q <= cr_ready;
    cd_valid_q <= cd_valid;
    cd_ready_q <= cd_ready;
  end
endinterface

// ============================================================================
// Memory port (AXI4 slave side)
// ============================================================================

interface sal_tb_mem_if
  import sal_pkg::*;
(
    input logic i_clk
);
  logic        ar_valid;
  logic        ar_ready;
  sal_mem_ar_t ar;
  logic        r_valid;
  logic        r_ready;
  sal_mem_r_t  r;
  logic        aw_valid;
  logic        aw_ready;
  sal_mem_aw_t aw;
  logic        w_valid;
  logic        w_ready;
  sal_mem_w_t  w;
  logic        b_valid;
  logic        b_ready;
  sal_mem_b_t  b;

  // Edge copies
  logic        ar_valid_q;
  logic        ar_ready_q;
  sal_mem_ar_t ar_q;
  logic        r_valid_q;
  logic        r_ready_q;
  logic        aw_valid_q;
  logic        aw_ready_q;
  sal_mem_aw_t aw_q;
  logic        w_valid_q;
  logic        w_ready_q;
  sal_mem_w_t  w_q;
  logic        b_valid_q;
  logic        b_ready_q;

  always_ff @(posedge i_clk) begin
    ar_valid_q <= ar_valid;
    ar_ready_q <= ar_ready;
    ar_q       <= ar;
    r_valid_q  <= r_valid;
    r_ready_q  <= r_ready;
    aw_valid_q <= aw_valid;
    aw_ready_q <= aw_ready;
    aw_q       <= aw;
    w_valid_q  <= w_valid;
    w_ready_q  <= w_ready;
    w_q        <= w;
    b_valid_q  <= b_valid;
    b_ready_q  <= b_ready;
  end
endinterface

// ============================================================================
// APB master side
// ============================================================================

interface sal_tb_apb_if
  import sal_pkg::*;
(
    input logic i_clk
);
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [APB_ADDR_WIDTH-1:0] paddr;
  logic [APB_DATA_WIDTH-1:0] pwdata;
  logic [APB_DATA_WIDTH-1:0] prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      irq;

  // Edge copies
  logic [APB_DATA_WIDTH-1:0] prdata_q;
  logic                      pready_q;
  logic                      pslverr_q;

  always_ff @(posedge i_clk) begin
    prdata_q  <= prdata;
    pready_q  <= pready;
    pslverr_q <= pslverr;
  end
endinterface
