// ============================================================================
// sal_tracker_issue.sv : filter, snoop and memory issue paths
// ============================================================================

module sal_tracker_issue
  import sal_pkg::*;
  import sal_tracker_pkg::*;
#(
    parameter  int NUM_TRACKERS = 64,
    localparam int INDEX_WIDTH  = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Admission in progress
    input logic                              i_admit_valid,
    input logic                              i_admit_fire,
    input logic                              i_admit_failed,
    input logic                              i_admit_head,
    input logic                              i_admit_id_start_ok,
    input logic        [  TRACKER_WIDTH-1:0] i_admit_tracker,
    input logic        [LINE_ADDR_WIDTH-1:0] i_admit_line,
    input sal_opcode_e                       i_admit_opcode,
    input logic        [     PORT_WIDTH-1:0] i_admit_port,

    // Victims and tracker state
    input logic [NUM_BANKS-1:0] i_victim_valid,
    input logic [NUM_BANKS-1:0][LINE_ADDR_WIDTH-1:0] i_victim_line,
    input logic [NUM_BANKS-1:0][1:0] i_pending_valid,
    input logic [NUM_BANKS-1:0][1:0][LINE_ADDR_WIDTH-1:0] i_pending_line,
    input logic [NUM_TRACKERS-1:0] i_head,
    input sal_tracker_info_t [NUM_TRACKERS-1:0] i_info,
    input sal_snoop_job_t [NUM_TRACKERS-1:0] i_entry_job,
    input sal_mem_request_t [NUM_TRACKERS-1:0] i_entry_mem,

    // Scheduler picks
    input logic [   NUM_BANKS-1:0]                    i_filter_pick_valid,
    input logic [   NUM_BANKS-1:0][TRACKER_WIDTH-1:0] i_filter_pick,
    input logic [   NUM_BANKS-1:0][ NUM_TRACKERS-1:0] i_filter_grant,
    input logic                                       i_snoop_pick_valid,
    input logic [NUM_TRACKERS-1:0]                    i_snoop_grant,
    input logic [   NUM_BANKS-1:0]                    i_mem_pick_valid,
    input logic [   NUM_BANKS-1:0][ NUM_TRACKERS-1:0] i_mem_grant,

    // Snoop filter
    output logic             [NUM_BANKS-1:0] o_sf_request_valid,
    input  logic             [NUM_BANKS-1:0] i_sf_request_ready,
    output sal_sf_request_t  [NUM_BANKS-1:0] o_sf_request,
    output logic             [NUM_BANKS-1:0] o_sf_cancel,
    input  logic             [NUM_BANKS-1:0] i_sf_lookup_valid,
    input  logic             [NUM_BANKS-1:0][TRACKER_WIDTH-1:0] i_sf_lookup_tracker,
    input  logic             [NUM_BANKS-1:0] i_sf_response_valid,
    input  sal_sf_response_t [NUM_BANKS-1:0] i_sf_response,

    // Snoop engine and memory ports
    output logic                                o_snoop_job_valid,
    input  logic             [MAX_CLUSTERS-1:0] i_snoop_room,
    output sal_snoop_job_t                      o_snoop_job,
    output logic             [   NUM_BANKS-1:0] o_mem_request_valid,
    input  logic             [   NUM_BANKS-1:0] i_mem_request_ready,
    output sal_mem_request_t [   NUM_BANKS-1:0] o_mem_request,

    // Tracker events
    output logic [    NUM_BANKS-1:0]                    o_filter_load,
    output logic [    NUM_BANKS-1:0]                    o_filter_accept,
    output logic [    NUM_BANKS-1:0][TRACKER_WIDTH-1:0] o_filter_tracker,
    output logic [    NUM_BANKS-1:0]                    o_filter_cancel,
    output logic [    NUM_BANKS-1:0][TRACKER_WIDTH-1:0] o_cancel_tracker,
    output logic [    NUM_BANKS-1:0]                    o_speculative_accept,
    output logic [    NUM_BANKS-1:0]                    o_fast_snoop,
    output logic [    NUM_BANKS-1:0]                    o_fast_read,
    output logic                                        o_snoop_load,
    output logic                                        o_snoop_accept,
    output logic [TRACKER_WIDTH-1:0]                    o_snoop_tracker,
    output logic [    NUM_BANKS-1:0]                    o_mem_load,
    output logic [    NUM_BANKS-1:0]                    o_mem_accept,
    output logic [    NUM_BANKS-1:0][TRACKER_WIDTH-1:0] o_mem_tracker
);

  // ==========================================================================
  // Filter ops
  // ==========================================================================

  // A new request is offered to its bank in the admission cycle, before the
  // CAM has ruled, and cancelled in the next cycle if it must wait. An op that
  // a victim on its line overtakes is cancelled the same way.
  logic            [NUM_BANKS-1:0]                      filter_out_valid_r;
  sal_sf_request_t [NUM_BANKS-1:0]                      filter_out_r;
  logic            [NUM_BANKS-1:0]                      filter_accept;
  logic            [NUM_BANKS-1:0]                      filter_scheduled_accept;
  logic            [NUM_BANKS-1:0]                      filter_load;
  logic            [NUM_BANKS-1:0]                      speculative;
  logic            [NUM_BANKS-1:0]                      speculative_accept;
  logic            [NUM_BANKS-1:0]                      offered_conflict;
  logic            [NUM_BANKS-1:0]                      offered_bad;
  logic            [NUM_BANKS-1:0]                      accepted_valid_r;
  logic            [NUM_BANKS-1:0]                      accepted_real_r;
  logic            [NUM_BANKS-1:0]                      accepted_bad_r;
  logic            [NUM_BANKS-1:0][  TRACKER_WIDTH-1:0] accepted_tracker_r;
  logic            [NUM_BANKS-1:0][LINE_ADDR_WIDTH-1:0] accepted_line_r;
  logic            [NUM_BANKS-1:0]                      filter_cancel_event;
  sal_sf_request_t                                      speculative_request;

  // Only the first cycle of an admission is offered, so a request held back
  // at admission does not take the bank every cycle
  logic                                                 admit_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_held_r <= 1'b0;
    end else begin
      admit_held_r <= i_admit_valid && !i_admit_fire;
    end
  end

  assign speculative_request.tracker = i_admit_tracker;
  assign speculative_request.line    = i_admit_line;
  assign speculative_request.opcode  = i_admit_opcode;
  assign speculative_request.port    = i_admit_port;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      speculative[bank] = i_admit_valid && !admit_held_r && !i_admit_failed &&
          needs_filter_op(i_admit_opcode) && i_admit_line[0] == 1'(bank) &&
          !filter_out_valid_r[bank] && i_sf_request_ready[bank];

      o_sf_request_valid[bank] = filter_out_valid_r[bank] || speculative[bank];
      o_sf_request[bank] = filter_out_valid_r[bank] ? filter_out_r[bank] : speculative_request;

      filter_accept[bank] = o_sf_request_valid[bank] && i_sf_request_ready[bank];
      filter_scheduled_accept[bank] = filter_out_valid_r[bank] && i_sf_request_ready[bank];
      speculative_accept[bank] = speculative[bank];
      filter_load[bank]             = i_filter_pick_valid[bank] &&
                                      (!filter_out_valid_r[bank] ||
                                       filter_scheduled_accept[bank]);

      offered_conflict[bank] = i_victim_valid[bank] &&
                               i_victim_line[bank] == o_sf_request[bank].line;
      for (int slot = 0; slot < 2; slot++) begin
        if (i_pending_valid[bank][slot] && i_pending_line[bank][slot] == o_sf_request[bank].line) begin
          offered_conflict[bank] = 1'b1;
        end
      end

      if (filter_out_valid_r[bank]) begin
        offered_bad[bank] = offered_conflict[bank] ||
                            !i_head[filter_out_r[bank].tracker[INDEX_WIDTH-1:0]];
      end else begin
        offered_bad[bank] = offered_conflict[bank] || !i_admit_fire || !i_admit_head ||
                            !i_admit_id_start_ok;
      end

      o_sf_cancel[bank] = accepted_valid_r[bank] &&
                          (accepted_bad_r[bank] ||
                           (i_victim_valid[bank] &&
                            i_victim_line[bank] == accepted_line_r[bank]));
      filter_cancel_event[bank] = o_sf_cancel[bank] && accepted_real_r[bank];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filter_out_valid_r <= '0;
      accepted_valid_r   <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (filter_load[bank]) begin
          filter_out_valid_r[bank] <= 1'b1;
        end else if (filter_scheduled_accept[bank]) begin
          filter_out_valid_r[bank] <= 1'b0;
        end
      end
      accepted_valid_r <= filter_accept;
    end
  end

  // Field selects are AND-OR over the one-hot grants, which is shorter and
  // smaller than a mux tree on the encoded index
  sal_tracker_info_t [NUM_BANKS-1:0] filter_info;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      filter_info[bank] = '0;
      for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
        filter_info[bank] = filter_info[bank] |
            (i_info[entry] & {$bits(sal_tracker_info_t) {i_filter_grant[bank][entry]}});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (filter_load[bank]) begin
        filter_out_r[bank].tracker <= i_filter_pick[bank];
        filter_out_r[bank].line    <= filter_info[bank].line;
        filter_out_r[bank].opcode  <= filter_info[bank].opcode;
        filter_out_r[bank].port    <= filter_info[bank].port;
      end
      if (filter_accept[bank]) begin
        accepted_real_r[bank]    <= filter_out_valid_r[bank] || i_admit_fire;
        accepted_bad_r[bank]     <= offered_bad[bank];
        accepted_tracker_r[bank] <= o_sf_request[bank].tracker;
        accepted_line_r[bank]    <= o_sf_request[bank].line;
      end
    end
  end

  // ==========================================================================
  // Fast paths from the filter response
  // ==========================================================================

  sal_filter_plan_t  [NUM_BANKS-1:0] response_plan;
  sal_tracker_info_t [NUM_BANKS-1:0] response_info;
  sal_snoop_job_t    [NUM_BANKS-1:0] fast_job;
  sal_mem_request_t  [NUM_BANKS-1:0] fast_read;
  logic              [NUM_BANKS-1:0] fast_job_offer;
  logic              [NUM_BANKS-1:0] fast_job_take;
  logic              [NUM_BANKS-1:0] fast_read_offer;
  logic              [NUM_BANKS-1:0] fast_read_take;
  logic                              snoop_out_valid_r;
  sal_snoop_job_t                    snoop_out_r;
  logic              [NUM_BANKS-1:0] mem_out_valid_r;
  sal_mem_request_t  [NUM_BANKS-1:0] mem_out_r;

  // A bank answers exactly two cycles after its lookup, so the request fields
  // of the answered tracker are selected a cycle ahead from the lookup. The
  // tracker of a speculative op is allocated by then.
  logic              [NUM_BANKS-1:0]                    lookup_valid_r;
  logic              [NUM_BANKS-1:0][TRACKER_WIDTH-1:0] lookup_tracker_r;
  sal_tracker_info_t [NUM_BANKS-1:0]                    lookup_info;
  logic              [NUM_BANKS-1:0]                    response_due_r;
  logic              [NUM_BANKS-1:0][TRACKER_WIDTH-1:0] response_tracker_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= '0;
      response_due_r <= '0;
    end else begin
      lookup_valid_r <= i_sf_lookup_valid;
      response_due_r <= lookup_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_tracker_r   <= i_sf_lookup_tracker;
    response_tracker_r <= lookup_tracker_r;
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      lookup_info[bank] = '0;
      for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
        lookup_info[bank] = lookup_info[bank] | (
            i_info[entry] & {$bits(sal_tracker_info_t) {
                             lookup_tracker_r[bank][INDEX_WIDTH-1:0] == INDEX_WIDTH'(entry)}});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    response_info <= lookup_info;
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      response_plan[bank] = plan_filter(
        response_info[bank].opcode,
        response_info[bank].first_beat,
        i_sf_response[bank].retry,
        i_sf_response[bank].requester_present,
        i_sf_response[bank].targets
      );

      fast_job[bank].tracker = i_sf_response[bank].tracker;
      fast_job[bank].line = response_info[bank].line;
      fast_job[bank].first_beat = response_plan[bank].snoop_beat;
      fast_job[bank].snoop = response_plan[bank].snoop_op;
      fast_job[bank].targets = i_sf_response[bank].targets;

      fast_read[bank].tracker = i_sf_response[bank].tracker;
      fast_read[bank].line = response_info[bank].line;
      fast_read[bank].is_write = 1'b0;
      fast_read[bank].posted = 1'b0;
      fast_read[bank].full = 1'b1;
      fast_read[bank].first_beat = '0;
      fast_read[bank].last_beat = BEAT_WIDTH'(BEATS_PER_LINE - 1);

      fast_job_offer[bank] = i_sf_response_valid[bank] && response_plan[bank].snoop;
      fast_read_offer[bank] = i_sf_response_valid[bank] && response_plan[bank].read_now;
      fast_read_take[bank]  = fast_read_offer[bank] && !mem_out_valid_r[bank] &&
                              i_mem_request_ready[bank];
    end
    fast_job_take[0] = fast_job_offer[0] && !snoop_out_valid_r &&
                       (fast_job[0].targets & ~i_snoop_room) == '0;
    fast_job_take[1] = fast_job_offer[1] && !fast_job_offer[0] && !snoop_out_valid_r &&
                       (fast_job[1].targets & ~i_snoop_room) == '0;
  end

  // ==========================================================================
  // Snoop jobs
  // ==========================================================================

  // The engine takes every job offered. A picked job had room for two in each
  // target, so it still has room when it is offered in the next cycle. Bank 1
  // takes the fast path only when bank 0 offers no job, so that snoop room
  // selects no payload.
  logic snoop_scheduled_accept;
  logic snoop_load;

  assign snoop_scheduled_accept = snoop_out_valid_r;
  assign snoop_load = i_snoop_pick_valid;

  assign o_snoop_job_valid = snoop_out_valid_r || fast_job_take != '0;
  assign o_snoop_job            = snoop_out_valid_r ? snoop_out_r :
                                  fast_job_offer[0] ? fast_job[0] : fast_job[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snoop_out_valid_r <= 1'b0;
    end else begin
      snoop_out_valid_r <= snoop_load;
    end
  end

  sal_snoop_job_t snoop_pick_job;

  always_comb begin
    snoop_pick_job = '0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      snoop_pick_job = snoop_pick_job |
          (i_entry_job[entry] & {$bits(sal_snoop_job_t) {i_snoop_grant[entry]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (snoop_load) begin
      snoop_out_r <= snoop_pick_job;
    end
  end

  // ==========================================================================
  // Memory requests
  // ==========================================================================

  logic [NUM_BANKS-1:0] mem_scheduled_accept;
  logic [NUM_BANKS-1:0] mem_load;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      mem_scheduled_accept[bank] = mem_out_valid_r[bank] && i_mem_request_ready[bank];
      mem_load[bank]             = i_mem_pick_valid[bank] &&
                                   (!mem_out_valid_r[bank] || mem_scheduled_accept[bank]);
      o_mem_request_valid[bank] = mem_out_valid_r[bank] || fast_read_take[bank];
      o_mem_request[bank] = mem_out_valid_r[bank] ? mem_out_r[bank] : fast_read[bank];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_out_valid_r <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (mem_load[bank]) begin
          mem_out_valid_r[bank] <= 1'b1;
        end else if (mem_scheduled_accept[bank]) begin
          mem_out_valid_r[bank] <= 1'b0;
        end
      end
    end
  end

  sal_mem_request_t [NUM_BANKS-1:0] mem_pick_request;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      mem_pick_request[bank] = '0;
      for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
        mem_pick_request[bank] = mem_pick_request[bank] |
            (i_entry_mem[entry] & {$bits(sal_mem_request_t) {i_mem_grant[bank][entry]}});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (mem_load[bank]) begin
        mem_out_r[bank] <= mem_pick_request[bank];
      end
    end
  end

  // ==========================================================================
  // Tracker events
  // ==========================================================================

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_filter_tracker[bank] = filter_out_r[bank].tracker;
      o_cancel_tracker[bank] = accepted_tracker_r[bank];
      o_mem_tracker[bank]    = mem_out_r[bank].tracker;
    end
  end

  assign o_filter_load        = filter_load;
  assign o_filter_accept      = filter_scheduled_accept;
  assign o_filter_cancel      = filter_cancel_event;
  assign o_speculative_accept = speculative_accept;
  assign o_fast_snoop         = fast_job_take;
  assign o_fast_read          = fast_read_take;
  assign o_snoop_load         = snoop_load;
  assign o_snoop_accept       = snoop_scheduled_accept;
  assign o_snoop_tracker      = snoop_out_r.tracker;
  assign o_mem_load           = mem_load;
  assign o_mem_accept         = mem_scheduled_accept;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sf_request_valid[bank] && !i_sf_request_ready[bank] |=>
        o_sf_request_valid[bank] && $stable(
        o_sf_request[bank]
    ))
    else $error("sal_tracker_issue: filter op on bank %0d changed before it was taken", bank);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_request_valid[bank] && !i_mem_request_ready[bank] |=>
        o_mem_request_valid[bank] && $stable(
        o_mem_request[bank]
    ))
    else $error("sal_tracker_issue: memory request %0d changed before it was taken", bank);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sf_request_valid[bank] |-> o_sf_request[bank].line[0] == 1'(bank))
    else $error("sal_tracker_issue: filter op on the wrong bank");

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_request_valid[bank] |-> o_mem_request[bank].line[0] == 1'(bank))
    else $error("sal_tracker_issue: memory request on the wrong port");

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sf_response_valid[bank] |-> response_due_r[bank] &&
                                    i_sf_response[bank].tracker == response_tracker_r[bank])
    else $error("sal_tracker_issue: filter response on bank %0d not two cycles after its lookup",
                bank);

    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sf_cancel[bank] |-> $past(
        o_sf_request_valid[bank] && i_sf_request_ready[bank]
    ))
    else $error("sal_tracker_issue: cancel without an op accepted last cycle");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(fast_job_take))
  else $error("sal_tracker_issue: two fast snoop jobs in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_snoop_job_valid |-> o_snoop_job.targets != '0)
  else $error("sal_tracker_issue: snoop job without targets");
`endif

endmodule
