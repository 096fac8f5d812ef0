// ============================================================================
// sal_formal_top.sv : proof harness around the home node
// ============================================================================

module sal_formal_top
  import sal_pkg::*;
  import sal_formal_pkg::*;
#(
    // Proof size
    parameter int NUM_CLUSTERS        = 2,
    parameter int NUM_IO_PORTS        = 1,
    parameter int NUM_TRACKERS        = 4,
    parameter int NUM_RESERVED        = 2,
    parameter int NUM_VICTIM_RESERVED = 1,
    parameter int SF_SETS             = 4,
    parameter int SF_WAYS             = 2,
    parameter int SNOOPS_IN_FLIGHT    = 2,
    parameter int MEM_READ_IDS        = 2,
    parameter int MEM_WRITE_IDS       = 2,
    parameter int WRITEBACK_LIMIT     = 1,
    parameter int IO_LINE_LIMIT       = 1,

    // Environment
    parameter int          NUM_LINES         = 4,
    parameter int          MAX_WAIT          = 2,
    parameter int          IO_OUTSTANDING    = 2,
    parameter int          CLUSTER_REQUESTS  = 0,
    parameter int          IO_REQUESTS       = 0,
    parameter bit          FREE_IDS          = 1'b1,
    parameter logic [15:0] CLUSTER_READ_OPS  = 16'h07FF,
    parameter logic [ 7:0] CLUSTER_WRITE_OPS = 8'h7F,
    parameter logic [ 7:0] IO_READ_OPS       = 8'h3F,
    parameter logic [ 3:0] IO_WRITE_OPS      = 4'h7,
    parameter int          RESET_CYCLES      = 2,
    parameter int          COMPLETION_BOUND  = 0,
    parameter int          PROGRESS_BOUND    = 32,
    parameter int          SCRIPT            = SCRIPT_NONE
) (
    input logic                               i_clk,
    input cluster_choice_t [NUM_CLUSTERS-1:0] i_cluster_choice,
    input io_choice_t      [NUM_IO_PORTS-1:0] i_io_choice,
    input memory_choice_t  [             1:0] i_memory_choice
);

  // Rule R4 only binds when WRITEBACK_LIMIT is at most NUM_TRACKERS -
  // NUM_RESERVED - 1, which is 1 here, so the full-size value of 6 is not used.
  if (WRITEBACK_LIMIT > NUM_TRACKERS - NUM_RESERVED - 1) begin : g_limit_check
    $error("sal_formal_top: WRITEBACK_LIMIT leaves rule R4 without effect");
  end

  // Lines 0x0, 0x4 and 0x8 share filter set 0 and memory port 0. Line 0x1
  // sits in the other bank and on memory port 1.
  localparam logic [3:0][LINE_ADDR_WIDTH-1:0] ALL_LINES = {
    LINE_ADDR_WIDTH'('h1), LINE_ADDR_WIDTH'('h8), LINE_ADDR_WIDTH'('h4), LINE_ADDR_WIDTH'('h0)
  };
  localparam logic [NUM_LINES-1:0][LINE_ADDR_WIDTH-1:0] LINES = ALL_LINES[NUM_LINES-1:0];

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic [1:0] reset_count_r = '0;
  logic       i_rst_n;

  always_ff @(posedge i_clk) begin
    if (reset_count_r != 2'd3) reset_count_r <= reset_count_r + 2'd1;
  end

  assign i_rst_n = 32'(reset_count_r) >= RESET_CYCLES;

  // ==========================================================================
  // Scripted choices
  // ==========================================================================

  // A script replaces every free choice by a fixed sequence, which is one
  // trace of the free environment with the same parameters. The reach tasks
  // use it for cases that lie deeper than a free search gets in its budget.
  logic            [             5:0] script_cycle_r;
  cluster_choice_t [NUM_CLUSTERS-1:0] cluster_choice;
  io_choice_t      [NUM_IO_PORTS-1:0] io_choice;
  memory_choice_t  [             1:0] memory_choice;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) script_cycle_r <= '0;
    else if (script_cycle_r != '1) script_cycle_r <= script_cycle_r + 6'd1;
  end

  always_comb begin
    cluster_choice = i_cluster_choice;
    io_choice      = i_io_choice;
    memory_choice  = i_memory_choice;
    if (SCRIPT != SCRIPT_NONE) begin
      cluster_choice = '0;
      io_choice      = '0;
      memory_choice  = '0;
    end

    // DR7, a victim of line 0x0 placed ahead of a queued ReadNoSnoop
    // The ReadNoSnoop comes a cycle after the ReadShared, because requests of
    // one line handshaken in the same cycle are admitted in a free order.
    if (SCRIPT == SCRIPT_DR7 && script_cycle_r == 6'd2) begin
      cluster_choice[0].issue_read = 1'b1;
      cluster_choice[0].read_op    = 4'(OP_READ_SHARED);
    end
    if (SCRIPT == SCRIPT_DR7 && script_cycle_r == 6'd3) begin
      io_choice[0].issue_read      = 1'b1;
      io_choice[0].read_len        = 2'd3;
      cluster_choice[1].issue_read = 1'b1;
      cluster_choice[1].read_op    = 4'(OP_READ_SHARED);
      cluster_choice[1].read_line  = 2'd1;
    end

    // DR3, a writeback queued behind a ReadOnce while the normal trackers are
    // held and a victim of its line takes the victim-only tracker
    if (SCRIPT == SCRIPT_DR3 && script_cycle_r == 6'd2) begin
      cluster_choice[0].issue_read = 1'b1;
      cluster_choice[0].read_op    = 4'(OP_MAKE_UNIQUE);
      io_choice[0].issue_read      = 1'b1;
      io_choice[0].read_op         = 3'd1;
    end
    if (SCRIPT == SCRIPT_DR3 && script_cycle_r >= 6'd3) begin
      cluster_choice[0].issue_write = 1'b1;
      cluster_choice[0].write_op    = 3'(OP_WRITE_BACK);
      cluster_choice[0].write_len   = 2'd3;
    end
    if (SCRIPT == SCRIPT_DR3 && script_cycle_r == 6'd10) begin
      cluster_choice[1].issue_read = 1'b1;
      cluster_choice[1].read_op    = 4'(OP_READ_SHARED);
      cluster_choice[1].read_line  = 2'd1;
    end
  end

  // ==========================================================================
  // Home node ports
  // ==========================================================================

  logic        [  NUM_CLUSTERS-1:0] i_cluster_ar_valid;
  logic        [  NUM_CLUSTERS-1:0] o_cluster_ar_ready;
  sal_ar_t     [  NUM_CLUSTERS-1:0] i_cluster_ar;
  logic        [  NUM_CLUSTERS-1:0] o_cluster_r_valid;
  logic        [  NUM_CLUSTERS-1:0] i_cluster_r_ready;
  sal_r_t      [  NUM_CLUSTERS-1:0] o_cluster_r;
  logic        [  NUM_CLUSTERS-1:0] i_cluster_aw_valid;
  logic        [  NUM_CLUSTERS-1:0] o_cluster_aw_ready;
  sal_aw_t     [  NUM_CLUSTERS-1:0] i_cluster_aw;
  logic        [  NUM_CLUSTERS-1:0] i_cluster_w_valid;
  logic        [  NUM_CLUSTERS-1:0] o_cluster_w_ready;
  sal_w_t      [  NUM_CLUSTERS-1:0] i_cluster_w;
  logic        [  NUM_CLUSTERS-1:0] o_cluster_b_valid;
  logic        [  NUM_CLUSTERS-1:0] i_cluster_b_ready;
  sal_b_t      [  NUM_CLUSTERS-1:0] o_cluster_b;
  logic        [  NUM_CLUSTERS-1:0] o_cluster_ac_valid;
  logic        [  NUM_CLUSTERS-1:0] i_cluster_ac_ready;
  sal_ac_t     [  NUM_CLUSTERS-1:0] o_cluster_ac;
  logic        [  NUM_CLUSTERS-1:0] i_cluster_cr_valid;
  logic        [  NUM_CLUSTERS-1:0] o_cluster_cr_ready;
  sal_cr_t     [  NUM_CLUSTERS-1:0] i_cluster_cr;
  logic        [  NUM_CLUSTERS-1:0] i_cluster_cd_valid;
  logic        [  NUM_CLUSTERS-1:0] o_cluster_cd_ready;
  sal_cd_t     [  NUM_CLUSTERS-1:0] i_cluster_cd;
  logic        [  NUM_CLUSTERS-1:0] i_cluster_rack;
  logic        [  NUM_CLUSTERS-1:0] i_cluster_wack;

  logic        [  NUM_IO_PORTS-1:0] i_io_ar_valid;
  logic        [  NUM_IO_PORTS-1:0] o_io_ar_ready;
  sal_ar_t     [  NUM_IO_PORTS-1:0] i_io_ar;
  logic        [  NUM_IO_PORTS-1:0] o_io_r_valid;
  logic        [  NUM_IO_PORTS-1:0] i_io_r_ready;
  sal_r_t      [  NUM_IO_PORTS-1:0] o_io_r;
  logic        [  NUM_IO_PORTS-1:0] i_io_aw_valid;
  logic        [  NUM_IO_PORTS-1:0] o_io_aw_ready;
  sal_aw_t     [  NUM_IO_PORTS-1:0] i_io_aw;
  logic        [  NUM_IO_PORTS-1:0] i_io_w_valid;
  logic        [  NUM_IO_PORTS-1:0] o_io_w_ready;
  sal_w_t      [  NUM_IO_PORTS-1:0] i_io_w;
  logic        [  NUM_IO_PORTS-1:0] o_io_b_valid;
  logic        [  NUM_IO_PORTS-1:0] i_io_b_ready;
  sal_b_t      [  NUM_IO_PORTS-1:0] o_io_b;

  logic        [               1:0] o_mem_ar_valid;
  logic        [               1:0] i_mem_ar_ready;
  sal_mem_ar_t [               1:0] o_mem_ar;
  logic        [               1:0] i_mem_r_valid;
  logic        [               1:0] o_mem_r_ready;
  sal_mem_r_t  [               1:0] i_mem_r;
  logic        [               1:0] o_mem_aw_valid;
  logic        [               1:0] i_mem_aw_ready;
  sal_mem_aw_t [               1:0] o_mem_aw;
  logic        [               1:0] o_mem_w_valid;
  logic        [               1:0] i_mem_w_ready;
  sal_mem_w_t  [               1:0] o_mem_w;
  logic        [               1:0] i_mem_b_valid;
  logic        [               1:0] o_mem_b_ready;
  sal_mem_b_t  [               1:0] i_mem_b;

  logic                             i_apb_psel;
  logic                             i_apb_penable;
  logic                             i_apb_pwrite;
  logic        [APB_ADDR_WIDTH-1:0] i_apb_paddr;
  logic        [APB_DATA_WIDTH-1:0] i_apb_pwdata;
  logic        [APB_DATA_WIDTH-1:0] o_apb_prdata;
  logic                             o_apb_pready;
  logic                             o_apb_pslverr;
  logic                             o_interrupt;

  // APB idle
  assign i_apb_psel    = 1'b0;
  assign i_apb_penable = 1'b0;
  assign i_apb_pwrite  = 1'b0;
  assign i_apb_paddr   = '0;
  assign i_apb_pwdata  = '0;

  // ==========================================================================
  // Design and monitor
  // ==========================================================================

  sal_home_node #(
      .NUM_CLUSTERS       (NUM_CLUSTERS),
      .NUM_IO_PORTS       (NUM_IO_PORTS),
      .NUM_TRACKERS       (NUM_TRACKERS),
      .NUM_RESERVED       (NUM_RESERVED),
      .NUM_VICTIM_RESERVED(NUM_VICTIM_RESERVED),
      .SF_SETS            (SF_SETS),
      .SF_WAYS            (SF_WAYS),
      .SNOOPS_IN_FLIGHT   (SNOOPS_IN_FLIGHT),
      .MEM_READ_IDS       (MEM_READ_IDS),
      .MEM_WRITE_IDS      (MEM_WRITE_IDS),
      .WRITEBACK_LIMIT    (WRITEBACK_LIMIT),
      .IO_LINE_LIMIT      (IO_LINE_LIMIT)
  ) u_home_node (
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

  sal_props #(
      .NUM_CLUSTERS    (NUM_CLUSTERS),
      .NUM_IO_PORTS    (NUM_IO_PORTS),
      .NUM_TRACKERS    (NUM_TRACKERS),
      .NUM_RESERVED    (NUM_RESERVED),
      .SNOOPS_IN_FLIGHT(SNOOPS_IN_FLIGHT),
      .MEM_READ_IDS    (MEM_READ_IDS),
      .MEM_WRITE_IDS   (MEM_WRITE_IDS),
      .NUM_LINES       (NUM_LINES),
      .WATCH_LINES     (LINES),
      .ID_BITS         (1),
      .TRACK_DEPTH     (4),
      .ACK_DEPTH       (4),
      .COMPLETION_BOUND(COMPLETION_BOUND),
      .PROGRESS_BOUND  (PROGRESS_BOUND),
      .STAMP_WIDTH     (8)
  ) u_props (.*);

  // ==========================================================================
  // Environment
  // ==========================================================================

  cache_state_e [NUM_CLUSTERS-1:0][NUM_LINES-1:0] cache_state;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    sal_formal_cluster #(
        .NUM_LINES       (NUM_LINES),
        .LINES           (LINES),
        .SNOOPS_IN_FLIGHT(SNOOPS_IN_FLIGHT),
        .MAX_WAIT        (MAX_WAIT),
        .READ_OPS        (CLUSTER_READ_OPS),
        .WRITE_OPS       (CLUSTER_WRITE_OPS),
        .MAX_REQUESTS    (CLUSTER_REQUESTS),
        .FREE_IDS        (FREE_IDS)
    ) u_cluster (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_choice  (cluster_choice[c]),
        .o_ar_valid(i_cluster_ar_valid[c]),
        .i_ar_ready(o_cluster_ar_ready[c]),
        .o_ar      (i_cluster_ar[c]),
        .i_r_valid (o_cluster_r_valid[c]),
        .o_r_ready (i_cluster_r_ready[c]),
        .i_r       (o_cluster_r[c]),
        .o_aw_valid(i_cluster_aw_valid[c]),
        .i_aw_ready(o_cluster_aw_ready[c]),
        .o_aw      (i_cluster_aw[c]),
        .o_w_valid (i_cluster_w_valid[c]),
        .i_w_ready (o_cluster_w_ready[c]),
        .o_w       (i_cluster_w[c]),
        .i_b_valid (o_cluster_b_valid[c]),
        .o_b_ready (i_cluster_b_ready[c]),
        .i_b       (o_cluster_b[c]),
        .i_ac_valid(o_cluster_ac_valid[c]),
        .o_ac_ready(i_cluster_ac_ready[c]),
        .i_ac      (o_cluster_ac[c]),
        .o_cr_valid(i_cluster_cr_valid[c]),
        .i_cr_ready(o_cluster_cr_ready[c]),
        .o_cr      (i_cluster_cr[c]),
        .o_cd_valid(i_cluster_cd_valid[c]),
        .i_cd_ready(o_cluster_cd_ready[c]),
        .o_cd      (i_cluster_cd[c]),
        .o_rack    (i_cluster_rack[c]),
        .o_wack    (i_cluster_wack[c]),
        .o_state   (cache_state[c])
    );
  end

  for (genvar i = 0; i < NUM_IO_PORTS; i++) begin : g_io
    sal_formal_io #(
        .NUM_LINES      (NUM_LINES),
        .LINES          (LINES),
        .MAX_OUTSTANDING(IO_OUTSTANDING),
        .MAX_WAIT       (MAX_WAIT),
        .READ_OPS       (IO_READ_OPS),
        .WRITE_OPS      (IO_WRITE_OPS),
        .MAX_REQUESTS   (IO_REQUESTS),
        .FREE_IDS       (FREE_IDS)
    ) u_io (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_choice  (io_choice[i]),
        .o_ar_valid(i_io_ar_valid[i]),
        .i_ar_ready(o_io_ar_ready[i]),
        .o_ar      (i_io_ar[i]),
        .i_r_valid (o_io_r_valid[i]),
        .o_r_ready (i_io_r_ready[i]),
        .i_r       (o_io_r[i]),
        .o_aw_valid(i_io_aw_valid[i]),
        .i_aw_ready(o_io_aw_ready[i]),
        .o_aw      (i_io_aw[i]),
        .o_w_valid (i_io_w_valid[i]),
        .i_w_ready (o_io_w_ready[i]),
        .o_w       (i_io_w[i]),
        .i_b_valid (o_io_b_valid[i]),
        .o_b_ready (i_io_b_ready[i]),
        .i_b       (o_io_b[i])
    );
  end

  for (genvar m = 0; m < 2; m++) begin : g_memory
    sal_formal_memory #(
        .READ_DEPTH (MEM_READ_IDS),
        .WRITE_DEPTH(MEM_WRITE_IDS),
        .MAX_WAIT   (MAX_WAIT)
    ) u_memory (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_choice  (memory_choice[m]),
        .i_ar_valid(o_mem_ar_valid[m]),
        .o_ar_ready(i_mem_ar_ready[m]),
        .i_ar      (o_mem_ar[m]),
        .o_r_valid (i_mem_r_valid[m]),
        .i_r_ready (o_mem_r_ready[m]),
        .o_r       (i_mem_r[m]),
        .i_aw_valid(o_mem_aw_valid[m]),
        .o_aw_ready(i_mem_aw_ready[m]),
        .i_aw      (o_mem_aw[m]),
        .i_w_valid (o_mem_w_valid[m]),
        .o_w_ready (i_mem_w_ready[m]),
        .i_w       (o_mem_w[m]),
        .o_b_valid (i_mem_b_valid[m]),
        .i_b_ready (o_mem_b_ready[m]),
        .o_b       (i_mem_b[m])
    );
  end

  // ==========================================================================
  // Checks over the abstract caches
  // ==========================================================================

  // Encodings of the monitor's view of a copy (shadow_e in sal_props)
  localparam logic [1:0] SHADOW_I = 2'd0;
  localparam logic [1:0] SHADOW_SD = 2'd2;
  localparam logic [1:0] SHADOW_U = 2'd3;

  logic [NUM_LINES-1:0] actual_one_owner;
  logic [NUM_LINES-1:0] actual_unique_alone;
  logic [NUM_LINES-1:0] shadow_covers;

  always_comb begin
    for (int k = 0; k < NUM_LINES; k++) begin
      int dirty;
      int valid;
      dirty                  = 0;
      valid                  = 0;
      actual_unique_alone[k] = 1'b1;
      shadow_covers[k]       = 1'b1;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (is_dirty(cache_state[c][k])) dirty++;
        if (cache_state[c][k] != CS_I) valid++;
        unique case (cache_state[c][k])
          CS_UC, CS_UD: if (u_props.shadow_r[c][k] != SHADOW_U) shadow_covers[k] = 1'b0;
          CS_SD:
          if (!(u_props.shadow_r[c][k] inside {SHADOW_SD, SHADOW_U})) shadow_covers[k] = 1'b0;
          CS_SC: if (u_props.shadow_r[c][k] == SHADOW_I) shadow_covers[k] = 1'b0;
          default: ;
        endcase
      end
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (is_unique(cache_state[c][k]) && valid > 1) actual_unique_alone[k] = 1'b0;
      end
      actual_one_owner[k] = dirty <= 1;
    end
  end

  for (genvar k = 0; k < NUM_LINES; k++) begin : g_line
    cache_one_owner :
    assert property (@(posedge i_clk) !i_rst_n || actual_one_owner[k]);
    cache_unique_alone :
    assert property (@(posedge i_clk) !i_rst_n || actual_unique_alone[k]);
    shadow_consistent :
    assert property (@(posedge i_clk) !i_rst_n || shadow_covers[k]);
  end

  // ==========================================================================
  // Reset and filter clear
  // ==========================================================================

  localparam int CLEAR_LIMIT = SF_SETS / 2 + 4;

  logic       port_quiet;
  logic       ready_seen_r;
  logic [7:0] clear_cycles_r;

  assign port_quiet = !((|o_cluster_ar_ready) || (|o_cluster_aw_ready) || (|o_cluster_w_ready) ||
                        (|o_cluster_cr_ready) || (|o_cluster_cd_ready) || (|o_io_ar_ready) ||
                        (|o_io_aw_ready) || (|o_io_w_ready) || (|o_cluster_r_valid) ||
                        (|o_io_r_valid) || (|o_cluster_b_valid) || (|o_io_b_valid) ||
                        (|o_cluster_ac_valid) || (|o_mem_ar_valid) || (|o_mem_aw_valid) ||
                        (|o_mem_w_valid) || (|o_mem_r_ready) || (|o_mem_b_ready));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_seen_r   <= 1'b0;
      clear_cycles_r <= '0;
    end else begin
      if (o_cluster_ar_ready[0]) ready_seen_r <= 1'b1;
      if (!ready_seen_r && clear_cycles_r != '1) clear_cycles_r <= clear_cycles_r + 8'd1;
    end
  end

  // The first reset cycle shows the state from before reset, so the check
  // needs a reset of two cycles or more
  reset_quiet :
  assert property (@(posedge i_clk) reset_count_r != 2'd1 || i_rst_n || port_quiet);
  clear_ends :
  assert property (@(posedge i_clk) !i_rst_n || ready_seen_r || 32'(clear_cycles_r) <= CLEAR_LIMIT);

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // These witnesses are expected to fail within the depth of the proof they
  // accompany, which shows that the proof reaches the case
  reach_snoop :
  assert property (@(posedge i_clk) !i_rst_n || !(|(o_cluster_ac_valid & i_cluster_ac_ready)));
  reach_victim :
  assert property (@(posedge i_clk) !i_rst_n || !(|u_props.victim_snoop));
  reach_dr3 :
  assert property (@(posedge i_clk) !i_rst_n || !(|u_props.cover_dr3_full));
  reach_dr7 :
  assert property (@(posedge i_clk) !i_rst_n || !(|u_props.cover_dr7));

endmodule
