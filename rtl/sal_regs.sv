// ============================================================================
// sal_regs.sv : APB register file, drain control and error log
// ============================================================================

module sal_regs
  import sal_pkg::*;
#(
    parameter  int NUM_CLUSTERS = 4,
    parameter  int NUM_IO_PORTS = 3,
    parameter  int NUM_TRACKERS = 64,
    parameter  int SF_SETS      = 2048,
    parameter  int SF_WAYS      = 16,
    localparam int NUM_PORTS    = NUM_CLUSTERS + NUM_IO_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB slave
    input  logic                      i_apb_psel,
    input  logic                      i_apb_penable,
    input  logic                      i_apb_pwrite,
    input  logic [APB_ADDR_WIDTH-1:0] i_apb_paddr,
    input  logic [APB_DATA_WIDTH-1:0] i_apb_pwdata,
    output logic [APB_DATA_WIDTH-1:0] o_apb_prdata,
    output logic                      o_apb_pready,
    output logic                      o_apb_pslverr,
    output logic                      o_interrupt,

    // Run-time modes
    output logic                    o_broadcast_mode,
    output logic [NUM_CLUSTERS-1:0] o_coherence_enable,
    output logic [NUM_CLUSTERS-1:0] o_in_domain,

    // Drain status
    input logic [   NUM_PORTS-1:0] i_port_idle,
    input logic [NUM_CLUSTERS-1:0] i_cluster_tracker_busy,
    input logic [NUM_CLUSTERS-1:0] i_cluster_snoop_idle,
    input logic [NUM_CLUSTERS-1:0] i_cluster_mbd_busy,

    // Error events
    input logic       [ERROR_SOURCES-1:0]                        i_error_valid,
    input logic       [ERROR_SOURCES-1:0][ERROR_COUNT_WIDTH-1:0] i_error_count,
    input sal_error_t [ERROR_SOURCES-1:0]                        i_error
);

  localparam int COUNT_WIDTH = 32;
  localparam int EVENT_WIDTH = $clog2(ERROR_SOURCES * (2 ** ERROR_COUNT_WIDTH - 1) + 1);

  // CONFIG fields
  localparam logic [APB_DATA_WIDTH-1:0] CONFIG_VALUE =
      (APB_DATA_WIDTH'(SF_WAYS) << 24) |
      (APB_DATA_WIDTH'($clog2(
      SF_SETS
  )) << 16) | (APB_DATA_WIDTH'(NUM_TRACKERS) << 8) | (APB_DATA_WIDTH'(NUM_IO_PORTS) << 4) |
      APB_DATA_WIDTH'(NUM_CLUSTERS);

  // ==========================================================================
  // APB decode
  // ==========================================================================

  logic                            ready_r;
  logic                            mapped;
  logic                            read_only;
  logic                            write_strobe;
  logic       [APB_DATA_WIDTH-1:0] read_value;

  logic                            broadcast_r;
  logic       [  NUM_CLUSTERS-1:0] enable_r;
  logic       [  NUM_CLUSTERS-1:0] in_domain_r;
  logic       [  NUM_CLUSTERS-1:0] drained_r;
  logic                            log_valid_r;
  logic                            log_overflow_r;
  sal_error_t                      log_r;
  logic       [   COUNT_WIDTH-1:0] log_count_r;
  logic                            irq_enable_r;
  logic                            irq_status_r;

  always_comb begin
    mapped     = 1'b1;
    read_only  = 1'b0;
    read_value = '0;
    unique case (i_apb_paddr)
      REG_ID: begin
        read_only  = 1'b1;
        read_value = SAL_ID_VALUE;
      end
      REG_CONFIG: begin
        read_only  = 1'b1;
        read_value = CONFIG_VALUE;
      end
      REG_MODE: begin
        read_value[0] = broadcast_r;
      end
      REG_CLUSTER_EN: begin
        read_value[NUM_CLUSTERS-1:0] = enable_r;
      end
      REG_DRAINED: begin
        read_only = 1'b1;
        read_value[NUM_CLUSTERS-1:0] = drained_r;
      end
      REG_ERROR_INFO: begin
        read_value[0]     = log_valid_r;
        read_value[1]     = log_overflow_r;
        read_value[7:4]   = log_r.kind;
        read_value[10:8]  = log_r.port;
        read_value[20:16] = log_r.opcode;
      end
      REG_ERROR_ADDR_LO: begin
        read_only  = 1'b1;
        read_value = log_r.addr[31:0];
      end
      REG_ERROR_ADDR_HI: begin
        read_only       = 1'b1;
        read_value[7:0] = log_r.addr[ADDR_WIDTH-1:32];
      end
      REG_ERROR_COUNT: begin
        read_only  = 1'b1;
        read_value = log_count_r;
      end
      REG_IRQ_ENABLE: begin
        read_value[0] = irq_enable_r;
      end
      REG_IRQ_STATUS: begin
        read_value[0] = irq_status_r;
      end
      default: begin
        mapped = 1'b0;
      end
    endcase
  end

  // Read data and error are registered in the setup phase and held through
  // the access phase. PREADY stays low in the first cycle after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r       <= 1'b0;
      o_apb_prdata  <= '0;
      o_apb_pslverr <= 1'b0;
    end else begin
      ready_r       <= 1'b1;
      o_apb_prdata  <= i_apb_psel && !i_apb_pwrite && mapped ? read_value : '0;
      o_apb_pslverr <= i_apb_psel && (!mapped || (i_apb_pwrite && read_only));
    end
  end

  // Upper write bits of the narrow registers and the I/O ports' idle flags
  // have no use here
  logic unused_inputs;
  assign unused_inputs = ^{i_apb_pwdata[APB_DATA_WIDTH-1:NUM_CLUSTERS], i_port_idle[NUM_PORTS-1:NUM_CLUSTERS]};

  assign o_apb_pready = ready_r;
  assign write_strobe = i_apb_psel && i_apb_penable && ready_r && i_apb_pwrite && mapped &&
      !read_only;

  // ==========================================================================
  // Modes and enables
  // ==========================================================================

  logic [NUM_CLUSTERS-1:0] enable_nxt;
  logic [NUM_CLUSTERS-1:0] leave_domain;

  assign enable_nxt = write_strobe && i_apb_paddr == REG_CLUSTER_EN ?
      i_apb_pwdata[NUM_CLUSTERS-1:0] : enable_r;

  // Phase one ends once nothing of the cluster remains at ingress, in a
  // tracker or in sal_mbd. Setting the enable again ends the drain at once.
  assign leave_domain = ~enable_r & i_port_idle[NUM_CLUSTERS-1:0] & ~i_cluster_tracker_busy &
      ~i_cluster_mbd_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      broadcast_r  <= 1'b0;
      enable_r     <= '1;
      in_domain_r  <= '1;
      drained_r    <= '0;
      irq_enable_r <= 1'b0;
    end else begin
      if (write_strobe && i_apb_paddr == REG_MODE) begin
        broadcast_r <= i_apb_pwdata[0];
      end
      if (write_strobe && i_apb_paddr == REG_IRQ_ENABLE) begin
        irq_enable_r <= i_apb_pwdata[0];
      end
      enable_r    <= enable_nxt;
      in_domain_r <= enable_nxt | (in_domain_r & ~leave_domain);
      drained_r   <= ~enable_nxt & ~in_domain_r & i_cluster_snoop_idle & ~i_cluster_mbd_busy;
    end
  end

  assign o_broadcast_mode   = broadcast_r;
  assign o_coherence_enable = enable_r;
  assign o_in_domain        = in_domain_r;

  // ==========================================================================
  // Error log
  // ==========================================================================

  logic                         log_clear;
  logic                         irq_clear;
  logic                         any_error;
  logic       [EVENT_WIDTH-1:0] error_events;
  sal_error_t                   first_error;
  logic       [  COUNT_WIDTH:0] count_sum;
  logic                         base_valid;
  logic                         base_overflow;
  logic       [COUNT_WIDTH-1:0] base_count;

  assign log_clear = write_strobe && i_apb_paddr == REG_ERROR_INFO && i_apb_pwdata[0];
  assign irq_clear = write_strobe && i_apb_paddr == REG_IRQ_STATUS && i_apb_pwdata[0];
  assign any_error = i_error_valid != '0;

  // Lowest source index wins the log, and every error of every source counts
  always_comb begin
    first_error  = '0;
    error_events = '0;
    for (int source = ERROR_SOURCES - 1; source >= 0; source--) begin
      if (i_error_valid[source]) begin
        first_error = i_error[source];
      end
      error_events = error_events + EVENT_WIDTH'(i_error_count[source]);
    end
  end

  // A clear and a new error on the same edge leave the new error logged
  assign base_valid    = log_valid_r && !log_clear;
  assign base_overflow = log_overflow_r && !log_clear;
  assign base_count    = log_clear ? '0 : log_count_r;
  assign count_sum     = (COUNT_WIDTH + 1)'(base_count) + (COUNT_WIDTH + 1)'(error_events);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r    <= 1'b0;
      log_overflow_r <= 1'b0;
      log_r          <= '0;
      log_count_r    <= '0;
    end else begin
      log_valid_r    <= base_valid || any_error;
      log_overflow_r <= base_overflow || (any_error && base_valid) || error_events > 1;
      log_count_r    <= count_sum[COUNT_WIDTH] ? '1 : count_sum[COUNT_WIDTH-1:0];
      if (log_clear) begin
        log_r <= '0;
      end
      if (any_error && !base_valid) begin
        log_r <= first_error;
      end
    end
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= 1'b0;
      o_interrupt  <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r && !irq_clear) || any_error;
      o_interrupt  <= irq_status_r && irq_enable_r;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (NUM_CLUSTERS <= 16 && NUM_IO_PORTS <= 16 && NUM_TRACKERS <= 255 && SF_WAYS <= 31)
    else $fatal(1, "sal_regs: a parameter does not fit its CONFIG field");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && i_apb_penable && !o_apb_pready
      |=> i_apb_psel && i_apb_penable && $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ))
  else $error("sal_regs: APB transfer changed before PREADY");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (~in_domain_r & enable_r) == '0)
  else $error("sal_regs: enabled cluster out of the domain");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (drained_r & in_domain_r) == '0)
  else $error("sal_regs: drained cluster still in the domain");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_overflow_r |-> log_valid_r)
  else $error("sal_regs: overflow without a logged error");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_valid_r |-> log_count_r != '0)
  else $error("sal_regs: logged error with a zero count");

  for (genvar source = 0; source < ERROR_SOURCES; source++) begin : g_source_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_error_valid[source] == (i_error_count[source] != '0))
    else $error("sal_regs: error source %0d reports a count that disagrees with its valid", source);
  end
`endif

endmodule
