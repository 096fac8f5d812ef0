// ============================================================================
// sal_tracker_place.sv : filter victim placement into line queues
// ============================================================================

module sal_tracker_place
  import sal_pkg::*;
  import sal_tracker_pkg::*;
#(
    parameter int NUM_TRACKERS = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Victims allocated this cycle
    input logic [NUM_BANKS-1:0]                      i_victim_valid,
    input logic [NUM_BANKS-1:0][LINE_ADDR_WIDTH-1:0] i_victim_line,
    input logic [NUM_BANKS-1:0][  TRACKER_WIDTH-1:0] i_victim_tracker,

    // Tracker state
    input sal_tracker_view_t [NUM_TRACKERS-1:0]                    i_view,
    input sal_tracker_info_t [NUM_TRACKERS-1:0]                    i_info,
    input logic              [NUM_TRACKERS-1:0][TRACKER_WIDTH-1:0] i_prev,
    input logic              [NUM_TRACKERS-1:0]                    i_release,
    input logic              [NUM_TRACKERS-1:0]                    i_started_now,

    // Victims waiting for their place
    output logic [NUM_BANKS-1:0][1:0]                      o_pending_valid,
    output logic [NUM_BANKS-1:0][1:0][LINE_ADDR_WIDTH-1:0] o_pending_line,

    // Placement, at most one per cycle
    output logic [    NUM_BANKS-1:0] o_placed,
    output logic [    NUM_BANKS-1:0] o_victim_placed,
    output logic [TRACKER_WIDTH-1:0] o_placed_tracker,
    output logic                     o_placed_head,
    output logic                     o_placed_tail,
    output logic [TRACKER_WIDTH-1:0] o_placed_prev,
    output logic                     o_demote,
    output logic                     o_relink,
    output logic [TRACKER_WIDTH-1:0] o_relink_tracker,
    output logic                     o_lose_tail,
    output logic [TRACKER_WIDTH-1:0] o_head_tracker
);

  localparam int INDEX_WIDTH = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1;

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

  // ==========================================================================
  // Pending victims, in filter order per bank
  // ==========================================================================

  // The filter closes at most two sets per bank, so two slots never overflow
  logic [NUM_BANKS-1:0]                           pop;
  logic [NUM_BANKS-1:0][1:0]                      slot_valid_r;
  logic [NUM_BANKS-1:0][1:0][LINE_ADDR_WIDTH-1:0] slot_line_r;
  logic [NUM_BANKS-1:0][1:0][  TRACKER_WIDTH-1:0] slot_tracker_r;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_slots
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_valid_r[bank] <= '0;
      end else begin
        unique case ({
          pop[bank], i_victim_valid[bank]
        })
          2'b01: begin
            if (slot_valid_r[bank][0]) begin
              slot_valid_r[bank][1] <= 1'b1;
            end else begin
              slot_valid_r[bank][0] <= 1'b1;
            end
          end
          2'b10: begin
            slot_valid_r[bank] <= {1'b0, slot_valid_r[bank][1]};
          end
          2'b11: begin
            slot_valid_r[bank] <= {slot_valid_r[bank][1], 1'b1};
          end
          default: begin
          end
        endcase
      end
    end

    always_ff @(posedge i_clk) begin
      if (pop[bank]) begin
        slot_line_r[bank][0] <= slot_valid_r[bank][1] ? slot_line_r[bank][1] : i_victim_line[bank];
        slot_tracker_r[bank][0] <= slot_valid_r[bank][1] ? slot_tracker_r[bank][1] :
                                                           i_victim_tracker[bank];
        if (slot_valid_r[bank][1]) begin
          slot_line_r[bank][1]    <= i_victim_line[bank];
          slot_tracker_r[bank][1] <= i_victim_tracker[bank];
        end
      end else if (i_victim_valid[bank]) begin
        if (slot_valid_r[bank][0]) begin
          slot_line_r[bank][1]    <= i_victim_line[bank];
          slot_tracker_r[bank][1] <= i_victim_tracker[bank];
        end else begin
          slot_line_r[bank][0]    <= i_victim_line[bank];
          slot_tracker_r[bank][0] <= i_victim_tracker[bank];
        end
      end
    end
  end

  assign o_pending_valid = slot_valid_r;
  assign o_pending_line  = slot_line_r;

  // ==========================================================================
  // Bank choice
  // ==========================================================================

  // One victim is placed per cycle, and the banks take turns when both wait
  logic                       turn_r;
  logic                       chosen;
  logic                       chosen_valid;
  logic [LINE_ADDR_WIDTH-1:0] chosen_line;
  logic [  TRACKER_WIDTH-1:0] chosen_tracker;

  always_comb begin
    unique case ({
      slot_valid_r[1][0], slot_valid_r[0][0]
    })
      2'b01:   chosen = 1'b0;
      2'b10:   chosen = 1'b1;
      2'b11:   chosen = turn_r;
      default: chosen = 1'b0;
    endcase
  end

  assign chosen_valid   = slot_valid_r[chosen][0];
  assign chosen_line    = slot_line_r[chosen][0];
  assign chosen_tracker = slot_tracker_r[chosen][0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= 1'b0;
    end else if (pop != '0) begin
      turn_r <= !chosen;
    end
  end

  // ==========================================================================
  // Head search
  // ==========================================================================

  logic [ NUM_TRACKERS-1:0] head_match;
  logic [ NUM_TRACKERS-1:0] successor_match;
  logic                     head_found;
  logic [TRACKER_WIDTH-1:0] head_index;
  logic                     head_started;
  logic                     head_tail;
  logic                     stall;
  logic                     place;

  always_comb begin
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      head_match[entry] = i_view[entry].valid && i_view[entry].in_queue &&
                          i_view[entry].head && i_info[entry].line == chosen_line;
    end
  end

  assign head_found   = head_match != '0;
  assign head_index   = encode(head_match);
  assign head_started = i_started_now[head_index[INDEX_WIDTH-1:0]];
  assign head_tail    = i_view[head_index[INDEX_WIDTH-1:0]].tail;

  always_comb begin
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      successor_match[entry] = i_view[entry].valid && i_view[entry].in_queue &&
                               !i_view[entry].head && i_prev[entry] == head_index;
    end
  end

  // The queue is left alone in a cycle where its head lets go of the line
  assign stall = head_found && i_release[head_index[INDEX_WIDTH-1:0]];
  assign place = chosen_valid && !stall;

  always_comb begin
    pop         = '0;
    pop[chosen] = place;
  end

  // ==========================================================================
  // Placement
  // ==========================================================================

  assign o_placed         = pop;
  assign o_placed_tracker = chosen_tracker;
  assign o_placed_head    = !head_found || !head_started;
  assign o_placed_tail    = !head_found || (head_started && head_tail);
  assign o_placed_prev    = head_index;

  assign o_demote         = place && head_found && !head_started;
  assign o_relink         = place && head_found && head_started && !head_tail;
  assign o_relink_tracker = encode(successor_match);
  assign o_lose_tail      = place && head_found && head_started && head_tail;
  assign o_head_tracker   = head_index;

  // The filter reopens the set a cycle after placement, which keeps the
  // release and head search off its input
  logic [NUM_BANKS-1:0] placed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placed_r <= '0;
    end else begin
      placed_r <= pop;
    end
  end

  assign o_victim_placed = placed_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(head_match))
  else $error("sal_tracker_place: line has two heads");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chosen_valid && head_found && head_started && !head_tail |-> $onehot(
      successor_match
  ))
  else $error("sal_tracker_place: queued line without exactly one successor");

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_slot_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(slot_valid_r[bank] == 2'b11 && i_victim_valid[bank] && !pop[bank]))
    else $error("sal_tracker_place: victim slots of bank %0d overflow", bank);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_valid_r[bank][1] |-> slot_valid_r[bank][0])
    else $error("sal_tracker_place: victim slots of bank %0d out of order", bank);
  end
`endif

endmodule
