// ============================================================================
// sal_tracker_entry.sv : one transaction tracker and its state
// ============================================================================

module sal_tracker_entry
  import sal_pkg::*;
  import sal_tracker_pkg::*;
#(
    parameter  int NUM_CLUSTERS   = 4,
    parameter  int NUM_TRACKERS   = 64,
    parameter  int INDEX          = 0,
    localparam int INDEX_WIDTH    = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1,
    localparam int SEQUENCE_WIDTH = INDEX_WIDTH + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation
    input logic                                  i_allocate,
    input sal_tracker_info_t                     i_allocate_info,
    input logic                                  i_allocate_victim,
    input logic                                  i_allocate_failed,
    input logic                                  i_allocate_head,
    input logic              [TRACKER_WIDTH-1:0] i_allocate_prev,
    input logic                                  i_allocate_id_pred_valid,
    input logic              [  INDEX_WIDTH-1:0] i_allocate_id_pred,
    input logic                                  i_allocate_filter_busy,

    // Line queue and ID chain links
    input logic                     i_lose_tail,
    input logic                     i_lose_id_tail,
    input logic                     i_place_self,
    input logic                     i_place_head,
    input logic                     i_place_tail,
    input logic [TRACKER_WIDTH-1:0] i_place_prev,
    input logic                     i_demote,
    input logic                     i_relink,
    input logic [TRACKER_WIDTH-1:0] i_new_prev,
    input logic [ NUM_TRACKERS-1:0] i_release_vector,
    input logic [ NUM_TRACKERS-1:0] i_started_vector,
    input logic [ NUM_TRACKERS-1:0] i_issued_vector,

    // Filter op
    input logic             i_filter_pick,
    input logic             i_filter_accept,
    input logic             i_filter_cancel,
    input logic             i_filter_response,
    input sal_sf_response_t i_filter_response_data,
    input logic             i_claim_budget,
    input logic             i_fast_snoop,
    input logic             i_fast_read,

    // Snoops, memory and W data
    input logic i_clear_done,
    input logic i_snoop_pick,
    input logic i_snoop_issue,
    input logic i_snoop_done,
    input logic i_snoop_data_seen,
    input logic i_snoop_pass_dirty,
    input logic i_snoop_dirty_dropped,
    input sal_snoop_errors_t i_snoop_error_count,
    input logic [PORT_WIDTH-1:0] i_snoop_error_cluster,
    input logic i_snoop_data_pending,
    input logic i_mem_pick,
    input logic i_mem_issue,
    input logic i_mem_read_done,
    input logic i_mem_write_posted,
    input logic i_mem_write_done,
    input logic i_mem_error,
    input logic i_w_done,
    input logic i_error_reported,

    // Responses and acknowledges
    input logic                      i_stream_pick,
    input logic                      i_stream_issue,
    input logic                      i_read_last,
    input logic                      i_b_pick,
    input logic                      i_b_sent,
    input logic                      i_ack,
    input logic [SEQUENCE_WIDTH-1:0] i_ack_sequence,

    // State seen by the table
    output sal_tracker_view_t                      o_view,
    output sal_tracker_info_t                      o_info,
    output logic              [ TRACKER_WIDTH-1:0] o_prev,
    output logic                                   o_filter_ready,
    output logic                                   o_snoop_ready,
    output logic                                   o_mem_ready,
    output logic                                   o_clear_ready,
    output logic                                   o_stream_ready,
    output logic                                   o_b_ready,
    output sal_snoop_job_t                         o_snoop_job,
    output sal_mem_request_t                       o_mem_request,
    output sal_read_stream_t                       o_stream,
    output sal_b_t                                 o_b,
    output logic                                   o_release,
    output logic                                   o_free,
    output logic                                   o_claim_next,
    output logic                                   o_final,
    output logic                                   o_ack_wait,
    output logic              [SEQUENCE_WIDTH-1:0] o_ack_sequence,
    output logic                                   o_stream_error,
    output logic                                   o_error_report,
    output sal_error_kind_e                        o_error_kind,
    output logic              [    PORT_WIDTH-1:0] o_error_port,
    output sal_snoop_errors_t                      o_error_count
);

  localparam logic [TRACKER_WIDTH-1:0] SELF = TRACKER_WIDTH'(INDEX);
  localparam logic [BEAT_WIDTH-1:0] LAST_BEAT = BEAT_WIDTH'(BEATS_PER_LINE - 1);

  // ==========================================================================
  // State
  // ==========================================================================

  sal_tracker_info_t                     info_r;

  logic                                  valid_r;
  logic                                  victim_r;
  logic                                  failed_r;
  logic                                  in_queue_r;
  logic                                  head_r;
  logic                                  tail_r;
  logic              [TRACKER_WIDTH-1:0] prev_r;
  logic                                  id_pred_valid_r;
  logic              [  INDEX_WIDTH-1:0] id_pred_r;
  logic                                  id_tail_r;
  logic                                  started_r;

  // ==========================================================================
  // Derived conditions
  // ==========================================================================

  sal_opcode_e                           opcode;
  logic                                  is_cluster;
  logic                                  is_read;
  logic                                  snooping;
  logic                                  needs_w;
  logic                                  drains_w;
  logic                                  id_start_ok;
  logic                                  id_issue_ok;
  logic                                  data_response;
  logic                                  become_head;
  logic                                  direct_start;
  logic                                  release_now;
  logic                                  free_now;

  assign opcode = info_r.opcode;
  assign is_cluster = 32'(info_r.port) < NUM_CLUSTERS;
  assign is_read = !info_r.is_write;
  assign snooping = needs_filter_op(opcode) && !failed_r && !victim_r;
  assign needs_w = has_write_data(opcode) && !failed_r && !victim_r;
  assign drains_w = failed_r && info_r.is_write && carries_w_beats(opcode);
  assign id_start_ok = !id_pred_valid_r || i_started_vector[id_pred_r];
  assign id_issue_ok = !id_pred_valid_r || i_issued_vector[id_pred_r];
  assign become_head = in_queue_r && !head_r && i_release_vector[prev_r[INDEX_WIDTH-1:0]];

  assign direct_start = valid_r && !started_r && !i_demote && id_start_ok && !failed_r &&
                        !victim_r && !snooping && in_queue_r && head_r;

  // ==========================================================================
  // Filter, snoop and memory progress
  // ==========================================================================

  logic claim;
  logic as_unique;
  logic grant_shared;
  logic collated;
  logic snoop_launched;
  logic read_launched;
  logic w_done;
  logic reads_settled;
  logic writes_settled;
  logic writes_complete;
  logic posted_owed;
  logic filter_queued;
  logic filter_busy;
  logic snoop_queued;
  logic snoop_busy;
  logic mem_queued;

  sal_tracker_collate #(
      .INDEX(INDEX)
  ) u_collate (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_allocate            (i_allocate),
      .i_allocate_opcode     (i_allocate_info.opcode),
      .i_allocate_victim     (i_allocate_victim),
      .i_allocate_failed     (i_allocate_failed),
      .i_allocate_filter_busy(i_allocate_filter_busy),
      .i_info                (info_r),
      .i_valid               (valid_r),
      .i_victim              (victim_r),
      .i_in_queue            (in_queue_r),
      .i_head                (head_r),
      .i_snooping            (snooping),
      .i_needs_w             (needs_w),
      .i_id_start_ok         (id_start_ok),
      .i_direct_start        (direct_start),
      .i_filter_pick         (i_filter_pick),
      .i_filter_accept       (i_filter_accept),
      .i_filter_cancel       (i_filter_cancel),
      .i_filter_response     (i_filter_response),
      .i_filter_response_data(i_filter_response_data),
      .i_claim_budget        (i_claim_budget),
      .i_fast_snoop          (i_fast_snoop),
      .i_fast_read           (i_fast_read),
      .i_clear_done          (i_clear_done),
      .i_snoop_pick          (i_snoop_pick),
      .i_snoop_issue         (i_snoop_issue),
      .i_snoop_done          (i_snoop_done),
      .i_snoop_data_seen     (i_snoop_data_seen),
      .i_snoop_pass_dirty    (i_snoop_pass_dirty),
      .i_snoop_dirty_dropped (i_snoop_dirty_dropped),
      .i_snoop_data_pending  (i_snoop_data_pending),
      .i_mem_pick            (i_mem_pick),
      .i_mem_issue           (i_mem_issue),
      .i_mem_read_done       (i_mem_read_done),
      .i_mem_write_posted    (i_mem_write_posted),
      .i_mem_write_done      (i_mem_write_done),
      .i_w_done              (i_w_done),
      .o_filter_ready        (o_filter_ready),
      .o_snoop_ready         (o_snoop_ready),
      .o_mem_ready           (o_mem_ready),
      .o_clear_ready         (o_clear_ready),
      .o_snoop_job           (o_snoop_job),
      .o_mem_request         (o_mem_request),
      .o_claim               (claim),
      .o_claim_next          (o_claim_next),
      .o_as_unique           (as_unique),
      .o_grant_shared        (grant_shared),
      .o_collated            (collated),
      .o_snoop_launched      (snoop_launched),
      .o_read_launched       (read_launched),
      .o_w_done              (w_done),
      .o_reads_settled       (reads_settled),
      .o_writes_settled      (writes_settled),
      .o_writes_complete     (writes_complete),
      .o_posted_owed         (posted_owed),
      .o_filter_queued       (filter_queued),
      .o_filter_busy         (filter_busy),
      .o_snoop_queued        (snoop_queued),
      .o_snoop_busy          (snoop_busy),
      .o_mem_queued          (mem_queued)
  );

  // ==========================================================================
  // Responses and errors
  // ==========================================================================

  logic stream_queued;
  logic b_queued;
  logic response_issued;
  logic response_done;
  logic ack;
  logic error;

  sal_tracker_reply #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .INDEX       (INDEX)
  ) u_reply (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_allocate           (i_allocate),
      .i_valid              (valid_r),
      .i_port               (info_r.port),
      .i_snoop_done         (i_snoop_done),
      .i_snoop_error_count  (i_snoop_error_count),
      .i_snoop_error_cluster(i_snoop_error_cluster),
      .i_mem_read_done      (i_mem_read_done),
      .i_mem_write_done     (i_mem_write_done),
      .i_mem_error          (i_mem_error),
      .i_error_reported     (i_error_reported),
      .i_stream_pick        (i_stream_pick),
      .i_stream_issue       (i_stream_issue),
      .i_read_last          (i_read_last),
      .i_b_pick             (i_b_pick),
      .i_b_sent             (i_b_sent),
      .i_ack                (i_ack),
      .i_ack_sequence       (i_ack_sequence),
      .o_stream_queued      (stream_queued),
      .o_b_queued           (b_queued),
      .o_response_issued    (response_issued),
      .o_response_done      (response_done),
      .o_ack                (ack),
      .o_ack_sequence       (o_ack_sequence),
      .o_error              (error),
      .o_error_report       (o_error_report),
      .o_error_kind         (o_error_kind),
      .o_error_port         (o_error_port),
      .o_error_count        (o_error_count)
  );

  // ==========================================================================
  // Release and free
  // ==========================================================================

  // Snoop data can still arrive after collation, and fill beats after a
  // partial read has answered. Both land in this tracker's buffer row, so the
  // tracker is not freed before they are in. Snoop data also holds the line.
  // A memory error is logged with this tracker's line, so it is reported
  // before the tracker is freed.
  always_comb begin
    release_now = 1'b0;
    if (valid_r && in_queue_r && head_r && !i_snoop_data_pending) begin
      if (victim_r) begin
        release_now = collated && writes_complete;
      end else if (is_cluster) begin
        release_now = ack && writes_settled;
      end else if (is_read) begin
        release_now = response_done && writes_settled;
      end else begin
        release_now = collated && writes_settled;
      end
    end
  end

  always_comb begin
    free_now = 1'b0;
    if (valid_r && !i_snoop_data_pending && reads_settled && !o_error_report &&
        (!in_queue_r || release_now)) begin
      if (victim_r) begin
        free_now = collated && writes_complete;
      end else if (failed_r) begin
        free_now = is_cluster ? ack : response_done;
      end else if (is_cluster) begin
        free_now = ack && writes_settled && (!needs_w || w_done);
      end else begin
        free_now = response_done && writes_settled && (!needs_w || w_done);
      end
    end
  end

  assign o_release = release_now;
  assign o_free    = free_now;

  // ==========================================================================
  // Line queue and ID chain
  // ==========================================================================

  logic                     valid_nxt;
  logic                     in_queue_nxt;
  logic                     head_nxt;
  logic                     tail_nxt;
  logic [TRACKER_WIDTH-1:0] prev_nxt;
  logic                     id_pred_valid_nxt;
  logic                     id_tail_nxt;
  logic                     started_nxt;

  always_comb begin
    valid_nxt         = valid_r;
    in_queue_nxt      = in_queue_r;
    head_nxt          = head_r;
    tail_nxt          = tail_r;
    prev_nxt          = prev_r;
    id_pred_valid_nxt = id_pred_valid_r;
    id_tail_nxt       = id_tail_r;
    started_nxt       = started_r;

    // Line queue
    if (become_head) begin
      head_nxt = 1'b1;
    end
    if (i_place_self) begin
      in_queue_nxt = 1'b1;
      head_nxt     = i_place_head;
      tail_nxt     = i_place_tail;
      prev_nxt     = i_place_prev;
    end
    if (i_demote) begin
      head_nxt = 1'b0;
      prev_nxt = i_new_prev;
    end
    if (i_relink) begin
      prev_nxt = i_new_prev;
    end
    if (i_lose_tail) begin
      tail_nxt = 1'b0;
    end
    if (release_now) begin
      in_queue_nxt = 1'b0;
      head_nxt     = 1'b0;
    end

    // ID chain
    if (i_lose_id_tail) begin
      id_tail_nxt = 1'b0;
    end
    if (id_pred_valid_r && i_issued_vector[id_pred_r]) begin
      id_pred_valid_nxt = 1'b0;
    end

    // Start, with or without a filter op
    if (valid_r && !started_r && !i_demote && id_start_ok && failed_r) begin
      started_nxt = 1'b1;
    end
    if (direct_start) begin
      started_nxt = 1'b1;
    end
    if (i_filter_response && !i_filter_response_data.retry) begin
      started_nxt = 1'b1;
    end
    if (i_snoop_issue) begin
      started_nxt = 1'b1;
    end

    if (free_now) begin
      valid_nxt = 1'b0;
    end

    // Allocation
    if (i_allocate) begin
      valid_nxt         = 1'b1;
      in_queue_nxt      = !i_allocate_victim && !i_allocate_failed;
      head_nxt          = i_allocate_head;
      tail_nxt          = !i_allocate_victim && !i_allocate_failed;
      prev_nxt          = i_allocate_prev;
      id_pred_valid_nxt = i_allocate_id_pred_valid;
      id_tail_nxt       = !i_allocate_victim;
      started_nxt       = 1'b0;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r         <= 1'b0;
      victim_r        <= 1'b0;
      failed_r        <= 1'b0;
      in_queue_r      <= 1'b0;
      head_r          <= 1'b0;
      tail_r          <= 1'b0;
      prev_r          <= '0;
      id_pred_valid_r <= 1'b0;
      id_pred_r       <= '0;
      id_tail_r       <= 1'b0;
      started_r       <= 1'b0;
    end else begin
      valid_r         <= valid_nxt;
      in_queue_r      <= in_queue_nxt;
      head_r          <= head_nxt;
      tail_r          <= tail_nxt;
      prev_r          <= prev_nxt;
      id_pred_valid_r <= id_pred_valid_nxt;
      id_tail_r       <= id_tail_nxt;
      started_r       <= started_nxt;
      if (i_allocate) begin
        victim_r  <= i_allocate_victim;
        failed_r  <= i_allocate_failed;
        id_pred_r <= i_allocate_id_pred;
      end
    end
  end

  // Request fields need no reset
  always_ff @(posedge i_clk) begin
    if (i_allocate) begin
      info_r <= i_allocate_info;
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  assign data_response = returns_data(opcode, as_unique) && !failed_r;

  assign o_stream_ready = valid_r && !victim_r && is_read && !response_issued &&
                          !stream_queued && id_issue_ok &&
                          (failed_r || (data_response ? snoop_launched || read_launched :
                                                        collated && writes_complete));

  assign o_b_ready      = valid_r && !victim_r && !is_read && !response_issued &&
                          !b_queued && id_issue_ok &&
                          (failed_r ? !drains_w || w_done :
                                      collated && writes_complete && (!needs_w || w_done));

  assign o_ack_wait = valid_r && !victim_r && is_cluster && response_done && !ack;

  // A snoop error seen after the stream was issued reaches the last R beat
  assign o_stream_error = error;

  assign o_final = valid_r && (failed_r || (collated && (data_response || writes_complete)));

  always_comb begin
    o_stream.tracker       = SELF;
    o_stream.port          = info_r.port;
    o_stream.id            = info_r.id;
    o_stream.dataless      = !data_response;
    o_stream.dataless_len  = failed_r ? info_r.len : '0;
    o_stream.from_tracker  = 1'b1;
    o_stream.first_beat    = as_unique ? '0 : info_r.first_beat;
    o_stream.last_beat     = as_unique ? LAST_BEAT : info_r.last_beat;
    o_stream.is_shared     = data_response && grants_shared(opcode) && grant_shared;
    o_stream.dirty_allowed = data_response && may_pass_dirty(opcode, as_unique);
    o_stream.resp          = failed_r || error ? RESP_SLVERR : RESP_OKAY;
  end

  always_comb begin
    o_b.id   = info_r.id;
    o_b.resp = failed_r || error ? RESP_SLVERR : RESP_OKAY;
  end

  // ==========================================================================
  // View
  // ==========================================================================

  always_comb begin
    o_view.valid           = valid_r;
    o_view.victim          = victim_r;
    o_view.failed          = failed_r;
    o_view.in_queue        = in_queue_r;
    o_view.head            = head_r;
    o_view.tail            = tail_r;
    o_view.id_tail         = id_tail_r;
    o_view.started         = started_r;
    o_view.response_issued = response_issued;
    o_view.response_done   = response_done;
    o_view.claim           = claim;
    o_view.writeback       = valid_r && !victim_r && !failed_r && is_writeback_op(opcode);
    o_view.posted_owed     = valid_r && posted_owed;
  end

  assign o_info = info_r;
  assign o_prev = prev_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_allocate |-> !valid_r || free_now)
  else $error("sal_tracker_entry %0d: allocated while in use", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_r |-> in_queue_r)
  else $error("sal_tracker_entry %0d: head outside a line queue", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_demote |-> !started_r)
  else $error("sal_tracker_entry %0d: started head moved behind a victim", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_release |-> !snoop_busy && !filter_busy && !mem_queued)
  else $error("sal_tracker_entry %0d: line released with work in flight", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_free |-> !snoop_busy && !filter_busy && !filter_queued && !snoop_queued &&
               !mem_queued && !stream_queued)
  else $error("sal_tracker_entry %0d: freed with work in flight", INDEX);
`endif

endmodule
