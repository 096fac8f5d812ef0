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

  sal_tracker_info_t                      info_r;

  logic                                   valid_r;
  logic                                   victim_r;
  logic                                   failed_r;
  logic                                   in_queue_r;
  logic                                   head_r;
  logic                                   tail_r;
  logic              [ TRACKER_WIDTH-1:0] prev_r;
  logic                                   id_pred_valid_r;
  logic              [   INDEX_WIDTH-1:0] id_pred_r;
  logic                                   id_tail_r;
  logic                                   started_r;
  logic                                   clear_pending_r;

  logic                                   filter_need_r;
  logic                                   filter_queued_r;
  logic                                   filter_busy_r;
  logic                                   claim_r;
  logic                                   present_r;
  logic                                   as_unique_r;
  logic                                   grant_shared_r;
  logic              [  MAX_CLUSTERS-1:0] targets_r;
  logic              [  MAX_CLUSTERS-1:0] second_targets_r;
  logic                                   round_two_r;

  logic                                   snoop_need_r;
  logic                                   snoop_queued_r;
  logic                                   snoop_busy_r;
  logic                                   snoop_launched_r;
  logic                                   collated_r;
  logic                                   data_seen_r;
  logic                                   pass_dirty_r;
  logic                                   error_r;

  logic                                   mem_queued_r;
  logic                                   read_need_r;
  logic                                   read_launched_r;
  logic                                   read_done_r;
  sal_write_kind_e                        write_kind_r;
  logic                                   write_full_r;
  logic                                   write_need_r;
  logic                                   write_launched_r;
  logic                                   write_posted_r;
  logic                                   write_done_r;
  logic                                   w_done_r;
  logic                                   report_r;
  logic                                   report_write_r;
  logic                                   snoop_error_r;
  sal_snoop_errors_t                      snoop_report_r;
  sal_snoop_errors_t                      snoop_report_nxt;
  logic              [    PORT_WIDTH-1:0] error_cluster_r;

  logic                                   stream_queued_r;
  logic                                   b_queued_r;
  logic                                   response_issued_r;
  logic                                   response_done_r;
  logic                                   ack_r;
  logic              [SEQUENCE_WIDTH-1:0] ack_sequence_r;

  // ==========================================================================
  // Derived conditions
  // ==========================================================================

  sal_opcode_e                            opcode;
  logic                                   is_cluster;
  logic                                   is_read;
  logic                                   snooping;
  logic                                   needs_w;
  logic                                   drains_w;
  logic                                   id_start_ok;
  logic                                   id_issue_ok;
  logic                                   data_response;
  logic                                   writes_settled;
  logic                                   writes_complete;
  logic                                   reads_settled;
  logic                                   victim_snoop_wait;
  logic                                   become_head;
  logic                                   response_as_unique;
  logic                                   response_snoop;
  logic                                   response_read;
  logic                                   release_now;
  logic                                   free_now;

  assign opcode = info_r.opcode;
  assign is_cluster = 32'(info_r.port) < NUM_CLUSTERS;
  assign is_read = !info_r.is_write;
  assign snooping = needs_filter_op(opcode) && !failed_r && !victim_r;
  assign needs_w = has_write_data(opcode) && !failed_r && !victim_r;
  assign drains_w = failed_r && info_r.is_write && carries_w_beats(opcode);
  assign id_start_ok = !id_pred_valid_r || i_started_vector[id_pred_r];
  assign id_issue_ok = !id_pred_valid_r || i_issued_vector[id_pred_r];
  assign data_response = returns_data(opcode, as_unique_r) && !failed_r;
  assign writes_settled = !write_need_r && (!write_launched_r || write_posted_r);
  assign writes_complete = !write_need_r && (!write_launched_r ||
                           (write_kind_r == WRITE_WAITED ? write_done_r : write_posted_r));
  assign reads_settled = !read_launched_r || read_done_r;
  assign become_head = in_queue_r && !head_r && i_release_vector[prev_r[INDEX_WIDTH-1:0]];

  // Filter response
  logic unused_response;
  assign unused_response = ^{i_filter_response_data.tracker, i_filter_response_data.holders,
                             i_filter_response_data.unique_hint};

  assign response_as_unique = clean_unique_lost(opcode, i_filter_response_data.requester_present);
  assign response_snoop = i_filter_response_data.targets != '0;
  assign response_read = !response_snoop && returns_data(opcode, response_as_unique);

  assign victim_snoop_wait = victim_r && in_queue_r && head_r && !snoop_launched_r && !collated_r;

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
        release_now = collated_r && writes_complete;
      end else if (is_cluster) begin
        release_now = ack_r && writes_settled;
      end else if (is_read) begin
        release_now = response_done_r && writes_settled;
      end else begin
        release_now = collated_r && writes_settled;
      end
    end
  end

  always_comb begin
    free_now = 1'b0;
    if (valid_r && !i_snoop_data_pending && reads_settled && !report_r && snoop_report_r == '0 &&
        (!in_queue_r || release_now)) begin
      if (victim_r) begin
        free_now = collated_r && writes_complete;
      end else if (failed_r) begin
        free_now = is_cluster ? ack_r : response_done_r;
      end else if (is_cluster) begin
        free_now = ack_r && writes_settled && (!needs_w || w_done_r);
      end else begin
        free_now = response_done_r && writes_settled && (!needs_w || w_done_r);
      end
    end
  end

  assign o_release = release_now;
  assign o_free    = free_now;

  // ==========================================================================
  // Next state
  // ==========================================================================

  logic                                valid_nxt;
  logic                                in_queue_nxt;
  logic                                head_nxt;
  logic                                tail_nxt;
  logic            [TRACKER_WIDTH-1:0] prev_nxt;
  logic                                id_pred_valid_nxt;
  logic                                id_tail_nxt;
  logic                                started_nxt;
  logic                                clear_pending_nxt;
  logic                                filter_need_nxt;
  logic                                filter_queued_nxt;
  logic                                filter_busy_nxt;
  logic                                claim_nxt;
  logic                                present_nxt;
  logic                                as_unique_nxt;
  logic                                grant_shared_nxt;
  logic            [ MAX_CLUSTERS-1:0] targets_nxt;
  logic            [ MAX_CLUSTERS-1:0] second_targets_nxt;
  logic                                round_two_nxt;
  logic                                snoop_need_nxt;
  logic                                snoop_queued_nxt;
  logic                                snoop_busy_nxt;
  logic                                snoop_launched_nxt;
  logic                                collated_nxt;
  logic                                data_seen_nxt;
  logic                                pass_dirty_nxt;
  logic                                error_nxt;
  logic                                mem_queued_nxt;
  logic                                read_need_nxt;
  logic                                read_launched_nxt;
  logic                                read_done_nxt;
  sal_write_kind_e                     write_kind_nxt;
  logic                                write_full_nxt;
  logic                                write_need_nxt;
  logic                                write_launched_nxt;
  logic                                write_posted_nxt;
  logic                                write_done_nxt;
  logic                                w_done_nxt;
  logic                                report_nxt;
  logic                                report_write_nxt;
  logic                                snoop_error_nxt;
  logic            [   PORT_WIDTH-1:0] error_cluster_nxt;
  logic                                stream_queued_nxt;
  logic                                b_queued_nxt;
  logic                                response_issued_nxt;
  logic                                response_done_nxt;
  logic                                ack_nxt;

  always_comb begin
    logic            collate;
    logic            seen;
    logic            dropped;
    sal_write_plan_t write_plan;

    valid_nxt           = valid_r;
    in_queue_nxt        = in_queue_r;
    head_nxt            = head_r;
    tail_nxt            = tail_r;
    prev_nxt            = prev_r;
    id_pred_valid_nxt   = id_pred_valid_r;
    id_tail_nxt         = id_tail_r;
    started_nxt         = started_r;
    clear_pending_nxt   = clear_pending_r;
    filter_need_nxt     = filter_need_r;
    filter_queued_nxt   = filter_queued_r;
    filter_busy_nxt     = filter_busy_r;
    claim_nxt           = claim_r;
    present_nxt         = present_r;
    as_unique_nxt       = as_unique_r;
    grant_shared_nxt    = grant_shared_r;
    targets_nxt         = targets_r;
    second_targets_nxt  = second_targets_r;
    round_two_nxt       = round_two_r;
    snoop_need_nxt      = snoop_need_r;
    snoop_queued_nxt    = snoop_queued_r;
    snoop_busy_nxt      = snoop_busy_r;
    snoop_launched_nxt  = snoop_launched_r;
    collated_nxt        = collated_r;
    data_seen_nxt       = data_seen_r;
    pass_dirty_nxt      = pass_dirty_r;
    error_nxt           = error_r;
    mem_queued_nxt      = mem_queued_r;
    read_need_nxt       = read_need_r;
    read_launched_nxt   = read_launched_r;
    read_done_nxt       = read_done_r;
    write_kind_nxt      = write_kind_r;
    write_full_nxt      = write_full_r;
    write_need_nxt      = write_need_r;
    write_launched_nxt  = write_launched_r;
    write_posted_nxt    = write_posted_r;
    write_done_nxt      = write_done_r;
    w_done_nxt          = w_done_r;
    report_nxt          = report_r;
    report_write_nxt    = report_write_r;
    snoop_error_nxt     = snoop_error_r;
    snoop_report_nxt    = snoop_report_r;
    error_cluster_nxt   = error_cluster_r;
    stream_queued_nxt   = stream_queued_r;
    b_queued_nxt        = b_queued_r;
    response_issued_nxt = response_issued_r;
    response_done_nxt   = response_done_r;
    ack_nxt             = ack_r;

    collate             = 1'b0;
    seen                = data_seen_r;
    dropped             = 1'b0;
    write_plan          = '{kind: WRITE_NONE, full: 1'b0};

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

    // Start without a filter op
    if (valid_r && !started_r && !i_demote && id_start_ok) begin
      if (failed_r) begin
        started_nxt = 1'b1;
      end else if (!victim_r && !snooping && in_queue_r && head_r) begin
        started_nxt   = 1'b1;
        collate       = 1'b1;
        read_need_nxt = is_read;
      end
    end

    // Filter op
    if (i_filter_pick) begin
      filter_queued_nxt = 1'b1;
    end
    if (i_filter_accept) begin
      filter_queued_nxt = 1'b0;
      filter_busy_nxt   = 1'b1;
    end
    if (i_filter_cancel) begin
      filter_busy_nxt = 1'b0;
    end
    if (i_filter_response) begin
      filter_busy_nxt = 1'b0;
      if (i_filter_response_data.retry) begin
        claim_nxt = 1'b1;
      end else begin
        claim_nxt          = 1'b0;
        filter_need_nxt    = 1'b0;
        started_nxt        = 1'b1;
        present_nxt        = i_filter_response_data.requester_present;
        as_unique_nxt      = response_as_unique;
        grant_shared_nxt   = i_filter_response_data.grant_shared;
        targets_nxt        = i_filter_response_data.targets;
        second_targets_nxt = i_filter_response_data.second_targets;
        if (response_snoop) begin
          snoop_need_nxt     = !i_fast_snoop;
          snoop_busy_nxt     = i_fast_snoop;
          snoop_launched_nxt = i_fast_snoop;
        end else begin
          collate           = 1'b1;
          read_need_nxt     = response_read && !i_fast_read;
          read_launched_nxt = response_read && i_fast_read;
        end
      end
    end

    // Snoops
    if (i_clear_done) begin
      clear_pending_nxt = 1'b0;
    end
    if (i_snoop_pick) begin
      snoop_queued_nxt = 1'b1;
    end
    if (i_snoop_issue) begin
      snoop_queued_nxt   = 1'b0;
      snoop_need_nxt     = 1'b0;
      snoop_busy_nxt     = 1'b1;
      snoop_launched_nxt = 1'b1;
      started_nxt        = 1'b1;
    end
    if (i_snoop_done) begin
      seen           = data_seen_r || i_snoop_data_seen;
      snoop_busy_nxt = 1'b0;
      data_seen_nxt  = seen;
      pass_dirty_nxt = pass_dirty_r || i_snoop_pass_dirty;
      error_nxt      = error_r || i_snoop_error_count != '0;
      if (i_snoop_error_count != '0 && !snoop_error_r) begin
        snoop_error_nxt   = 1'b1;
        error_cluster_nxt = i_snoop_error_cluster;
      end
      if (!round_two_r && !seen && second_targets_r != '0) begin
        round_two_nxt  = 1'b1;
        snoop_need_nxt = 1'b1;
      end else begin
        collate       = 1'b1;
        read_need_nxt = returns_data(opcode, as_unique_r) && !victim_r && !seen;
        dropped       = i_snoop_dirty_dropped;
      end
    end

    // Collation fixes the memory write
    if (collate) begin
      collated_nxt = 1'b1;
      write_plan = plan_write(
        opcode,
        victim_r,
        collate && i_filter_response ? response_as_unique : as_unique_r,
        i_filter_response ? i_filter_response_data.requester_present : present_r,
        seen,
        pass_dirty_nxt,
        dropped
      );
      write_kind_nxt = write_plan.kind;
      write_full_nxt = write_plan.full;
      write_need_nxt = write_plan.kind != WRITE_NONE;
    end

    // Memory
    if (i_mem_pick) begin
      mem_queued_nxt = 1'b1;
    end
    if (i_mem_issue) begin
      mem_queued_nxt = 1'b0;
      if (read_need_r) begin
        read_need_nxt     = 1'b0;
        read_launched_nxt = 1'b1;
      end else begin
        write_need_nxt     = 1'b0;
        write_launched_nxt = 1'b1;
      end
    end
    if (i_mem_read_done || i_mem_write_done) begin
      error_nxt = error_nxt || i_mem_error;
    end
    if (i_mem_read_done) begin
      read_done_nxt = 1'b1;
    end
    if ((i_mem_read_done || i_mem_write_done) && i_mem_error) begin
      report_nxt       = 1'b1;
      report_write_nxt = i_mem_write_done;
    end
    if (i_error_reported && snoop_report_r != '0) begin
      snoop_report_nxt = '0;
    end else if (i_error_reported) begin
      report_nxt = 1'b0;
    end

    // Every response with Error is counted, those of a second round too
    if (i_snoop_done) begin
      snoop_report_nxt = snoop_report_nxt + i_snoop_error_count;
    end
    if (i_mem_write_posted) begin
      write_posted_nxt = 1'b1;
    end
    if (i_mem_write_done) begin
      write_done_nxt = 1'b1;
    end
    if (i_w_done) begin
      w_done_nxt = 1'b1;
    end

    // Responses
    if (i_stream_pick) begin
      stream_queued_nxt = 1'b1;
    end
    if (i_stream_issue) begin
      stream_queued_nxt   = 1'b0;
      response_issued_nxt = 1'b1;
    end
    if (i_b_pick) begin
      b_queued_nxt        = 1'b1;
      response_issued_nxt = 1'b1;
    end
    if (i_read_last || i_b_sent) begin
      response_done_nxt = 1'b1;
    end
    if (i_ack) begin
      ack_nxt = 1'b1;
    end

    if (free_now) begin
      valid_nxt = 1'b0;
    end

    // Allocation
    if (i_allocate) begin
      valid_nxt = 1'b1;
      in_queue_nxt = !i_allocate_victim && !i_allocate_failed;
      head_nxt = i_allocate_head;
      tail_nxt = !i_allocate_victim && !i_allocate_failed;
      prev_nxt = i_allocate_prev;
      id_pred_valid_nxt = i_allocate_id_pred_valid;
      id_tail_nxt = !i_allocate_victim;
      started_nxt = 1'b0;
      clear_pending_nxt = i_allocate_victim;
      filter_need_nxt = !i_allocate_victim && !i_allocate_failed &&
          needs_filter_op(i_allocate_info.opcode);
      filter_queued_nxt = 1'b0;
      filter_busy_nxt = i_allocate_filter_busy;
      claim_nxt = 1'b0;
      present_nxt = 1'b0;
      as_unique_nxt = 1'b0;
      grant_shared_nxt = 1'b0;
      targets_nxt = '0;
      second_targets_nxt = '0;
      round_two_nxt = 1'b0;
      snoop_need_nxt = 1'b0;
      snoop_queued_nxt = 1'b0;
      snoop_busy_nxt = 1'b0;
      snoop_launched_nxt = 1'b0;
      collated_nxt = 1'b0;
      data_seen_nxt = 1'b0;
      pass_dirty_nxt = 1'b0;
      error_nxt = 1'b0;
      mem_queued_nxt = 1'b0;
      read_need_nxt = 1'b0;
      read_launched_nxt = 1'b0;
      read_done_nxt = 1'b0;
      write_kind_nxt = WRITE_NONE;
      write_full_nxt = 1'b0;
      write_need_nxt = 1'b0;
      write_launched_nxt = 1'b0;
      write_posted_nxt = 1'b0;
      write_done_nxt = 1'b0;
      w_done_nxt = 1'b0;
      report_nxt = 1'b0;
      report_write_nxt = 1'b0;
      snoop_error_nxt = 1'b0;
      snoop_report_nxt = '0;
      error_cluster_nxt = '0;
      stream_queued_nxt = 1'b0;
      b_queued_nxt = 1'b0;
      response_issued_nxt = 1'b0;
      response_done_nxt = 1'b0;
      ack_nxt = 1'b0;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r           <= 1'b0;
      victim_r          <= 1'b0;
      failed_r          <= 1'b0;
      in_queue_r        <= 1'b0;
      head_r            <= 1'b0;
      tail_r            <= 1'b0;
      prev_r            <= '0;
      id_pred_valid_r   <= 1'b0;
      id_pred_r         <= '0;
      id_tail_r         <= 1'b0;
      started_r         <= 1'b0;
      clear_pending_r   <= 1'b0;
      filter_need_r     <= 1'b0;
      filter_queued_r   <= 1'b0;
      filter_busy_r     <= 1'b0;
      claim_r           <= 1'b0;
      present_r         <= 1'b0;
      as_unique_r       <= 1'b0;
      grant_shared_r    <= 1'b0;
      targets_r         <= '0;
      second_targets_r  <= '0;
      round_two_r       <= 1'b0;
      snoop_need_r      <= 1'b0;
      snoop_queued_r    <= 1'b0;
      snoop_busy_r      <= 1'b0;
      snoop_launched_r  <= 1'b0;
      collated_r        <= 1'b0;
      data_seen_r       <= 1'b0;
      pass_dirty_r      <= 1'b0;
      error_r           <= 1'b0;
      mem_queued_r      <= 1'b0;
      read_need_r       <= 1'b0;
      read_launched_r   <= 1'b0;
      read_done_r       <= 1'b0;
      write_kind_r      <= WRITE_NONE;
      write_full_r      <= 1'b0;
      write_need_r      <= 1'b0;
      write_launched_r  <= 1'b0;
      write_posted_r    <= 1'b0;
      write_done_r      <= 1'b0;
      w_done_r          <= 1'b0;
      report_r          <= 1'b0;
      report_write_r    <= 1'b0;
      snoop_error_r     <= 1'b0;
      snoop_report_r    <= '0;
      error_cluster_r   <= '0;
      stream_queued_r   <= 1'b0;
      b_queued_r        <= 1'b0;
      response_issued_r <= 1'b0;
      response_done_r   <= 1'b0;
      ack_r             <= 1'b0;
    end else begin
      valid_r           <= valid_nxt;
      in_queue_r        <= in_queue_nxt;
      head_r            <= head_nxt;
      tail_r            <= tail_nxt;
      prev_r            <= prev_nxt;
      id_pred_valid_r   <= id_pred_valid_nxt;
      id_tail_r         <= id_tail_nxt;
      started_r         <= started_nxt;
      clear_pending_r   <= clear_pending_nxt;
      filter_need_r     <= filter_need_nxt;
      filter_queued_r   <= filter_queued_nxt;
      filter_busy_r     <= filter_busy_nxt;
      claim_r           <= claim_nxt;
      present_r         <= present_nxt;
      as_unique_r       <= as_unique_nxt;
      grant_shared_r    <= grant_shared_nxt;
      targets_r         <= targets_nxt;
      second_targets_r  <= second_targets_nxt;
      round_two_r       <= round_two_nxt;
      snoop_need_r      <= snoop_need_nxt;
      snoop_queued_r    <= snoop_queued_nxt;
      snoop_busy_r      <= snoop_busy_nxt;
      snoop_launched_r  <= snoop_launched_nxt;
      collated_r        <= collated_nxt;
      data_seen_r       <= data_seen_nxt;
      pass_dirty_r      <= pass_dirty_nxt;
      error_r           <= error_nxt;
      mem_queued_r      <= mem_queued_nxt;
      read_need_r       <= read_need_nxt;
      read_launched_r   <= read_launched_nxt;
      read_done_r       <= read_done_nxt;
      write_kind_r      <= write_kind_nxt;
      write_full_r      <= write_full_nxt;
      write_need_r      <= write_need_nxt;
      write_launched_r  <= write_launched_nxt;
      write_posted_r    <= write_posted_nxt;
      write_done_r      <= write_done_nxt;
      w_done_r          <= w_done_nxt;
      report_r          <= report_nxt;
      report_write_r    <= report_write_nxt;
      snoop_error_r     <= snoop_error_nxt;
      snoop_report_r    <= snoop_report_nxt;
      error_cluster_r   <= error_cluster_nxt;
      stream_queued_r   <= stream_queued_nxt;
      b_queued_r        <= b_queued_nxt;
      response_issued_r <= response_issued_nxt;
      response_done_r   <= response_done_nxt;
      ack_r             <= ack_nxt;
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

  // Place of the response in its cluster's acknowledge order
  always_ff @(posedge i_clk) begin
    if (i_read_last || i_b_sent) begin
      ack_sequence_r <= i_ack_sequence;
    end
  end

  // ==========================================================================
  // Scheduler requests
  // ==========================================================================

  assign o_filter_ready = valid_r && snooping && in_queue_r && head_r && filter_need_r &&
                          !filter_queued_r && !filter_busy_r && id_start_ok &&
                          (!claim_r || i_claim_budget);

  assign o_snoop_ready  = valid_r && !snoop_queued_r && !clear_pending_r &&
                          (snoop_need_r || victim_snoop_wait);

  assign o_mem_ready    = valid_r && !mem_queued_r &&
                          (read_need_r || (write_need_r && (!needs_w || w_done_r) &&
                                           !i_snoop_data_pending));

  assign o_clear_ready = valid_r && clear_pending_r;

  assign o_stream_ready = valid_r && !victim_r && is_read && !response_issued_r &&
                          !stream_queued_r && id_issue_ok &&
                          (failed_r || (data_response ? snoop_launched_r || read_launched_r :
                                                        collated_r && writes_complete));

  assign o_b_ready      = valid_r && !victim_r && !is_read && !response_issued_r &&
                          !b_queued_r && id_issue_ok &&
                          (failed_r ? !drains_w || w_done_r :
                                      collated_r && writes_complete && (!needs_w || w_done_r));

  assign o_ack_wait = valid_r && !victim_r && is_cluster && response_done_r && !ack_r;
  assign o_ack_sequence = ack_sequence_r;

  // A snoop error goes out first, because a memory error can only follow it
  always_comb begin
    o_error_report = snoop_report_r != '0 || report_r;
    if (snoop_report_r != '0) begin
      o_error_kind  = ERR_SNOOP_RESPONSE;
      o_error_port  = error_cluster_r;
      o_error_count = snoop_report_r;
    end else begin
      o_error_kind  = report_write_r ? ERR_MEM_WRITE : ERR_MEM_READ;
      o_error_port  = info_r.port;
      o_error_count = sal_snoop_errors_t'(1);
    end
  end

  // A snoop error seen after the stream was issued reaches the last R beat
  assign o_stream_error = error_r;

  assign o_final = valid_r && (failed_r || (collated_r && (data_response || writes_complete)));

  // ==========================================================================
  // Outgoing work
  // ==========================================================================

  always_comb begin
    o_snoop_job.tracker = SELF;
    o_snoop_job.line = info_r.line;
    o_snoop_job.first_beat = victim_r || !is_data_read(opcode) ? '0 : info_r.first_beat;
    o_snoop_job.snoop = victim_r ? SNP_CLEAN_INVALID : snoop_for(opcode, as_unique_r);
    o_snoop_job.targets    = victim_r    ? info_r.victim_holders :
                             round_two_r ? second_targets_r : targets_r;
  end

  always_comb begin
    o_mem_request.tracker = SELF;
    o_mem_request.line    = info_r.line;
    if (read_need_r) begin
      o_mem_request.is_write   = 1'b0;
      o_mem_request.posted     = 1'b0;
      o_mem_request.full       = 1'b1;
      o_mem_request.first_beat = '0;
      o_mem_request.last_beat  = LAST_BEAT;
    end else begin
      o_mem_request.is_write   = 1'b1;
      o_mem_request.posted     = write_kind_r == WRITE_POSTED;
      o_mem_request.full       = write_full_r;
      o_mem_request.first_beat = write_full_r ? '0 : info_r.first_beat;
      o_mem_request.last_beat  = write_full_r ? LAST_BEAT : info_r.last_beat;
    end
  end

  always_comb begin
    o_stream.tracker       = SELF;
    o_stream.port          = info_r.port;
    o_stream.id            = info_r.id;
    o_stream.dataless      = !data_response;
    o_stream.dataless_len  = failed_r ? info_r.len : '0;
    o_stream.from_tracker  = 1'b1;
    o_stream.first_beat    = as_unique_r ? '0 : info_r.first_beat;
    o_stream.last_beat     = as_unique_r ? LAST_BEAT : info_r.last_beat;
    o_stream.is_shared     = data_response && grants_shared(opcode) && grant_shared_r;
    o_stream.dirty_allowed = data_response && may_pass_dirty(opcode, as_unique_r);
    o_stream.resp          = failed_r || error_r ? RESP_SLVERR : RESP_OKAY;
  end

  always_comb begin
    o_b.id   = info_r.id;
    o_b.resp = failed_r || error_r ? RESP_SLVERR : RESP_OKAY;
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
    o_view.response_issued = response_issued_r;
    o_view.response_done   = response_done_r;
    o_view.claim           = claim_r;
    o_view.writeback       = valid_r && !victim_r && !failed_r && is_writeback_op(opcode);
    o_view.posted_owed     = valid_r && write_kind_r == WRITE_POSTED &&
                             (write_need_r || (write_launched_r && !write_posted_r));
  end

  assign o_info       = info_r;
  assign o_prev       = prev_r;
  assign o_claim_next = claim_nxt;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_allocate |-> !valid_r || free_now)
  else $error("sal_tracker_entry %0d: allocated while in use", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_filter_response || i_snoop_done || i_mem_issue) |-> valid_r)
  else $error("sal_tracker_entry %0d: event for a free tracker", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_filter_response |-> filter_busy_r)
  else $error("sal_tracker_entry %0d: filter response without an op in flight", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snoop_done |-> snoop_busy_r)
  else $error("sal_tracker_entry %0d: snoop done without a job in flight", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_r |-> in_queue_r)
  else $error("sal_tracker_entry %0d: head outside a line queue", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r && !head_r |-> !snoop_launched_r && !read_launched_r && !write_launched_r ||
                           !in_queue_r)
  else $error("sal_tracker_entry %0d: queued tracker has touched its line", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_stream_pick || i_stream_issue) |-> valid_r && !response_done_r)
  else $error("sal_tracker_entry %0d: stream for a finished tracker", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_demote |-> !started_r)
  else $error("sal_tracker_entry %0d: started head moved behind a victim", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_release |-> !snoop_busy_r && !filter_busy_r && !mem_queued_r)
  else $error("sal_tracker_entry %0d: line released with work in flight", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_error_reported |-> report_r || snoop_report_r != '0)
  else $error("sal_tracker_entry %0d: error reported twice", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_free |-> !snoop_busy_r && !filter_busy_r && !filter_queued_r && !snoop_queued_r &&
               !mem_queued_r && !stream_queued_r)
  else $error("sal_tracker_entry %0d: freed with work in flight", INDEX);
`endif

endmodule
