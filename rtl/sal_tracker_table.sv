// ============================================================================
// sal_tracker_table.sv : transaction trackers, line queues and schedulers
// ============================================================================

module sal_tracker_table
  import sal_pkg::*;
  import sal_tracker_pkg::*;
#(
    parameter int NUM_CLUSTERS        = 4,
    parameter int NUM_PORTS           = 7,
    parameter int NUM_TRACKERS        = 64,
    parameter int NUM_RESERVED        = 8,
    parameter int NUM_VICTIM_RESERVED = 2,
    parameter int IO_LINE_LIMIT       = 2
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_broadcast_mode,
    input logic [NUM_CLUSTERS-1:0] i_in_domain,

    // Admission
    input  logic                                                i_admit_valid,
    output logic                                                o_admit_ready,
    output logic                                                o_admit_line_full,
    input  sal_request_t                                        i_admit,
    output logic         [TRACKER_WIDTH-1:0]                    o_admit_tracker,
    output logic         [  TRACKER_WIDTH:0]                    o_free_count,
    output logic         [  TRACKER_WIDTH:0]                    o_writeback_count,
    output logic         [    NUM_PORTS-1:0]                    o_port_release,
    input  logic         [    NUM_PORTS-1:0]                    i_write_done_valid,
    input  logic         [    NUM_PORTS-1:0][TRACKER_WIDTH-1:0] i_write_done_tracker,

    // Snoop filter
    output logic             [NUM_BANKS-1:0]                    o_sf_request_valid,
    input  logic             [NUM_BANKS-1:0]                    i_sf_request_ready,
    output sal_sf_request_t  [NUM_BANKS-1:0]                    o_sf_request,
    output logic             [NUM_BANKS-1:0]                    o_sf_cancel,
    input  logic             [NUM_BANKS-1:0]                    i_sf_lookup_valid,
    input  logic             [NUM_BANKS-1:0][TRACKER_WIDTH-1:0] i_sf_lookup_tracker,
    input  logic             [NUM_BANKS-1:0]                    i_sf_response_valid,
    input  sal_sf_response_t [NUM_BANKS-1:0]                    i_sf_response,
    input  logic             [NUM_BANKS-1:0]                    i_victim_valid,
    input  sal_victim_t      [NUM_BANKS-1:0]                    i_victim,
    output logic             [NUM_BANKS-1:0]                    o_victim_grant,
    output logic             [NUM_BANKS-1:0]                    o_victim_placed,

    // Snoop engine
    output logic                               o_snoop_job_valid,
    input  logic            [NUM_CLUSTERS-1:0] i_snoop_room,
    input  logic            [NUM_CLUSTERS-1:0] i_snoop_room_2,
    output sal_snoop_job_t                     o_snoop_job,
    input  logic                               i_snoop_done_valid,
    input  sal_snoop_done_t                    i_snoop_done,
    input  logic            [NUM_TRACKERS-1:0] i_snoop_data_pending,

    // Memory ports
    output logic             [NUM_BANKS-1:0] o_mem_request_valid,
    input  logic             [NUM_BANKS-1:0] i_mem_request_ready,
    output sal_mem_request_t [NUM_BANKS-1:0] o_mem_request,
    input  logic             [NUM_BANKS-1:0] i_mem_read_done_valid,
    input  sal_mem_event_t   [NUM_BANKS-1:0] i_mem_read_done,
    input  logic             [NUM_BANKS-1:0] i_mem_write_done_valid,
    input  sal_mem_event_t   [NUM_BANKS-1:0] i_mem_write_done,
    input  logic             [NUM_BANKS-1:0] i_mem_write_posted_valid,
    input  sal_mem_event_t   [NUM_BANKS-1:0] i_mem_write_posted,

    // Line data buffer
    output logic                                 o_line_clear_valid,
    output logic             [TRACKER_WIDTH-1:0] o_line_clear_tracker,
    output logic                                 o_stream_valid,
    input  logic                                 i_stream_ready,
    input  logic             [    NUM_PORTS-1:0] i_stream_room,
    input  logic                                 i_mbd_stream_valid,
    input  logic             [   PORT_WIDTH-1:0] i_mbd_stream_port,
    output sal_read_stream_t                     o_stream,
    output logic             [ NUM_TRACKERS-1:0] o_stream_final,
    output logic             [ NUM_TRACKERS-1:0] o_stream_error,
    input  logic             [    NUM_PORTS-1:0] i_read_done_valid,
    input  sal_read_done_t   [    NUM_PORTS-1:0] i_read_done,

    // B channels and acknowledges
    output logic                [   NUM_PORTS-1:0] o_b_valid,
    input  logic                [   NUM_PORTS-1:0] i_b_ready,
    output sal_b_t              [   NUM_PORTS-1:0] o_b,
    input  logic                [   NUM_PORTS-1:0] i_mbd_b_valid,
    output logic                [   NUM_PORTS-1:0] o_mbd_b_ready,
    input  sal_write_response_t [   NUM_PORTS-1:0] i_mbd_b,
    input  logic                [NUM_CLUSTERS-1:0] i_rack,
    input  logic                [NUM_CLUSTERS-1:0] i_wack,

    // Status
    output logic       [        NUM_PORTS-1:0][NUM_TRACKERS-1:0] o_port_pending,
    output logic       [     NUM_TRACKERS-1:0]                   o_posted_owed,
    output logic       [     NUM_CLUSTERS-1:0]                   o_cluster_busy,
    output logic                                                 o_error_valid,
    output logic       [ERROR_COUNT_WIDTH-1:0]                   o_error_count,
    output sal_error_t                                           o_error
);

  localparam int INDEX_WIDTH = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1;
  localparam int PORT_INDEX_WIDTH = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam int SEQUENCE_WIDTH = INDEX_WIDTH + 2;

  // Snoop targets and the broadcast choice are settled in the filter response,
  // and the domain in the ingress
  logic unused_inputs;
  assign unused_inputs = i_broadcast_mode ^ (^i_in_domain) ^ (^i_admit.domain) ^
                         i_snoop_done.shared_seen;

  // ==========================================================================
  // Tracker state
  // ==========================================================================

  sal_tracker_view_t [NUM_TRACKERS-1:0]                     view;
  sal_tracker_info_t [NUM_TRACKERS-1:0]                     info;
  logic              [NUM_TRACKERS-1:0][ TRACKER_WIDTH-1:0] prev;
  logic              [NUM_TRACKERS-1:0]                     filter_ready;
  logic              [NUM_TRACKERS-1:0]                     snoop_ready;
  logic              [NUM_TRACKERS-1:0]                     mem_ready;
  logic              [NUM_TRACKERS-1:0]                     clear_ready;
  logic              [NUM_TRACKERS-1:0]                     stream_ready;
  logic              [NUM_TRACKERS-1:0]                     b_ready;
  logic              [NUM_TRACKERS-1:0]                     release_vector;
  logic              [NUM_TRACKERS-1:0]                     free_vector;
  logic              [NUM_TRACKERS-1:0]                     claim_next;
  logic              [NUM_TRACKERS-1:0]                     final_vector;
  logic              [NUM_TRACKERS-1:0]                     stream_error;
  logic              [NUM_TRACKERS-1:0]                     started_vector;
  logic              [NUM_TRACKERS-1:0]                     issued_vector;
  logic              [NUM_TRACKERS-1:0]                     started_now;
  logic              [NUM_TRACKERS-1:0]                     allocate;
  logic              [NUM_TRACKERS-1:0]                     ack_wait;
  logic              [NUM_TRACKERS-1:0][SEQUENCE_WIDTH-1:0] ack_order;
  sal_snoop_job_t    [NUM_TRACKERS-1:0]                     entry_job;
  sal_mem_request_t  [NUM_TRACKERS-1:0]                     entry_mem;
  sal_read_stream_t  [NUM_TRACKERS-1:0]                     entry_stream;
  sal_b_t            [NUM_TRACKERS-1:0]                     entry_b;

  // Port of each tracker, decoded once for the per-port selects
  logic              [NUM_TRACKERS-1:0][     NUM_PORTS-1:0] port_select;

  always_comb begin
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      started_vector[entry] = view[entry].started;
      issued_vector[entry]  = view[entry].response_issued;
      for (int port = 0; port < NUM_PORTS; port++) begin
        port_select[entry][port] = info[entry].port == PORT_WIDTH'(port);
      end
    end
  end

  // ==========================================================================
  // Allocation and admission
  // ==========================================================================

  logic                                                               admit_fire;
  logic                                                               admit_head;
  logic                                                               admit_prev_valid;
  logic [  TRACKER_WIDTH-1:0]                                         admit_prev;
  logic                                                               admit_id_pred_valid;
  logic [  TRACKER_WIDTH-1:0]                                         admit_id_pred;
  logic                                                               admit_id_start_ok;
  logic [LINE_ADDR_WIDTH-1:0]                                         admit_line;
  logic                                                               admit_bank;
  logic                                                               admit_failed;
  logic [      NUM_BANKS-1:0][TRACKER_WIDTH-1:0]                      victim_tracker;
  logic [      NUM_BANKS-1:0][              1:0]                      pending_valid;
  logic [      NUM_BANKS-1:0][              1:0][LINE_ADDR_WIDTH-1:0] pending_line;
  logic                                                               claim_budget;

  assign admit_line   = i_admit.addr[ADDR_WIDTH-1:LINE_OFFSET_WIDTH];
  assign admit_bank   = admit_line[0];
  assign admit_failed = i_admit.error != ERR_NONE;

  sal_tracker_alloc #(
      .NUM_CLUSTERS       (NUM_CLUSTERS),
      .NUM_PORTS          (NUM_PORTS),
      .NUM_TRACKERS       (NUM_TRACKERS),
      .NUM_RESERVED       (NUM_RESERVED),
      .NUM_VICTIM_RESERVED(NUM_VICTIM_RESERVED),
      .IO_LINE_LIMIT      (IO_LINE_LIMIT)
  ) u_alloc (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_admit_valid        (i_admit_valid),
      .i_admit_line         (admit_line),
      .i_admit_port         (i_admit.port),
      .i_admit_is_write     (i_admit.is_write),
      .i_admit_id           (i_admit.id),
      .i_admit_failed       (admit_failed),
      .i_admit_writeback    (is_writeback_op(i_admit.opcode)),
      .o_admit_ready        (o_admit_ready),
      .o_admit_line_full    (o_admit_line_full),
      .o_admit_tracker      (o_admit_tracker),
      .o_admit_head         (admit_head),
      .o_admit_prev_valid   (admit_prev_valid),
      .o_admit_prev         (admit_prev),
      .o_admit_id_pred_valid(admit_id_pred_valid),
      .o_admit_id_pred      (admit_id_pred),
      .o_admit_id_start_ok  (admit_id_start_ok),
      .o_port_release       (o_port_release),
      .i_victim_valid       (i_victim_valid),
      .o_victim_tracker     (victim_tracker),
      .i_pending_valid      (pending_valid),
      .i_pending_line       (pending_line),
      .i_lookup_valid       (i_sf_lookup_valid),
      .i_lookup_tracker     (i_sf_lookup_tracker),
      .o_victim_grant       (o_victim_grant),
      .i_view               (view),
      .i_info               (info),
      .i_release            (release_vector),
      .i_free               (free_vector),
      .i_claim_next         (claim_next),
      .o_claim_budget       (claim_budget),
      .o_free_count         (o_free_count),
      .o_writeback_count    (o_writeback_count)
  );

  assign admit_fire = o_admit_ready;

  sal_tracker_info_t                 admit_info;
  sal_tracker_info_t [NUM_BANKS-1:0] victim_info;

  always_comb begin
    admit_info.port           = i_admit.port;
    admit_info.is_write       = i_admit.is_write;
    admit_info.id             = i_admit.id;
    admit_info.opcode         = i_admit.opcode;
    admit_info.line           = admit_line;
    admit_info.first_beat     = i_admit.first_beat;
    admit_info.last_beat      = i_admit.last_beat;
    admit_info.len            = i_admit.len;
    admit_info.victim_holders = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      victim_info[bank].port           = '0;
      victim_info[bank].is_write       = 1'b0;
      victim_info[bank].id             = '0;
      victim_info[bank].opcode         = OP_CLEAN_INVALID;
      victim_info[bank].line           = i_victim[bank].line;
      victim_info[bank].first_beat     = '0;
      victim_info[bank].last_beat      = '0;
      victim_info[bank].len            = '0;
      victim_info[bank].victim_holders = i_victim[bank].holders;
    end
  end

  // ==========================================================================
  // Victim placement
  // ==========================================================================

  logic [    NUM_BANKS-1:0]                      placed;
  logic [TRACKER_WIDTH-1:0]                      placed_tracker;
  logic                                          placed_head;
  logic                                          placed_tail;
  logic [TRACKER_WIDTH-1:0]                      placed_prev;
  logic                                          demote;
  logic                                          relink;
  logic [TRACKER_WIDTH-1:0]                      relink_tracker;
  logic                                          lose_tail;
  logic [TRACKER_WIDTH-1:0]                      head_tracker;
  logic [    NUM_BANKS-1:0][LINE_ADDR_WIDTH-1:0] victim_line;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      victim_line[bank] = i_victim[bank].line;
    end
  end

  sal_tracker_place #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_place (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_victim_valid  (i_victim_valid),
      .i_victim_line   (victim_line),
      .i_victim_tracker(victim_tracker),
      .i_view          (view),
      .i_info          (info),
      .i_prev          (prev),
      .i_release       (release_vector),
      .i_started_now   (started_now),
      .o_pending_valid (pending_valid),
      .o_pending_line  (pending_line),
      .o_placed        (placed),
      .o_placed_tracker(placed_tracker),
      .o_placed_head   (placed_head),
      .o_placed_tail   (placed_tail),
      .o_placed_prev   (placed_prev),
      .o_demote        (demote),
      .o_relink        (relink),
      .o_relink_tracker(relink_tracker),
      .o_lose_tail     (lose_tail),
      .o_head_tracker  (head_tracker)
  );

  // The filter reopens the set a cycle after placement, which keeps the
  // release and head search off its input
  logic [NUM_BANKS-1:0] placed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placed_r <= '0;
    end else begin
      placed_r <= placed;
    end
  end

  assign o_victim_placed = placed_r;

  // ==========================================================================
  // Schedulers
  // ==========================================================================

  logic [    NUM_BANKS-1:0][ NUM_TRACKERS-1:0] filter_request;
  logic [    NUM_BANKS-1:0][ NUM_TRACKERS-1:0] mem_request;
  logic [ NUM_TRACKERS-1:0]                    b_request;
  logic [ NUM_TRACKERS-1:0]                    stream_request;
  logic [    NUM_BANKS-1:0]                    filter_pick_valid;
  logic [    NUM_BANKS-1:0][TRACKER_WIDTH-1:0] filter_pick;
  logic [    NUM_BANKS-1:0]                    mem_pick_valid;
  logic                                        snoop_pick_valid;
  logic                                        stream_pick_valid;
  logic                                        b_pick_valid;
  logic [TRACKER_WIDTH-1:0]                    b_pick;
  logic [    NUM_PORTS-1:0]                    b_port_free;

  // Snoop room, with absent clusters always free. A job picked here is
  // offered in the next cycle and needs room for two, a job from a filter
  // response goes out at once and needs room for one.
  logic [ MAX_CLUSTERS-1:0]                    snoop_room;
  logic [ MAX_CLUSTERS-1:0]                    snoop_room_2;
  logic [ MAX_CLUSTERS-1:0]                    fast_snoop_room;
  logic [ MAX_CLUSTERS-1:0]                    reserved_r;
  logic [ NUM_TRACKERS-1:0]                    reserve_owner_r;
  logic [ NUM_TRACKERS-1:0]                    snoop_request;

  always_comb begin
    snoop_room                     = '1;
    snoop_room_2                   = '1;
    snoop_room[NUM_CLUSTERS-1:0]   = i_snoop_room;
    snoop_room_2[NUM_CLUSTERS-1:0] = i_snoop_room_2;
  end

  assign fast_snoop_room = snoop_room & ~reserved_r;

  // A response whose last beat still waits for snoops would hold its port's R
  // channel, so it starts only while no other response of the port is ready.
  // The ready ports are registered to keep this off the pick path, which lets
  // at most one such start slip in as another response becomes ready.
  logic [NUM_PORTS-1:0] port_ready_nxt;
  logic [NUM_PORTS-1:0] port_ready_r;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_ready_nxt[port] = i_mbd_stream_valid && i_mbd_stream_port == PORT_WIDTH'(port);
      for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
        if (stream_ready[entry] && final_vector[entry] && port_select[entry][port]) begin
          port_ready_nxt[port] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_ready_r <= '0;
    end else begin
      port_ready_r <= port_ready_nxt;
    end
  end

  always_comb begin
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        filter_request[bank][entry] = filter_ready[entry] && info[entry].line[0] == 1'(bank);
        mem_request[bank][entry]    = mem_ready[entry] && info[entry].line[0] == 1'(bank);
      end
      snoop_request[entry] = snoop_ready[entry] &&
                             (entry_job[entry].targets & ~snoop_room_2) == '0 &&
                             (reserve_owner_r[entry] || (entry_job[entry].targets & reserved_r) == '0);
      stream_request[entry] = stream_ready[entry] && (i_stream_room & port_select[entry]) != '0 &&
                              (final_vector[entry] || (port_ready_r & port_select[entry]) == '0);
      b_request[entry] = b_ready[entry] && (b_port_free & port_select[entry]) != '0;
    end
  end

  // Pick slots in the shared age order
  localparam int PICK_FILTER = 0;
  localparam int PICK_MEM = PICK_FILTER + NUM_BANKS;
  localparam int PICK_SNOOP = PICK_MEM + NUM_BANKS;
  localparam int PICK_STREAM = PICK_SNOOP + 1;
  localparam int PICK_B = PICK_STREAM + 1;
  localparam int PICK_SNOOP_OLDEST = PICK_B + 1;
  localparam int NUM_PICKS = PICK_SNOOP_OLDEST + 1;

  logic [NUM_PICKS-1:0][NUM_TRACKERS-1:0] pick_request;
  logic [NUM_PICKS-1:0]                   pick_valid;
  logic [NUM_PICKS-1:0][NUM_TRACKERS-1:0] pick_grant;
  logic [NUM_PICKS-1:0][ INDEX_WIDTH-1:0] pick_index;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      pick_request[PICK_FILTER+bank] = filter_request[bank];
      pick_request[PICK_MEM+bank]    = mem_request[bank];
    end
    pick_request[PICK_SNOOP]        = snoop_request;
    pick_request[PICK_STREAM]       = stream_request;
    pick_request[PICK_B]            = b_request;
    pick_request[PICK_SNOOP_OLDEST] = snoop_ready;
  end

  sal_tracker_pick #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .NUM_PICKS   (NUM_PICKS)
  ) u_pick (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_allocate(allocate),
      .i_ready   (pick_request),
      .o_valid   (pick_valid),
      .o_grant   (pick_grant),
      .o_index   (pick_index)
  );

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      filter_pick_valid[bank] = pick_valid[PICK_FILTER+bank];
      filter_pick[bank]       = TRACKER_WIDTH'(pick_index[PICK_FILTER+bank]);
      mem_pick_valid[bank]    = pick_valid[PICK_MEM+bank];
    end
  end

  assign snoop_pick_valid = pick_valid[PICK_SNOOP];

  // The oldest snoop job that lacks room reserves its targets in the next
  // cycle, so younger jobs cannot keep taking the slots it waits for
  logic [MAX_CLUSTERS-1:0] oldest_targets;
  logic                    oldest_blocked;

  always_comb begin
    oldest_targets = '0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      oldest_targets = oldest_targets |
          (entry_job[entry].targets & {MAX_CLUSTERS{pick_grant[PICK_SNOOP_OLDEST][entry]}});
    end
    oldest_blocked = pick_valid[PICK_SNOOP_OLDEST] && (oldest_targets & ~snoop_room_2) != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r      <= '0;
      reserve_owner_r <= '0;
    end else begin
      reserved_r      <= oldest_blocked ? oldest_targets : '0;
      reserve_owner_r <= oldest_blocked ? pick_grant[PICK_SNOOP_OLDEST] : '0;
    end
  end

  assign stream_pick_valid = pick_valid[PICK_STREAM];
  assign b_pick_valid      = pick_valid[PICK_B];
  assign b_pick            = TRACKER_WIDTH'(pick_index[PICK_B]);

  // ==========================================================================
  // Filter, snoop and memory issue
  // ==========================================================================

  logic [ NUM_TRACKERS-1:0]                    head_vector;
  logic [    NUM_BANKS-1:0]                    filter_load;
  logic [    NUM_BANKS-1:0]                    filter_scheduled_accept;
  logic [    NUM_BANKS-1:0][TRACKER_WIDTH-1:0] filter_tracker;
  logic [    NUM_BANKS-1:0]                    filter_cancel_event;
  logic [    NUM_BANKS-1:0][TRACKER_WIDTH-1:0] cancel_tracker;
  logic [    NUM_BANKS-1:0]                    speculative_accept;
  logic [    NUM_BANKS-1:0]                    fast_job_take;
  logic [    NUM_BANKS-1:0]                    fast_read_take;
  logic                                        snoop_load;
  logic                                        snoop_scheduled_accept;
  logic [TRACKER_WIDTH-1:0]                    snoop_tracker;
  logic [    NUM_BANKS-1:0]                    mem_load;
  logic [    NUM_BANKS-1:0]                    mem_scheduled_accept;
  logic [    NUM_BANKS-1:0][TRACKER_WIDTH-1:0] mem_tracker;

  always_comb begin
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      head_vector[entry] = view[entry].head;
    end
  end

  sal_tracker_issue #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_issue (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_admit_valid       (i_admit_valid),
      .i_admit_fire        (admit_fire),
      .i_admit_failed      (admit_failed),
      .i_admit_head        (admit_head),
      .i_admit_id_start_ok (admit_id_start_ok),
      .i_admit_tracker     (o_admit_tracker),
      .i_admit_line        (admit_line),
      .i_admit_opcode      (i_admit.opcode),
      .i_admit_port        (i_admit.port),
      .i_victim_valid      (i_victim_valid),
      .i_victim_line       (victim_line),
      .i_pending_valid     (pending_valid),
      .i_pending_line      (pending_line),
      .i_head              (head_vector),
      .i_info              (info),
      .i_entry_job         (entry_job),
      .i_entry_mem         (entry_mem),
      .i_filter_pick_valid (filter_pick_valid),
      .i_filter_pick       (filter_pick),
      .i_filter_grant      (pick_grant[PICK_FILTER+:NUM_BANKS]),
      .i_snoop_pick_valid  (snoop_pick_valid),
      .i_snoop_grant       (pick_grant[PICK_SNOOP]),
      .i_mem_pick_valid    (mem_pick_valid),
      .i_mem_grant         (pick_grant[PICK_MEM+:NUM_BANKS]),
      .o_sf_request_valid  (o_sf_request_valid),
      .i_sf_request_ready  (i_sf_request_ready),
      .o_sf_request        (o_sf_request),
      .o_sf_cancel         (o_sf_cancel),
      .i_sf_lookup_valid   (i_sf_lookup_valid),
      .i_sf_lookup_tracker (i_sf_lookup_tracker),
      .i_sf_response_valid (i_sf_response_valid),
      .i_sf_response       (i_sf_response),
      .o_snoop_job_valid   (o_snoop_job_valid),
      .i_snoop_room        (fast_snoop_room),
      .o_snoop_job         (o_snoop_job),
      .o_mem_request_valid (o_mem_request_valid),
      .i_mem_request_ready (i_mem_request_ready),
      .o_mem_request       (o_mem_request),
      .o_filter_load       (filter_load),
      .o_filter_accept     (filter_scheduled_accept),
      .o_filter_tracker    (filter_tracker),
      .o_filter_cancel     (filter_cancel_event),
      .o_cancel_tracker    (cancel_tracker),
      .o_speculative_accept(speculative_accept),
      .o_fast_snoop        (fast_job_take),
      .o_fast_read         (fast_read_take),
      .o_snoop_load        (snoop_load),
      .o_snoop_accept      (snoop_scheduled_accept),
      .o_snoop_tracker     (snoop_tracker),
      .o_mem_load          (mem_load),
      .o_mem_accept        (mem_scheduled_accept),
      .o_mem_tracker       (mem_tracker)
  );

  // ==========================================================================
  // Line clears
  // ==========================================================================

  // Admissions clear their line in the next cycle, which is also the first
  // cycle in which W data can reach the buffer, and the buffer applies a
  // clear ahead of a write in the same cycle. Victims get no data before
  // their snoops, so their clears take the cycles without an admission.
  logic [ NUM_TRACKERS-1:0] clear_lowest;
  logic [TRACKER_WIDTH-1:0] clear_index;
  logic                     victim_clear;

  assign clear_lowest = clear_ready & (~clear_ready + 1'b1);

  always_comb begin
    clear_index = '0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      if (clear_lowest[entry]) begin
        clear_index = clear_index | TRACKER_WIDTH'(entry);
      end
    end
  end

  assign victim_clear = !admit_fire && clear_ready != '0;

  logic                     line_clear_valid_r;
  logic [TRACKER_WIDTH-1:0] line_clear_tracker_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_clear_valid_r <= 1'b0;
    end else begin
      line_clear_valid_r <= admit_fire || victim_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    line_clear_tracker_r <= admit_fire ? o_admit_tracker : clear_index;
  end

  assign o_line_clear_valid   = line_clear_valid_r;
  assign o_line_clear_tracker = line_clear_tracker_r;

  // ==========================================================================
  // R streams
  // ==========================================================================

  logic             stream_out_valid_r;
  sal_read_stream_t stream_out_r;
  logic             stream_accept;
  logic             stream_load;

  assign stream_accept = stream_out_valid_r && i_stream_ready;
  assign stream_load   = stream_pick_valid && (!stream_out_valid_r || stream_accept);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_out_valid_r <= 1'b0;
    end else if (stream_load) begin
      stream_out_valid_r <= 1'b1;
    end else if (stream_accept) begin
      stream_out_valid_r <= 1'b0;
    end
  end

  sal_read_stream_t stream_pick_stream;

  always_comb begin
    stream_pick_stream = '0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      stream_pick_stream = stream_pick_stream |
          (entry_stream[entry] & {$bits(sal_read_stream_t) {pick_grant[PICK_STREAM][entry]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (stream_load) begin
      stream_out_r <= stream_pick_stream;
    end
  end

  assign o_stream_valid = stream_out_valid_r;
  assign o_stream       = stream_out_r;
  assign o_stream_final = final_vector;
  assign o_stream_error = stream_error;

  // ==========================================================================
  // B responses and acknowledges
  // ==========================================================================

  logic       [        NUM_PORTS-1:0]                     b_sent;
  logic       [        NUM_PORTS-1:0][ TRACKER_WIDTH-1:0] b_sent_tracker;
  logic       [     NUM_CLUSTERS-1:0]                     rack;
  logic       [     NUM_CLUSTERS-1:0][SEQUENCE_WIDTH-1:0] rack_head;
  logic       [     NUM_CLUSTERS-1:0][SEQUENCE_WIDTH-1:0] rack_tail;
  logic       [     NUM_CLUSTERS-1:0]                     wack;
  logic       [     NUM_CLUSTERS-1:0][SEQUENCE_WIDTH-1:0] wack_head;
  logic       [     NUM_CLUSTERS-1:0][SEQUENCE_WIDTH-1:0] wack_tail;
  logic                                                   ack_error_valid;
  logic       [ERROR_COUNT_WIDTH-1:0]                     ack_error_count;
  sal_error_t                                             ack_error;
  logic       [       PORT_WIDTH-1:0]                     b_pick_port;
  sal_b_t                                                 b_pick_response;

  always_comb begin
    b_pick_port     = '0;
    b_pick_response = '0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      b_pick_port = b_pick_port | (info[entry].port & {PORT_WIDTH{pick_grant[PICK_B][entry]}});
      b_pick_response = b_pick_response |
          (entry_b[entry] & {$bits(sal_b_t) {pick_grant[PICK_B][entry]}});
    end
  end

  // A B of sal_mbd takes its port ahead of the tracker picked for it, which
  // then stays queued. The pick does not look at sal_mbd, so that the READY
  // returned to sal_mbd comes from the buffer alone.
  logic b_pick_taken;

  always_comb begin
    b_pick_taken = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_mbd_b_valid[port] && b_pick_port == PORT_WIDTH'(port)) begin
        b_pick_taken = 1'b0;
      end
    end
  end

  sal_tracker_ack #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .NUM_PORTS   (NUM_PORTS),
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_ack (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_pick_valid     (b_pick_valid && b_pick_taken),
      .i_pick_port      (b_pick_port),
      .i_pick_tracker   (b_pick),
      .i_pick_b         (b_pick_response),
      .o_port_free      (b_port_free),
      .o_b_valid        (o_b_valid),
      .i_b_ready        (i_b_ready),
      .o_b              (o_b),
      .o_b_sent         (b_sent),
      .o_b_sent_tracker (b_sent_tracker),
      .i_mbd_b_valid    (i_mbd_b_valid),
      .o_mbd_b_ready    (o_mbd_b_ready),
      .i_mbd_b          (i_mbd_b),
      .i_read_done_valid(i_read_done_valid[NUM_CLUSTERS-1:0]),
      .i_rack           (i_rack),
      .i_wack           (i_wack),
      .o_rack_tail      (rack_tail),
      .o_wack_tail      (wack_tail),
      .o_rack           (rack),
      .o_rack_head      (rack_head),
      .o_wack           (wack),
      .o_wack_head      (wack_head),
      .o_error_valid    (ack_error_valid),
      .o_error_count    (ack_error_count),
      .o_error          (ack_error)
  );

  // ==========================================================================
  // Error reports
  // ==========================================================================

  // Snoop, memory read and waited-write errors are logged with the line and
  // opcode of the tracker, one per cycle. They are counted beside stray
  // acknowledges, which take the log first.
  logic              [NUM_TRACKERS-1:0]                        error_report;
  sal_error_kind_e   [NUM_TRACKERS-1:0]                        error_kind;
  logic              [NUM_TRACKERS-1:0][       PORT_WIDTH-1:0] error_port;
  logic              [NUM_TRACKERS-1:0][SNOOP_ERROR_WIDTH-1:0] error_count;
  sal_snoop_errors_t                                           tracker_error_count;
  logic              [NUM_TRACKERS-1:0]                        report_lowest;
  logic              [NUM_TRACKERS-1:0]                        report_grant;
  logic                                                        report_take;
  sal_error_t                                                  tracker_error;

  assign report_lowest = error_report & (~error_report + 1'b1);

  assign report_take   = error_report != '0;
  assign report_grant  = report_take ? report_lowest : '0;

  always_comb begin
    logic [$bits(sal_error_kind_e)-1:0] kind;
    logic [    $bits(sal_opcode_e)-1:0] opcode;
    logic [        LINE_ADDR_WIDTH-1:0] line;

    kind                = '0;
    tracker_error.port  = '0;
    tracker_error_count = '0;
    opcode              = '0;
    line                = '0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      kind = kind | (error_kind[entry] & {$bits(sal_error_kind_e) {report_lowest[entry]}});
      tracker_error.port = tracker_error.port |
                           (error_port[entry] & {PORT_WIDTH{report_lowest[entry]}});
      tracker_error_count = tracker_error_count |
                            (error_count[entry] & {SNOOP_ERROR_WIDTH{report_lowest[entry]}});
      opcode = opcode | (info[entry].opcode & {$bits(sal_opcode_e) {report_lowest[entry]}});
      line = line | (info[entry].line & {LINE_ADDR_WIDTH{report_lowest[entry]}});
    end
    tracker_error.kind   = sal_error_kind_e'(kind);
    tracker_error.opcode = sal_opcode_e'(opcode);
    tracker_error.addr   = {line, LINE_OFFSET_WIDTH'(0)};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_error_valid <= 1'b0;
      o_error_count <= '0;
    end else begin
      o_error_valid <= ack_error_valid || report_take;
      o_error_count <= ack_error_count +
          (report_take ? ERROR_COUNT_WIDTH'(tracker_error_count) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ack_error_valid) begin
      o_error <= ack_error;
    end else if (report_take) begin
      o_error <= tracker_error;
    end
  end

  // ==========================================================================
  // Trackers
  // ==========================================================================

  for (genvar entry = 0; entry < NUM_TRACKERS; entry++) begin : g_entry
    localparam logic [TRACKER_WIDTH-1:0] SELF = TRACKER_WIDTH'(entry);

    logic                                   allocate_admit;
    logic                                   allocate_victim;
    sal_tracker_info_t                      allocate_info;
    logic                                   lose_tail_entry;
    logic                                   lose_id_tail;
    logic                                   place_self;
    logic                                   place_head;
    logic                                   place_tail;
    logic              [ TRACKER_WIDTH-1:0] place_prev;
    logic                                   demote_entry;
    logic                                   relink_entry;
    logic              [ TRACKER_WIDTH-1:0] new_prev;
    logic                                   filter_pick_entry;
    logic                                   filter_accept_entry;
    logic                                   filter_cancel_entry;
    logic                                   filter_response_entry;
    sal_sf_response_t                       filter_response_data;
    logic                                   fast_snoop_entry;
    logic                                   fast_read_entry;
    logic                                   clear_done_entry;
    logic                                   snoop_pick_entry;
    logic                                   snoop_issue_entry;
    logic                                   snoop_done_entry;
    logic                                   mem_pick_entry;
    logic                                   mem_issue_entry;
    logic                                   mem_read_done_entry;
    logic                                   mem_write_posted_entry;
    logic                                   mem_write_done_entry;
    logic                                   mem_error_entry;
    logic                                   w_done_entry;
    logic                                   stream_pick_entry;
    logic                                   stream_issue_entry;
    logic                                   read_last_entry;
    logic                                   b_pick_entry;
    logic                                   b_sent_entry;
    logic                                   ack_entry;
    logic              [SEQUENCE_WIDTH-1:0] ack_sequence;

    // Allocation
    always_comb begin
      logic [NUM_BANKS-1:0] victim_select;

      allocate_admit = admit_fire && o_admit_tracker == SELF;
      allocate_info  = admit_info & {$bits(sal_tracker_info_t) {allocate_admit}};
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        victim_select[bank] = i_victim_valid[bank] && victim_tracker[bank] == SELF;
        allocate_info = allocate_info |
            (victim_info[bank] & {$bits(sal_tracker_info_t) {victim_select[bank]}});
      end
      allocate_victim = victim_select != '0;
    end

    assign allocate[entry] = allocate_admit || allocate_victim;

    // Links
    always_comb begin
      lose_tail_entry = admit_fire && admit_prev_valid && admit_prev == SELF;
      lose_id_tail    = admit_fire && admit_id_pred_valid && admit_id_pred == SELF;
      place_self      = placed != '0 && placed_tracker == SELF;
      place_head      = placed_head;
      place_tail      = placed_tail;
      place_prev      = placed_prev;
      demote_entry    = demote && head_tracker == SELF;
      relink_entry    = relink && relink_tracker == SELF;
      new_prev        = placed_tracker;
      if (lose_tail && head_tracker == SELF) begin
        lose_tail_entry = 1'b1;
      end
    end

    // Filter, snoop and memory events
    always_comb begin
      filter_pick_entry      = 1'b0;
      filter_accept_entry    = 1'b0;
      filter_cancel_entry    = 1'b0;
      filter_response_entry  = 1'b0;
      filter_response_data   = i_sf_response[0];
      fast_snoop_entry       = 1'b0;
      fast_read_entry        = 1'b0;
      mem_pick_entry         = 1'b0;
      mem_issue_entry        = 1'b0;
      mem_read_done_entry    = 1'b0;
      mem_write_posted_entry = 1'b0;
      mem_write_done_entry   = 1'b0;
      mem_error_entry        = 1'b0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (filter_load[bank] && pick_grant[PICK_FILTER+bank][entry]) begin
          filter_pick_entry = 1'b1;
        end
        if (filter_scheduled_accept[bank] && filter_tracker[bank] == SELF) begin
          filter_accept_entry = 1'b1;
        end
        if (filter_cancel_event[bank] && cancel_tracker[bank] == SELF) begin
          filter_cancel_entry = 1'b1;
        end
        if (i_sf_response_valid[bank] && i_sf_response[bank].tracker == SELF) begin
          filter_response_entry = 1'b1;
          filter_response_data  = i_sf_response[bank];
          fast_snoop_entry      = fast_job_take[bank];
          fast_read_entry       = fast_read_take[bank];
        end
        if (mem_load[bank] && pick_grant[PICK_MEM+bank][entry]) begin
          mem_pick_entry = 1'b1;
        end
        if (mem_scheduled_accept[bank] && mem_tracker[bank] == SELF) begin
          mem_issue_entry = 1'b1;
        end
        if (i_mem_read_done_valid[bank] && i_mem_read_done[bank].tracker == SELF) begin
          mem_read_done_entry = 1'b1;
          mem_error_entry     = mem_error_entry || i_mem_read_done[bank].error;
        end
        if (i_mem_write_posted_valid[bank] && i_mem_write_posted[bank].tracker == SELF) begin
          mem_write_posted_entry = 1'b1;
        end
        if (i_mem_write_done_valid[bank] && i_mem_write_done[bank].tracker == SELF) begin
          mem_write_done_entry = 1'b1;
          mem_error_entry      = mem_error_entry || i_mem_write_done[bank].error;
        end
      end
    end

    assign clear_done_entry   = victim_clear && clear_index == SELF;
    assign snoop_pick_entry   = snoop_load && pick_grant[PICK_SNOOP][entry];
    assign snoop_issue_entry  = snoop_scheduled_accept && snoop_tracker == SELF;
    assign snoop_done_entry   = i_snoop_done_valid && i_snoop_done.tracker == SELF;
    assign stream_pick_entry  = stream_load && pick_grant[PICK_STREAM][entry];
    assign stream_issue_entry = stream_accept && stream_out_r.tracker == SELF;
    assign b_pick_entry       = pick_grant[PICK_B][entry] && b_pick_taken;

    // Port and cluster events
    always_comb begin
      w_done_entry    = 1'b0;
      read_last_entry = 1'b0;
      b_sent_entry    = 1'b0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_write_done_valid[port] && i_write_done_tracker[port] == SELF) begin
          w_done_entry = 1'b1;
        end
        if (i_read_done_valid[port] && i_read_done[port].from_tracker &&
            i_read_done[port].tracker == SELF) begin
          read_last_entry = 1'b1;
        end
        if (b_sent[port] && b_sent_tracker[port] == SELF) begin
          b_sent_entry = 1'b1;
        end
      end
    end

    // Own cluster and channel of the acknowledge order
    always_comb begin
      logic [SEQUENCE_WIDTH-1:0] read_tail;
      logic [SEQUENCE_WIDTH-1:0] write_tail;
      logic [SEQUENCE_WIDTH-1:0] read_head;
      logic [SEQUENCE_WIDTH-1:0] write_head;
      logic                      read_ack;
      logic                      write_ack;

      read_tail  = '0;
      write_tail = '0;
      read_head  = '0;
      write_head = '0;
      read_ack   = 1'b0;
      write_ack  = 1'b0;
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
        read_tail  = read_tail | (rack_tail[cluster] & {SEQUENCE_WIDTH{port_select[entry][cluster]}});
        write_tail = write_tail | (wack_tail[cluster] & {SEQUENCE_WIDTH{port_select[entry][cluster]}});
        read_head  = read_head | (rack_head[cluster] & {SEQUENCE_WIDTH{port_select[entry][cluster]}});
        write_head = write_head | (wack_head[cluster] & {SEQUENCE_WIDTH{port_select[entry][cluster]}});
        read_ack = read_ack || (rack[cluster] && port_select[entry][cluster]);
        write_ack = write_ack || (wack[cluster] && port_select[entry][cluster]);
      end
      ack_sequence = info[entry].is_write ? write_tail : read_tail;
      ack_entry    = ack_wait[entry] && (info[entry].is_write ? write_ack : read_ack) &&
                     ack_order[entry] == (info[entry].is_write ? write_head : read_head);
    end

    assign started_now[entry] = view[entry].started || snoop_issue_entry || mem_issue_entry;

    sal_tracker_entry #(
        .NUM_CLUSTERS(NUM_CLUSTERS),
        .NUM_TRACKERS(NUM_TRACKERS),
        .INDEX       (entry)
    ) u_entry (
        .i_clk                   (i_clk),
        .i_rst_n                 (i_rst_n),
        .i_allocate              (allocate[entry]),
        .i_allocate_info         (allocate_info),
        .i_allocate_victim       (allocate_victim),
        .i_allocate_failed       (!allocate_victim && admit_failed),
        .i_allocate_head         (!allocate_victim && admit_head),
        .i_allocate_prev         (admit_prev),
        .i_allocate_id_pred_valid(!allocate_victim && admit_id_pred_valid),
        .i_allocate_id_pred      (admit_id_pred[INDEX_WIDTH-1:0]),
        .i_allocate_filter_busy  (allocate_admit && speculative_accept[admit_bank]),
        .i_lose_tail             (lose_tail_entry),
        .i_lose_id_tail          (lose_id_tail),
        .i_place_self            (place_self),
        .i_place_head            (place_head),
        .i_place_tail            (place_tail),
        .i_place_prev            (place_prev),
        .i_demote                (demote_entry),
        .i_relink                (relink_entry),
        .i_new_prev              (new_prev),
        .i_release_vector        (release_vector),
        .i_started_vector        (started_vector),
        .i_issued_vector         (issued_vector),
        .i_filter_pick           (filter_pick_entry),
        .i_filter_accept         (filter_accept_entry),
        .i_filter_cancel         (filter_cancel_entry),
        .i_filter_response       (filter_response_entry),
        .i_filter_response_data  (filter_response_data),
        .i_claim_budget          (claim_budget),
        .i_fast_snoop            (fast_snoop_entry),
        .i_fast_read             (fast_read_entry),
        .i_clear_done            (clear_done_entry),
        .i_snoop_pick            (snoop_pick_entry),
        .i_snoop_issue           (snoop_issue_entry),
        .i_snoop_done            (snoop_done_entry),
        .i_snoop_data_seen       (i_snoop_done.data_seen),
        .i_snoop_pass_dirty      (i_snoop_done.pass_dirty_seen),
        .i_snoop_dirty_dropped   (i_snoop_done.dirty_dropped),
        .i_snoop_error_count     (i_snoop_done.error_count),
        .i_snoop_error_cluster   (i_snoop_done.error_cluster),
        .i_snoop_data_pending    (i_snoop_data_pending[entry]),
        .i_mem_pick              (mem_pick_entry),
        .i_mem_issue             (mem_issue_entry),
        .i_mem_read_done         (mem_read_done_entry),
        .i_mem_write_posted      (mem_write_posted_entry),
        .i_mem_write_done        (mem_write_done_entry),
        .i_mem_error             (mem_error_entry),
        .i_w_done                (w_done_entry),
        .i_error_reported        (report_grant[entry]),
        .i_stream_pick           (stream_pick_entry),
        .i_stream_issue          (stream_issue_entry),
        .i_read_last             (read_last_entry),
        .i_b_pick                (b_pick_entry),
        .i_b_sent                (b_sent_entry),
        .i_ack                   (ack_entry),
        .i_ack_sequence          (ack_sequence),
        .o_view                  (view[entry]),
        .o_info                  (info[entry]),
        .o_prev                  (prev[entry]),
        .o_filter_ready          (filter_ready[entry]),
        .o_snoop_ready           (snoop_ready[entry]),
        .o_mem_ready             (mem_ready[entry]),
        .o_clear_ready           (clear_ready[entry]),
        .o_stream_ready          (stream_ready[entry]),
        .o_b_ready               (b_ready[entry]),
        .o_snoop_job             (entry_job[entry]),
        .o_mem_request           (entry_mem[entry]),
        .o_stream                (entry_stream[entry]),
        .o_b                     (entry_b[entry]),
        .o_release               (release_vector[entry]),
        .o_free                  (free_vector[entry]),
        .o_claim_next            (claim_next[entry]),
        .o_final                 (final_vector[entry]),
        .o_ack_wait              (ack_wait[entry]),
        .o_ack_sequence          (ack_order[entry]),
        .o_stream_error          (stream_error[entry]),
        .o_error_report          (error_report[entry]),
        .o_error_kind            (error_kind[entry]),
        .o_error_port            (error_port[entry]),
        .o_error_count           (error_count[entry])
    );
  end

  // ==========================================================================
  // Port and cluster status
  // ==========================================================================

  always_comb begin
    o_cluster_busy = '0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      o_posted_owed[entry] = view[entry].posted_owed;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
        o_port_pending[port][entry] = view[entry].valid && !view[entry].victim &&
                                      port_select[entry][port] && !view[entry].response_done;
      end
    end
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
        if (view[entry].valid && !view[entry].victim && port_select[entry][cluster]) begin
          o_cluster_busy[cluster] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (2 * NUM_CLUSTERS + 2 ** SNOOP_ERROR_WIDTH - 1 < 2 ** ERROR_COUNT_WIDTH)
    else $fatal(1, "sal_tracker_table: error count too narrow");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stream_valid && !i_stream_ready |=> o_stream_valid && $stable(
      o_stream
  ))
  else $error("sal_tracker_table: stream changed before it was taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stream_valid |-> i_stream_ready)
  else $error("sal_tracker_table: stream waits on a full port");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    admit_fire && !admit_failed && !is_writeback_op(
      i_admit.opcode
  ) |-> int'(o_free_count) > NUM_RESERVED)
  else $error("sal_tracker_table: request admitted into the reserved trackers");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    admit_fire |-> int'(o_free_count) > NUM_VICTIM_RESERVED)
  else $error("sal_tracker_table: request admitted into the victim-only trackers");

  // At most one active tracker per line. The pairwise check is kept to the
  // small configurations because it grows with the square of the trackers.
  for (
      genvar first = 0; first < (NUM_TRACKERS <= 16 ? NUM_TRACKERS : 0); first++
  ) begin : g_line_check
    for (genvar second = first + 1; second < NUM_TRACKERS; second++) begin : g_pair
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        view[first].valid && view[first].in_queue && view[first].head &&
        view[second].valid && view[second].in_queue && view[second].head |->
          info[first].line != info[second].line)
      else $error("sal_tracker_table: trackers %0d and %0d both head one line", first, second);
    end
  end

  // No final response before collation
  for (genvar entry = 0; entry < NUM_TRACKERS; entry++) begin : g_final_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_done_valid[info[entry].port[PORT_INDEX_WIDTH-1:0]] &&
      i_read_done[info[entry].port[PORT_INDEX_WIDTH-1:0]].from_tracker &&
      i_read_done[info[entry].port[PORT_INDEX_WIDTH-1:0]].tracker == TRACKER_WIDTH'(entry) |->
        final_vector[entry])
    else $error("sal_tracker_table: R last of tracker %0d before collation", entry);
  end
`endif

endmodule
