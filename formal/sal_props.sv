// ============================================================================
// sal_props.sv : port-level coherence and progress properties
// ============================================================================

module sal_props
  import sal_pkg::*;
#(
    parameter int                                        NUM_CLUSTERS     = 4,
    parameter int                                        NUM_IO_PORTS     = 3,
    parameter int                                        NUM_TRACKERS     = 64,
    parameter int                                        NUM_RESERVED     = 8,
    parameter int                                        SNOOPS_IN_FLIGHT = 8,
    parameter int                                        MEM_READ_IDS     = 32,
    parameter int                                        MEM_WRITE_IDS    = 16,
    parameter int                                        NUM_LINES        = 1,
    parameter logic [NUM_LINES-1:0][LINE_ADDR_WIDTH-1:0] WATCH_LINES      = '0,
    parameter bit                                        LEARN_LINES      = 1'b0,
    parameter int                                        ID_BITS          = REQ_ID_WIDTH,
    parameter int                                        TRACK_DEPTH      = 64,
    parameter int                                        ACK_DEPTH        = 64,
    parameter int                                        COMPLETION_BOUND = 0,
    parameter int                                        PROGRESS_BOUND   = 0,
    parameter int                                        STAMP_WIDTH      = 32,
    parameter bit                                        CHECK_RULES      = 1'b1
) (
    // The ports mirror sal_home_node, and some of them are not observed
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_clk,
    input logic i_rst_n,

    // ==========================================================================
    // Cluster ports
    // ==========================================================================

    input logic    [NUM_CLUSTERS-1:0] i_cluster_ar_valid,
    input logic    [NUM_CLUSTERS-1:0] o_cluster_ar_ready,
    input sal_ar_t [NUM_CLUSTERS-1:0] i_cluster_ar,
    input logic    [NUM_CLUSTERS-1:0] o_cluster_r_valid,
    input logic    [NUM_CLUSTERS-1:0] i_cluster_r_ready,
    input sal_r_t  [NUM_CLUSTERS-1:0] o_cluster_r,
    input logic    [NUM_CLUSTERS-1:0] i_cluster_aw_valid,
    input logic    [NUM_CLUSTERS-1:0] o_cluster_aw_ready,
    input sal_aw_t [NUM_CLUSTERS-1:0] i_cluster_aw,
    input logic    [NUM_CLUSTERS-1:0] i_cluster_w_valid,
    input logic    [NUM_CLUSTERS-1:0] o_cluster_w_ready,
    input sal_w_t  [NUM_CLUSTERS-1:0] i_cluster_w,
    input logic    [NUM_CLUSTERS-1:0] o_cluster_b_valid,
    input logic    [NUM_CLUSTERS-1:0] i_cluster_b_ready,
    input sal_b_t  [NUM_CLUSTERS-1:0] o_cluster_b,
    input logic    [NUM_CLUSTERS-1:0] o_cluster_ac_valid,
    input logic    [NUM_CLUSTERS-1:0] i_cluster_ac_ready,
    input sal_ac_t [NUM_CLUSTERS-1:0] o_cluster_ac,
    input logic    [NUM_CLUSTERS-1:0] i_cluster_cr_valid,
    input logic    [NUM_CLUSTERS-1:0] o_cluster_cr_ready,
    input sal_cr_t [NUM_CLUSTERS-1:0] i_cluster_cr,
    input logic    [NUM_CLUSTERS-1:0] i_cluster_cd_valid,
    input logic    [NUM_CLUSTERS-1:0] o_cluster_cd_ready,
    input sal_cd_t [NUM_CLUSTERS-1:0] i_cluster_cd,
    input logic    [NUM_CLUSTERS-1:0] i_cluster_rack,
    input logic    [NUM_CLUSTERS-1:0] i_cluster_wack,

    // ==========================================================================
    // I/O-coherent ports
    // ==========================================================================

    input logic    [NUM_IO_PORTS-1:0] i_io_ar_valid,
    input logic    [NUM_IO_PORTS-1:0] o_io_ar_ready,
    input sal_ar_t [NUM_IO_PORTS-1:0] i_io_ar,
    input logic    [NUM_IO_PORTS-1:0] o_io_r_valid,
    input logic    [NUM_IO_PORTS-1:0] i_io_r_ready,
    input sal_r_t  [NUM_IO_PORTS-1:0] o_io_r,
    input logic    [NUM_IO_PORTS-1:0] i_io_aw_valid,
    input logic    [NUM_IO_PORTS-1:0] o_io_aw_ready,
    input sal_aw_t [NUM_IO_PORTS-1:0] i_io_aw,
    input logic    [NUM_IO_PORTS-1:0] i_io_w_valid,
    input logic    [NUM_IO_PORTS-1:0] o_io_w_ready,
    input sal_w_t  [NUM_IO_PORTS-1:0] i_io_w,
    input logic    [NUM_IO_PORTS-1:0] o_io_b_valid,
    input logic    [NUM_IO_PORTS-1:0] i_io_b_ready,
    input sal_b_t  [NUM_IO_PORTS-1:0] o_io_b,

    // ==========================================================================
    // Memory ports
    // ==========================================================================

    input logic        [1:0] o_mem_ar_valid,
    input logic        [1:0] i_mem_ar_ready,
    input sal_mem_ar_t [1:0] o_mem_ar,
    input logic        [1:0] i_mem_r_valid,
    input logic        [1:0] o_mem_r_ready,
    input sal_mem_r_t  [1:0] i_mem_r,
    input logic        [1:0] o_mem_aw_valid,
    input logic        [1:0] i_mem_aw_ready,
    input sal_mem_aw_t [1:0] o_mem_aw,
    input logic        [1:0] o_mem_w_valid,
    input logic        [1:0] i_mem_w_ready,
    input sal_mem_w_t  [1:0] o_mem_w,
    input logic        [1:0] i_mem_b_valid,
    input logic        [1:0] o_mem_b_ready,
    input sal_mem_b_t  [1:0] i_mem_b,

    // ==========================================================================
    // APB register slave
    // ==========================================================================

    input logic                      i_apb_psel,
    input logic                      i_apb_penable,
    input logic                      i_apb_pwrite,
    input logic [APB_ADDR_WIDTH-1:0] i_apb_paddr,
    input logic [APB_DATA_WIDTH-1:0] i_apb_pwdata,
    input logic [APB_DATA_WIDTH-1:0] o_apb_prdata,
    input logic                      o_apb_pready,
    input logic                      o_apb_pslverr,
    input logic                      o_interrupt
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int NUM_PORTS = NUM_CLUSTERS + NUM_IO_PORTS;
  localparam int NUM_IDS = 1 << ID_BITS;
  localparam int INDEX_WIDTH = NUM_LINES > 1 ? $clog2(NUM_LINES) : 1;
  localparam int SLOT_WIDTH = $clog2(TRACK_DEPTH);
  localparam int ACK_SLOT_WIDTH = $clog2(ACK_DEPTH);
  localparam int SNOOP_DEPTH = 1 << $clog2(SNOOPS_IN_FLIGHT + 1);
  localparam int SNOOP_WIDTH = $clog2(SNOOP_DEPTH);
  localparam int LINE_COUNT_W = $clog2(TRACK_DEPTH * 2 * NUM_IDS * NUM_PORTS + 1);
  localparam int HELD_WIDTH = $clog2(TRACK_DEPTH * 2 * NUM_IDS * NUM_PORTS + 1);
  localparam int READ_ID_WIDTH = MEM_READ_IDS > 1 ? $clog2(MEM_READ_IDS) : 1;
  localparam int WRITE_ID_WIDTH = MEM_WRITE_IDS > 1 ? $clog2(MEM_WRITE_IDS) : 1;
  localparam int NORMAL_TRACKERS = NUM_TRACKERS - NUM_RESERVED;
  localparam int READ = 0;
  localparam int WRITE = 1;

  if (TRACK_DEPTH != 1 << SLOT_WIDTH || ACK_DEPTH != 1 << ACK_SLOT_WIDTH) begin : g_depth_check
    $error("sal_props: TRACK_DEPTH and ACK_DEPTH must be powers of two");
  end

  typedef logic [INDEX_WIDTH-1:0] index_t;
  typedef logic [ID_BITS-1:0] group_t;
  typedef logic [STAMP_WIDTH-1:0] stamp_t;

  typedef struct packed {
    logic   watched;
    index_t line;
  } line_ref_t;

  typedef struct packed {
    line_ref_t   where;
    sal_opcode_e opcode;
    logic [2:0]  beats;
    stamp_t      stamp;
  } request_t;

  // A normal request is a line request other than a writeback
  typedef struct packed {
    line_ref_t where;
    logic      normal;
  } ack_t;

  typedef struct packed {
    line_ref_t     where;
    logic          line_snoop;
    sal_snoop_op_e snoop;
  } snoop_t;

  // What the monitor knows of a cluster's copy. SH_U covers UniqueClean and
  // UniqueDirty, because a unique line may be written without a transaction.
  // SH_SD is a shared copy that may be dirty.
  typedef enum logic [1:0] {
    SH_I  = 2'd0,
    SH_SC = 2'd1,
    SH_SD = 2'd2,
    SH_U  = 2'd3
  } shadow_e;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic line_ref_t lookup(logic [LINE_ADDR_WIDTH-1:0] line,
                                       logic [NUM_LINES-1:0][LINE_ADDR_WIDTH-1:0] table_line,
                                       logic [NUM_LINES-1:0] table_valid);
    line_ref_t where;
    where = '0;
    for (int k = 0; k < NUM_LINES; k++) begin
      if (table_valid[k] && line == table_line[k]) begin
        where.watched = 1'b1;
        where.line    = index_t'(k);
      end
    end
    return where;
  endfunction

  function automatic logic [2:0] expected_beats(sal_opcode_e opcode, logic [7:0] len);
    if (is_mbd_op(opcode) || is_dataless_op(opcode)) return 3'd1;
    return (len > 8'd3) ? 3'd4 : 3'(len) + 3'd1;
  endfunction

  function automatic logic is_caching_op(sal_opcode_e opcode);
    return opcode inside {OP_READ_CLEAN, OP_READ_NOT_SHARED_DIRTY, OP_READ_SHARED, OP_READ_UNIQUE,
                          OP_CLEAN_UNIQUE, OP_MAKE_UNIQUE};
  endfunction

  function automatic logic is_normal_op(sal_opcode_e opcode);
    return !is_mbd_op(opcode) && !is_writeback_op(opcode);
  endfunction

  function automatic logic sends_clean_invalid(sal_opcode_e opcode);
    return opcode inside {OP_CLEAN_INVALID, OP_CLEAN_UNIQUE, OP_WRITE_UNIQUE};
  endfunction

  function automatic shadow_e snoop_update(shadow_e shadow, sal_snoop_op_e snoop, logic is_shared,
                                           logic pass_dirty, logic was_unique);
    if (!is_shared) return SH_I;
    if (pass_dirty) return (snoop == SNP_CLEAN_SHARED && was_unique) ? SH_U : SH_SC;
    unique case (snoop)
      SNP_READ_ONCE, SNP_CLEAN_SHARED: return shadow == SH_I ? SH_SC : shadow;
      SNP_READ_CLEAN, SNP_READ_NOT_SHARED_DIRTY, SNP_READ_SHARED:
      return (shadow inside {SH_U, SH_SD}) ? SH_SD : SH_SC;
      default: return shadow;
    endcase
  endfunction

  function automatic shadow_e read_update(shadow_e shadow, sal_opcode_e opcode,
                                          sal_read_resp_t resp);
    if (resp.resp != RESP_OKAY) return shadow;
    unique case (opcode)
      OP_READ_CLEAN, OP_READ_NOT_SHARED_DIRTY, OP_READ_SHARED:
      if (resp.is_shared) return resp.pass_dirty ? SH_SD : SH_SC;
      else return SH_U;
      OP_READ_UNIQUE, OP_CLEAN_UNIQUE, OP_MAKE_UNIQUE: return SH_U;
      default: return shadow;
    endcase
  endfunction

  function automatic shadow_e write_update(shadow_e shadow, sal_opcode_e opcode);
    unique case (opcode)
      OP_WRITE_BACK, OP_WRITE_EVICT, OP_EVICT: return SH_I;
      OP_WRITE_CLEAN: return shadow == SH_SD ? SH_SC : shadow;
      default: return shadow;
    endcase
  endfunction

  // ==========================================================================
  // Requester ports as one list, clusters first
  // ==========================================================================

  logic    [NUM_PORTS-1:0] ar_valid;
  logic    [NUM_PORTS-1:0] ar_ready;
  sal_ar_t [NUM_PORTS-1:0] ar;
  logic    [NUM_PORTS-1:0] aw_valid;
  logic    [NUM_PORTS-1:0] aw_ready;
  sal_aw_t [NUM_PORTS-1:0] aw;
  logic    [NUM_PORTS-1:0] r_valid;
  logic    [NUM_PORTS-1:0] r_ready;
  sal_r_t  [NUM_PORTS-1:0] r;
  logic    [NUM_PORTS-1:0] b_valid;
  logic    [NUM_PORTS-1:0] b_ready;
  sal_b_t  [NUM_PORTS-1:0] b;

  assign ar_valid = {i_io_ar_valid, i_cluster_ar_valid};
  assign ar_ready = {o_io_ar_ready, o_cluster_ar_ready};
  assign ar       = {i_io_ar, i_cluster_ar};
  assign aw_valid = {i_io_aw_valid, i_cluster_aw_valid};
  assign aw_ready = {o_io_aw_ready, o_cluster_aw_ready};
  assign aw       = {i_io_aw, i_cluster_aw};
  assign r_valid  = {o_io_r_valid, o_cluster_r_valid};
  assign r_ready  = {i_io_r_ready, i_cluster_r_ready};
  assign r        = {o_io_r, o_cluster_r};
  assign b_valid  = {o_io_b_valid, o_cluster_b_valid};
  assign b_ready  = {i_io_b_ready, i_cluster_b_ready};
  assign b        = {o_io_b, o_cluster_b};

  // ==========================================================================
  // Monitor state
  // ==========================================================================

  // Outstanding requests per port, channel and ID, oldest at the head
  request_t request_r[NUM_PORTS][2][NUM_IDS][TRACK_DEPTH];
  logic [SLOT_WIDTH-1:0] head_r[NUM_PORTS][2][NUM_IDS];
  logic [SLOT_WIDTH:0] count_r[NUM_PORTS][2][NUM_IDS];
  logic [2:0] r_beats_r[NUM_PORTS];
  logic [NUM_PORTS-1:0] r_burst_r;
  group_t r_group_r[NUM_PORTS];

  // Responses awaiting their acknowledge, per cluster and channel
  ack_t ack_r[NUM_CLUSTERS][2][ACK_DEPTH];
  logic [ACK_SLOT_WIDTH-1:0] ack_head_r[NUM_CLUSTERS][2];
  logic [ACK_SLOT_WIDTH:0] ack_count_r[NUM_CLUSTERS][2];
  logic [NUM_LINES-1:0] ack_pending_r[NUM_CLUSTERS];

  // Snoops in flight, per cluster: awaiting CR, then awaiting CD
  snoop_t cr_queue_r[NUM_CLUSTERS][SNOOP_DEPTH];
  logic [SNOOP_WIDTH-1:0] cr_head_r[NUM_CLUSTERS];
  logic [SNOOP_WIDTH:0] cr_count_r[NUM_CLUSTERS];
  logic [SNOOP_WIDTH:0] cd_count_r[NUM_CLUSTERS];
  logic [SNOOP_WIDTH:0] awaiting_cr_r[NUM_CLUSTERS][NUM_LINES];
  sal_snoop_op_e snoop_op_r[NUM_CLUSTERS][NUM_LINES];

  // Memory accesses in flight, by port and AXI ID
  logic read_busy_r[2][MEM_READ_IDS];
  logic write_busy_r[2][MEM_WRITE_IDS];
  line_ref_t write_line_r[2][MEM_WRITE_IDS];

  // Cluster copies
  shadow_e shadow_r[NUM_CLUSTERS][NUM_LINES];
  logic [NUM_CLUSTERS-1:0] disabled_r;

  // Line and tracker counts for the cover points
  logic [LINE_COUNT_W-1:0] requests_r[NUM_LINES];
  logic [LINE_COUNT_W-1:0] no_snoop_r[NUM_LINES];
  logic [LINE_COUNT_W-1:0] invalidating_r[NUM_LINES];
  logic [NUM_LINES-1:0] victim_seen_r;
  logic [HELD_WIDTH-1:0] held_normal_r;
  logic [NUM_LINES-1:0] writeback_behind_r[NUM_CLUSTERS];
  logic [NUM_LINES-1:0] writeback_full_r[NUM_CLUSTERS];
  logic [NUM_LINES-1:0] writeback_victim_r[NUM_CLUSTERS];

  stamp_t now_r;
  stamp_t quiet_r;

  // ==========================================================================
  // Watched lines
  // ==========================================================================

  logic [NUM_LINES-1:0][LINE_ADDR_WIDTH-1:0] watch_line;
  logic [NUM_LINES-1:0] watch_valid;

  if (LEARN_LINES) begin : g_learn
    // A line is watched from its first request after reset, when every cache
    // is empty, and keeps its slot until the next reset. Lines that find the
    // table full are never watched, so no line is watched with a gap.
    logic [NUM_LINES-1:0][LINE_ADDR_WIDTH-1:0] learned_line_r;
    logic [NUM_LINES-1:0]                      learned_valid_r;

    always_comb begin
      watch_line  = learned_line_r;
      watch_valid = learned_valid_r;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int ch = 0; ch < 2; ch++) begin
          logic                         handshake;
          logic   [LINE_ADDR_WIDTH-1:0] line;
          logic                         known;
          logic                         free;
          index_t                       slot;

          handshake = ch == READ ? ar_valid[p] && ar_ready[p] && !is_mbd_op(ar[p].opcode) :
              aw_valid[p] && aw_ready[p] && !is_mbd_op(aw[p].opcode);
          line      = ch == READ ? ar[p].addr[ADDR_WIDTH-1:LINE_OFFSET_WIDTH] :
                                   aw[p].addr[ADDR_WIDTH-1:LINE_OFFSET_WIDTH];
          known = 1'b0;
          free = 1'b0;
          slot = '0;
          for (int k = NUM_LINES - 1; k >= 0; k--) begin
            if (watch_valid[k] && watch_line[k] == line) known = 1'b1;
            if (!watch_valid[k]) begin
              free = 1'b1;
              slot = index_t'(k);
            end
          end
          if (handshake && !known && free) begin
            watch_valid[slot] = 1'b1;
            watch_line[slot]  = line;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        learned_valid_r <= '0;
        learned_line_r  <= '0;
      end else begin
        learned_valid_r <= watch_valid;
        learned_line_r  <= watch_line;
      end
    end
  end else begin : g_fixed
    assign watch_line  = WATCH_LINES;
    assign watch_valid = '1;
  end

  // ==========================================================================
  // First VALID of each address request
  // ==========================================================================

  // Every bound runs from the first cycle in which VALID is driven, so a
  // request that waits for READY carries the stamp of that cycle
  logic   [NUM_PORTS-1:0] ar_waiting_r;
  logic   [NUM_PORTS-1:0] aw_waiting_r;
  stamp_t                 ar_first_r    [NUM_PORTS];
  stamp_t                 aw_first_r    [NUM_PORTS];

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!i_rst_n) begin
        ar_waiting_r[p] <= 1'b0;
        aw_waiting_r[p] <= 1'b0;
        ar_first_r[p]   <= '0;
        aw_first_r[p]   <= '0;
      end else begin
        ar_waiting_r[p] <= ar_valid[p] && !ar_ready[p];
        aw_waiting_r[p] <= aw_valid[p] && !aw_ready[p];
        if (ar_valid[p] && !ar_ready[p] && !ar_waiting_r[p]) ar_first_r[p] <= now_r;
        if (aw_valid[p] && !aw_ready[p] && !aw_waiting_r[p]) aw_first_r[p] <= now_r;
      end
    end
  end

  // ==========================================================================
  // Requester port events
  // ==========================================================================

  logic [NUM_PORTS-1:0] ar_handshake;
  logic [NUM_PORTS-1:0] aw_handshake;
  logic [NUM_PORTS-1:0] r_handshake;
  logic [NUM_PORTS-1:0] r_done;
  logic [NUM_PORTS-1:0] b_handshake;
  group_t ar_group[NUM_PORTS];
  group_t aw_group[NUM_PORTS];
  group_t r_group[NUM_PORTS];
  group_t b_group[NUM_PORTS];
  request_t ar_record[NUM_PORTS];
  request_t aw_record[NUM_PORTS];
  request_t r_head[NUM_PORTS];
  request_t b_head[NUM_PORTS];
  logic [NUM_PORTS-1:0] r_known;
  logic [NUM_PORTS-1:0] b_known;
  logic [NUM_PORTS-1:0] ar_room;
  logic [NUM_PORTS-1:0] aw_room;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      ar_handshake[p] = ar_valid[p] && ar_ready[p];
      aw_handshake[p] = aw_valid[p] && aw_ready[p];
      r_handshake[p] = r_valid[p] && r_ready[p];
      r_done[p] = r_handshake[p] && r[p].last;
      b_handshake[p] = b_valid[p] && b_ready[p];
      ar_group[p] = ar[p].id[ID_BITS-1:0];
      aw_group[p] = aw[p].id[ID_BITS-1:0];
      r_group[p] = r[p].id[ID_BITS-1:0];
      b_group[p] = b[p].id[ID_BITS-1:0];

      ar_record[p].where =
          lookup(ar[p].addr[ADDR_WIDTH-1:LINE_OFFSET_WIDTH], watch_line, watch_valid);
      ar_record[p].where.watched = ar_record[p].where.watched && !is_mbd_op(ar[p].opcode);
      ar_record[p].opcode = ar[p].opcode;
      ar_record[p].beats = expected_beats(ar[p].opcode, ar[p].len);
      ar_record[p].stamp = ar_waiting_r[p] ? ar_first_r[p] : now_r;
      aw_record[p].where =
          lookup(aw[p].addr[ADDR_WIDTH-1:LINE_OFFSET_WIDTH], watch_line, watch_valid);
      aw_record[p].where.watched = aw_record[p].where.watched && !is_mbd_op(aw[p].opcode);
      aw_record[p].opcode = aw[p].opcode;
      aw_record[p].beats = 3'd1;
      aw_record[p].stamp = aw_waiting_r[p] ? aw_first_r[p] : now_r;

      r_known[p] = count_r[p][READ][r_group[p]] != '0;
      b_known[p] = count_r[p][WRITE][b_group[p]] != '0;
      r_head[p] = request_r[p][READ][r_group[p]][head_r[p][READ][r_group[p]]];
      b_head[p] = request_r[p][WRITE][b_group[p]][head_r[p][WRITE][b_group[p]]];
      ar_room[p] = count_r[p][READ][ar_group[p]] < (SLOT_WIDTH + 1)'(TRACK_DEPTH);
      aw_room[p] = count_r[p][WRITE][aw_group[p]] < (SLOT_WIDTH + 1)'(TRACK_DEPTH);
    end
  end

  // ==========================================================================
  // Snoop and acknowledge events
  // ==========================================================================

  logic   [NUM_CLUSTERS-1:0] ac_handshake;
  logic   [NUM_CLUSTERS-1:0] cr_handshake;
  logic   [NUM_CLUSTERS-1:0] cd_done;
  snoop_t                    ac_record    [NUM_CLUSTERS];
  snoop_t                    cr_snoop     [NUM_CLUSTERS];
  logic   [NUM_CLUSTERS-1:0] cr_known;
  logic   [NUM_CLUSTERS-1:0] cd_known;
  logic   [NUM_CLUSTERS-1:0] victim_snoop;
  ack_t                      rack_entry   [NUM_CLUSTERS];
  ack_t                      wack_entry   [NUM_CLUSTERS];
  logic   [NUM_CLUSTERS-1:0] rack_known;
  logic   [NUM_CLUSTERS-1:0] wack_known;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      ac_handshake[c] = o_cluster_ac_valid[c] && i_cluster_ac_ready[c];
      cr_handshake[c] = i_cluster_cr_valid[c] && o_cluster_cr_ready[c];
      cd_done[c] = i_cluster_cd_valid[c] && o_cluster_cd_ready[c] && i_cluster_cd[c].last;
      ac_record[c].line_snoop = o_cluster_ac[c].snoop inside {[SNP_READ_ONCE : SNP_MAKE_INVALID]};
      ac_record[c].where =
          lookup(o_cluster_ac[c].addr[ADDR_WIDTH-1:LINE_OFFSET_WIDTH], watch_line, watch_valid);
      ac_record[c].where.watched = ac_record[c].where.watched && ac_record[c].line_snoop;
      ac_record[c].snoop = o_cluster_ac[c].snoop;
      cr_snoop[c] = cr_queue_r[c][cr_head_r[c]];
      cr_known[c] = cr_count_r[c] != '0;
      cd_known[c] = cd_count_r[c] != '0;
      victim_snoop[c]         = ac_handshake[c] && ac_record[c].where.watched &&
                                o_cluster_ac[c].snoop == SNP_CLEAN_INVALID &&
                                invalidating_r[ac_record[c].where.line] == '0;
      rack_entry[c] = ack_r[c][READ][ack_head_r[c][READ]];
      wack_entry[c] = ack_r[c][WRITE][ack_head_r[c][WRITE]];
      rack_known[c] = ack_count_r[c][READ] != '0;
      wack_known[c] = ack_count_r[c][WRITE] != '0;
    end
  end

  // ==========================================================================
  // Memory port events
  // ==========================================================================

  logic      [          1:0] mem_ar_handshake;
  logic      [          1:0] mem_r_handshake;
  logic      [          1:0] mem_r_done;
  logic      [          1:0] mem_aw_handshake;
  logic      [          1:0] mem_b_handshake;
  line_ref_t                 mem_ar_line       [2];
  line_ref_t                 mem_aw_line       [2];
  logic      [NUM_LINES-1:0] line_writing;
  logic      [NUM_LINES-1:0] line_snooped;
  logic      [NUM_LINES-1:0] line_awaiting_ack;

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      mem_ar_handshake[m] = o_mem_ar_valid[m] && i_mem_ar_ready[m];
      mem_r_handshake[m] = i_mem_r_valid[m] && o_mem_r_ready[m];
      mem_r_done[m] = mem_r_handshake[m] && i_mem_r[m].last;
      mem_aw_handshake[m] = o_mem_aw_valid[m] && i_mem_aw_ready[m];
      mem_b_handshake[m] = i_mem_b_valid[m] && o_mem_b_ready[m];
      mem_ar_line[m] =
          lookup(o_mem_ar[m].addr[ADDR_WIDTH-1:LINE_OFFSET_WIDTH], watch_line, watch_valid);
      mem_aw_line[m] =
          lookup(o_mem_aw[m].addr[ADDR_WIDTH-1:LINE_OFFSET_WIDTH], watch_line, watch_valid);
    end

    line_writing      = '0;
    line_snooped      = '0;
    line_awaiting_ack = '0;
    for (int m = 0; m < 2; m++) begin
      for (int i = 0; i < MEM_WRITE_IDS; i++) begin
        if (write_busy_r[m][i] && write_line_r[m][i].watched)
          line_writing[write_line_r[m][i].line] = 1'b1;
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      line_awaiting_ack = line_awaiting_ack | ack_pending_r[c];
      for (int k = 0; k < NUM_LINES; k++) begin
        if (awaiting_cr_r[c][k] != '0) line_snooped[k] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Request and response tracking
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int ch = 0; ch < 2; ch++) begin
          for (int g = 0; g < NUM_IDS; g++) begin
            head_r[p][ch][g]  <= '0;
            count_r[p][ch][g] <= '0;
          end
        end
        r_beats_r[p] <= '0;
        r_group_r[p] <= '0;
      end
      r_burst_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        // Read channel
        if (r_handshake[p]) begin
          r_burst_r[p] <= !r[p].last;
          r_group_r[p] <= r_group[p];
          r_beats_r[p] <= r[p].last ? 3'd0 : r_beats_r[p] + 3'd1;
        end
        if (r_done[p] && r_known[p]) begin
          head_r[p][READ][r_group[p]] <= head_r[p][READ][r_group[p]] + 1'b1;
        end
        if (ar_handshake[p] && ar_room[p]) begin
          request_r[p][READ][ar_group[p]][head_r[p][READ][ar_group[p]] +
                                          SLOT_WIDTH'(count_r[p][READ][ar_group[p]])] <= ar_record[p];
        end
        for (int g = 0; g < NUM_IDS; g++) begin
          count_r[p][READ][g] <= count_r[p][READ][g] +
              (SLOT_WIDTH + 1)'(ar_handshake[p] && ar_room[p] && ar_group[p] == group_t'(g)) -
              (SLOT_WIDTH + 1)'(r_done[p] && r_known[p] && r_group[p] == group_t'(g));
        end

        // Write channel
        if (b_handshake[p] && b_known[p]) begin
          head_r[p][WRITE][b_group[p]] <= head_r[p][WRITE][b_group[p]] + 1'b1;
        end
        if (aw_handshake[p] && aw_room[p]) begin
          request_r[p][WRITE][aw_group[p]][head_r[p][WRITE][aw_group[p]] +
                                           SLOT_WIDTH'(count_r[p][WRITE][aw_group[p]])] <= aw_record[p];
        end
        for (int g = 0; g < NUM_IDS; g++) begin
          count_r[p][WRITE][g] <= count_r[p][WRITE][g] +
              (SLOT_WIDTH + 1)'(aw_handshake[p] && aw_room[p] && aw_group[p] == group_t'(g)) -
              (SLOT_WIDTH + 1)'(b_handshake[p] && b_known[p] && b_group[p] == group_t'(g));
        end
      end
    end
  end

  // ==========================================================================
  // Acknowledge tracking
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int ch = 0; ch < 2; ch++) begin
          ack_head_r[c][ch]  <= '0;
          ack_count_r[c][ch] <= '0;
        end
        ack_pending_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        logic [NUM_LINES-1:0] pending;
        pending = ack_pending_r[c];

        if (i_cluster_rack[c] && rack_known[c]) begin
          ack_head_r[c][READ] <= ack_head_r[c][READ] + 1'b1;
          if (rack_entry[c].where.watched) pending[rack_entry[c].where.line] = 1'b0;
        end
        if (i_cluster_wack[c] && wack_known[c]) begin
          ack_head_r[c][WRITE] <= ack_head_r[c][WRITE] + 1'b1;
          if (wack_entry[c].where.watched) pending[wack_entry[c].where.line] = 1'b0;
        end
        if (r_done[c] && r_known[c]) begin
          ack_r[c][READ][ack_head_r[c][READ]+ACK_SLOT_WIDTH'(ack_count_r[c][READ])] <= '{
              where: r_head[c].where,
              normal: is_normal_op(r_head[c].opcode)
          };
          if (r_head[c].where.watched) pending[r_head[c].where.line] = 1'b1;
        end
        if (b_handshake[c] && b_known[c]) begin
          ack_r[c][WRITE][ack_head_r[c][WRITE]+ACK_SLOT_WIDTH'(ack_count_r[c][WRITE])] <= '{
              where: b_head[c].where,
              normal: is_normal_op(b_head[c].opcode)
          };
          if (b_head[c].where.watched) pending[b_head[c].where.line] = 1'b1;
        end
        ack_count_r[c][READ] <= ack_count_r[c][READ] +
                                (ACK_SLOT_WIDTH + 1)'(r_done[c] && r_known[c]) -
                                (ACK_SLOT_WIDTH + 1)'(i_cluster_rack[c] && rack_known[c]);
        ack_count_r[c][WRITE] <= ack_count_r[c][WRITE] +
                                 (ACK_SLOT_WIDTH + 1)'(b_handshake[c] && b_known[c]) -
                                 (ACK_SLOT_WIDTH + 1)'(i_cluster_wack[c] && wack_known[c]);
        ack_pending_r[c] <= pending;
      end
    end
  end

  // ==========================================================================
  // Snoop tracking
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        cr_head_r[c]  <= '0;
        cr_count_r[c] <= '0;
        cd_count_r[c] <= '0;
        for (int k = 0; k < NUM_LINES; k++) begin
          awaiting_cr_r[c][k] <= '0;
          snoop_op_r[c][k] <= SNP_READ_ONCE;
        end
      end
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        logic cr_to_cd;
        logic cd_ends;
        cr_to_cd = cr_handshake[c] && cr_known[c] && i_cluster_cr[c].resp.data_transfer;
        cd_ends  = cd_done[c] && cd_known[c];

        if (ac_handshake[c]) begin
          cr_queue_r[c][cr_head_r[c]+SNOOP_WIDTH'(cr_count_r[c])] <= ac_record[c];
          if (ac_record[c].where.watched)
            snoop_op_r[c][ac_record[c].where.line] <= ac_record[c].snoop;
        end
        if (cr_handshake[c] && cr_known[c]) cr_head_r[c] <= cr_head_r[c] + 1'b1;
        cr_count_r[c] <= cr_count_r[c] + (SNOOP_WIDTH + 1)'(ac_handshake[c]) -
                         (SNOOP_WIDTH + 1)'(cr_handshake[c] && cr_known[c]);

        cd_count_r[c] <= cd_count_r[c] + (SNOOP_WIDTH + 1)'(cr_to_cd) - (SNOOP_WIDTH + 1)'(cd_ends);

        for (int k = 0; k < NUM_LINES; k++) begin
          awaiting_cr_r[c][k] <= awaiting_cr_r[c][k] +
              (SNOOP_WIDTH + 1)'(ac_handshake[c] && ac_record[c].where.watched &&
                                 ac_record[c].where.line == index_t'(k)) -
              (SNOOP_WIDTH + 1)'(cr_handshake[c] && cr_known[c] && cr_snoop[c].where.watched &&
                                 cr_snoop[c].where.line == index_t'(k));
        end
      end
    end
  end

  // ==========================================================================
  // Memory tracking
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < 2; m++) begin
        for (int i = 0; i < MEM_READ_IDS; i++) read_busy_r[m][i] <= 1'b0;
        for (int i = 0; i < MEM_WRITE_IDS; i++) write_busy_r[m][i] <= 1'b0;
      end
    end else begin
      for (int m = 0; m < 2; m++) begin
        if (mem_r_done[m] && 32'(i_mem_r[m].id) < MEM_READ_IDS)
          read_busy_r[m][READ_ID_WIDTH'(i_mem_r[m].id)] <= 1'b0;
        if (mem_ar_handshake[m] && 32'(o_mem_ar[m].id) < MEM_READ_IDS) begin
          read_busy_r[m][READ_ID_WIDTH'(o_mem_ar[m].id)] <= 1'b1;
        end
        if (mem_b_handshake[m] && 32'(i_mem_b[m].id) < MEM_WRITE_IDS)
          write_busy_r[m][WRITE_ID_WIDTH'(i_mem_b[m].id)] <= 1'b0;
        if (mem_aw_handshake[m] && 32'(o_mem_aw[m].id) < MEM_WRITE_IDS) begin
          write_busy_r[m][WRITE_ID_WIDTH'(o_mem_aw[m].id)] <= 1'b1;
          write_line_r[m][WRITE_ID_WIDTH'(o_mem_aw[m].id)] <= mem_aw_line[m];
        end
      end
    end
  end

  // ==========================================================================
  // Cluster copies
  // ==========================================================================

  logic apb_enable_write;

  assign apb_enable_write = i_apb_psel && i_apb_penable && i_apb_pwrite && o_apb_pready &&
                            !o_apb_pslverr && i_apb_paddr == REG_CLUSTER_EN;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int k = 0; k < NUM_LINES; k++) shadow_r[c][k] <= SH_I;
      end
      disabled_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (cr_handshake[c] && cr_known[c] && cr_snoop[c].where.watched) begin
          shadow_r[c][cr_snoop[c].where.line] <= snoop_update(
              shadow_r[c][cr_snoop[c].where.line],
              cr_snoop[c].snoop,
              i_cluster_cr[c].resp.is_shared,
              i_cluster_cr[c].resp.pass_dirty,
              i_cluster_cr[c].resp.was_unique
          );
        end
        if (r_done[c] && r_known[c] && r_head[c].where.watched) begin
          shadow_r[c][r_head[c].where.line] <=
              read_update(shadow_r[c][r_head[c].where.line], r_head[c].opcode, r[c].resp);
        end
        if (b_handshake[c] && b_known[c] && b_head[c].where.watched) begin
          shadow_r[c][b_head[c].where.line] <=
              write_update(shadow_r[c][b_head[c].where.line], b_head[c].opcode);
        end
        if (apb_enable_write && !i_apb_pwdata[c]) disabled_r[c] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Line counts for the cover points
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_LINES; k++) begin
        requests_r[k]     <= '0;
        no_snoop_r[k]     <= '0;
        invalidating_r[k] <= '0;
      end
      victim_seen_r <= '0;
      held_normal_r <= '0;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        writeback_behind_r[c] <= '0;
        writeback_full_r[c]   <= '0;
        writeback_victim_r[c] <= '0;
      end
    end else begin
      logic [HELD_WIDTH-1:0] held;
      logic [ NUM_LINES-1:0] victim_lines;

      victim_lines = '0;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (victim_snoop[c]) victim_lines[ac_record[c].where.line] = 1'b1;
      end

      for (int k = 0; k < NUM_LINES; k++) begin
        logic [LINE_COUNT_W-1:0] requests;
        logic [LINE_COUNT_W-1:0] no_snoop;
        logic [LINE_COUNT_W-1:0] invalidating;
        requests     = requests_r[k];
        no_snoop     = no_snoop_r[k];
        invalidating = invalidating_r[k];
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (ar_handshake[p] && ar_record[p].where.watched && ar_record[p].where.line == index_t'(k)) begin
            requests     = requests + 1'b1;
            no_snoop     = no_snoop + LINE_COUNT_W'(ar[p].opcode == OP_READ_NO_SNOOP);
            invalidating = invalidating + LINE_COUNT_W'(sends_clean_invalid(ar[p].opcode));
          end
          if (aw_handshake[p] && aw_record[p].where.watched && aw_record[p].where.line == index_t'(k)) begin
            requests     = requests + 1'b1;
            invalidating = invalidating + LINE_COUNT_W'(sends_clean_invalid(aw[p].opcode));
          end
          if (r_done[p] && r_known[p] && r_head[p].where.watched && r_head[p].where.line == index_t'(k)) begin
            requests     = requests - 1'b1;
            no_snoop     = no_snoop - LINE_COUNT_W'(r_head[p].opcode == OP_READ_NO_SNOOP);
            invalidating = invalidating - LINE_COUNT_W'(sends_clean_invalid(r_head[p].opcode));
          end
          if (b_handshake[p] && b_known[p] && b_head[p].where.watched && b_head[p].where.line == index_t'(k)) begin
            requests     = requests - 1'b1;
            invalidating = invalidating - LINE_COUNT_W'(sends_clean_invalid(b_head[p].opcode));
          end
        end
        requests_r[k]     <= requests;
        no_snoop_r[k]     <= no_snoop;
        invalidating_r[k] <= invalidating;
        if (no_snoop == '0) victim_seen_r[k] <= 1'b0;
        else if (victim_lines[k]) victim_seen_r[k] <= 1'b1;
      end

      // A cluster request holds its tracker until the acknowledge, an I/O
      // request until its response
      held = held_normal_r;
      for (int p = 0; p < NUM_PORTS; p++) begin
        held = held + HELD_WIDTH'(ar_handshake[p] && is_normal_op(ar[p].opcode));
        held = held + HELD_WIDTH'(aw_handshake[p] && is_normal_op(aw[p].opcode));
        if (p >= NUM_CLUSTERS) begin
          held = held - HELD_WIDTH'(r_done[p] && r_known[p] && is_normal_op(r_head[p].opcode));
          held = held - HELD_WIDTH'(b_handshake[p] && b_known[p] && is_normal_op(b_head[p].opcode));
        end
      end
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        held = held - HELD_WIDTH'(i_cluster_rack[c] && rack_known[c] && rack_entry[c].normal);
        held = held - HELD_WIDTH'(i_cluster_wack[c] && wack_known[c] && wack_entry[c].normal);
      end
      held_normal_r <= held;

      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int k = 0; k < NUM_LINES; k++) begin
          if (aw_handshake[c] && is_writeback_op(
                  aw[c].opcode
              ) && aw_record[c].where.watched && aw_record[c].where.line == index_t'(k)) begin
            writeback_behind_r[c][k] <= requests_r[k] != '0;
            writeback_full_r[c][k]   <= held_normal_r >= HELD_WIDTH'(NORMAL_TRACKERS);
            writeback_victim_r[c][k] <= 1'b0;
          end else if (victim_lines != '0) begin
            writeback_victim_r[c][k] <= 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Time and progress
  // ==========================================================================

  logic any_outstanding;
  logic any_event;

  always_comb begin
    any_outstanding = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int ch = 0; ch < 2; ch++) begin
        for (int g = 0; g < NUM_IDS; g++) begin
          if (count_r[p][ch][g] != '0) any_outstanding = 1'b1;
        end
      end
    end
    any_event = (|ar_handshake) || (|aw_handshake) || (|r_handshake) || (|b_handshake) ||
                (|(i_cluster_w_valid & o_cluster_w_ready)) || (|(i_io_w_valid & o_io_w_ready)) ||
                (|ac_handshake) || (|(i_cluster_cr_valid & o_cluster_cr_ready)) ||
                (|(i_cluster_cd_valid & o_cluster_cd_ready)) || (|i_cluster_rack) ||
                (|i_cluster_wack) || (|mem_ar_handshake) || (|mem_r_handshake) ||
                (|mem_aw_handshake) || (|(o_mem_w_valid & i_mem_w_ready)) || (|mem_b_handshake);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r   <= '0;
      quiet_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
      if (any_event || !any_outstanding) quiet_r <= '0;
      else if (quiet_r != '1) quiet_r <= quiet_r + 1'b1;
    end
  end

  // ==========================================================================
  // Property terms
  // ==========================================================================

  // Each check is a trigger and a condition that must hold when it fires

  // P1, one active request per line
  logic [NUM_CLUSTERS-1:0] snoop_issue;
  logic [NUM_CLUSTERS-1:0] snoop_alone;
  logic [NUM_CLUSTERS-1:0] snoop_after_ack;
  logic [NUM_CLUSTERS-1:0] snoop_same_op;
  logic [             1:0] read_issue;
  logic [             1:0] read_after_snoops;
  logic [             1:0] read_after_ack;
  logic [             1:0] read_after_write;
  logic [             1:0] write_issue;
  logic [             1:0] write_alone;
  logic [   NUM_PORTS-1:0] response_done;
  logic [   NUM_PORTS-1:0] response_after_snoops;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      index_t k;
      k                  = ac_record[c].where.line;
      snoop_issue[c]     = ac_handshake[c] && ac_record[c].where.watched;
      snoop_alone[c]     = awaiting_cr_r[c][k] == '0;
      snoop_after_ack[c] = !line_awaiting_ack[k];
      snoop_same_op[c]   = 1'b1;
      for (int other = 0; other < NUM_CLUSTERS; other++) begin
        if (awaiting_cr_r[other][k] != '0 && snoop_op_r[other][k] != ac_record[c].snoop)
          snoop_same_op[c] = 1'b0;
      end
    end
    for (int m = 0; m < 2; m++) begin
      read_issue[m]        = mem_ar_handshake[m] && mem_ar_line[m].watched;
      read_after_snoops[m] = !line_snooped[mem_ar_line[m].line];
      read_after_ack[m]    = !line_awaiting_ack[mem_ar_line[m].line];
      read_after_write[m]  = !line_writing[mem_ar_line[m].line];
      write_issue[m]       = mem_aw_handshake[m] && mem_aw_line[m].watched;
      write_alone[m]       = !line_writing[mem_aw_line[m].line];
    end

    // An I/O write may release its line before its B, and a refused request
    // never takes its line, so neither is checked
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic read_final;
      logic write_final;
      read_final  = r_done[p] && r_known[p] && r_head[p].where.watched &&
                    r[p].resp.resp == RESP_OKAY;
      write_final = p < NUM_CLUSTERS && b_handshake[p] && b_known[p] &&
                    b_head[p].where.watched && b[p].resp == RESP_OKAY;
      response_done[p] = read_final || write_final;
      response_after_snoops[p] = (!read_final || !line_snooped[r_head[p].where.line]) &&
                                 (!write_final || !line_snooped[b_head[p].where.line]);
    end
  end

  // P2, one response per request and one acknowledge per response
  logic [NUM_PORTS-1:0] r_continues;
  logic [NUM_PORTS-1:0] r_same_burst;
  logic [NUM_PORTS-1:0] r_checked;
  logic [NUM_PORTS-1:0] r_beats_ok;
  logic [NUM_PORTS-1:0] request_seen;
  logic [NUM_PORTS-1:0] request_tracked;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [2:0] beats;
      beats           = r_beats_r[p] + 3'd1;
      r_continues[p]  = r_valid[p] && r_burst_r[p];
      r_same_burst[p] = r_group[p] == r_group_r[p];
      r_checked[p]    = r_handshake[p] && r_known[p];
      // A refused read returns ARLEN + 1 error beats, up to 256, which the
      // testbench's reference model counts, so an error beat ends no check here
      if (r[p].resp.resp == RESP_SLVERR) begin
        r_beats_ok[p] = 1'b1;
      end else if (r[p].last) begin
        r_beats_ok[p] = beats == r_head[p].beats ||
                        (r_head[p].opcode == OP_CLEAN_UNIQUE && beats == 3'd4);
      end else begin
        r_beats_ok[p] = beats < r_head[p].beats ||
                        (r_head[p].opcode == OP_CLEAN_UNIQUE && beats < 3'd4);
      end
      request_seen[p]    = ar_handshake[p] || aw_handshake[p];
      request_tracked[p] = (!ar_handshake[p] || ar_room[p]) && (!aw_handshake[p] || aw_room[p]);
    end
  end

  // P3, every copy is snooped before another cluster is granted the line
  logic [NUM_PORTS-1:0]    grant_unique;
  logic [NUM_PORTS-1:0]    grant_alone;
  logic [NUM_PORTS-1:0]    invalidate_read;
  logic [NUM_PORTS-1:0]    invalidate_write;
  logic [NUM_PORTS-1:0]    invalidate_done;
  logic [NUM_PORTS-1:0]    invalidate_alone;
  logic [NUM_CLUSTERS-1:0] clean_unique_dataless;
  logic [NUM_CLUSTERS-1:0] clean_unique_holds;
  logic [NUM_LINES-1:0]    unique_alone;

  // P4, one dirty owner
  logic [NUM_LINES-1:0]    one_owner;
  logic [NUM_PORTS-1:0]    r_state_legal;
  logic [NUM_PORTS-1:0]    b_state_legal;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic r_others_invalid;
      logic b_others_invalid;
      r_others_invalid = 1'b1;
      b_others_invalid = 1'b1;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (c != p && !disabled_r[c] && shadow_r[c][r_head[p].where.line] != SH_I)
          r_others_invalid = 1'b0;
        if (c != p && !disabled_r[c] && shadow_r[c][b_head[p].where.line] != SH_I)
          b_others_invalid = 1'b0;
      end

      grant_unique[p] = p < NUM_CLUSTERS && r_done[p] && r_known[p] &&
                        r_head[p].where.watched && r[p].resp.resp == RESP_OKAY &&
                        !r[p].resp.is_shared && is_caching_op(r_head[p].opcode);
      grant_alone[p] = r_others_invalid;

      // An I/O write releases its line before its B, so only the B of a
      // cluster is known to come before every later request on the line
      invalidate_read[p]  = r_done[p] && r_known[p] && r_head[p].where.watched &&
                            r[p].resp.resp == RESP_OKAY &&
                            r_head[p].opcode inside {OP_CLEAN_INVALID, OP_MAKE_INVALID};
      invalidate_write[p] = p < NUM_CLUSTERS && b_handshake[p] && b_known[p] &&
                            b_head[p].where.watched && b[p].resp == RESP_OKAY &&
                            b_head[p].opcode inside {OP_WRITE_UNIQUE, OP_WRITE_LINE_UNIQUE};
      invalidate_done[p] = invalidate_read[p] || invalidate_write[p];
      invalidate_alone[p] = (!invalidate_read[p] || r_others_invalid) &&
                            (!invalidate_write[p] || b_others_invalid);

      r_state_legal[p] = (!r[p].resp.is_shared ||
                          r_head[p].opcode inside {OP_READ_CLEAN, OP_READ_NOT_SHARED_DIRTY,
                                                   OP_READ_SHARED}) &&
                         (!r[p].resp.pass_dirty ||
                          (p < NUM_CLUSTERS &&
                           (r_head[p].opcode inside {OP_READ_SHARED, OP_READ_UNIQUE} ||
                            (r_head[p].opcode == OP_CLEAN_UNIQUE &&
                             (r_beats_r[p] != '0 || !r[p].last))))) &&
                         r[p].resp.resp inside {RESP_OKAY, RESP_SLVERR};
      b_state_legal[p] = b[p].resp inside {RESP_OKAY, RESP_SLVERR};
    end

    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      clean_unique_dataless[c] = r_done[c] && r_known[c] && r_head[c].where.watched &&
                                 r_head[c].opcode == OP_CLEAN_UNIQUE && r_beats_r[c] == '0 &&
                                 r[c].resp.resp == RESP_OKAY && !disabled_r[c];
      clean_unique_holds[c] = shadow_r[c][r_head[c].where.line] != SH_I;
    end

    for (int k = 0; k < NUM_LINES; k++) begin
      int owners;
      owners          = 0;
      unique_alone[k] = 1'b1;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (!disabled_r[c] && shadow_r[c][k] inside {SH_U, SH_SD}) owners++;
        for (int other = 0; other < NUM_CLUSTERS; other++) begin
          if (other != c && !disabled_r[c] && !disabled_r[other] && shadow_r[c][k] == SH_U &&
              shadow_r[other][k] != SH_I) begin
            unique_alone[k] = 1'b0;
          end
        end
      end
      one_owner[k] = owners <= 1;
    end
  end

  // P5, age of the oldest open request of each port, a request still
  // waiting for its handshake included
  stamp_t oldest[NUM_PORTS];

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      oldest[p] = '0;
      if (ar_waiting_r[p] && now_r - ar_first_r[p] > oldest[p]) oldest[p] = now_r - ar_first_r[p];
      if (aw_waiting_r[p] && now_r - aw_first_r[p] > oldest[p]) oldest[p] = now_r - aw_first_r[p];
      for (int ch = 0; ch < 2; ch++) begin
        for (int g = 0; g < NUM_IDS; g++) begin
          if (count_r[p][ch][g] != '0 &&
              now_r - request_r[p][ch][g][head_r[p][ch][g]].stamp > oldest[p]) begin
            oldest[p] = now_r - request_r[p][ch][g][head_r[p][ch][g]].stamp;
          end
        end
      end
    end
  end

  // Memory port rules
  logic [1:0] mem_read_ok;
  logic [1:0] mem_write_ok;
  logic [1:0] mem_r_expected;

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      mem_read_ok[m]    = o_mem_ar[m].addr[LINE_OFFSET_WIDTH] == m[0] &&
                          o_mem_ar[m].addr[LINE_OFFSET_WIDTH-1:0] == '0 &&
                          o_mem_ar[m].len == 8'd3 && o_mem_ar[m].size == SIZE_16B &&
                          o_mem_ar[m].burst == BURST_INCR && 32'(o_mem_ar[m].id) < MEM_READ_IDS &&
                          !read_busy_r[m][READ_ID_WIDTH'(o_mem_ar[m].id)];
      mem_write_ok[m]   = o_mem_aw[m].addr[LINE_OFFSET_WIDTH] == m[0] &&
                          o_mem_aw[m].size == SIZE_16B && o_mem_aw[m].burst == BURST_INCR &&
                          {6'b0, o_mem_aw[m].addr[5:4]} + o_mem_aw[m].len <= 8'd3 &&
                          32'(o_mem_aw[m].id) < MEM_WRITE_IDS &&
                          !write_busy_r[m][WRITE_ID_WIDTH'(o_mem_aw[m].id)];
      mem_r_expected[m] = 32'(i_mem_r[m].id) < MEM_READ_IDS &&
                          read_busy_r[m][READ_ID_WIDTH'(i_mem_r[m].id)];
    end
  end

  // Requester rules, checked on the traffic the monitor sees
  logic [NUM_CLUSTERS-1:0] cd_handshake;
  logic [NUM_CLUSTERS-1:0] snoop_limit;
  logic [NUM_CLUSTERS-1:0] ack_tracked;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cd_handshake[c] = i_cluster_cd_valid[c] && o_cluster_cd_ready[c];
      snoop_limit[c] = cr_count_r[c] + cd_count_r[c] <= (SNOOP_WIDTH + 1)'(SNOOPS_IN_FLIGHT);
      ack_tracked[c]  = ack_count_r[c][READ] < (ACK_SLOT_WIDTH + 1)'(ACK_DEPTH) &&
                        ack_count_r[c][WRITE] < (ACK_SLOT_WIDTH + 1)'(ACK_DEPTH);
    end
  end

  // ==========================================================================
  // Cover terms
  // ==========================================================================

  logic [NUM_CLUSTERS-1:0] cover_victim;
  logic [NUM_PORTS-1:0]    cover_dr7;
  logic [NUM_CLUSTERS-1:0] cover_dr3;
  logic [NUM_CLUSTERS-1:0] cover_dr3_full;
  logic [NUM_CLUSTERS-1:0] cover_writeback_stale;
  logic [NUM_CLUSTERS-1:0] cover_clean_unique_lost;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      index_t k;
      k = b_head[c].where.line;
      cover_victim[c] = victim_snoop[c];
      cover_dr3[c] = b_handshake[c] && b_known[c] && b_head[c].where.watched &&
          is_writeback_op(b_head[c].opcode) && writeback_behind_r[c][k] && writeback_victim_r[c][k];
      cover_dr3_full[c] = cover_dr3[c] && writeback_full_r[c][k];
      cover_writeback_stale[c]   = b_handshake[c] && b_known[c] && b_head[c].where.watched &&
                                   b_head[c].opcode == OP_WRITE_BACK && shadow_r[c][k] == SH_I;
      cover_clean_unique_lost[c] = r_done[c] && r_known[c] && r_head[c].opcode == OP_CLEAN_UNIQUE &&
                                   r_beats_r[c] == 3'd3;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      cover_dr7[p] = r_done[p] && r_known[p] && r_head[p].where.watched &&
                     r_head[p].opcode == OP_READ_NO_SNOOP && victim_seen_r[r_head[p].where.line];
    end
  end

`ifdef FORMAL

  // ==========================================================================
  // Properties for the model checker, one expression each
  // ==========================================================================

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster_formal
    p1_snoop_alone :
    assert property (@(posedge i_clk) !i_rst_n || !snoop_issue[c] || snoop_alone[c]);
    p1_snoop_after_ack :
    assert property (@(posedge i_clk) !i_rst_n || !snoop_issue[c] || snoop_after_ack[c]);
    p1_snoop_same_op :
    assert property (@(posedge i_clk) !i_rst_n || !snoop_issue[c] || snoop_same_op[c]);
    p3_clean_unique :
    assert property (@(posedge i_clk) !i_rst_n || !clean_unique_dataless[c] || clean_unique_holds[c]);
    rule_rack :
    assert property (@(posedge i_clk) !i_rst_n || !i_cluster_rack[c] || rack_known[c]);
    rule_wack :
    assert property (@(posedge i_clk) !i_rst_n || !i_cluster_wack[c] || wack_known[c]);
    rule_cr :
    assert property (@(posedge i_clk) !i_rst_n || !cr_handshake[c] || cr_known[c]);
    rule_cd :
    assert property (@(posedge i_clk) !i_rst_n || !cd_handshake[c] || cd_known[c]);
    rule_snoop_limit :
    assert property (@(posedge i_clk) !i_rst_n || snoop_limit[c]);
    monitor_ack_depth :
    assert property (@(posedge i_clk) !i_rst_n || ack_tracked[c]);
    cover_victim_snoop :
    cover property (@(posedge i_clk) i_rst_n && cover_victim[c]);
    cover_dr3_writeback :
    cover property (@(posedge i_clk) i_rst_n && cover_dr3[c]);
    cover_dr3_trackers :
    cover property (@(posedge i_clk) i_rst_n && cover_dr3_full[c]);
    cover_stale_writeback :
    cover property (@(posedge i_clk) i_rst_n && cover_writeback_stale[c]);
    cover_clean_unique_data :
    cover property (@(posedge i_clk) i_rst_n && cover_clean_unique_lost[c]);
  end

  for (genvar m = 0; m < 2; m++) begin : g_memory_formal
    p1_read_after_snoops :
    assert property (@(posedge i_clk) !i_rst_n || !read_issue[m] || read_after_snoops[m]);
    p1_read_after_ack :
    assert property (@(posedge i_clk) !i_rst_n || !read_issue[m] || read_after_ack[m]);
    p1_read_after_write :
    assert property (@(posedge i_clk) !i_rst_n || !read_issue[m] || read_after_write[m]);
    p1_write_alone :
    assert property (@(posedge i_clk) !i_rst_n || !write_issue[m] || write_alone[m]);
    mem_read_format :
    assert property (@(posedge i_clk) !i_rst_n || !mem_ar_handshake[m] || mem_read_ok[m]);
    mem_write_format :
    assert property (@(posedge i_clk) !i_rst_n || !mem_aw_handshake[m] || mem_write_ok[m]);
    mem_read_response :
    assert property (@(posedge i_clk) !i_rst_n || !mem_r_handshake[m] || mem_r_expected[m]);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_formal
    p1_response_after_snoops :
    assert property (@(posedge i_clk) !i_rst_n || !response_done[p] || response_after_snoops[p]);
    p2_r_expected :
    assert property (@(posedge i_clk) !i_rst_n || !r_valid[p] || r_known[p]);
    p2_b_expected :
    assert property (@(posedge i_clk) !i_rst_n || !b_valid[p] || b_known[p]);
    p2_r_whole :
    assert property (@(posedge i_clk) !i_rst_n || !r_continues[p] || r_same_burst[p]);
    p2_r_beats :
    assert property (@(posedge i_clk) !i_rst_n || !r_checked[p] || r_beats_ok[p]);
    p3_grant_alone :
    assert property (@(posedge i_clk) !i_rst_n || !grant_unique[p] || grant_alone[p]);
    p3_invalidate_alone :
    assert property (@(posedge i_clk) !i_rst_n || !invalidate_done[p] || invalidate_alone[p]);
    p4_r_state :
    assert property (@(posedge i_clk) !i_rst_n || !r_checked[p] || r_state_legal[p]);
    p4_b_state :
    assert property (@(posedge i_clk) !i_rst_n || !b_handshake[p] || b_state_legal[p]);
    monitor_track_depth :
    assert property (@(posedge i_clk) !i_rst_n || !request_seen[p] || request_tracked[p]);
    cover_dr7_no_snoop :
    cover property (@(posedge i_clk) i_rst_n && cover_dr7[p]);
  end

  for (genvar k = 0; k < NUM_LINES; k++) begin : g_line_formal
    p3_unique_alone :
    assert property (@(posedge i_clk) !i_rst_n || unique_alone[k]);
    p4_one_owner :
    assert property (@(posedge i_clk) !i_rst_n || one_owner[k]);
  end

  // The bounds hold only where every answer has a bounded latency, so a bound
  // of 0 leaves the check out
  if (COMPLETION_BOUND > 0) begin : g_completion_formal
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      p5_within_bound :
      assert property (@(posedge i_clk) !i_rst_n || oldest[p] < stamp_t'(COMPLETION_BOUND));
    end
  end

  if (PROGRESS_BOUND > 0) begin : g_progress_formal
    p5_progress :
    assert property (@(posedge i_clk) !i_rst_n || quiet_r < stamp_t'(PROGRESS_BOUND));
  end

`else

  // ==========================================================================
  // The same properties as concurrent SVA for simulation
  // ==========================================================================

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster_sva
    p1_snoop_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) snoop_issue[c] |-> snoop_alone[c]);
    p1_snoop_after_ack :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) snoop_issue[c] |-> snoop_after_ack[c]);
    p1_snoop_same_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) snoop_issue[c] |-> snoop_same_op[c]);
    p3_clean_unique :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) clean_unique_dataless[c] |-> clean_unique_holds[c]);
    if (CHECK_RULES) begin : g_rules
      rule_rack :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cluster_rack[c] |-> rack_known[c]);
      rule_wack :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cluster_wack[c] |-> wack_known[c]);
      rule_cr :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) cr_handshake[c] |-> cr_known[c]);
      rule_cd :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) cd_handshake[c] |-> cd_known[c]);
    end
    rule_snoop_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) snoop_limit[c]);
    monitor_ack_depth :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_tracked[c]);
    cover_victim_snoop :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_victim[c]);
    cover_dr3_writeback :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_dr3[c]);
    cover_dr3_trackers :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_dr3_full[c]);
    cover_stale_writeback :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_writeback_stale[c]);
    cover_clean_unique_data :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_clean_unique_lost[c]);
  end

  for (genvar m = 0; m < 2; m++) begin : g_memory_sva
    p1_read_after_snoops :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_issue[m] |-> read_after_snoops[m]);
    p1_read_after_ack :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_issue[m] |-> read_after_ack[m]);
    p1_read_after_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_issue[m] |-> read_after_write[m]);
    p1_write_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) write_issue[m] |-> write_alone[m]);
    mem_read_format :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) mem_ar_handshake[m] |-> mem_read_ok[m]);
    mem_write_format :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) mem_aw_handshake[m] |-> mem_write_ok[m]);
    mem_read_response :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) mem_r_handshake[m] |-> mem_r_expected[m]);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_sva
    p1_response_after_snoops :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) response_done[p] |-> response_after_snoops[p]);
    p2_r_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid[p] |-> r_known[p]);
    p2_b_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid[p] |-> b_known[p]);
    p2_r_whole :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) r_continues[p] |-> r_same_burst[p]);
    p2_r_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) r_checked[p] |-> r_beats_ok[p]);
    p3_grant_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_unique[p] |-> grant_alone[p]);
    p3_invalidate_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) invalidate_done[p] |-> invalidate_alone[p]);
    p4_r_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) r_checked[p] |-> r_state_legal[p]);
    p4_b_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) b_handshake[p] |-> b_state_legal[p]);
    monitor_track_depth :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) request_seen[p] |-> request_tracked[p]);
    cover_dr7_no_snoop :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_dr7[p]);
  end

  for (genvar k = 0; k < NUM_LINES; k++) begin : g_line_sva
    p3_unique_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) unique_alone[k]);
    p4_one_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) one_owner[k]);
  end

  // A test can set or change the bounds with +SAL_COMPLETION_BOUND=n and
  // +SAL_PROGRESS_BOUND=n, where 0 leaves the check out
  int unsigned completion_limit = COMPLETION_BOUND;
  int unsigned progress_limit = PROGRESS_BOUND;

  initial begin
    void'($value$plusargs("SAL_COMPLETION_BOUND=%d", completion_limit));
    void'($value$plusargs("SAL_PROGRESS_BOUND=%d", progress_limit));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_completion_sva
    p5_within_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || completion_limit == 0) oldest[p] < stamp_t'(completion_limit));
  end

  p5_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || progress_limit == 0) quiet_r < stamp_t'(progress_limit));

`endif

endmodule
