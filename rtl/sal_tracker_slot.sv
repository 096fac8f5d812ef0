// ============================================================================
// sal_tracker_slot.sv : one tracker with the events addressed to it
// ============================================================================

module sal_tracker_slot
  import sal_pkg::*;
  import sal_tracker_pkg::*;
#(
    parameter  int NUM_CLUSTERS   = 4,
    parameter  int NUM_PORTS      = 7,
    parameter  int NUM_TRACKERS   = 64,
    parameter  int INDEX          = 0,
    localparam int INDEX_WIDTH    = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1,
    localparam int SEQUENCE_WIDTH = INDEX_WIDTH + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation
    input  logic                                         i_admit_fire,
    input  logic              [  TRACKER_WIDTH-1:0]      i_admit_tracker,
    input  sal_tracker_info_t                            i_admit_info,
    input  logic                                         i_admit_failed,
    input  logic                                         i_admit_head,
    input  logic                                         i_admit_prev_valid,
    input  logic              [  TRACKER_WIDTH-1:0]      i_admit_prev,
    input  logic                                         i_admit_id_pred_valid,
    input  logic              [  TRACKER_WIDTH-1:0]      i_admit_id_pred,
    input  logic                                         i_admit_filter_busy,
    input  logic              [      NUM_BANKS-1:0]      i_victim_valid,
    input  logic              [      NUM_BANKS-1:0][TRACKER_WIDTH-1:0] i_victim_tracker,
    input  sal_tracker_info_t [      NUM_BANKS-1:0]      i_victim_info,
    output logic                                         o_allocate,

    // Line queue links
    input logic                     i_placed,
    input logic [TRACKER_WIDTH-1:0] i_placed_tracker,
    input logic                     i_placed_head,
    input logic                     i_placed_tail,
    input logic [TRACKER_WIDTH-1:0] i_placed_prev,
    input logic                     i_demote,
    input logic                     i_relink,
    input logic [TRACKER_WIDTH-1:0] i_relink_tracker,
    input logic                     i_lose_tail,
    input logic [TRACKER_WIDTH-1:0] i_head_tracker,
    input logic [ NUM_TRACKERS-1:0] i_release_vector,
    input logic [ NUM_TRACKERS-1:0] i_started_vector,
    input logic [ NUM_TRACKERS-1:0] i_issued_vector,

    // Filter and fast paths
    input logic             [NUM_BANKS-1:0]                    i_filter_load,
    input logic             [NUM_BANKS-1:0]                    i_filter_grant,
    input logic             [NUM_BANKS-1:0]                    i_filter_accept,
    input logic             [NUM_BANKS-1:0][TRACKER_WIDTH-1:0] i_filter_tracker,
    input logic             [NUM_BANKS-1:0]                    i_filter_cancel,
    input logic             [NUM_BANKS-1:0][TRACKER_WIDTH-1:0] i_cancel_tracker,
    input logic             [NUM_BANKS-1:0]                    i_sf_response_valid,
    input sal_sf_response_t [NUM_BANKS-1:0]                    i_sf_response,
    input logic             [NUM_BANKS-1:0]                    i_fast_snoop,
    input logic             [NUM_BANKS-1:0]                    i_fast_read,
    input logic                                                i_claim_budget,

    // Line clears, snoops and memory
    input logic                                     i_victim_clear,
    input logic            [   TRACKER_WIDTH-1:0]   i_clear_index,
    input logic                                     i_snoop_load,
    input logic                                     i_snoop_grant,
    input logic                                     i_snoop_accept,
    input logic            [   TRACKER_WIDTH-1:0]   i_snoop_tracker,
    input logic                                     i_snoop_done_valid,
    input sal_snoop_done_t                          i_snoop_done,
    input logic                                     i_snoop_data_pending,
    input logic            [       NUM_BANKS-1:0]   i_mem_load,
    input logic            [       NUM_BANKS-1:0]   i_mem_grant,
    input logic            [       NUM_BANKS-1:0]   i_mem_accept,
    input logic            [       NUM_BANKS-1:0][TRACKER_WIDTH-1:0] i_mem_tracker,
    input logic            [       NUM_BANKS-1:0]   i_mem_read_done_valid,
    input sal_mem_event_t  [       NUM_BANKS-1:0]   i_mem_read_done,
    input logic            [       NUM_BANKS-1:0]   i_mem_write_done_valid,
    input sal_mem_event_t  [       NUM_BANKS-1:0]   i_mem_write_done,
    input logic            [       NUM_BANKS-1:0]   i_mem_write_posted_valid,
    input sal_mem_event_t  [       NUM_BANKS-1:0]   i_mem_write_posted,

    // Ports and acknowledges
    input logic                                         i_stream_load,
    input logic                                         i_stream_grant,
    input logic                                         i_stream_accept,
    input logic           [   TRACKER_WIDTH-1:0]        i_stream_tracker,
    input logic                                         i_b_pick,
    input logic           [       NUM_PORTS-1:0]        i_write_done_valid,
    input logic           [       NUM_PORTS-1:0][TRACKER_WIDTH-1:0] i_write_done_tracker,
    input logic           [       NUM_PORTS-1:0]        i_read_done_valid,
    input sal_read_done_t [       NUM_PORTS-1:0]        i_read_done,
    input logic           [       NUM_PORTS-1:0]        i_b_sent,
    input logic           [       NUM_PORTS-1:0][TRACKER_WIDTH-1:0] i_b_sent_tracker,
    input logic           [       NUM_PORTS-1:0]        i_port_select,
    input logic           [    NUM_CLUSTERS-1:0]        i_rack,
    input logic           [    NUM_CLUSTERS-1:0][SEQUENCE_WIDTH-1:0] i_rack_head,
    input logic           [    NUM_CLUSTERS-1:0][SEQUENCE_WIDTH-1:0] i_rack_tail,
    input logic           [    NUM_CLUSTERS-1:0]        i_wack,
    input logic           [    NUM_CLUSTERS-1:0][SEQUENCE_WIDTH-1:0] i_wack_head,
    input logic           [    NUM_CLUSTERS-1:0][SEQUENCE_WIDTH-1:0] i_wack_tail,
    input logic                                         i_error_reported,

    // Tracker state
    output sal_tracker_view_t                         o_view,
    output sal_tracker_info_t                         o_info,
    output logic              [    TRACKER_WIDTH-1:0] o_prev,
    output logic                                      o_started_now,
    output logic                                      o_filter_ready,
    output logic                                      o_snoop_ready,
    output logic                                      o_mem_ready,
    output logic                                      o_clear_ready,
    output logic                                      o_stream_ready,
    output logic                                      o_b_ready,
    output sal_snoop_job_t                            o_snoop_job,
    output sal_mem_request_t                          o_mem_request,
    output sal_read_stream_t                          o_stream,
    output sal_b_t                                    o_b,
    output logic                                      o_release,
    output logic                                      o_free,
    output logic                                      o_claim_next,
    output logic                                      o_final,
    output logic                                      o_stream_error,
    output logic                                      o_error_report,
    output sal_error_kind_e                           o_error_kind,
    output logic              [       PORT_WIDTH-1:0] o_error_port,
    output logic              [SNOOP_ERROR_WIDTH-1:0] o_error_count
);

  localparam logic [TRACKER_WIDTH-1:0] SELF = TRACKER_WIDTH'(INDEX);

  // Shared data of a snoop is settled in the filter response
  logic unused_done;
  assign unused_done = i_snoop_done.shared_seen;

  // ==========================================================================
  // Allocation and links
  // ==========================================================================

  logic              allocate_admit;
  logic              allocate_victim;
  sal_tracker_info_t allocate_info;
  logic              lose_tail;
  logic              lose_id_tail;

  // The admission decision only enables the load, so that its fanout stays
  // off the admission READY path
  always_comb begin
    logic              [NUM_BANKS-1:0] victim_select;
    sal_tracker_info_t                 victim_info;

    allocate_admit = i_admit_fire && i_admit_tracker == SELF;
    victim_info    = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      victim_select[bank] = i_victim_valid[bank] && i_victim_tracker[bank] == SELF;
      victim_info = victim_info |
          (i_victim_info[bank] & {$bits(sal_tracker_info_t) {victim_select[bank]}});
    end
    allocate_victim = victim_select != '0;
    allocate_info   = allocate_victim ? victim_info : i_admit_info;
  end

  assign o_allocate = allocate_admit || allocate_victim;

  assign lose_tail = (i_admit_fire && i_admit_prev_valid && i_admit_prev == SELF) ||
                     (i_lose_tail && i_head_tracker == SELF);
  assign lose_id_tail = i_admit_fire && i_admit_id_pred_valid && i_admit_id_pred == SELF;

  // ==========================================================================
  // Filter, snoop and memory events
  // ==========================================================================

  logic             filter_pick_entry;
  logic             filter_accept_entry;
  logic             filter_cancel_entry;
  logic             filter_response_entry;
  sal_sf_response_t filter_response_data;
  logic             fast_snoop_entry;
  logic             fast_read_entry;
  logic             mem_pick_entry;
  logic             mem_issue_entry;
  logic             mem_read_done_entry;
  logic             mem_write_posted_entry;
  logic             mem_write_done_entry;
  logic             mem_error_entry;
  logic             snoop_issue_entry;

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
      if (i_filter_load[bank] && i_filter_grant[bank]) begin
        filter_pick_entry = 1'b1;
      end
      if (i_filter_accept[bank] && i_filter_tracker[bank] == SELF) begin
        filter_accept_entry = 1'b1;
      end
      if (i_filter_cancel[bank] && i_cancel_tracker[bank] == SELF) begin
        filter_cancel_entry = 1'b1;
      end
      if (i_sf_response_valid[bank] && i_sf_response[bank].tracker == SELF) begin
        filter_response_entry = 1'b1;
        filter_response_data  = i_sf_response[bank];
        fast_snoop_entry      = i_fast_snoop[bank];
        fast_read_entry       = i_fast_read[bank];
      end
      if (i_mem_load[bank] && i_mem_grant[bank]) begin
        mem_pick_entry = 1'b1;
      end
      if (i_mem_accept[bank] && i_mem_tracker[bank] == SELF) begin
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

  assign snoop_issue_entry = i_snoop_accept && i_snoop_tracker == SELF;
  assign o_started_now     = o_view.started || snoop_issue_entry || mem_issue_entry;

  // ==========================================================================
  // Port and cluster events
  // ==========================================================================

  logic w_done_entry;
  logic read_last_entry;
  logic b_sent_entry;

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
      if (i_b_sent[port] && i_b_sent_tracker[port] == SELF) begin
        b_sent_entry = 1'b1;
      end
    end
  end

  // Own cluster and channel of the acknowledge order
  logic                      ack_wait;
  logic [SEQUENCE_WIDTH-1:0] ack_order;
  logic                      ack_entry;
  logic [SEQUENCE_WIDTH-1:0] ack_sequence;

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
      read_tail  = read_tail | (i_rack_tail[cluster] & {SEQUENCE_WIDTH{i_port_select[cluster]}});
      write_tail = write_tail | (i_wack_tail[cluster] & {SEQUENCE_WIDTH{i_port_select[cluster]}});
      read_head  = read_head | (i_rack_head[cluster] & {SEQUENCE_WIDTH{i_port_select[cluster]}});
      write_head = write_head | (i_wack_head[cluster] & {SEQUENCE_WIDTH{i_port_select[cluster]}});
      read_ack   = read_ack || (i_rack[cluster] && i_port_select[cluster]);
      write_ack  = write_ack || (i_wack[cluster] && i_port_select[cluster]);
    end
    ack_sequence = o_info.is_write ? write_tail : read_tail;
    ack_entry    = ack_wait && (o_info.is_write ? write_ack : read_ack) &&
                   ack_order == (o_info.is_write ? write_head : read_head);
  end

  // ==========================================================================
  // Tracker
  // ==========================================================================

  sal_tracker_entry #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .INDEX       (INDEX)
  ) u_entry (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_allocate              (o_allocate),
      .i_allocate_info         (allocate_info),
      .i_allocate_victim       (allocate_victim),
      .i_allocate_failed       (!allocate_victim && i_admit_failed),
      .i_allocate_head         (!allocate_victim && i_admit_head),
      .i_allocate_prev         (i_admit_prev),
      .i_allocate_id_pred_valid(!allocate_victim && i_admit_id_pred_valid),
      .i_allocate_id_pred      (i_admit_id_pred[INDEX_WIDTH-1:0]),
      .i_allocate_filter_busy  (allocate_admit && i_admit_filter_busy),
      .i_lose_tail             (lose_tail),
      .i_lose_id_tail          (lose_id_tail),
      .i_place_self            (i_placed && i_placed_tracker == SELF),
      .i_place_head            (i_placed_head),
      .i_place_tail            (i_placed_tail),
      .i_place_prev            (i_placed_prev),
      .i_demote                (i_demote && i_head_tracker == SELF),
      .i_relink                (i_relink && i_relink_tracker == SELF),
      .i_new_prev              (i_placed_tracker),
      .i_release_vector        (i_release_vector),
      .i_started_vector        (i_started_vector),
      .i_issued_vector         (i_issued_vector),
      .i_filter_pick           (filter_pick_entry),
      .i_filter_accept         (filter_accept_entry),
      .i_filter_cancel         (filter_cancel_entry),
      .i_filter_response       (filter_response_entry),
      .i_filter_response_data  (filter_response_data),
      .i_claim_budget          (i_claim_budget),
      .i_fast_snoop            (fast_snoop_entry),
      .i_fast_read             (fast_read_entry),
      .i_clear_done            (i_victim_clear && i_clear_index == SELF),
      .i_snoop_pick            (i_snoop_load && i_snoop_grant),
      .i_snoop_issue           (snoop_issue_entry),
      .i_snoop_done            (i_snoop_done_valid && i_snoop_done.tracker == SELF),
      .i_snoop_data_seen       (i_snoop_done.data_seen),
      .i_snoop_pass_dirty      (i_snoop_done.pass_dirty_seen),
      .i_snoop_dirty_dropped   (i_snoop_done.dirty_dropped),
      .i_snoop_error_count     (i_snoop_done.error_count),
      .i_snoop_error_cluster   (i_snoop_done.error_cluster),
      .i_snoop_data_pending    (i_snoop_data_pending),
      .i_mem_pick              (mem_pick_entry),
      .i_mem_issue             (mem_issue_entry),
      .i_mem_read_done         (mem_read_done_entry),
      .i_mem_write_posted      (mem_write_posted_entry),
      .i_mem_write_done        (mem_write_done_entry),
      .i_mem_error             (mem_error_entry),
      .i_w_done                (w_done_entry),
      .i_error_reported        (i_error_reported),
      .i_stream_pick           (i_stream_load && i_stream_grant),
      .i_stream_issue          (i_stream_accept && i_stream_tracker == SELF),
      .i_read_last             (read_last_entry),
      .i_b_pick                (i_b_pick),
      .i_b_sent                (b_sent_entry),
      .i_ack                   (ack_entry),
      .i_ack_sequence          (ack_sequence),
      .o_view                  (o_view),
      .o_info                  (o_info),
      .o_prev                  (o_prev),
      .o_filter_ready          (o_filter_ready),
      .o_snoop_ready           (o_snoop_ready),
      .o_mem_ready             (o_mem_ready),
      .o_clear_ready           (o_clear_ready),
      .o_stream_ready          (o_stream_ready),
      .o_b_ready               (o_b_ready),
      .o_snoop_job             (o_snoop_job),
      .o_mem_request           (o_mem_request),
      .o_stream                (o_stream),
      .o_b                     (o_b),
      .o_release               (o_release),
      .o_free                  (o_free),
      .o_claim_next            (o_claim_next),
      .o_final                 (o_final),
      .o_ack_wait              (ack_wait),
      .o_ack_sequence          (ack_order),
      .o_stream_error          (o_stream_error),
      .o_error_report          (o_error_report),
      .o_error_kind            (o_error_kind),
      .o_error_port            (o_error_port),
      .o_error_count           (o_error_count)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_allocate |-> !o_view.valid)
  else $error("sal_tracker_slot %0d: allocation of a tracker in use", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(allocate_admit && allocate_victim))
  else $error("sal_tracker_slot %0d: admission and victim allocated together", INDEX);
`endif

endmodule
