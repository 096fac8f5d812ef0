// ============================================================================
// sal_tracker_array.sv : tracker slots with their schedulers and status
// ============================================================================

module sal_tracker_array
  import sal_pkg::*;
  import sal_tracker_pkg::*;
#(
    parameter  int NUM_CLUSTERS   = 4,
    parameter  int NUM_PORTS      = 7,
    parameter  int NUM_TRACKERS   = 64,
    localparam int INDEX_WIDTH    = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1,
    localparam int SEQUENCE_WIDTH = INDEX_WIDTH + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation
    input logic                                                  i_admit_fire,
    input sal_request_t                                          i_admit,
    input logic         [LINE_ADDR_WIDTH-1:0]                    i_admit_line,
    input logic         [  TRACKER_WIDTH-1:0]                    i_admit_tracker,
    input logic                                                  i_admit_failed,
    input logic                                                  i_admit_head,
    input logic                                                  i_admit_prev_valid,
    input logic         [  TRACKER_WIDTH-1:0]                    i_admit_prev,
    input logic                                                  i_admit_id_pred_valid,
    input logic         [  TRACKER_WIDTH-1:0]                    i_admit_id_pred,
    input logic                                                  i_admit_filter_busy,
    input logic         [      NUM_BANKS-1:0]                    i_victim_valid,
    input logic         [      NUM_BANKS-1:0][TRACKER_WIDTH-1:0] i_victim_tracker,
    input sal_victim_t  [      NUM_BANKS-1:0]                    i_victim,

    // Line queue links
    input logic [    NUM_BANKS-1:0] i_placed,
    input logic [TRACKER_WIDTH-1:0] i_placed_tracker,
    input logic                     i_placed_head,
    input logic                     i_placed_tail,
    input logic [TRACKER_WIDTH-1:0] i_placed_prev,
    input logic                     i_demote,
    input logic                     i_relink,
    input logic [TRACKER_WIDTH-1:0] i_relink_tracker,
    input logic                     i_lose_tail,
    input logic [TRACKER_WIDTH-1:0] i_head_tracker,

    // Filter and fast paths
    input logic             [NUM_BANKS-1:0]                    i_filter_load,
    input logic             [NUM_BANKS-1:0]                    i_filter_accept,
    input logic             [NUM_BANKS-1:0][TRACKER_WIDTH-1:0] i_filter_tracker,
    input logic             [NUM_BANKS-1:0]                    i_filter_cancel,
    input logic             [NUM_BANKS-1:0][TRACKER_WIDTH-1:0] i_cancel_tracker,
    input logic             [NUM_BANKS-1:0]                    i_sf_response_valid,
    input sal_sf_response_t [NUM_BANKS-1:0]                    i_sf_response,
    input logic             [NUM_BANKS-1:0]                    i_fast_snoop,
    input logic             [NUM_BANKS-1:0]                    i_fast_read,
    input logic                                                i_claim_budget,

    // Snoops and memory
    input logic                                                   i_snoop_load,
    input logic                                                   i_snoop_accept,
    input logic            [TRACKER_WIDTH-1:0]                    i_snoop_tracker,
    input logic                                                   i_snoop_done_valid,
    input sal_snoop_done_t                                        i_snoop_done,
    input logic            [ NUM_TRACKERS-1:0]                    i_snoop_data_pending,
    input logic            [    NUM_BANKS-1:0]                    i_mem_load,
    input logic            [    NUM_BANKS-1:0]                    i_mem_accept,
    input logic            [    NUM_BANKS-1:0][TRACKER_WIDTH-1:0] i_mem_tracker,
    input logic            [    NUM_BANKS-1:0]                    i_mem_read_done_valid,
    input sal_mem_event_t  [    NUM_BANKS-1:0]                    i_mem_read_done,
    input logic            [    NUM_BANKS-1:0]                    i_mem_write_done_valid,
    input sal_mem_event_t  [    NUM_BANKS-1:0]                    i_mem_write_done,
    input logic            [    NUM_BANKS-1:0]                    i_mem_write_posted_valid,
    input sal_mem_event_t  [    NUM_BANKS-1:0]                    i_mem_write_posted,

    // Ports and acknowledges
    input logic           [   NUM_PORTS-1:0]                     i_write_done_valid,
    input logic           [   NUM_PORTS-1:0][ TRACKER_WIDTH-1:0] i_write_done_tracker,
    input logic           [   NUM_PORTS-1:0]                     i_read_done_valid,
    input sal_read_done_t [   NUM_PORTS-1:0]                     i_read_done,
    input logic           [   NUM_PORTS-1:0]                     i_b_sent,
    input logic           [   NUM_PORTS-1:0][ TRACKER_WIDTH-1:0] i_b_sent_tracker,
    input logic           [   NUM_PORTS-1:0]                     i_mbd_b_valid,
    input logic           [NUM_CLUSTERS-1:0]                     i_rack,
    input logic           [NUM_CLUSTERS-1:0][SEQUENCE_WIDTH-1:0] i_rack_head,
    input logic           [NUM_CLUSTERS-1:0][SEQUENCE_WIDTH-1:0] i_rack_tail,
    input logic           [NUM_CLUSTERS-1:0]                     i_wack,
    input logic           [NUM_CLUSTERS-1:0][SEQUENCE_WIDTH-1:0] i_wack_head,
    input logic           [NUM_CLUSTERS-1:0][SEQUENCE_WIDTH-1:0] i_wack_tail,
    input logic           [NUM_TRACKERS-1:0]                     i_error_reported,

    // Scheduler rooms
    input  logic [NUM_CLUSTERS-1:0] i_snoop_room,
    input  logic [NUM_CLUSTERS-1:0] i_snoop_room_2,
    output logic [MAX_CLUSTERS-1:0] o_fast_snoop_room,
    input  logic [   NUM_PORTS-1:0] i_stream_room,
    input  logic                    i_mbd_stream_valid,
    input  logic [  PORT_WIDTH-1:0] i_mbd_stream_port,
    input  logic [   NUM_PORTS-1:0] i_b_port_free,

    // Scheduler picks
    output logic   [    NUM_BANKS-1:0]                    o_filter_pick_valid,
    output logic   [    NUM_BANKS-1:0][TRACKER_WIDTH-1:0] o_filter_pick,
    output logic   [    NUM_BANKS-1:0][ NUM_TRACKERS-1:0] o_filter_grant,
    output logic   [    NUM_BANKS-1:0]                    o_mem_pick_valid,
    output logic   [    NUM_BANKS-1:0][ NUM_TRACKERS-1:0] o_mem_grant,
    output logic                                          o_snoop_pick_valid,
    output logic   [ NUM_TRACKERS-1:0]                    o_snoop_grant,
    output logic                                          o_b_pick_valid,
    output logic   [TRACKER_WIDTH-1:0]                    o_b_pick,
    output logic   [   PORT_WIDTH-1:0]                    o_b_pick_port,
    output sal_b_t                                        o_b_pick_response,

    // Tracker state
    output sal_tracker_view_t [NUM_TRACKERS-1:0]                        o_view,
    output sal_tracker_info_t [NUM_TRACKERS-1:0]                        o_info,
    output logic              [NUM_TRACKERS-1:0][    TRACKER_WIDTH-1:0] o_prev,
    output logic              [NUM_TRACKERS-1:0]                        o_started_now,
    output sal_snoop_job_t    [NUM_TRACKERS-1:0]                        o_snoop_job,
    output sal_mem_request_t  [NUM_TRACKERS-1:0]                        o_mem_request,
    output logic              [NUM_TRACKERS-1:0]                        o_release,
    output logic              [NUM_TRACKERS-1:0]                        o_free,
    output logic              [NUM_TRACKERS-1:0]                        o_claim_next,
    output logic              [NUM_TRACKERS-1:0]                        o_final,
    output logic              [NUM_TRACKERS-1:0]                        o_stream_error,
    output logic              [NUM_TRACKERS-1:0]                        o_error_report,
    output sal_error_kind_e   [NUM_TRACKERS-1:0]                        o_error_kind,
    output logic              [NUM_TRACKERS-1:0][       PORT_WIDTH-1:0] o_error_port,
    output logic              [NUM_TRACKERS-1:0][SNOOP_ERROR_WIDTH-1:0] o_error_count,

    // Line clears and R streams
    output logic                                 o_line_clear_valid,
    output logic             [TRACKER_WIDTH-1:0] o_line_clear_tracker,
    output logic                                 o_stream_valid,
    input  logic                                 i_stream_ready,
    output sal_read_stream_t                     o_stream,

    // Port and cluster status
    output logic [   NUM_PORTS-1:0][NUM_TRACKERS-1:0] o_port_pending,
    output logic [NUM_TRACKERS-1:0]                   o_posted_owed,
    output logic [NUM_CLUSTERS-1:0]                   o_cluster_busy
);

  localparam int PORT_INDEX_WIDTH = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;

  // Address and error arrive decoded, and the domain is settled in the ingress
  logic unused_admit;
  assign unused_admit = ^{i_admit.addr, i_admit.error, i_admit.domain};

  // ==========================================================================
  // Tracker state
  // ==========================================================================

  logic             [NUM_TRACKERS-1:0]                filter_ready;
  logic             [NUM_TRACKERS-1:0]                snoop_ready;
  logic             [NUM_TRACKERS-1:0]                mem_ready;
  logic             [NUM_TRACKERS-1:0]                stream_ready;
  logic             [NUM_TRACKERS-1:0]                b_ready;
  logic             [NUM_TRACKERS-1:0]                clear_ready;
  sal_read_stream_t [NUM_TRACKERS-1:0]                entry_stream;
  logic             [NUM_TRACKERS-1:0]                started_vector;
  logic             [NUM_TRACKERS-1:0]                issued_vector;
  logic             [NUM_TRACKERS-1:0]                allocate;
  sal_b_t           [NUM_TRACKERS-1:0]                entry_b;

  // Port of each tracker, decoded once for the per-port selects
  logic             [NUM_TRACKERS-1:0][NUM_PORTS-1:0] port_select;

  always_comb begin
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      started_vector[entry] = o_view[entry].started;
      issued_vector[entry]  = o_view[entry].response_issued;
      for (int port = 0; port < NUM_PORTS; port++) begin
        port_select[entry][port] = o_info[entry].port == PORT_WIDTH'(port);
      end
    end
  end

  // Request fields of an admission and of each bank's victim
  sal_tracker_info_t                 admit_info;
  sal_tracker_info_t [NUM_BANKS-1:0] victim_info;

  always_comb begin
    admit_info.port           = i_admit.port;
    admit_info.is_write       = i_admit.is_write;
    admit_info.id             = i_admit.id;
    admit_info.opcode         = i_admit.opcode;
    admit_info.line           = i_admit_line;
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
  // Schedulers
  // ==========================================================================

  logic [NUM_TRACKERS-1:0]                   bank_vector;
  logic [NUM_TRACKERS-1:0][MAX_CLUSTERS-1:0] job_targets;
  logic                                      stream_pick_valid;
  logic [NUM_TRACKERS-1:0]                   stream_grant;
  logic                                      b_pick_valid;
  logic [NUM_TRACKERS-1:0]                   b_grant;

  always_comb begin
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      bank_vector[entry] = o_info[entry].line[0];
      job_targets[entry] = o_snoop_job[entry].targets;
    end
  end

  sal_tracker_sched #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .NUM_PORTS   (NUM_PORTS),
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_sched (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_allocate        (allocate),
      .i_filter_ready    (filter_ready),
      .i_mem_ready       (mem_ready),
      .i_snoop_ready     (snoop_ready),
      .i_stream_ready    (stream_ready),
      .i_b_ready         (b_ready),
      .i_final           (o_final),
      .i_bank            (bank_vector),
      .i_port_select     (port_select),
      .i_targets         (job_targets),
      .i_snoop_room      (i_snoop_room),
      .i_snoop_room_2    (i_snoop_room_2),
      .o_fast_snoop_room (o_fast_snoop_room),
      .i_stream_room     (i_stream_room),
      .i_mbd_stream_valid(i_mbd_stream_valid),
      .i_mbd_stream_port (i_mbd_stream_port),
      .i_b_port_free     (i_b_port_free),
      .o_filter_valid    (o_filter_pick_valid),
      .o_filter_pick     (o_filter_pick),
      .o_filter_grant    (o_filter_grant),
      .o_mem_valid       (o_mem_pick_valid),
      .o_mem_grant       (o_mem_grant),
      .o_snoop_valid     (o_snoop_pick_valid),
      .o_snoop_grant     (o_snoop_grant),
      .o_stream_valid    (stream_pick_valid),
      .o_stream_grant    (stream_grant),
      .o_b_valid         (b_pick_valid),
      .o_b_pick          (o_b_pick),
      .o_b_grant         (b_grant)
  );

  // ==========================================================================
  // Line clears and R streams
  // ==========================================================================

  logic                     victim_clear;
  logic [TRACKER_WIDTH-1:0] clear_index;
  logic                     stream_load;
  logic                     stream_accept;

  sal_tracker_buffer #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_buffer (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_admit_fire        (i_admit_fire),
      .i_admit_tracker     (i_admit_tracker),
      .i_clear_ready       (clear_ready),
      .o_victim_clear      (victim_clear),
      .o_clear_index       (clear_index),
      .o_line_clear_valid  (o_line_clear_valid),
      .o_line_clear_tracker(o_line_clear_tracker),
      .i_stream_pick_valid (stream_pick_valid),
      .i_stream_grant      (stream_grant),
      .i_entry_stream      (entry_stream),
      .o_stream_load       (stream_load),
      .o_stream_accept     (stream_accept),
      .o_stream_valid      (o_stream_valid),
      .i_stream_ready      (i_stream_ready),
      .o_stream            (o_stream)
  );

  // ==========================================================================
  // B pick
  // ==========================================================================

  always_comb begin
    o_b_pick_port     = '0;
    o_b_pick_response = '0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      o_b_pick_port = o_b_pick_port | (o_info[entry].port & {PORT_WIDTH{b_grant[entry]}});
      o_b_pick_response = o_b_pick_response | (entry_b[entry] & {$bits(sal_b_t) {b_grant[entry]}});
    end
  end

  // A B of sal_mbd takes its port ahead of the tracker picked for it, which
  // then stays queued. The pick does not look at sal_mbd, so that the READY
  // returned to sal_mbd comes from the buffer alone.
  logic b_pick_taken;

  always_comb begin
    b_pick_taken = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_mbd_b_valid[port] && o_b_pick_port == PORT_WIDTH'(port)) begin
        b_pick_taken = 1'b0;
      end
    end
  end

  assign o_b_pick_valid = b_pick_valid && b_pick_taken;

  // ==========================================================================
  // Trackers
  // ==========================================================================

  for (genvar entry = 0; entry < NUM_TRACKERS; entry++) begin : g_entry
    logic [NUM_BANKS-1:0] filter_grant_entry;
    logic [NUM_BANKS-1:0] mem_grant_entry;

    always_comb begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        filter_grant_entry[bank] = o_filter_grant[bank][entry];
        mem_grant_entry[bank]    = o_mem_grant[bank][entry];
      end
    end

    sal_tracker_slot #(
        .NUM_CLUSTERS(NUM_CLUSTERS),
        .NUM_PORTS   (NUM_PORTS),
        .NUM_TRACKERS(NUM_TRACKERS),
        .INDEX       (entry)
    ) u_slot (
        .i_clk                   (i_clk),
        .i_rst_n                 (i_rst_n),
        .i_admit_fire            (i_admit_fire),
        .i_admit_tracker         (i_admit_tracker),
        .i_admit_info            (admit_info),
        .i_admit_failed          (i_admit_failed),
        .i_admit_head            (i_admit_head),
        .i_admit_prev_valid      (i_admit_prev_valid),
        .i_admit_prev            (i_admit_prev),
        .i_admit_id_pred_valid   (i_admit_id_pred_valid),
        .i_admit_id_pred         (i_admit_id_pred),
        .i_admit_filter_busy     (i_admit_filter_busy),
        .i_victim_valid          (i_victim_valid),
        .i_victim_tracker        (i_victim_tracker),
        .i_victim_info           (victim_info),
        .o_allocate              (allocate[entry]),
        .i_placed                (i_placed != '0),
        .i_placed_tracker        (i_placed_tracker),
        .i_placed_head           (i_placed_head),
        .i_placed_tail           (i_placed_tail),
        .i_placed_prev           (i_placed_prev),
        .i_demote                (i_demote),
        .i_relink                (i_relink),
        .i_relink_tracker        (i_relink_tracker),
        .i_lose_tail             (i_lose_tail),
        .i_head_tracker          (i_head_tracker),
        .i_release_vector        (o_release),
        .i_started_vector        (started_vector),
        .i_issued_vector         (issued_vector),
        .i_filter_load           (i_filter_load),
        .i_filter_grant          (filter_grant_entry),
        .i_filter_accept         (i_filter_accept),
        .i_filter_tracker        (i_filter_tracker),
        .i_filter_cancel         (i_filter_cancel),
        .i_cancel_tracker        (i_cancel_tracker),
        .i_sf_response_valid     (i_sf_response_valid),
        .i_sf_response           (i_sf_response),
        .i_fast_snoop            (i_fast_snoop),
        .i_fast_read             (i_fast_read),
        .i_claim_budget          (i_claim_budget),
        .i_victim_clear          (victim_clear),
        .i_clear_index           (clear_index),
        .i_snoop_load            (i_snoop_load),
        .i_snoop_grant           (o_snoop_grant[entry]),
        .i_snoop_accept          (i_snoop_accept),
        .i_snoop_tracker         (i_snoop_tracker),
        .i_snoop_done_valid      (i_snoop_done_valid),
        .i_snoop_done            (i_snoop_done),
        .i_snoop_data_pending    (i_snoop_data_pending[entry]),
        .i_mem_load              (i_mem_load),
        .i_mem_grant             (mem_grant_entry),
        .i_mem_accept            (i_mem_accept),
        .i_mem_tracker           (i_mem_tracker),
        .i_mem_read_done_valid   (i_mem_read_done_valid),
        .i_mem_read_done         (i_mem_read_done),
        .i_mem_write_done_valid  (i_mem_write_done_valid),
        .i_mem_write_done        (i_mem_write_done),
        .i_mem_write_posted_valid(i_mem_write_posted_valid),
        .i_mem_write_posted      (i_mem_write_posted),
        .i_stream_load           (stream_load),
        .i_stream_grant          (stream_grant[entry]),
        .i_stream_accept         (stream_accept),
        .i_stream_tracker        (o_stream.tracker),
        .i_b_pick                (b_grant[entry] && b_pick_taken),
        .i_write_done_valid      (i_write_done_valid),
        .i_write_done_tracker    (i_write_done_tracker),
        .i_read_done_valid       (i_read_done_valid),
        .i_read_done             (i_read_done),
        .i_b_sent                (i_b_sent),
        .i_b_sent_tracker        (i_b_sent_tracker),
        .i_port_select           (port_select[entry]),
        .i_rack                  (i_rack),
        .i_rack_head             (i_rack_head),
        .i_rack_tail             (i_rack_tail),
        .i_wack                  (i_wack),
        .i_wack_head             (i_wack_head),
        .i_wack_tail             (i_wack_tail),
        .i_error_reported        (i_error_reported[entry]),
        .o_view                  (o_view[entry]),
        .o_info                  (o_info[entry]),
        .o_prev                  (o_prev[entry]),
        .o_started_now           (o_started_now[entry]),
        .o_filter_ready          (filter_ready[entry]),
        .o_snoop_ready           (snoop_ready[entry]),
        .o_mem_ready             (mem_ready[entry]),
        .o_clear_ready           (clear_ready[entry]),
        .o_stream_ready          (stream_ready[entry]),
        .o_b_ready               (b_ready[entry]),
        .o_snoop_job             (o_snoop_job[entry]),
        .o_mem_request           (o_mem_request[entry]),
        .o_stream                (entry_stream[entry]),
        .o_b                     (entry_b[entry]),
        .o_release               (o_release[entry]),
        .o_free                  (o_free[entry]),
        .o_claim_next            (o_claim_next[entry]),
        .o_final                 (o_final[entry]),
        .o_stream_error          (o_stream_error[entry]),
        .o_error_report          (o_error_report[entry]),
        .o_error_kind            (o_error_kind[entry]),
        .o_error_port            (o_error_port[entry]),
        .o_error_count           (o_error_count[entry])
    );
  end

  // ==========================================================================
  // Port and cluster status
  // ==========================================================================

  always_comb begin
    o_cluster_busy = '0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      o_posted_owed[entry] = o_view[entry].posted_owed;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
        o_port_pending[port][entry] = o_view[entry].valid && !o_view[entry].victim &&
                                      port_select[entry][port] && !o_view[entry].response_done;
      end
    end
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
        if (o_view[entry].valid && !o_view[entry].victim && port_select[entry][cluster]) begin
          o_cluster_busy[cluster] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // No final response before collation
  for (genvar entry = 0; entry < NUM_TRACKERS; entry++) begin : g_final_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_done_valid[o_info[entry].port[PORT_INDEX_WIDTH-1:0]] &&
      i_read_done[o_info[entry].port[PORT_INDEX_WIDTH-1:0]].from_tracker &&
      i_read_done[o_info[entry].port[PORT_INDEX_WIDTH-1:0]].tracker == TRACKER_WIDTH'(entry) |->
        o_final[entry])
    else $error("sal_tracker_array: R last of tracker %0d before collation", entry);
  end
`endif

endmodule
