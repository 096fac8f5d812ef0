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
    input  logic             [ NUM_TRACKERS-1:0] i_fill_pending,

    // B channels and acknowledges
    output logic                [   NUM_PORTS-1:0] o_b_valid,
    input  logic                [   NUM_PORTS-1:0] i_b_ready,
    output sal_b_t              [   NUM_PORTS-1:0] o_b,
    input  logic                [   NUM_PORTS-1:0] i_mbd_b_valid,
    output logic                [   NUM_PORTS-1:0] o_mbd_b_ready,
    input  sal_write_response_t [   NUM_PORTS-1:0] i_mbd_b,
    output logic                [   NUM_PORTS-1:0] o_mbd_b_sent,
    input  logic                [NUM_CLUSTERS-1:0] i_rack,
    input  logic                [NUM_CLUSTERS-1:0] i_wack,
    input  logic                                   i_ack_enable,

    // Status
    output logic       [        NUM_PORTS-1:0][NUM_TRACKERS-1:0] o_port_pending,
    output logic       [     NUM_TRACKERS-1:0]                   o_posted_owed,
    output logic       [     NUM_CLUSTERS-1:0]                   o_cluster_busy,
    output logic                                                 o_error_valid,
    output logic       [ERROR_COUNT_WIDTH-1:0]                   o_error_count,
    output sal_error_t                                           o_error
);

  localparam int INDEX_WIDTH = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1;
  localparam int SEQUENCE_WIDTH = INDEX_WIDTH + 2;

  // Snoop targets and the broadcast choice are settled in the filter response,
  // and the domain in the ingress
  logic unused_inputs;
  assign unused_inputs = i_broadcast_mode ^ (^i_in_domain) ^ i_snoop_done.shared_seen;

  // ==========================================================================
  // Tracker state
  // ==========================================================================

  sal_tracker_view_t [   NUM_TRACKERS-1:0]                    view;
  sal_tracker_info_t [   NUM_TRACKERS-1:0]                    info;
  logic              [   NUM_TRACKERS-1:0][TRACKER_WIDTH-1:0] prev;
  logic              [   NUM_TRACKERS-1:0]                    release_vector;
  logic              [   NUM_TRACKERS-1:0]                    free_vector;
  logic              [   NUM_TRACKERS-1:0]                    claim_next;
  logic              [   NUM_TRACKERS-1:0]                    final_vector;
  logic              [   NUM_TRACKERS-1:0]                    stream_error;
  logic              [   NUM_TRACKERS-1:0]                    started_now;
  sal_snoop_job_t    [   NUM_TRACKERS-1:0]                    entry_job;
  sal_mem_request_t  [   NUM_TRACKERS-1:0]                    entry_mem;

  // Acknowledges count once the filter clear has ended
  logic              [   NUM_CLUSTERS-1:0]                    rack_open;
  logic              [   NUM_CLUSTERS-1:0]                    wack_open;
  assign rack_open = i_rack & {NUM_CLUSTERS{i_ack_enable}};
  assign wack_open = i_wack & {NUM_CLUSTERS{i_ack_enable}};

  // Snoop data and fill beats still to land keep their tracker and line
  logic              [   NUM_TRACKERS-1:0]                    line_data_pending;
  assign line_data_pending = i_snoop_data_pending | i_fill_pending;

  // ==========================================================================
  // Allocation and admission
  // ==========================================================================

  logic              [LINE_ADDR_WIDTH-1:0]                    admit_line;
  logic                                                       admit_bank;
  logic                                                       admit_failed;

  assign admit_line   = i_admit.addr[ADDR_WIDTH-1:LINE_OFFSET_WIDTH];
  assign admit_bank   = admit_line[0];
  assign admit_failed = i_admit.error != ERR_NONE;

  logic                                                             admit_fire;
  logic                                                             admit_head;
  logic                                                             admit_prev_valid;
  logic [TRACKER_WIDTH-1:0]                                         admit_prev;
  logic                                                             admit_id_pred_valid;
  logic [TRACKER_WIDTH-1:0]                                         admit_id_pred;
  logic                                                             admit_id_start_ok;
  logic [    NUM_BANKS-1:0][TRACKER_WIDTH-1:0]                      victim_tracker;
  logic [    NUM_BANKS-1:0][              1:0]                      pending_valid;
  logic [    NUM_BANKS-1:0][              1:0][LINE_ADDR_WIDTH-1:0] pending_line;
  logic                                                             claim_budget;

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
      .o_victim_placed (o_victim_placed),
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


  // ==========================================================================
  // Schedulers
  // ==========================================================================

  logic   [    NUM_BANKS-1:0]                    filter_pick_valid;
  logic   [    NUM_BANKS-1:0][TRACKER_WIDTH-1:0] filter_pick;
  logic   [    NUM_BANKS-1:0][ NUM_TRACKERS-1:0] filter_grant;
  logic   [    NUM_BANKS-1:0]                    mem_pick_valid;
  logic   [    NUM_BANKS-1:0][ NUM_TRACKERS-1:0] mem_grant;
  logic                                          snoop_pick_valid;
  logic   [ NUM_TRACKERS-1:0]                    snoop_grant;
  logic                                          b_pick_valid;
  logic   [TRACKER_WIDTH-1:0]                    b_pick;
  logic   [   PORT_WIDTH-1:0]                    b_pick_port;
  sal_b_t                                        b_pick_response;
  logic   [    NUM_PORTS-1:0]                    b_port_free;
  logic   [ MAX_CLUSTERS-1:0]                    fast_snoop_room;

  // ==========================================================================
  // Filter, snoop and memory issue
  // ==========================================================================

  logic   [ NUM_TRACKERS-1:0]                    head_vector;
  logic   [    NUM_BANKS-1:0]                    filter_load;
  logic   [    NUM_BANKS-1:0]                    filter_scheduled_accept;
  logic   [    NUM_BANKS-1:0][TRACKER_WIDTH-1:0] filter_tracker;
  logic   [    NUM_BANKS-1:0]                    filter_cancel_event;
  logic   [    NUM_BANKS-1:0][TRACKER_WIDTH-1:0] cancel_tracker;
  logic   [    NUM_BANKS-1:0]                    speculative_accept;
  logic   [    NUM_BANKS-1:0]                    fast_job_take;
  logic   [    NUM_BANKS-1:0]                    fast_read_take;
  logic                                          snoop_load;
  logic                                          snoop_scheduled_accept;
  logic   [TRACKER_WIDTH-1:0]                    snoop_tracker;
  logic   [    NUM_BANKS-1:0]                    mem_load;
  logic   [    NUM_BANKS-1:0]                    mem_scheduled_accept;
  logic   [    NUM_BANKS-1:0][TRACKER_WIDTH-1:0] mem_tracker;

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
      .i_filter_grant      (filter_grant),
      .i_snoop_pick_valid  (snoop_pick_valid),
      .i_snoop_grant       (snoop_grant),
      .i_mem_pick_valid    (mem_pick_valid),
      .i_mem_grant         (mem_grant),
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

  sal_tracker_ack #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .NUM_PORTS   (NUM_PORTS),
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_ack (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_pick_valid     (b_pick_valid),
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
      .o_mbd_b_sent     (o_mbd_b_sent),
      .i_read_done_valid(i_read_done_valid[NUM_CLUSTERS-1:0]),
      .i_rack           (rack_open),
      .i_wack           (wack_open),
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

  logic            [NUM_TRACKERS-1:0]                        error_report;
  sal_error_kind_e [NUM_TRACKERS-1:0]                        error_kind;
  logic            [NUM_TRACKERS-1:0][       PORT_WIDTH-1:0] error_port;
  logic            [NUM_TRACKERS-1:0][SNOOP_ERROR_WIDTH-1:0] error_count;
  logic            [NUM_TRACKERS-1:0]                        report_grant;

  sal_tracker_error #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_error (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_report         (error_report),
      .i_kind           (error_kind),
      .i_port           (error_port),
      .i_count          (error_count),
      .i_info           (info),
      .o_report_grant   (report_grant),
      .i_ack_error_valid(ack_error_valid),
      .i_ack_error_count(ack_error_count),
      .i_ack_error      (ack_error),
      .o_error_valid    (o_error_valid),
      .o_error_count    (o_error_count),
      .o_error          (o_error)
  );

  // ==========================================================================
  // Trackers
  // ==========================================================================

  sal_tracker_array #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .NUM_PORTS   (NUM_PORTS),
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_array (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_admit_fire            (admit_fire),
      .i_admit                 (i_admit),
      .i_admit_line            (admit_line),
      .i_admit_tracker         (o_admit_tracker),
      .i_admit_failed          (admit_failed),
      .i_admit_head            (admit_head),
      .i_admit_prev_valid      (admit_prev_valid),
      .i_admit_prev            (admit_prev),
      .i_admit_id_pred_valid   (admit_id_pred_valid),
      .i_admit_id_pred         (admit_id_pred),
      .i_admit_filter_busy     (speculative_accept[admit_bank]),
      .i_victim_valid          (i_victim_valid),
      .i_victim_tracker        (victim_tracker),
      .i_victim                (i_victim),
      .i_placed                (placed),
      .i_placed_tracker        (placed_tracker),
      .i_placed_head           (placed_head),
      .i_placed_tail           (placed_tail),
      .i_placed_prev           (placed_prev),
      .i_demote                (demote),
      .i_relink                (relink),
      .i_relink_tracker        (relink_tracker),
      .i_lose_tail             (lose_tail),
      .i_head_tracker          (head_tracker),
      .i_filter_load           (filter_load),
      .i_filter_accept         (filter_scheduled_accept),
      .i_filter_tracker        (filter_tracker),
      .i_filter_cancel         (filter_cancel_event),
      .i_cancel_tracker        (cancel_tracker),
      .i_sf_response_valid     (i_sf_response_valid),
      .i_sf_response           (i_sf_response),
      .i_fast_snoop            (fast_job_take),
      .i_fast_read             (fast_read_take),
      .i_claim_budget          (claim_budget),
      .i_snoop_load            (snoop_load),
      .i_snoop_accept          (snoop_scheduled_accept),
      .i_snoop_tracker         (snoop_tracker),
      .i_snoop_done_valid      (i_snoop_done_valid),
      .i_snoop_done            (i_snoop_done),
      .i_snoop_data_pending    (line_data_pending),
      .i_mem_load              (mem_load),
      .i_mem_accept            (mem_scheduled_accept),
      .i_mem_tracker           (mem_tracker),
      .i_mem_read_done_valid   (i_mem_read_done_valid),
      .i_mem_read_done         (i_mem_read_done),
      .i_mem_write_done_valid  (i_mem_write_done_valid),
      .i_mem_write_done        (i_mem_write_done),
      .i_mem_write_posted_valid(i_mem_write_posted_valid),
      .i_mem_write_posted      (i_mem_write_posted),
      .i_write_done_valid      (i_write_done_valid),
      .i_write_done_tracker    (i_write_done_tracker),
      .i_read_done_valid       (i_read_done_valid),
      .i_read_done             (i_read_done),
      .i_b_sent                (b_sent),
      .i_b_sent_tracker        (b_sent_tracker),
      .i_mbd_b_valid           (i_mbd_b_valid),
      .i_rack                  (rack),
      .i_rack_head             (rack_head),
      .i_rack_tail             (rack_tail),
      .i_wack                  (wack),
      .i_wack_head             (wack_head),
      .i_wack_tail             (wack_tail),
      .i_error_reported        (report_grant),
      .i_snoop_room            (i_snoop_room),
      .i_snoop_room_2          (i_snoop_room_2),
      .o_fast_snoop_room       (fast_snoop_room),
      .i_stream_room           (i_stream_room),
      .i_mbd_stream_valid      (i_mbd_stream_valid),
      .i_mbd_stream_port       (i_mbd_stream_port),
      .i_b_port_free           (b_port_free),
      .o_filter_pick_valid     (filter_pick_valid),
      .o_filter_pick           (filter_pick),
      .o_filter_grant          (filter_grant),
      .o_mem_pick_valid        (mem_pick_valid),
      .o_mem_grant             (mem_grant),
      .o_snoop_pick_valid      (snoop_pick_valid),
      .o_snoop_grant           (snoop_grant),
      .o_b_pick_valid          (b_pick_valid),
      .o_b_pick                (b_pick),
      .o_b_pick_port           (b_pick_port),
      .o_b_pick_response       (b_pick_response),
      .o_view                  (view),
      .o_info                  (info),
      .o_prev                  (prev),
      .o_started_now           (started_now),
      .o_snoop_job             (entry_job),
      .o_mem_request           (entry_mem),
      .o_release               (release_vector),
      .o_free                  (free_vector),
      .o_claim_next            (claim_next),
      .o_final                 (final_vector),
      .o_stream_error          (stream_error),
      .o_error_report          (error_report),
      .o_error_kind            (error_kind),
      .o_error_port            (error_port),
      .o_error_count           (error_count),
      .o_line_clear_valid      (o_line_clear_valid),
      .o_line_clear_tracker    (o_line_clear_tracker),
      .o_stream_valid          (o_stream_valid),
      .i_stream_ready          (i_stream_ready),
      .o_stream                (o_stream),
      .o_port_pending          (o_port_pending),
      .o_posted_owed           (o_posted_owed),
      .o_cluster_busy          (o_cluster_busy)
  );

  assign o_stream_final = final_vector;
  assign o_stream_error = stream_error;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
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
`endif

endmodule
