// ============================================================================
// sal_tracker_alloc.sv : tracker allocation, admission CAM and victim grants
// ============================================================================

module sal_tracker_alloc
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
    input logic i_clk,
    input logic i_rst_n,

    // Admission from the ingress
    input  logic                       i_admit_valid,
    input  logic [LINE_ADDR_WIDTH-1:0] i_admit_line,
    input  logic [     PORT_WIDTH-1:0] i_admit_port,
    input  logic                       i_admit_is_write,
    input  logic [   REQ_ID_WIDTH-1:0] i_admit_id,
    input  logic                       i_admit_failed,
    input  logic                       i_admit_writeback,
    output logic                       o_admit_ready,
    output logic                       o_admit_line_full,
    output logic [  TRACKER_WIDTH-1:0] o_admit_tracker,
    output logic                       o_admit_head,
    output logic                       o_admit_prev_valid,
    output logic [  TRACKER_WIDTH-1:0] o_admit_prev,
    output logic                       o_admit_id_pred_valid,
    output logic [  TRACKER_WIDTH-1:0] o_admit_id_pred,
    output logic                       o_admit_id_start_ok,
    output logic [      NUM_PORTS-1:0] o_port_release,

    // Victims from the filter banks
    input  logic [NUM_BANKS-1:0]                                         i_victim_valid,
    output logic [NUM_BANKS-1:0][TRACKER_WIDTH-1:0]                      o_victim_tracker,
    input  logic [NUM_BANKS-1:0][              1:0]                      i_pending_valid,
    input  logic [NUM_BANKS-1:0][              1:0][LINE_ADDR_WIDTH-1:0] i_pending_line,
    input  logic [NUM_BANKS-1:0]                                         i_lookup_valid,
    input  logic [NUM_BANKS-1:0][TRACKER_WIDTH-1:0]                      i_lookup_tracker,
    output logic [NUM_BANKS-1:0]                                         o_victim_grant,

    // Tracker state
    input  sal_tracker_view_t [NUM_TRACKERS-1:0] i_view,
    input  sal_tracker_info_t [NUM_TRACKERS-1:0] i_info,
    input  logic              [NUM_TRACKERS-1:0] i_release,
    input  logic              [NUM_TRACKERS-1:0] i_free,
    input  logic              [NUM_TRACKERS-1:0] i_claim_next,
    output logic                                 o_claim_budget,

    // Counts for the ingress
    output logic [TRACKER_WIDTH:0] o_free_count,
    output logic [TRACKER_WIDTH:0] o_writeback_count
);

  localparam int INDEX_WIDTH = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1;
  localparam int COUNT_WIDTH = TRACKER_WIDTH + 3;

  typedef logic signed [COUNT_WIDTH-1:0] count_t;

  function automatic logic [TRACKER_WIDTH-1:0] encode(input logic [NUM_TRACKERS-1:0] one_hot);
    logic [TRACKER_WIDTH-1:0] index;
    index = '0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      if (one_hot[entry]) begin
        index = index | TRACKER_WIDTH'(entry);
      end
    end
    return index;
  endfunction

  function automatic logic [NUM_TRACKERS-1:0] lowest(input logic [NUM_TRACKERS-1:0] vector);
    return vector & (~vector + 1'b1);
  endfunction

  function automatic logic [NUM_TRACKERS-1:0] highest(input logic [NUM_TRACKERS-1:0] vector);
    logic [NUM_TRACKERS-1:0] reversed;
    reversed = {<<{vector}};
    reversed = lowest(reversed);
    return {<<{reversed}};
  endfunction

  // ==========================================================================
  // Counts
  // ==========================================================================

  logic [ TRACKER_WIDTH:0] free_count_r;
  logic [ TRACKER_WIDTH:0] writeback_count_r;
  logic                    admit_fire;
  logic                    admit_writeback;
  logic [             1:0] victims_now;
  logic [ TRACKER_WIDTH:0] frees_now;
  logic [ TRACKER_WIDTH:0] writeback_frees_now;
  logic [NUM_TRACKERS-1:0] valid_vector;
  logic [NUM_TRACKERS-1:0] writeback_vector;
  logic [NUM_TRACKERS-1:0] claim_vector;
  logic [ TRACKER_WIDTH:0] claim_count_r;
  logic [ TRACKER_WIDTH:0] claim_count_nxt;
  logic [ TRACKER_WIDTH:0] free_count_nxt;

  always_comb begin
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      valid_vector[entry]     = i_view[entry].valid;
      writeback_vector[entry] = i_view[entry].writeback;
      claim_vector[entry]     = i_view[entry].claim;
    end
  end

  assign victims_now         = 2'(i_victim_valid[0]) + 2'(i_victim_valid[1]);
  assign frees_now           = (TRACKER_WIDTH + 1)'($countones(i_free));
  assign writeback_frees_now = (TRACKER_WIDTH + 1)'($countones(i_free & writeback_vector));
  assign claim_count_nxt     = (TRACKER_WIDTH + 1)'($countones(i_claim_next));
  assign free_count_nxt      = free_count_r + frees_now - (TRACKER_WIDTH + 1)'(admit_fire) -
                               (TRACKER_WIDTH + 1)'(victims_now);
  assign admit_writeback     = i_admit_writeback && !i_admit_failed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_count_r      <= (TRACKER_WIDTH + 1)'(NUM_TRACKERS);
      writeback_count_r <= '0;
      claim_count_r     <= '0;
    end else begin
      free_count_r      <= free_count_nxt;
      claim_count_r     <= claim_count_nxt;
      writeback_count_r <= writeback_count_r + (TRACKER_WIDTH + 1)'(admit_fire && admit_writeback) -
                           writeback_frees_now;
    end
  end

  assign o_free_count      = free_count_r;
  assign o_writeback_count = writeback_count_r;

  // ==========================================================================
  // Grants and claims
  // ==========================================================================

  // A grant reserves one tracker from the lookup until the response two
  // cycles later, whether or not the op turns out to need a victim.
  logic   [NUM_BANKS-1:0] grant_r;
  logic   [NUM_BANKS-1:0] grant_response_r;
  logic   [NUM_BANKS-1:0] grant_nxt;
  count_t                 available_base;
  logic   [          1:0] grants_next;
  count_t                 free_after;
  count_t                 grant_budget     [NUM_BANKS];
  logic                   budget_ok_r;
  logic                   admit_budget_ok_r;

  // The trackers left over after grants and claims are computed for the next
  // cycle, so that admission and claims see them straight from flops. The
  // grants of this cycle come last and only choose among compares.
  assign available_base = count_t'(free_count_nxt) - count_t'(claim_count_nxt) -
                          count_t'(grant_r[0]) - count_t'(grant_r[1]);
  assign grants_next    = 2'(grant_nxt[0]) + 2'(grant_nxt[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      budget_ok_r       <= 1'b1;
      admit_budget_ok_r <= 1'b1;
    end else begin
      budget_ok_r       <= available_base >= count_t'(grants_next);
      admit_budget_ok_r <= available_base >= count_t'(grants_next) + 1;
    end
  end

  // A claimant may repeat its op once a tracker is left over for it
  assign o_claim_budget = budget_ok_r;

  assign free_after = count_t'(free_count_r) - count_t'(victims_now) - count_t'(admit_fire) -
                      count_t'(grant_r[0]) - count_t'(grant_r[1]) - count_t'(claim_count_r);

  logic grant_first;
  logic grant_second;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      grant_budget[bank] = free_after +
                           count_t'(claim_vector[i_lookup_tracker[bank][INDEX_WIDTH-1:0]]);
    end
  end

  assign grant_first  = i_lookup_valid[0] && grant_budget[0] >= 1;
  assign grant_second = i_lookup_valid[1] && grant_budget[1] >= 1 + count_t'(grant_first);
  assign grant_nxt    = {grant_second, grant_first};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r          <= '0;
      grant_response_r <= '0;
    end else begin
      grant_r          <= grant_nxt;
      grant_response_r <= grant_r;
    end
  end

  assign o_victim_grant = grant_r;

  // ==========================================================================
  // Free tracker picks
  // ==========================================================================

  // Victims take the lowest and highest free trackers, the admission whichever
  // of lowest, highest and second lowest is left.
  logic [NUM_TRACKERS-1:0] free_vector;
  logic [NUM_TRACKERS-1:0] pick_low;
  logic [NUM_TRACKERS-1:0] pick_high;
  logic [NUM_TRACKERS-1:0] pick_second;

  assign free_vector = ~valid_vector;
  assign pick_low    = lowest(free_vector);
  assign pick_high   = highest(free_vector);
  assign pick_second = lowest(free_vector & ~pick_low);

  // The picks are encoded before the victims choose among them, which keeps
  // the victim inputs to one mux ahead of the admission tracker output.
  logic [TRACKER_WIDTH-1:0] low_index;
  logic [TRACKER_WIDTH-1:0] high_index;
  logic [TRACKER_WIDTH-1:0] second_index;

  assign low_index    = encode(pick_low);
  assign high_index   = encode(pick_high);
  assign second_index = encode(pick_second);

  always_comb begin
    unique case (i_victim_valid)
      2'b00:   o_admit_tracker = low_index;
      2'b01:   o_admit_tracker = high_index;
      2'b10:   o_admit_tracker = low_index;
      default: o_admit_tracker = second_index;
    endcase
  end

  assign o_victim_tracker[0] = low_index;
  assign o_victim_tracker[1] = high_index;

  // ==========================================================================
  // Admission CAM
  // ==========================================================================

  logic                     admit_io;
  logic [ NUM_TRACKERS-1:0] line_match;
  logic [ NUM_TRACKERS-1:0] tail_match;
  logic [ NUM_TRACKERS-1:0] port_line_match;
  logic [ NUM_TRACKERS-1:0] id_match;
  logic                     tail_found;
  logic [TRACKER_WIDTH-1:0] tail_index;
  logic                     id_found;
  logic [TRACKER_WIDTH-1:0] id_index;
  logic                     line_full;

  assign admit_io = 32'(i_admit_port) >= NUM_CLUSTERS;

  always_comb begin
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      line_match[entry] = i_info[entry].line == i_admit_line;
      tail_match[entry]      = i_view[entry].valid && i_view[entry].in_queue &&
                               i_view[entry].tail && line_match[entry];
      port_line_match[entry] = i_view[entry].valid && i_view[entry].in_queue &&
                               !i_view[entry].victim && line_match[entry] &&
                               i_info[entry].port == i_admit_port;
      id_match[entry]        = i_view[entry].valid && !i_view[entry].victim &&
                               i_view[entry].id_tail && !i_view[entry].response_issued &&
                               i_info[entry].port == i_admit_port &&
                               i_info[entry].is_write == i_admit_is_write &&
                               i_info[entry].id == i_admit_id;
    end
  end

  assign tail_found = tail_match != '0;
  assign tail_index = encode(tail_match);
  assign id_found   = id_match != '0;
  assign id_index   = encode(id_match);
  // Limits of one and two are written out, because a population count ahead
  // of the compare lies on the admission READY path
  logic line_share_full;

  if (IO_LINE_LIMIT <= 1) begin : g_limit_one
    assign line_share_full = port_line_match != '0;
  end else if (IO_LINE_LIMIT == 2) begin : g_limit_two
    assign line_share_full = (port_line_match & (port_line_match - 1'b1)) != '0;
  end else begin : g_limit_count
    assign line_share_full = $countones(port_line_match) >= IO_LINE_LIMIT;
  end

  assign line_full = admit_io && !i_admit_failed && line_share_full;

  // ==========================================================================
  // Admission decision
  // ==========================================================================

  logic victim_line_busy;
  logic class_fits;

  // A victim still waiting for its place in a line queue holds back requests
  // to that line, so the two never link into the queue in the same cycle.
  always_comb begin
    victim_line_busy = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (i_pending_valid[bank][slot] && i_pending_line[bank][slot] == i_admit_line &&
            !i_admit_failed) begin
          victim_line_busy = 1'b1;
        end
      end
    end
  end

  // The ingress chose against an older count, and victims may have taken
  // trackers since, so the reserve is checked again here.
  assign class_fits = admit_writeback ? int'(free_count_r) > NUM_VICTIM_RESERVED :
                                        int'(free_count_r) > NUM_RESERVED;

  assign o_admit_ready = i_admit_valid && !line_full && !victim_line_busy && class_fits &&
                         admit_budget_ok_r;
  assign o_admit_line_full = i_admit_valid && line_full;
  assign admit_fire = o_admit_ready;

  assign o_admit_head = !i_admit_failed && (!tail_found || i_release[tail_index[INDEX_WIDTH-1:0]]);
  assign o_admit_prev_valid    = !i_admit_failed && tail_found && !i_release[tail_index[INDEX_WIDTH-1:0]];
  assign o_admit_prev = tail_index;
  assign o_admit_id_pred_valid = id_found;
  assign o_admit_id_pred = id_index;
  assign o_admit_id_start_ok = !id_found || i_view[id_index[INDEX_WIDTH-1:0]].started;

  // ==========================================================================
  // R6 holds
  // ==========================================================================

  // A refused request is woken when the first of the trackers that filled its
  // port's share of the line releases it. Waking on any release of the port
  // would let it retry and take the admission slot again for nothing. The
  // wake leaves through a register because a release depends on inputs of
  // this cycle.
  localparam int NUM_IO_PORTS = NUM_PORTS - NUM_CLUSTERS;

  logic [   NUM_PORTS-1:0]                   hold_valid_r;
  logic [   NUM_PORTS-1:0][NUM_TRACKERS-1:0] hold_trackers;
  logic [NUM_IO_PORTS-1:0][NUM_TRACKERS-1:0] io_hold_trackers_r;
  logic [NUM_PORTS-1:0]                    wake;
  logic [NUM_PORTS-1:0]                    wake_r;
  logic                                    refuse;
  logic                                    refuse_wake;

  assign refuse      = i_admit_valid && line_full;
  assign refuse_wake = (port_line_match & i_release) != '0;

  // Only I/O ports are refused, so only they keep the trackers they wait for
  always_comb begin
    hold_trackers = '0;
    for (int io = 0; io < NUM_IO_PORTS; io++) begin
      hold_trackers[NUM_CLUSTERS+io] = io_hold_trackers_r[io];
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      wake[port] = hold_valid_r[port] && (hold_trackers[port] & i_release) != '0;
      if (refuse && refuse_wake && i_admit_port == PORT_WIDTH'(port)) begin
        wake[port] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
      wake_r       <= '0;
    end else begin
      wake_r <= wake;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (refuse && i_admit_port == PORT_WIDTH'(port)) begin
          hold_valid_r[port] <= !refuse_wake;
        end else if (wake[port]) begin
          hold_valid_r[port] <= 1'b0;
        end
      end
    end
  end

  assign o_port_release = wake_r;

  always_ff @(posedge i_clk) begin
    for (int io = 0; io < NUM_IO_PORTS; io++) begin
      if (refuse && i_admit_port == PORT_WIDTH'(NUM_CLUSTERS + io)) begin
        io_hold_trackers_r[io] <= port_line_match;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(tail_match))
  else $error("sal_tracker_alloc: line has two queue tails");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(id_match))
  else $error("sal_tracker_alloc: ID chain has two tails");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_count_r == (TRACKER_WIDTH + 1)'($countones(
      free_vector
  )))
  else $error("sal_tracker_alloc: free count %0d disagrees with free trackers", free_count_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    writeback_count_r == (TRACKER_WIDTH + 1)'($countones(
      writeback_vector
  )))
  else $error("sal_tracker_alloc: writeback count disagrees with trackers");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_hold_check
    logic [NUM_TRACKERS-1:0] queued;

    always_comb begin
      for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
        queued[entry] = i_view[entry].valid && i_view[entry].in_queue;
      end
    end

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_valid_r[port] |-> hold_trackers[port] != '0 && (hold_trackers[port] & ~queued) == '0)
    else $error("sal_tracker_alloc: port %0d held by a tracker that left its line", port);
  end

  // Budgets taken from flops against the counts they stand for
  count_t available_check;

  assign available_check = count_t'(free_count_r) - count_t'(claim_count_r) -
                           count_t'(grant_r[0]) - count_t'(grant_r[1]) -
                           count_t'(grant_response_r[0]) - count_t'(grant_response_r[1]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    claim_count_r == (TRACKER_WIDTH + 1)'($countones(
      claim_vector
  )))
  else $error("sal_tracker_alloc: claim count disagrees with claimants");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    budget_ok_r == (available_check >= 0) && admit_budget_ok_r == (available_check >= 1))
  else $error("sal_tracker_alloc: registered budget disagrees with the tracker counts");

  // A held port is woken once, in the cycle after its tracker lets go
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wake_r & hold_valid_r) == '0)
  else $error("sal_tracker_alloc: port woken while still held");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_admit_ready && o_admit_line_full))
  else $error("sal_tracker_alloc: admission both accepted and refused");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_victim_valid[0] |-> grant_response_r[0])
  else $error("sal_tracker_alloc: bank 0 victim without a grant");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_victim_valid[1] |-> grant_response_r[1])
  else $error("sal_tracker_alloc: bank 1 victim without a grant");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(free_count_r) >= int'(victims_now) + int'(admit_fire))
  else $error("sal_tracker_alloc: more allocations than free trackers");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_victim_valid[0] || free_vector[o_victim_tracker[0][INDEX_WIDTH-1:0]]) &&
    (!i_victim_valid[1] || free_vector[o_victim_tracker[1][INDEX_WIDTH-1:0]]) &&
    (!admit_fire || free_vector[o_admit_tracker[INDEX_WIDTH-1:0]]))
  else $error("sal_tracker_alloc: allocation of a tracker in use");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_victim_valid == 2'b11 |-> o_victim_tracker[0] != o_victim_tracker[1])
  else $error("sal_tracker_alloc: both victims on one tracker");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    admit_fire |-> (!i_victim_valid[0] || o_admit_tracker != o_victim_tracker[0]) &&
                   (!i_victim_valid[1] || o_admit_tracker != o_victim_tracker[1]))
  else $error("sal_tracker_alloc: admission and victim on one tracker");
`endif

endmodule
