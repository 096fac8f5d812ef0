// ============================================================================
// sal_ingress.sv : requester buffers, request checks and admission
// ============================================================================

module sal_ingress
  import sal_pkg::*;
#(
    parameter int NUM_CLUSTERS        = 4,
    parameter int NUM_PORTS           = 7,
    parameter int NUM_TRACKERS        = 64,
    parameter int NUM_RESERVED        = 8,
    parameter int NUM_VICTIM_RESERVED = 2,
    parameter int WRITEBACK_LIMIT     = 6
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_enable,
    input logic [NUM_CLUSTERS-1:0] i_coherence_enable,
    input logic [NUM_CLUSTERS-1:0] i_in_domain,

    // Requester address and data channels
    input  logic    [NUM_PORTS-1:0] i_ar_valid,
    output logic    [NUM_PORTS-1:0] o_ar_ready,
    input  sal_ar_t [NUM_PORTS-1:0] i_ar,
    input  logic    [NUM_PORTS-1:0] i_aw_valid,
    output logic    [NUM_PORTS-1:0] o_aw_ready,
    input  sal_aw_t [NUM_PORTS-1:0] i_aw,
    input  logic    [NUM_PORTS-1:0] i_w_valid,
    output logic    [NUM_PORTS-1:0] o_w_ready,
    input  sal_w_t  [NUM_PORTS-1:0] i_w,

    // Admission into the tracker table
    output logic                             o_admit_valid,
    input  logic                             i_admit_ready,
    input  logic                             i_admit_line_full,
    output sal_request_t                     o_admit,
    input  logic         [TRACKER_WIDTH-1:0] i_admit_tracker,
    input  logic         [  TRACKER_WIDTH:0] i_free_count,
    input  logic         [  TRACKER_WIDTH:0] i_writeback_count,
    input  logic         [    NUM_PORTS-1:0] i_port_release,

    // Barrier and DVM requests
    output logic                             o_mbd_valid,
    input  logic                             i_mbd_ready,
    output sal_mbd_request_t                 o_mbd_request,
    input  logic             [NUM_PORTS-1:0] i_mbd_port_ready,

    // W beats into the line buffer
    output logic              [NUM_PORTS-1:0] o_w_write_valid,
    input  logic              [NUM_PORTS-1:0] i_w_write_ready,
    output sal_buffer_write_t [NUM_PORTS-1:0] o_w_write,

    output logic       [NUM_PORTS-1:0] o_port_idle,
    output logic                       o_error_valid,
    output sal_error_t                 o_error
);

  localparam int W_JOB_DEPTH = 4;
  localparam int JOB_COUNT_WIDTH = $clog2(W_JOB_DEPTH + 1);
  localparam int LEN_WIDTH = 8;

  typedef struct packed {
    logic [TRACKER_WIDTH-1:0] tracker;
    logic [BEAT_WIDTH-1:0]    first_beat;
    logic [LEN_WIDTH-1:0]     len;
    logic                     drain;
  } w_job_t;

  // ==========================================================================
  // Opcode classes and request checks
  // ==========================================================================

  function automatic logic is_cluster_only_op(sal_opcode_e opcode);
    return opcode inside {OP_READ_CLEAN, OP_READ_NOT_SHARED_DIRTY, OP_READ_SHARED,
                          OP_READ_UNIQUE, OP_CLEAN_UNIQUE, OP_MAKE_UNIQUE, OP_WRITE_BACK,
                          OP_WRITE_CLEAN, OP_WRITE_EVICT, OP_EVICT, OP_DVM_MESSAGE, OP_DVM_SYNC,
                          OP_DVM_COMPLETE};
  endfunction

  function automatic logic is_maintenance_op(sal_opcode_e opcode);
    return opcode inside {OP_CLEAN_SHARED, OP_CLEAN_INVALID, OP_MAKE_INVALID};
  endfunction

  // Requests refused from a cluster whose coherence enable is clear
  function automatic logic needs_enable(sal_opcode_e opcode);
    return opcode inside {[OP_READ_ONCE : OP_MAKE_INVALID], OP_WRITE_UNIQUE,
                          OP_WRITE_LINE_UNIQUE, OP_DVM_MESSAGE, OP_DVM_SYNC};
  endfunction

  function automatic sal_error_kind_e check_request(
      input sal_opcode_e opcode, input sal_domain_e domain, input logic [BEAT_WIDTH-1:0] first_beat,
      input logic [LEN_WIDTH-1:0] len, input logic [2:0] size, input logic [1:0] burst,
      input logic is_write, input logic from_cluster, input logic cluster_enabled);
    sal_error_kind_e               kind;
    logic                          known;
    logic                          domain_ok;
    logic            [LEN_WIDTH:0] end_beat;

    known    = is_write ? is_write_channel_op(opcode) : is_read_channel_op(opcode);
    end_beat = (LEN_WIDTH + 1)'(first_beat) + (LEN_WIDTH + 1)'(len);

    if (is_non_snooping_op(opcode)) begin
      domain_ok = domain inside {DOMAIN_NON_SHAREABLE, DOMAIN_SYSTEM};
    end else if (is_maintenance_op(opcode)) begin
      domain_ok = domain != DOMAIN_NON_SHAREABLE;
    end else if (is_mbd_op(opcode)) begin
      domain_ok = 1'b1;
    end else begin
      domain_ok = domain inside {DOMAIN_INNER, DOMAIN_OUTER};
    end

    if (!known) begin
      kind = ERR_UNKNOWN_OPCODE;
    end else if (!from_cluster && is_cluster_only_op(opcode)) begin
      kind = ERR_OPCODE_PORT;
    end else if (!domain_ok) begin
      kind = ERR_DOMAIN;
    end else if (!is_mbd_op(opcode) && burst != BURST_INCR) begin
      kind = ERR_BURST;
    end else if (!is_mbd_op(opcode) && size != SIZE_16B) begin
      kind = ERR_SIZE;
    end else if (!is_mbd_op(opcode) && end_beat >= (LEN_WIDTH + 1)'(BEATS_PER_LINE)) begin
      kind = ERR_LINE_CROSS;
    end else if (from_cluster && !cluster_enabled && needs_enable(opcode)) begin
      kind = ERR_CLUSTER_DISABLED;
    end else begin
      kind = ERR_NONE;
    end
    return kind;
  endfunction

  // ==========================================================================
  // Per-port buffers
  // ==========================================================================

  // Rule R7 leaves a port one address request in its slot. An AR and an AW
  // taken in the same cycle put the AW in the hold register, which admission
  // sees only once it has moved into the slot.
  logic                                                active_r;
  logic           [NUM_PORTS-1:0]                      slot_valid_r;
  logic           [NUM_PORTS-1:0]                      slot_is_write_r;
  sal_addr_chan_t [NUM_PORTS-1:0]                      slot_r;
  logic           [NUM_PORTS-1:0]                      hold_valid_r;
  sal_addr_chan_t [NUM_PORTS-1:0]                      hold_r;
  logic           [NUM_PORTS-1:0]                      port_open;
  logic           [NUM_PORTS-1:0]                      ar_push;
  logic           [NUM_PORTS-1:0]                      aw_push;
  logic           [NUM_PORTS-1:0]                      both_push;
  logic           [NUM_PORTS-1:0]                      push;
  logic           [NUM_PORTS-1:0]                      pop;
  logic           [NUM_PORTS-1:0]                      hold_move;

  logic           [NUM_PORTS-1:0]                      w_head_valid;
  sal_w_t         [NUM_PORTS-1:0]                      w_head;
  logic           [NUM_PORTS-1:0]                      w_skid_ready;
  logic           [NUM_PORTS-1:0]                      w_pop;
  logic           [NUM_PORTS-1:0]                      w_job_push;
  logic           [NUM_PORTS-1:0]                      w_job_room;
  logic           [NUM_PORTS-1:0]                      w_job_valid;
  logic           [NUM_PORTS-1:0][JOB_COUNT_WIDTH-1:0] w_job_count;
  w_job_t         [NUM_PORTS-1:0]                      w_job;
  w_job_t                                              w_job_new;
  logic           [NUM_PORTS-1:0]                      port_empty;
  logic           [NUM_PORTS-1:0]                      draining;
  logic           [NUM_PORTS-1:0]                      quiet_r;

  // READY stays low through reset and rises on the first edge after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  assign o_ar_ready = port_open;
  assign o_aw_ready = port_open & w_job_room;
  assign ar_push    = i_ar_valid & o_ar_ready;
  assign aw_push    = i_aw_valid & o_aw_ready;
  assign both_push  = ar_push & aw_push;
  assign push       = ar_push | aw_push;
  assign hold_move  = pop & hold_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      hold_valid_r <= '0;
    end else begin
      slot_valid_r <= (slot_valid_r & ~pop) | push | hold_move;
      hold_valid_r <= (hold_valid_r & ~pop) | both_push;
    end
  end

  // Slot and hold registers
  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (hold_move[port]) begin
        slot_r[port]          <= hold_r[port];
        slot_is_write_r[port] <= 1'b1;
      end else if (push[port]) begin
        slot_r[port]          <= ar_push[port] ? i_ar[port] : i_aw[port];
        slot_is_write_r[port] <= !ar_push[port];
      end
      if (both_push[port]) begin
        hold_r[port] <= i_aw[port];
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign o_w_ready[port] = w_skid_ready[port] && i_enable && !quiet_r[port];

    sal_skid_buffer #(
        .T(sal_w_t)
    ) u_w_skid (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_w_valid[port] && i_enable && !quiet_r[port]),
        .o_ready(w_skid_ready[port]),
        .i_data (i_w[port]),
        .o_valid(w_head_valid[port]),
        .i_ready(w_pop[port]),
        .o_data (w_head[port])
    );

    // Accepted writes in AW order, waiting for their W beats
    sal_fifo #(
        .T    (w_job_t),
        .DEPTH(W_JOB_DEPTH)
    ) u_w_jobs (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(w_job_push[port]),
        .o_ready(w_job_room[port]),
        .i_data (w_job_new),
        .o_valid(w_job_valid[port]),
        .i_ready(w_pop[port] && o_w_write[port].last),
        .o_data (w_job[port]),
        .o_count(w_job_count[port])
    );
  end

  // ==========================================================================
  // One address request per port (rule R7)
  // ==========================================================================

  // A port takes a new AR or AW only once its slot and hold register are
  // both empty, and AW also needs room for its W job so that it never waits
  // for one later. READY comes from flops alone, because a slave READY may
  // not follow VALID of the other channel in the same cycle (AXI A3.1.1).
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_open[port] = active_r && i_enable && !slot_valid_r[port] && !hold_valid_r[port] &&
                        !quiet_r[port];
    end
  end

  // ==========================================================================
  // Decode and eligibility per port
  // ==========================================================================

  logic                             admit_valid_r;
  sal_request_t                     admit_r;
  logic                             admit_w_beats_r;
  logic                             mbd_valid_r;
  sal_mbd_request_t                 mbd_r;
  logic             [NUM_PORTS-1:0] line_full_mask_r;

  sal_request_t     [NUM_PORTS-1:0] decoded;
  logic             [NUM_PORTS-1:0] class_mbd;
  logic             [NUM_PORTS-1:0] class_writeback;
  logic             [NUM_PORTS-1:0] class_ordinary;
  logic             [NUM_PORTS-1:0] eligible;
  logic             [NUM_PORTS-1:0] waiting;
  logic             [NUM_PORTS-1:0] port_in_admit;
  logic             [NUM_PORTS-1:0] port_in_barrier;
  logic             [NUM_PORTS-1:0] writeback_blocked;

  logic                             presented_writeback;
  logic                             ordinary_fits;
  logic                             writeback_fits;
  logic                             writeback_limited;

  // Thresholds count the admission now on offer as already taken
  assign presented_writeback = admit_valid_r && admit_r.error == ERR_NONE && is_writeback_op(
      admit_r.opcode
  );
  assign ordinary_fits = int'(i_free_count) > NUM_RESERVED + int'(admit_valid_r);
  assign writeback_fits = int'(i_free_count) > NUM_VICTIM_RESERVED + int'(admit_valid_r);
  assign writeback_limited = int'(i_writeback_count) + int'(presented_writeback) >= WRITEBACK_LIMIT;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_in_admit[port] = admit_valid_r && admit_r.port == PORT_WIDTH'(port);
      port_in_barrier[port] = mbd_valid_r && mbd_r.port == PORT_WIDTH'(port) &&
          mbd_r.opcode inside {OP_BARRIER_MEMORY, OP_BARRIER_SYNC};
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_decode
    localparam bit CLUSTER = port < NUM_CLUSTERS;

    logic                             cluster_enabled;
    sal_error_kind_e                  kind;
    logic            [BEAT_WIDTH-1:0] first_beat;
    logic            [BEAT_WIDTH-1:0] last_beat;
    logic                             base_ok;
    logic                             class_ok;

    if (CLUSTER) begin : g_cluster
      assign cluster_enabled = i_coherence_enable[port];
    end else begin : g_io
      assign cluster_enabled = 1'b0;
    end

    assign kind = check_request(
        slot_r[port].opcode,
        slot_r[port].domain,
        slot_r[port].addr[LINE_OFFSET_WIDTH-1-:BEAT_WIDTH],
        slot_r[port].len,
        slot_r[port].size,
        slot_r[port].burst,
        slot_is_write_r[port],
        CLUSTER,
        cluster_enabled
    );

    // A refused request counts its beats from len and uses no beat index
    always_comb begin
      if (kind == ERR_NONE) begin
        first_beat = slot_r[port].addr[LINE_OFFSET_WIDTH-1-:BEAT_WIDTH];
        last_beat  = first_beat + slot_r[port].len[BEAT_WIDTH-1:0];
      end else begin
        first_beat = '0;
        last_beat  = '0;
      end
    end

    assign decoded[port].port = PORT_WIDTH'(port);
    assign decoded[port].is_write = slot_is_write_r[port];
    assign decoded[port].id = slot_r[port].id;
    assign decoded[port].opcode = slot_r[port].opcode;
    assign decoded[port].domain = slot_r[port].domain;
    assign decoded[port].addr = slot_r[port].addr;
    assign decoded[port].first_beat = first_beat;
    assign decoded[port].last_beat = last_beat;
    assign decoded[port].len = slot_r[port].len;
    assign decoded[port].error = kind;

    assign class_mbd[port] = kind == ERR_NONE && is_mbd_op(slot_r[port].opcode);
    assign class_writeback[port] = kind == ERR_NONE && is_writeback_op(slot_r[port].opcode);
    assign class_ordinary[port] = !class_mbd[port] && !class_writeback[port];

    // A request in the admission register still holds its port's slot, so a
    // barrier in the slot has every older request of its port in a tracker
    // already and sal_mbd sees them in its snapshot. A request behind a
    // barrier waits until sal_mbd has taken that barrier, so that it cannot
    // enter the snapshot.
    assign base_ok = slot_valid_r[port] && !line_full_mask_r[port] && !port_in_admit[port] &&
        (!slot_is_write_r[port] || w_job_room[port]) &&
        (class_mbd[port] || !port_in_barrier[port]);

    always_comb begin
      if (class_mbd[port]) begin
        class_ok = !mbd_valid_r && i_mbd_port_ready[port];
      end else if (class_writeback[port]) begin
        class_ok = writeback_fits;
      end else begin
        class_ok = ordinary_fits;
      end
    end

    assign eligible[port] = base_ok && class_ok && !(class_writeback[port] && writeback_blocked[port]);
    assign waiting[port] = base_ok && class_ordinary[port] && !ordinary_fits;
  end

  // ==========================================================================
  // Age order
  // ==========================================================================

  logic [NUM_PORTS-1:0]                candidate;
  logic [NUM_PORTS-1:0]                winner;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] port_older;
  logic                                winner_valid;
  logic                                winner_to_mbd;

  // R4: while the limit holds, an ordinary request waiting for a tracker
  // takes part in the age order and, if it is the oldest, nothing is chosen.
  // Younger writebacks then wait behind it.
  assign candidate = eligible | (writeback_limited ? waiting : '0);

  sal_age_matrix #(
      .N       (NUM_PORTS),
      .REQUESTS(1)
  ) u_age (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_allocate(push | hold_move),
      .i_request (candidate),
      .o_oldest  (winner),
      .o_older   (port_older)
  );

  // ==========================================================================
  // Writebacks behind a tracker wait
  // ==========================================================================

  // A writeback may take a reserved tracker, so it could pass an older
  // request of its line that waits for an ordinary one. It waits instead.
  // Only requests waiting for a tracker are compared, so no request waits
  // behind one held by R6. Each pair of ports compares its lines once.
  logic [NUM_PORTS-1:0][LINE_ADDR_WIDTH-1:0] slot_line;
  logic [NUM_PORTS-1:0][      NUM_PORTS-1:0] same_line;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      slot_line[port] = slot_r[port].addr[ADDR_WIDTH-1:LINE_OFFSET_WIDTH];
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_line
    for (genvar other = 0; other < NUM_PORTS; other++) begin : g_other
      if (other > port) begin : g_compare
        assign same_line[port][other] = slot_line[port] == slot_line[other];
      end else if (other < port) begin : g_mirror
        assign same_line[port][other] = same_line[other][port];
      end else begin : g_self
        assign same_line[port][other] = 1'b0;
      end
    end
  end

  // Bit other of port_older[port] is set when that port's entry is older
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      writeback_blocked[port] = (waiting & port_older[port] & same_line[port]) != '0;
    end
  end

  assign winner_valid  = (winner & eligible) != '0;
  assign winner_to_mbd = (winner & class_mbd) != '0;

  // ==========================================================================
  // Winner mux
  // ==========================================================================

  sal_request_t winner_request;

  always_comb begin
    winner_request = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (winner[port]) begin
        winner_request = winner_request | decoded[port];
      end
    end
  end

  // ==========================================================================
  // Admission register
  // ==========================================================================

  logic admit_accept;
  logic admit_refuse;
  logic admit_load;
  logic mbd_load;

  assign admit_accept = admit_valid_r && i_admit_ready;
  assign admit_refuse = admit_valid_r && i_admit_line_full;
  assign admit_load   = !admit_valid_r || i_admit_ready || i_admit_line_full;
  assign mbd_load     = winner_valid && winner_to_mbd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_valid_r <= 1'b0;
    end else if (admit_load) begin
      admit_valid_r <= winner_valid && !winner_to_mbd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (admit_load) begin
      admit_r         <= winner_request;
      admit_w_beats_r <= winner_request.is_write && carries_w_beats(winner_request.opcode);
    end
  end

  assign o_admit_valid = admit_valid_r;
  assign o_admit       = admit_r;

  // R6 refusal: the port sleeps until its request on the line releases it.
  // A held request keeps no place in its line, so requests of other ports to
  // the line pass it and it joins the tail of the line queue once woken. It
  // keeps its age, so that only requests older than it can be chosen first.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_full_mask_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_port_release[port]) begin
          line_full_mask_r[port] <= 1'b0;
        end else if (admit_refuse && admit_r.port == PORT_WIDTH'(port)) begin
          line_full_mask_r[port] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Barrier and DVM register
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mbd_valid_r <= 1'b0;
    end else if (mbd_load) begin
      mbd_valid_r <= 1'b1;
    end else if (i_mbd_ready) begin
      mbd_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mbd_load) begin
      mbd_r.port     <= winner_request.port;
      mbd_r.is_write <= winner_request.is_write;
      mbd_r.id       <= winner_request.id;
      mbd_r.opcode   <= winner_request.opcode;
      mbd_r.addr     <= winner_request.addr;
      mbd_r.len      <= winner_request.len;
    end
  end

  assign o_mbd_valid   = mbd_valid_r;
  assign o_mbd_request = mbd_r;

  // Tracker requests leave their buffer on acceptance, sal_mbd requests on load
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      pop[port] = (admit_accept && admit_r.port == PORT_WIDTH'(port)) || (mbd_load && winner[port]);
    end
  end

  // ==========================================================================
  // W routing
  // ==========================================================================

  logic [NUM_PORTS-1:0][LEN_WIDTH-1:0] beat_count_r;

  assign w_job_new.tracker    = i_admit_tracker;
  assign w_job_new.first_beat = admit_r.first_beat;
  assign w_job_new.len        = admit_r.len;
  assign w_job_new.drain      = admit_r.error != ERR_NONE;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      w_job_push[port] = admit_accept && admit_w_beats_r && admit_r.port == PORT_WIDTH'(port);
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_w_route
    logic last_beat;

    assign last_beat = beat_count_r[port] == w_job[port].len;

    // Beats of a refused write go to its own tracker's line with no strobes.
    // They change nothing there, and the last one reports the W done that
    // the tracker waits for before its B.
    assign o_w_write_valid[port] = w_head_valid[port] && w_job_valid[port];
    assign o_w_write[port].tracker = w_job[port].tracker;
    assign o_w_write[port].beat = w_job[port].first_beat + beat_count_r[port][BEAT_WIDTH-1:0];
    assign o_w_write[port].data = w_head[port].data;
    assign o_w_write[port].strb = w_job[port].drain ? '0 : w_head[port].strb;
    assign o_w_write[port].last = last_beat;

    assign w_pop[port] = w_head_valid[port] && w_job_valid[port] && i_w_write_ready[port];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        beat_count_r[port] <= '0;
      end else if (w_pop[port]) begin
        beat_count_r[port] <= last_beat ? '0 : beat_count_r[port] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Port idle
  // ==========================================================================

  // A draining cluster port reports idle only in a quiet cycle, in which its
  // AR, AW and W READY are held low. The report then comes from flops and
  // still no handshake can land in the cycle in which the drain ends. A quiet
  // cycle follows each cycle in which the port was empty and took nothing, so
  // READY is low at most every other cycle during phase one.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_empty[port] = !slot_valid_r[port] && !hold_valid_r[port] && !w_head_valid[port] &&
          w_job_count[port] == '0 && !port_in_admit[port] &&
          !(mbd_valid_r && mbd_r.port == PORT_WIDTH'(port));
      draining[port] = 1'b0;
    end
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      draining[cluster] = !i_coherence_enable[cluster] && i_in_domain[cluster];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= '0;
    end else begin
      quiet_r <= draining & ~quiet_r & port_empty & ~push & ~(i_w_valid & o_w_ready);
    end
  end

  assign o_port_idle = quiet_r & port_empty;

  // ==========================================================================
  // Error report
  // ==========================================================================

  // Only admission reports errors, so there is at most one per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_error_valid <= 1'b0;
    end else begin
      o_error_valid <= admit_accept && admit_r.error != ERR_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (admit_accept) begin
      o_error.kind   <= admit_r.error;
      o_error.port   <= admit_r.port;
      o_error.opcode <= admit_r.opcode;
      o_error.addr   <= admit_r.addr;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_admit_ready && i_admit_line_full))
  else $error("sal_ingress: admission both accepted and refused");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_admit_valid && !i_admit_ready && !i_admit_line_full |=> o_admit_valid && $stable(
      o_admit
  ))
  else $error("sal_ingress: admission changed before an answer");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mbd_valid && !i_mbd_ready |=> o_mbd_valid && $stable(
      o_mbd_request
  ))
  else $error("sal_ingress: sal_mbd request changed before it was taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    admit_accept |-> 32'(i_admit_tracker) < NUM_TRACKERS)
  else $error("sal_ingress: admitted tracker out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(winner))
  else $error("sal_ingress: more than one winner");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (push & (slot_valid_r | hold_valid_r)) == '0)
  else $error("sal_ingress: address request taken while its port holds one");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hold_valid_r & ~slot_valid_r) == '0)
  else $error("sal_ingress: hold register full with an empty slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (port_in_admit & port_in_barrier) == '0)
  else $error("sal_ingress: admission while a barrier of its port waits for sal_mbd");

  // R6 holds and wakes
  logic [NUM_PORTS-1:0] woken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      woken_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (pop[port]) begin
          woken_r[port] <= 1'b0;
        end else if (i_port_release[port] &&
                     (line_full_mask_r[port] || (admit_refuse && admit_r.port == PORT_WIDTH'(port)))) begin
          woken_r[port] <= 1'b1;
        end
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_release_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_port_release[port] |-> line_full_mask_r[port] ||
                               (admit_refuse && admit_r.port == PORT_WIDTH'(port)))
    else $error("sal_ingress: R6 release of port %0d without a refusal", port);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    admit_refuse |-> 32'(admit_r.port) >= NUM_CLUSTERS && admit_r.error == ERR_NONE)
  else $error("sal_ingress: R6 refusal of a cluster or failed request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    admit_refuse |-> (port_in_admit & woken_r) == '0)
  else $error("sal_ingress: request refused again after its R6 wake");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (line_full_mask_r & ~slot_valid_r) == '0)
  else $error("sal_ingress: R6 hold on a port with no request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (line_full_mask_r & (winner | pop | port_in_admit)) == '0)
  else $error("sal_ingress: request held by R6 chosen or admitted");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_hold_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) line_full_mask_r[port] |=> $stable(
        slot_r[port]
    ) && $stable(
        slot_is_write_r[port]
    ))
    else $error("sal_ingress: request of port %0d changed while held by R6", port);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pop & ~slot_valid_r) == '0)
  else $error("sal_ingress: pop from an empty buffer");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (w_job_push & ~w_job_room) == '0)
  else $error("sal_ingress: W job FIFO overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (port_in_admit & ~slot_valid_r) == '0)
  else $error("sal_ingress: admission without its buffer entry");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) mbd_valid_r |-> !is_non_snooping_op(
      mbd_r.opcode
  ) && is_mbd_op(
      mbd_r.opcode
  ))
  else $error("sal_ingress: non-barrier, non-DVM request sent to sal_mbd");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mbd_valid_r && mbd_r.opcode inside {OP_DVM_MESSAGE, OP_DVM_SYNC, OP_DVM_COMPLETE}
      |-> 32'(mbd_r.port) < NUM_CLUSTERS)
  else $error("sal_ingress: DVM from an I/O port sent to sal_mbd");

  assert property (@(posedge i_clk) !i_enable |-> o_ar_ready == '0 && o_aw_ready == '0 &&
    o_w_ready == '0)
  else $error("sal_ingress: ready while disabled");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_w_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_pop[port] |-> w_head[port].last == o_w_write[port].last)
    else $error("sal_ingress: W last on port %0d disagrees with the burst length", port);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_w_write_valid[port] && !i_w_write_ready[port]
        |=> o_w_write_valid[port] && $stable(
        o_w_write[port]
    ))
    else $error("sal_ingress: W beat on port %0d changed before it was taken", port);
  end
`endif

endmodule
