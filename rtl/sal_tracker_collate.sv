// ============================================================================
// sal_tracker_collate.sv : filter, snoop and memory progress of a tracker
// ============================================================================

module sal_tracker_collate
  import sal_pkg::*;
  import sal_tracker_pkg::*;
#(
    parameter int INDEX = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation
    input logic        i_allocate,
    input sal_opcode_e i_allocate_opcode,
    input logic        i_allocate_victim,
    input logic        i_allocate_failed,
    input logic        i_allocate_filter_busy,

    // Tracker state
    input sal_tracker_info_t i_info,
    input logic              i_valid,
    input logic              i_victim,
    input logic              i_in_queue,
    input logic              i_head,
    input logic              i_snooping,
    input logic              i_needs_w,
    input logic              i_id_start_ok,
    input logic              i_direct_start,

    // Filter op
    input logic             i_filter_pick,
    input logic             i_filter_accept,
    input logic             i_filter_cancel,
    input logic             i_filter_response,
    input sal_sf_response_t i_filter_response_data,
    input logic             i_claim_budget,
    input logic             i_fast_snoop,
    input logic             i_fast_read,

    // Snoops
    input logic i_clear_done,
    input logic i_snoop_pick,
    input logic i_snoop_issue,
    input logic i_snoop_done,
    input logic i_snoop_data_seen,
    input logic i_snoop_pass_dirty,
    input logic i_snoop_dirty_dropped,
    input logic i_snoop_data_pending,

    // Memory and W data
    input logic i_mem_pick,
    input logic i_mem_issue,
    input logic i_mem_read_done,
    input logic i_mem_write_posted,
    input logic i_mem_write_done,
    input logic i_w_done,

    // Scheduler requests and work
    output logic             o_filter_ready,
    output logic             o_snoop_ready,
    output logic             o_mem_ready,
    output logic             o_clear_ready,
    output sal_snoop_job_t   o_snoop_job,
    output sal_mem_request_t o_mem_request,

    // Progress seen by the tracker
    output logic o_claim,
    output logic o_claim_next,
    output logic o_as_unique,
    output logic o_grant_shared,
    output logic o_collated,
    output logic o_snoop_launched,
    output logic o_read_launched,
    output logic o_w_done,
    output logic o_reads_settled,
    output logic o_writes_settled,
    output logic o_writes_complete,
    output logic o_posted_owed,
    output logic o_filter_queued,
    output logic o_filter_busy,
    output logic o_snoop_queued,
    output logic o_snoop_busy,
    output logic o_mem_queued
);

  localparam logic [TRACKER_WIDTH-1:0] SELF = TRACKER_WIDTH'(INDEX);
  localparam logic [BEAT_WIDTH-1:0] LAST_BEAT = BEAT_WIDTH'(BEATS_PER_LINE - 1);

  // Port, ID and length belong to the response side
  logic unused_info;
  assign unused_info = ^{i_info.port, i_info.id, i_info.len};

  // ==========================================================================
  // State
  // ==========================================================================

  logic                               clear_pending_r;

  logic                               filter_need_r;
  logic                               filter_queued_r;
  logic                               filter_busy_r;
  logic                               claim_r;
  logic                               present_r;
  logic                               as_unique_r;
  logic                               grant_shared_r;
  logic            [MAX_CLUSTERS-1:0] targets_r;
  logic            [MAX_CLUSTERS-1:0] second_targets_r;
  logic                               round_two_r;

  logic                               snoop_need_r;
  logic                               snoop_queued_r;
  logic                               snoop_busy_r;
  logic                               snoop_launched_r;
  logic                               collated_r;
  logic                               data_seen_r;
  logic                               pass_dirty_r;

  logic                               mem_queued_r;
  logic                               read_need_r;
  logic                               read_launched_r;
  logic                               read_done_r;
  sal_write_kind_e                    write_kind_r;
  logic                               write_full_r;
  logic                               write_need_r;
  logic                               write_launched_r;
  logic                               write_posted_r;
  logic                               write_done_r;
  logic                               w_done_r;

  // ==========================================================================
  // Derived conditions
  // ==========================================================================

  sal_opcode_e                        opcode;
  logic                               is_read;
  logic                               victim_snoop_wait;
  logic                               response_as_unique;
  logic                               response_snoop;
  logic                               response_read;

  assign opcode  = i_info.opcode;
  assign is_read = !i_info.is_write;

  // Filter response
  logic unused_response;
  assign unused_response = ^{i_filter_response_data.tracker, i_filter_response_data.holders,
                             i_filter_response_data.unique_hint};

  assign response_as_unique = clean_unique_lost(opcode, i_filter_response_data.requester_present);
  assign response_snoop = i_filter_response_data.targets != '0;
  assign response_read = !response_snoop && returns_data(opcode, response_as_unique);

  assign victim_snoop_wait = i_victim && i_in_queue && i_head && !snoop_launched_r && !collated_r;

  // Erring dirty data is written back before the line is read again, and the
  // memory port keeps the read behind that write
  logic read_next;
  assign read_next = read_need_r && !write_need_r;

  // ==========================================================================
  // Next state
  // ==========================================================================

  logic                               clear_pending_nxt;
  logic                               filter_need_nxt;
  logic                               filter_queued_nxt;
  logic                               filter_busy_nxt;
  logic                               claim_nxt;
  logic                               present_nxt;
  logic                               as_unique_nxt;
  logic                               grant_shared_nxt;
  logic            [MAX_CLUSTERS-1:0] targets_nxt;
  logic            [MAX_CLUSTERS-1:0] second_targets_nxt;
  logic                               round_two_nxt;
  logic                               snoop_need_nxt;
  logic                               snoop_queued_nxt;
  logic                               snoop_busy_nxt;
  logic                               snoop_launched_nxt;
  logic                               collated_nxt;
  logic                               data_seen_nxt;
  logic                               pass_dirty_nxt;
  logic                               mem_queued_nxt;
  logic                               read_need_nxt;
  logic                               read_launched_nxt;
  logic                               read_done_nxt;
  sal_write_kind_e                    write_kind_nxt;
  logic                               write_full_nxt;
  logic                               write_need_nxt;
  logic                               write_launched_nxt;
  logic                               write_posted_nxt;
  logic                               write_done_nxt;
  logic                               w_done_nxt;

  always_comb begin
    logic            collate;
    logic            seen;
    logic            dropped;
    sal_write_plan_t write_plan;

    clear_pending_nxt  = clear_pending_r;
    filter_need_nxt    = filter_need_r;
    filter_queued_nxt  = filter_queued_r;
    filter_busy_nxt    = filter_busy_r;
    claim_nxt          = claim_r;
    present_nxt        = present_r;
    as_unique_nxt      = as_unique_r;
    grant_shared_nxt   = grant_shared_r;
    targets_nxt        = targets_r;
    second_targets_nxt = second_targets_r;
    round_two_nxt      = round_two_r;
    snoop_need_nxt     = snoop_need_r;
    snoop_queued_nxt   = snoop_queued_r;
    snoop_busy_nxt     = snoop_busy_r;
    snoop_launched_nxt = snoop_launched_r;
    collated_nxt       = collated_r;
    data_seen_nxt      = data_seen_r;
    pass_dirty_nxt     = pass_dirty_r;
    mem_queued_nxt     = mem_queued_r;
    read_need_nxt      = read_need_r;
    read_launched_nxt  = read_launched_r;
    read_done_nxt      = read_done_r;
    write_kind_nxt     = write_kind_r;
    write_full_nxt     = write_full_r;
    write_need_nxt     = write_need_r;
    write_launched_nxt = write_launched_r;
    write_posted_nxt   = write_posted_r;
    write_done_nxt     = write_done_r;
    w_done_nxt         = w_done_r;

    collate            = 1'b0;
    seen               = data_seen_r;
    dropped            = 1'b0;
    write_plan         = '{kind: WRITE_NONE, full: 1'b0};

    // Start without a filter op
    if (i_direct_start) begin
      collate       = 1'b1;
      read_need_nxt = is_read;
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
    end
    if (i_snoop_done) begin
      seen           = data_seen_r || i_snoop_data_seen;
      snoop_busy_nxt = 1'b0;
      data_seen_nxt  = seen;
      pass_dirty_nxt = pass_dirty_r || i_snoop_pass_dirty;
      if (!round_two_r && !seen && !i_snoop_dirty_dropped && second_targets_r != '0) begin
        round_two_nxt  = 1'b1;
        snoop_need_nxt = 1'b1;
      end else begin
        collate       = 1'b1;
        read_need_nxt = returns_data(opcode, as_unique_r) && !i_victim && !seen;
        dropped       = i_snoop_dirty_dropped;
      end
    end

    // Collation fixes the memory write
    if (collate) begin
      collated_nxt = 1'b1;
      write_plan = plan_write(
        opcode,
        i_victim,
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
      if (read_next) begin
        read_need_nxt     = 1'b0;
        read_launched_nxt = 1'b1;
      end else begin
        write_need_nxt     = 1'b0;
        write_launched_nxt = 1'b1;
      end
    end
    if (i_mem_read_done) begin
      read_done_nxt = 1'b1;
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

    // Allocation
    if (i_allocate) begin
      clear_pending_nxt = i_allocate_victim;
      filter_need_nxt = !i_allocate_victim && !i_allocate_failed &&
          needs_filter_op(i_allocate_opcode);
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
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_pending_r  <= 1'b0;
      filter_need_r    <= 1'b0;
      filter_queued_r  <= 1'b0;
      filter_busy_r    <= 1'b0;
      claim_r          <= 1'b0;
      present_r        <= 1'b0;
      as_unique_r      <= 1'b0;
      grant_shared_r   <= 1'b0;
      targets_r        <= '0;
      second_targets_r <= '0;
      round_two_r      <= 1'b0;
      snoop_need_r     <= 1'b0;
      snoop_queued_r   <= 1'b0;
      snoop_busy_r     <= 1'b0;
      snoop_launched_r <= 1'b0;
      collated_r       <= 1'b0;
      data_seen_r      <= 1'b0;
      pass_dirty_r     <= 1'b0;
      mem_queued_r     <= 1'b0;
      read_need_r      <= 1'b0;
      read_launched_r  <= 1'b0;
      read_done_r      <= 1'b0;
      write_kind_r     <= WRITE_NONE;
      write_full_r     <= 1'b0;
      write_need_r     <= 1'b0;
      write_launched_r <= 1'b0;
      write_posted_r   <= 1'b0;
      write_done_r     <= 1'b0;
      w_done_r         <= 1'b0;
    end else begin
      clear_pending_r  <= clear_pending_nxt;
      filter_need_r    <= filter_need_nxt;
      filter_queued_r  <= filter_queued_nxt;
      filter_busy_r    <= filter_busy_nxt;
      claim_r          <= claim_nxt;
      present_r        <= present_nxt;
      as_unique_r      <= as_unique_nxt;
      grant_shared_r   <= grant_shared_nxt;
      targets_r        <= targets_nxt;
      second_targets_r <= second_targets_nxt;
      round_two_r      <= round_two_nxt;
      snoop_need_r     <= snoop_need_nxt;
      snoop_queued_r   <= snoop_queued_nxt;
      snoop_busy_r     <= snoop_busy_nxt;
      snoop_launched_r <= snoop_launched_nxt;
      collated_r       <= collated_nxt;
      data_seen_r      <= data_seen_nxt;
      pass_dirty_r     <= pass_dirty_nxt;
      mem_queued_r     <= mem_queued_nxt;
      read_need_r      <= read_need_nxt;
      read_launched_r  <= read_launched_nxt;
      read_done_r      <= read_done_nxt;
      write_kind_r     <= write_kind_nxt;
      write_full_r     <= write_full_nxt;
      write_need_r     <= write_need_nxt;
      write_launched_r <= write_launched_nxt;
      write_posted_r   <= write_posted_nxt;
      write_done_r     <= write_done_nxt;
      w_done_r         <= w_done_nxt;
    end
  end

  // ==========================================================================
  // Scheduler requests
  // ==========================================================================

  assign o_filter_ready = i_valid && i_snooping && i_in_queue && i_head && filter_need_r &&
                          !filter_queued_r && !filter_busy_r && i_id_start_ok &&
                          (!claim_r || i_claim_budget);

  assign o_snoop_ready  = i_valid && !snoop_queued_r && !clear_pending_r &&
                          (snoop_need_r || victim_snoop_wait);

  assign o_mem_ready    = i_valid && !mem_queued_r &&
                          (read_next || (write_need_r && (!i_needs_w || w_done_r) &&
                                          !i_snoop_data_pending));

  assign o_clear_ready = i_valid && clear_pending_r;

  // ==========================================================================
  // Outgoing work
  // ==========================================================================

  always_comb begin
    o_snoop_job.tracker = SELF;
    o_snoop_job.line = i_info.line;
    o_snoop_job.first_beat = i_victim || !is_data_read(opcode) ? '0 : i_info.first_beat;
    o_snoop_job.snoop = i_victim ? SNP_CLEAN_INVALID : snoop_for(opcode, as_unique_r);
    o_snoop_job.targets    = i_victim    ? i_info.victim_holders :
                             round_two_r ? second_targets_r : targets_r;
  end

  always_comb begin
    o_mem_request.tracker = SELF;
    o_mem_request.line    = i_info.line;
    if (read_next) begin
      o_mem_request.is_write   = 1'b0;
      o_mem_request.posted     = 1'b0;
      o_mem_request.full       = 1'b1;
      o_mem_request.first_beat = '0;
      o_mem_request.last_beat  = LAST_BEAT;
    end else begin
      o_mem_request.is_write   = 1'b1;
      o_mem_request.posted     = write_kind_r == WRITE_POSTED;
      o_mem_request.full       = write_full_r;
      o_mem_request.first_beat = write_full_r ? '0 : i_info.first_beat;
      o_mem_request.last_beat  = write_full_r ? LAST_BEAT : i_info.last_beat;
    end
  end

  // ==========================================================================
  // Progress
  // ==========================================================================

  assign o_reads_settled = !read_launched_r || read_done_r;
  assign o_writes_settled = !write_need_r && (!write_launched_r || write_posted_r);
  assign o_writes_complete = !write_need_r && (!write_launched_r ||
                             (write_kind_r == WRITE_WAITED ? write_done_r : write_posted_r));
  assign o_posted_owed = write_kind_r == WRITE_POSTED &&
                         (write_need_r || (write_launched_r && !write_posted_r));

  assign o_claim = claim_r;
  assign o_claim_next = claim_nxt;
  assign o_as_unique = as_unique_r;
  assign o_grant_shared = grant_shared_r;
  assign o_collated = collated_r;
  assign o_snoop_launched = snoop_launched_r;
  assign o_read_launched = read_launched_r;
  assign o_w_done = w_done_r;
  assign o_filter_queued = filter_queued_r;
  assign o_filter_busy = filter_busy_r;
  assign o_snoop_queued = snoop_queued_r;
  assign o_snoop_busy = snoop_busy_r;
  assign o_mem_queued = mem_queued_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_filter_response || i_snoop_done || i_mem_issue) |-> i_valid)
  else $error("sal_tracker_collate %0d: event for a free tracker", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_filter_response |-> filter_busy_r)
  else $error("sal_tracker_collate %0d: filter response without an op in flight", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_issue && !o_mem_request.is_write |-> !write_need_r)
  else $error("sal_tracker_collate %0d: line read ahead of its write-back", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snoop_done |-> snoop_busy_r)
  else $error("sal_tracker_collate %0d: snoop done without a job in flight", INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_head |-> !snoop_launched_r && !read_launched_r && !write_launched_r ||
                           !i_in_queue)
  else $error("sal_tracker_collate %0d: queued tracker has touched its line", INDEX);
`endif

endmodule
