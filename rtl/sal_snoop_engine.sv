// ============================================================================
// sal_snoop_engine.sv : snoop issue, response collation and data forwarding
// ============================================================================

module sal_snoop_engine
  import sal_pkg::*;
#(
    parameter int NUM_CLUSTERS     = 4,
    parameter int NUM_TRACKERS     = 64,
    parameter int SNOOPS_IN_FLIGHT = 8
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_enable,
    input  logic            [     NUM_CLUSTERS-1:0] i_in_domain,
    output logic            [     NUM_CLUSTERS-1:0] o_ac_valid,
    input  logic            [     NUM_CLUSTERS-1:0] i_ac_ready,
    output sal_ac_t         [     NUM_CLUSTERS-1:0] o_ac,
    input  logic            [     NUM_CLUSTERS-1:0] i_cr_valid,
    output logic            [     NUM_CLUSTERS-1:0] o_cr_ready,
    input  sal_cr_t         [     NUM_CLUSTERS-1:0] i_cr,
    input  logic            [     NUM_CLUSTERS-1:0] i_cd_valid,
    output logic            [     NUM_CLUSTERS-1:0] o_cd_ready,
    input  sal_cd_t         [     NUM_CLUSTERS-1:0] i_cd,
    input  logic                                    i_job_valid,
    output logic            [     NUM_CLUSTERS-1:0] o_job_room,
    output logic            [     NUM_CLUSTERS-1:0] o_job_room_2,
    input  sal_snoop_job_t                          i_job,
    output logic                                    o_done_valid,
    output sal_snoop_done_t                         o_done,
    output logic            [     NUM_TRACKERS-1:0] o_data_pending,
    input  logic                                    i_dvm_job_valid,
    output logic                                    o_dvm_job_ready,
    input  sal_dvm_job_t                            i_dvm_job,
    output logic                                    o_dvm_done_valid,
    output sal_dvm_done_t                           o_dvm_done,
    output logic            [     NUM_CLUSTERS-1:0] o_dvm_complete_cr,
    output logic            [     NUM_CLUSTERS-1:0] o_data_valid,
    input  logic            [     NUM_CLUSTERS-1:0] i_data_ready,
    output sal_snoop_data_t [     NUM_CLUSTERS-1:0] o_data,
    output logic            [     NUM_CLUSTERS-1:0] o_cluster_idle,
    output logic                                    o_error_valid,
    output logic            [ERROR_COUNT_WIDTH-1:0] o_error_count,
    output sal_error_t                              o_error
);

  // ==========================================================================
  // Sizes and entry types
  // ==========================================================================

  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_BITS = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1);
  localparam int FLIGHT_BITS = $clog2(SNOOPS_IN_FLIGHT + 1);
  localparam int DVM_SLOTS = 4;
  localparam int DVM_SLOT_BITS = $clog2(DVM_SLOTS);
  localparam int TRACKER_BITS = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1;
  localparam int CLUSTER_BITS = NUM_CLUSTERS > 1 ? $clog2(NUM_CLUSTERS) : 1;
  localparam int ERROR_KINDS = 3;

  localparam logic [QUEUE_COUNT_BITS-1:0] QUEUE_FULL = QUEUE_COUNT_BITS'(QUEUE_DEPTH);
  localparam logic [QUEUE_COUNT_BITS-1:0] QUEUE_ROOM_2 = QUEUE_COUNT_BITS'(QUEUE_DEPTH - 2);
  localparam logic [QUEUE_COUNT_BITS-1:0] QUEUE_ROOM_3 = QUEUE_COUNT_BITS'(QUEUE_DEPTH - 3);
  localparam logic [FLIGHT_BITS-1:0] FLIGHT_LIMIT = FLIGHT_BITS'(SNOOPS_IN_FLIGHT);
  localparam logic [MAX_CLUSTERS-1:0] CLUSTER_MASK = MAX_CLUSTERS'((1 << NUM_CLUSTERS) - 1);

  // A queued snoop; id is the tracker of a line snoop or the slot of a DVM job
  typedef struct packed {
    logic                     is_dvm;
    logic [TRACKER_WIDTH-1:0] id;
    logic [ADDR_WIDTH-1:0]    addr;
    sal_snoop_op_e            snoop;
  } job_entry_t;

  typedef struct packed {
    logic                     is_dvm;
    logic [TRACKER_WIDTH-1:0] id;
    logic [BEAT_WIDTH-1:0]    first_beat;
  } flight_entry_t;

  typedef struct packed {
    logic                     is_dvm;
    logic [TRACKER_WIDTH-1:0] id;
    logic [BEAT_WIDTH-1:0]    first_beat;
    logic                     write;
    logic                     pass_dirty;
    logic                     error;
  } data_entry_t;

  // ==========================================================================
  // Job ports
  // ==========================================================================

  logic                           running_r;
  logic       [ NUM_CLUSTERS-1:0] queue_room_1;
  logic       [ NUM_CLUSTERS-1:0] queue_room_2;
  logic       [ NUM_CLUSTERS-1:0] queue_room_3;
  logic       [ NUM_CLUSTERS-1:0] queue_room_1_nxt;
  logic       [ NUM_CLUSTERS-1:0] queue_room_2_nxt;
  logic       [  DVM_SLOT_BITS:0] dvm_count_r;
  logic                           dvm_slot_free;
  logic                           dvm_wait_r;
  logic       [ NUM_CLUSTERS-1:0] dvm_wait_targets_r;
  logic       [  DVM_SLOT_BITS:0] dvm_count_nxt;
  logic       [ NUM_CLUSTERS-1:0] dvm_hold_nxt;
  logic                           job_accept;
  logic                           dvm_accept;
  logic       [ NUM_CLUSTERS-1:0] job_targets;
  logic       [DVM_SLOT_BITS-1:0] dvm_tail_r;
  job_entry_t                     line_entry;
  job_entry_t                     dvm_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  // DVM job wait
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dvm_wait_r         <= 1'b0;
      dvm_wait_targets_r <= '0;
    end else begin
      dvm_wait_r         <= i_dvm_job_valid && !dvm_accept;
      dvm_wait_targets_r <= i_dvm_job.targets[NUM_CLUSTERS-1:0];
    end
  end

  // A DVM job that has waited a cycle with a free slot withholds the room of
  // its targets from new line jobs, so at most the one job the table has
  // already loaded joins those queues ahead of it. A DVM job on its first
  // cycle needs room for itself and two line jobs in every queue.
  assign dvm_slot_free = 32'(dvm_count_r) < DVM_SLOTS;

  assign o_dvm_job_ready = running_r && dvm_slot_free &&
                           (dvm_wait_r ? (dvm_wait_targets_r & ~queue_room_2) == '0 :
                                         &queue_room_3);

  assign job_accept = i_job_valid;
  assign dvm_accept = i_dvm_job_valid && o_dvm_job_ready;

  // A line snoop decided before its target left the domain is dropped for
  // that target here. The drained status counts only what reached this unit.
  assign job_targets = i_job.targets[NUM_CLUSTERS-1:0] & i_in_domain;

  assign line_entry.is_dvm = 1'b0;
  assign line_entry.id = i_job.tracker;
  assign line_entry.addr = {i_job.line, i_job.first_beat, 4'b0};
  assign line_entry.snoop = i_job.snoop;

  assign dvm_entry.is_dvm = 1'b1;
  assign dvm_entry.id = TRACKER_WIDTH'(dvm_tail_r);
  assign dvm_entry.addr = i_dvm_job.addr;
  assign dvm_entry.snoop = i_dvm_job.snoop;

  // ==========================================================================
  // Per-cluster issue and response matching
  // ==========================================================================

  // Matched CR and completed CD data, per cluster
  logic          [NUM_CLUSTERS-1:0] response_valid;
  flight_entry_t [NUM_CLUSTERS-1:0] response_entry;
  logic          [NUM_CLUSTERS-1:0] response_write;
  logic          [NUM_CLUSTERS-1:0] data_done_valid;
  data_entry_t   [NUM_CLUSTERS-1:0] data_done_entry;
  logic          [NUM_CLUSTERS-1:0] unexpected_cr;
  logic          [NUM_CLUSTERS-1:0] unexpected_cd;
  logic          [NUM_CLUSTERS-1:0] snoop_error;

  // CR is always taken once the filter clear ends, from a drained cluster too.
  // The clear status is registered here so that no input reaches CR or CD
  // READY, which delays those READY signals by one cycle after the clear.
  logic                             enable_r;
  logic          [NUM_CLUSTERS-1:0] cr_taken;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
    end else begin
      enable_r <= i_enable;
    end
  end

  assign o_cr_ready = {NUM_CLUSTERS{enable_r}};
  assign cr_taken   = i_cr_valid & o_cr_ready;

  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_cluster

    // ------------------------------------------------------------------------
    // Job queue, two pushes per cycle
    // ------------------------------------------------------------------------

    job_entry_t                        queue_r         [QUEUE_DEPTH];
    logic       [      QUEUE_BITS-1:0] queue_read_r;
    logic       [      QUEUE_BITS-1:0] queue_write_r;
    logic       [QUEUE_COUNT_BITS-1:0] queue_count_r;
    logic       [QUEUE_COUNT_BITS-1:0] queue_count_nxt;
    logic                              queue_empty;
    logic                              line_push;
    logic                              dvm_push;
    logic                              push_line;
    logic                              push_dvm;
    logic                              pop;

    // AC output register and in-flight count
    logic                              ac_valid_r;
    job_entry_t                        ac_entry_r;
    logic       [     FLIGHT_BITS-1:0] flight_count_r;
    logic                              ac_free;
    logic                              slot_free;
    logic                              load;
    job_entry_t                        load_entry;
    logic                              ac_handshake;
    logic                              answered;
    logic                              cd_last_pop;

    assign queue_empty = queue_count_r == '0;
    assign line_push   = job_accept && job_targets[cluster];
    assign dvm_push    = dvm_accept && i_dvm_job.targets[cluster];

    // A CR without data gives its slot straight to the next load, so the
    // cluster is one AC short for a single cycle per snoop. The last CD beat
    // frees its slot a cycle later, to keep CD READY of the data buffer off
    // the queue and AC registers.
    assign ac_free     = !ac_valid_r || i_ac_ready[cluster];
    assign slot_free   = flight_count_r < FLIGHT_LIMIT || answered;
    assign load        = ac_free && slot_free && (!queue_empty || line_push || dvm_push);

    // An empty queue lets a new job go straight to the AC register
    always_comb begin
      load_entry = queue_r[queue_read_r];
      push_line  = line_push;
      push_dvm   = dvm_push;
      pop        = load && !queue_empty;
      if (load && queue_empty) begin
        if (line_push) begin
          load_entry = line_entry;
          push_line  = 1'b0;
        end else begin
          load_entry = dvm_entry;
          push_dvm   = 1'b0;
        end
      end
    end

    assign queue_count_nxt = queue_count_r + QUEUE_COUNT_BITS'(push_line) +
                             QUEUE_COUNT_BITS'(push_dvm) - QUEUE_COUNT_BITS'(pop);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        queue_read_r  <= '0;
        queue_write_r <= '0;
        queue_count_r <= '0;
      end else begin
        queue_write_r <= queue_write_r + QUEUE_BITS'(push_line) + QUEUE_BITS'(push_dvm);
        queue_read_r  <= queue_read_r + QUEUE_BITS'(pop);
        queue_count_r <= queue_count_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (push_line) begin
        queue_r[queue_write_r] <= line_entry;
      end
      if (push_dvm) begin
        queue_r[queue_write_r+QUEUE_BITS'(push_line)] <= dvm_entry;
      end
    end

    assign queue_room_1[cluster] = queue_count_r != QUEUE_FULL;
    assign queue_room_2[cluster] = queue_count_r <= QUEUE_ROOM_2;
    assign queue_room_3[cluster] = queue_count_r <= QUEUE_ROOM_3;

    assign queue_room_1_nxt[cluster] = queue_count_nxt != QUEUE_FULL;
    assign queue_room_2_nxt[cluster] = queue_count_nxt <= QUEUE_ROOM_2;

    // ------------------------------------------------------------------------
    // AC output
    // ------------------------------------------------------------------------

    assign ac_handshake = ac_valid_r && i_ac_ready[cluster];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ac_valid_r     <= 1'b0;
        flight_count_r <= '0;
      end else begin
        if (ac_free) begin
          ac_valid_r <= load;
        end
        flight_count_r <= flight_count_r + FLIGHT_BITS'(load) - FLIGHT_BITS'(answered) -
                          FLIGHT_BITS'(cd_last_pop);
      end
    end

    always_ff @(posedge i_clk) begin
      if (load) begin
        ac_entry_r <= load_entry;
      end
    end

    assign o_ac_valid[cluster]     = ac_valid_r;
    assign o_ac[cluster].addr      = ac_entry_r.addr;
    assign o_ac[cluster].snoop     = ac_entry_r.snoop;
    assign o_cluster_idle[cluster] = queue_empty && !ac_valid_r && flight_count_r == '0;

    // ------------------------------------------------------------------------
    // In-flight snoops, matched to CR in AC order
    // ------------------------------------------------------------------------

    flight_entry_t                   flight_push_entry;
    logic                            flight_ready;
    logic                            flight_valid;
    flight_entry_t                   flight_head;
    logic          [FLIGHT_BITS-1:0] flight_count;

    assign flight_push_entry.is_dvm     = ac_entry_r.is_dvm;
    assign flight_push_entry.id         = ac_entry_r.id;
    assign flight_push_entry.first_beat = ac_entry_r.addr[LINE_OFFSET_WIDTH-1:4];

    sal_fifo #(
        .T    (flight_entry_t),
        .DEPTH(SNOOPS_IN_FLIGHT)
    ) u_flight_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(ac_handshake),
        .o_ready(flight_ready),
        .i_data (flight_push_entry),
        .o_valid(flight_valid),
        .i_ready(cr_taken[cluster]),
        .o_data (flight_head),
        .o_count(flight_count)
    );

    assign response_valid[cluster] = cr_taken[cluster] && flight_valid;
    assign response_entry[cluster] = flight_head;
    assign unexpected_cr[cluster] = cr_taken[cluster] && !flight_valid;
    assign snoop_error[cluster]    = response_valid[cluster] && flight_head.is_dvm &&
                                     i_cr[cluster].resp.error;

    // ------------------------------------------------------------------------
    // Data-carrying responses, matched to CD in CR order
    // ------------------------------------------------------------------------

    data_entry_t                   data_push_entry;
    logic                          data_push;
    logic                          data_valid_r;
    data_entry_t                   data_head_r;
    logic        [ BEAT_WIDTH-1:0] data_beat_r;
    logic        [FLIGHT_BITS-1:0] data_count;
    logic                          head_free;
    logic                          waiting_push;
    logic                          waiting_ready;
    logic                          waiting_valid;
    data_entry_t                   waiting_head;
    logic        [FLIGHT_BITS-1:0] waiting_count;

    assign data_push                  = response_valid[cluster] && i_cr[cluster].resp.data_transfer;
    assign data_push_entry.is_dvm     = flight_head.is_dvm;
    assign data_push_entry.id         = flight_head.id;
    assign data_push_entry.first_beat = flight_head.first_beat;
    assign data_push_entry.write      = response_write[cluster];
    assign data_push_entry.pass_dirty = i_cr[cluster].resp.pass_dirty;
    assign data_push_entry.error      = i_cr[cluster].resp.error;

    // CD is taken into a register at its handshake and goes on from there
    logic    cd_valid;
    logic    cd_pop;
    sal_cd_t cd_beat;
    logic    cd_buffer_ready;
    logic    cd_matched;

    sal_skid_buffer #(
        .T(sal_cd_t)
    ) u_cd_buffer (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_cd_valid[cluster] && enable_r),
        .o_ready(cd_buffer_ready),
        .i_data (i_cd[cluster]),
        .o_valid(cd_valid),
        .i_ready(cd_pop),
        .o_data (cd_beat)
    );

    assign o_cd_ready[cluster] = cd_buffer_ready && enable_r;
    assign cd_matched = cd_valid && data_valid_r;
    assign cd_pop = cd_valid && (!data_valid_r || !data_head_r.write || i_data_ready[cluster]);
    assign cd_last_pop = cd_matched && cd_pop && cd_beat.last;

    // The head of the CD order sits in its own register, with the beat it
    // expects next, so that snoop data leaves this unit from flops. An empty
    // head is loaded straight from the CR, which keeps the forwarding latency.
    assign head_free = !data_valid_r || cd_last_pop;
    assign waiting_push = data_push && !(head_free && !waiting_valid);

    sal_fifo #(
        .T    (data_entry_t),
        .DEPTH(SNOOPS_IN_FLIGHT)
    ) u_data_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(waiting_push),
        .o_ready(waiting_ready),
        .i_data (data_push_entry),
        .o_valid(waiting_valid),
        .i_ready(head_free),
        .o_data (waiting_head),
        .o_count(waiting_count)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        data_valid_r <= 1'b0;
      end else if (head_free) begin
        data_valid_r <= waiting_valid || data_push;
      end
    end

    always_ff @(posedge i_clk) begin
      if (head_free && waiting_valid) begin
        data_head_r <= waiting_head;
        data_beat_r <= waiting_head.first_beat;
      end else if (head_free && data_push) begin
        data_head_r <= data_push_entry;
        data_beat_r <= data_push_entry.first_beat;
      end else if (cd_matched && cd_pop) begin
        data_beat_r <= data_beat_r + 1'b1;
      end
    end

    assign data_count                 = waiting_count + FLIGHT_BITS'(data_valid_r);

    assign o_data_valid[cluster]      = cd_matched && data_head_r.write;
    assign o_data[cluster].tracker    = data_head_r.id;
    assign o_data[cluster].beat       = data_beat_r;
    assign o_data[cluster].data       = cd_beat.data;
    assign o_data[cluster].pass_dirty = data_head_r.pass_dirty;
    assign o_data[cluster].error      = data_head_r.error;
    assign o_data[cluster].last       = cd_beat.last;

    assign data_done_valid[cluster]   = cd_last_pop;
    assign data_done_entry[cluster]   = data_head_r;

    // One log entry per unexpected CD burst
    logic dropping_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        dropping_r <= 1'b0;
      end else if (cd_valid && !data_valid_r) begin
        dropping_r <= !cd_beat.last;
      end
    end

    assign unexpected_cd[cluster] = cd_valid && !data_valid_r && !dropping_r;

    // A snoop is in flight from the AC load until its CR, or its last CD beat
    assign answered = response_valid[cluster] && !i_cr[cluster].resp.data_transfer;

    // ------------------------------------------------------------------------
    // Assertions
    // ------------------------------------------------------------------------

`ifndef SYNTHESIS
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ac_valid[cluster] && !i_ac_ready[cluster] |=> o_ac_valid[cluster] && $stable(
        o_ac[cluster]
    ))
    else $error("sal_snoop_engine: AC changed before it was taken");

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_valid[cluster] && !i_data_ready[cluster] |=> o_data_valid[cluster] && $stable(
        o_data[cluster]
    ))
    else $error("sal_snoop_engine: snoop data changed before it was taken");

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(flight_count_r) <= SNOOPS_IN_FLIGHT)
    else $error("sal_snoop_engine: more snoops in flight than allowed");

    assert property (@(posedge i_clk) disable iff (!i_rst_n) ac_handshake |-> flight_ready)
    else $error("sal_snoop_engine: in-flight FIFO overflow");

    assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting_push |-> waiting_ready)
    else $error("sal_snoop_engine: CD match FIFO overflow");

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(flight_count_r) == 32'(ac_valid_r) + 32'(flight_count) + 32'(data_count))
    else $error("sal_snoop_engine: in-flight count disagrees with the FIFOs");

    // Snoops handshaken on AC and not yet ended, which bounds what the
    // cluster holds because a CD beat is counted here until it leaves the
    // skid buffer
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(flight_count) + 32'(data_count) <= SNOOPS_IN_FLIGHT)
    else $error("sal_snoop_engine: more snoops outstanding at the cluster than allowed");

    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count_r) <= QUEUE_DEPTH)
    else $error("sal_snoop_engine: job queue overflow");

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(push_line && push_dvm && 32'(queue_count_r) > QUEUE_DEPTH - 2))
    else $error("sal_snoop_engine: job queue overflow on a double push");

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cd_matched && cd_pop |-> cd_beat.last ==
        (BEAT_WIDTH'(data_beat_r - data_head_r.first_beat) == BEAT_WIDTH'(BEATS_PER_LINE - 1)))
    else $error("sal_snoop_engine: CD burst is not four beats");
`endif

  end

  // ==========================================================================
  // Line writer per tracker
  // ==========================================================================

  // Data without Error is usable. Erring data is never a source, but erring
  // dirty data still goes into the line for its write-back, where the buffer
  // keeps it off the R streams. Either kind claims the line, so two CD
  // bursts never meet in one row.
  logic [NUM_TRACKERS-1:0] claimed_r;
  logic [NUM_CLUSTERS-1:0] response_usable;
  logic [NUM_CLUSTERS-1:0] response_kept;

  always_comb begin
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      response_usable[cluster] = response_valid[cluster] && !response_entry[cluster].is_dvm &&
          i_cr[cluster].resp.data_transfer && !i_cr[cluster].resp.error;
      response_kept[cluster] = response_valid[cluster] && !response_entry[cluster].is_dvm &&
          i_cr[cluster].resp.data_transfer &&
          (!i_cr[cluster].resp.error || i_cr[cluster].resp.pass_dirty);
    end
  end

  // Among same-cycle responses for one tracker usable data wins, then the
  // lowest cluster
  always_comb begin
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      response_write[cluster] = response_kept[cluster] &&
                                !claimed_r[TRACKER_BITS'(response_entry[cluster].id)];
      for (int other = 0; other < NUM_CLUSTERS; other++) begin
        if (other != cluster && response_kept[other] &&
            response_entry[other].id == response_entry[cluster].id &&
            (response_usable[other] && !response_usable[cluster] ||
             response_usable[other] == response_usable[cluster] && other < cluster)) begin
          response_write[cluster] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Collation per tracker
  // ==========================================================================

  logic              [NUM_TRACKERS-1:0][NUM_CLUSTERS-1:0] pending_r;
  logic              [NUM_TRACKERS-1:0][NUM_CLUSTERS-1:0] pending_nxt;
  logic              [NUM_TRACKERS-1:0][NUM_CLUSTERS-1:0] data_pending_r;
  logic              [NUM_TRACKERS-1:0]                   data_seen_r;
  logic              [NUM_TRACKERS-1:0]                   pass_dirty_r;
  logic              [NUM_TRACKERS-1:0]                   dirty_dropped_r;
  logic              [NUM_TRACKERS-1:0]                   shared_r;
  sal_snoop_errors_t [NUM_TRACKERS-1:0]                   error_count_r;
  sal_snoop_errors_t [NUM_TRACKERS-1:0]                   error_count_nxt;
  logic              [NUM_TRACKERS-1:0][CLUSTER_BITS-1:0] error_cluster_r;
  logic              [NUM_TRACKERS-1:0]                   done_ready_r;
  logic              [NUM_TRACKERS-1:0]                   done_grant;
  logic              [TRACKER_BITS-1:0]                   done_index;
  logic                                                   done_any;

  // A tracker is collated once every CR is in. CD beats still on their way
  // are tracked apart, and the table keeps the line until they have landed.
  always_comb begin
    pending_nxt = pending_r;
    for (int tracker = 0; tracker < NUM_TRACKERS; tracker++) begin
      if (job_accept && 32'(i_job.tracker) == tracker) begin
        pending_nxt[tracker] = job_targets;
      end
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
        if (response_valid[cluster] && !response_entry[cluster].is_dvm &&
            32'(response_entry[cluster].id) == tracker) begin
          pending_nxt[tracker][cluster] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_pending_r <= '0;
    end else begin
      for (int tracker = 0; tracker < NUM_TRACKERS; tracker++) begin
        for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
          if (data_done_valid[cluster] && !data_done_entry[cluster].is_dvm &&
              32'(data_done_entry[cluster].id) == tracker) begin
            data_pending_r[tracker][cluster] <= 1'b0;
          end
          if (response_valid[cluster] && i_cr[cluster].resp.data_transfer &&
              !response_entry[cluster].is_dvm && 32'(response_entry[cluster].id) == tracker) begin
            data_pending_r[tracker][cluster] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int tracker = 0; tracker < NUM_TRACKERS; tracker++) begin
      o_data_pending[tracker] = data_pending_r[tracker] != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r       <= '0;
      claimed_r       <= '0;
      data_seen_r     <= '0;
      pass_dirty_r    <= '0;
      dirty_dropped_r <= '0;
      shared_r        <= '0;
      error_count_r   <= '0;
      done_ready_r    <= '0;
    end else begin
      pending_r     <= pending_nxt;
      error_count_r <= error_count_nxt;
      for (int tracker = 0; tracker < NUM_TRACKERS; tracker++) begin
        if (job_accept && 32'(i_job.tracker) == tracker) begin
          claimed_r[tracker]       <= 1'b0;
          data_seen_r[tracker]     <= 1'b0;
          pass_dirty_r[tracker]    <= 1'b0;
          dirty_dropped_r[tracker] <= 1'b0;
          shared_r[tracker]        <= 1'b0;
        end
        for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
          if (response_valid[cluster] && !response_entry[cluster].is_dvm &&
              32'(response_entry[cluster].id) == tracker) begin
            if (response_kept[cluster]) begin
              claimed_r[tracker] <= 1'b1;
            end
            if (response_usable[cluster] && response_write[cluster]) begin
              data_seen_r[tracker] <= 1'b1;
            end
            if (i_cr[cluster].resp.pass_dirty) begin
              pass_dirty_r[tracker] <= 1'b1;
            end
            if (i_cr[cluster].resp.pass_dirty &&
                (!response_write[cluster] || i_cr[cluster].resp.error)) begin
              dirty_dropped_r[tracker] <= 1'b1;
            end
            if (i_cr[cluster].resp.is_shared) begin
              shared_r[tracker] <= 1'b1;
            end
          end
        end

        // A job with no targets is done at once
        if (job_accept && 32'(i_job.tracker) == tracker && pending_nxt[tracker] == '0) begin
          done_ready_r[tracker] <= 1'b1;
        end else if (pending_r[tracker] != '0 && pending_nxt[tracker] == '0) begin
          done_ready_r[tracker] <= 1'b1;
        end else if (done_grant[tracker]) begin
          done_ready_r[tracker] <= 1'b0;
        end
      end
    end
  end

  // Every response with Error counts, so the log count sees each of them
  always_comb begin
    error_count_nxt = error_count_r;
    for (int tracker = 0; tracker < NUM_TRACKERS; tracker++) begin
      if (job_accept && 32'(i_job.tracker) == tracker) begin
        error_count_nxt[tracker] = '0;
      end
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
        if (response_valid[cluster] && !response_entry[cluster].is_dvm &&
            32'(response_entry[cluster].id) == tracker && i_cr[cluster].resp.error) begin
          error_count_nxt[tracker] = error_count_nxt[tracker] + 1'b1;
        end
      end
    end
  end

  // The first cluster to answer with Error is kept for the log, the lowest
  // one when several answer in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_cluster_r <= '0;
    end else begin
      for (int tracker = 0; tracker < NUM_TRACKERS; tracker++) begin
        for (int cluster = NUM_CLUSTERS - 1; cluster >= 0; cluster--) begin
          if (response_valid[cluster] && !response_entry[cluster].is_dvm &&
              32'(response_entry[cluster].id) == tracker && i_cr[cluster].resp.error &&
              error_count_r[tracker] == '0) begin
            error_cluster_r[tracker] <= CLUSTER_BITS'(cluster);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Done reports, one per cycle
  // ==========================================================================

  sal_rr_arbiter #(
      .N(NUM_TRACKERS)
  ) u_done_arbiter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (done_ready_r),
      .i_advance    (1'b1),
      .o_grant      (done_grant),
      .o_grant_index(done_index),
      .o_grant_valid(done_any)
  );

  assign o_done_valid           = done_any;
  assign o_done.tracker         = TRACKER_WIDTH'(done_index);
  assign o_done.data_seen       = data_seen_r[done_index];
  assign o_done.pass_dirty_seen = pass_dirty_r[done_index];
  assign o_done.dirty_dropped   = dirty_dropped_r[done_index];
  assign o_done.shared_seen     = shared_r[done_index];
  assign o_done.error_count     = error_count_r[done_index];
  assign o_done.error_cluster   = PORT_WIDTH'(error_cluster_r[done_index]);

  // ==========================================================================
  // DVM jobs, completed in creation order
  // ==========================================================================

  logic          [    DVM_SLOTS-1:0]                   dvm_valid_r;
  logic          [    DVM_SLOTS-1:0][  PORT_WIDTH-1:0] dvm_origin_r;
  sal_snoop_op_e [    DVM_SLOTS-1:0]                   dvm_snoop_r;
  logic          [    DVM_SLOTS-1:0][NUM_CLUSTERS-1:0] dvm_pending_r;
  logic          [    DVM_SLOTS-1:0]                   dvm_error_r;
  logic          [DVM_SLOT_BITS-1:0]                   dvm_head_r;
  logic                                                dvm_finish;

  assign dvm_finish = dvm_valid_r[dvm_head_r] && dvm_pending_r[dvm_head_r] == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dvm_valid_r   <= '0;
      dvm_pending_r <= '0;
      dvm_error_r   <= '0;
      dvm_head_r    <= '0;
      dvm_tail_r    <= '0;
      dvm_count_r   <= '0;
    end else begin
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
        if (response_valid[cluster] && response_entry[cluster].is_dvm) begin
          dvm_pending_r[DVM_SLOT_BITS'(response_entry[cluster].id)][cluster] <= 1'b0;
          if (i_cr[cluster].resp.error) begin
            dvm_error_r[DVM_SLOT_BITS'(response_entry[cluster].id)] <= 1'b1;
          end
        end
      end
      if (dvm_accept) begin
        dvm_valid_r[dvm_tail_r]   <= 1'b1;
        dvm_origin_r[dvm_tail_r]  <= i_dvm_job.origin;
        dvm_snoop_r[dvm_tail_r]   <= i_dvm_job.snoop;
        dvm_pending_r[dvm_tail_r] <= i_dvm_job.targets[NUM_CLUSTERS-1:0];
        dvm_error_r[dvm_tail_r]   <= 1'b0;
        dvm_tail_r                <= dvm_tail_r + 1'b1;
      end
      if (dvm_finish) begin
        dvm_valid_r[dvm_head_r] <= 1'b0;
        dvm_head_r              <= dvm_head_r + 1'b1;
      end
      dvm_count_r <= dvm_count_nxt;
    end
  end

  assign o_dvm_done_valid      = dvm_finish;
  assign o_dvm_done.origin     = dvm_origin_r[dvm_head_r];
  assign o_dvm_done.snoop      = dvm_snoop_r[dvm_head_r];
  assign o_dvm_done.error_seen = dvm_error_r[dvm_head_r];

  // The CR to a DVM Complete ends the originator's Sync without waiting for
  // the in-order done, which a slow older DVM job could hold back after the
  // cluster may already have sent its next Sync. It is reported from a
  // register, a cycle after the CR handshake, to keep CR off the sal_mbd path.
  logic [NUM_CLUSTERS-1:0] dvm_complete_cr;

  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_dvm_complete_cr
    assign dvm_complete_cr[cluster] = response_valid[cluster] &&
        response_entry[cluster].is_dvm &&
        dvm_snoop_r[DVM_SLOT_BITS'(response_entry[cluster].id)] == SNP_DVM_COMPLETE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dvm_complete_cr <= '0;
    end else begin
      o_dvm_complete_cr <= dvm_complete_cr;
    end
  end

  // ==========================================================================
  // Job room
  // ==========================================================================

  // Line jobs are never refused, so room is given from registers. A job from
  // a filter response is offered at once and needs one slot, and a job picked
  // into the table's output register is offered a cycle later and needs two.
  // Both are registered from the next queue counts and DVM wait, so that they
  // leave this unit straight from flops.
  assign dvm_count_nxt = dvm_count_r + (DVM_SLOT_BITS + 1)'(dvm_accept) -
                         (DVM_SLOT_BITS + 1)'(dvm_finish);
  assign dvm_hold_nxt = {NUM_CLUSTERS{i_dvm_job_valid && !dvm_accept &&
                                      32'(dvm_count_nxt) < DVM_SLOTS}} &
                        i_dvm_job.targets[NUM_CLUSTERS-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_job_room   <= '0;
      o_job_room_2 <= '0;
    end else begin
      o_job_room   <= queue_room_1_nxt & ~dvm_hold_nxt;
      o_job_room_2 <= queue_room_2_nxt & ~dvm_hold_nxt;
    end
  end

  // ==========================================================================
  // Error reports
  // ==========================================================================

  // Every event is counted in its own cycle, and the lowest kind and cluster
  // goes to the log. Line snoop errors are logged by their tracker, which
  // knows the line and opcode, so only DVM snoop errors are logged here.
  localparam sal_error_kind_e ERROR_KIND[ERROR_KINDS] = '{
      ERR_SNOOP_RESPONSE,
      ERR_UNEXPECTED_CR,
      ERR_UNEXPECTED_CD
  };

  logic       [      ERROR_KINDS-1:0][NUM_CLUSTERS-1:0] error_event;
  logic       [ERROR_COUNT_WIDTH-1:0]                   error_count;
  sal_error_t                                           error_pick;

  assign error_event = {unexpected_cd, unexpected_cr, snoop_error};

  always_comb begin
    error_count = '0;
    error_pick  = '0;
    for (int kind = ERROR_KINDS - 1; kind >= 0; kind--) begin
      for (int cluster = NUM_CLUSTERS - 1; cluster >= 0; cluster--) begin
        if (error_event[kind][cluster]) begin
          error_count     = error_count + 1'b1;
          error_pick.kind = ERROR_KIND[kind];
          error_pick.port = PORT_WIDTH'(cluster);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_error_valid <= 1'b0;
      o_error_count <= '0;
    end else begin
      o_error_valid <= error_event != '0;
      o_error_count <= error_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (error_event != '0) begin
      o_error <= error_pick;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (NUM_CLUSTERS <= MAX_CLUSTERS && NUM_TRACKERS <= MAX_TRACKERS)
    else $fatal(1, "sal_snoop_engine: too many clusters or trackers");
    assert (SNOOPS_IN_FLIGHT >= 1 && QUEUE_DEPTH >= 3)
    else $fatal(1, "sal_snoop_engine: bad queue sizes");
    assert (ERROR_KINDS * NUM_CLUSTERS < 2 ** ERROR_COUNT_WIDTH &&
            NUM_CLUSTERS < 2 ** SNOOP_ERROR_WIDTH)
    else $fatal(1, "sal_snoop_engine: error count too narrow");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid |-> running_r && (job_targets & ~queue_room_1) == '0)
  else $error("sal_snoop_engine: line job offered to a full queue");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dvm_job_valid && !o_dvm_job_ready |=> i_dvm_job_valid && $stable(
      i_dvm_job
  ))
  else $error("sal_snoop_engine: DVM job changed before it was accepted");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_accept |-> 32'(i_job.tracker) < NUM_TRACKERS &&
                   pending_r[TRACKER_BITS'(i_job.tracker)] == '0 &&
                   (data_pending_r[TRACKER_BITS'(i_job.tracker)] & job_targets) == '0 &&
                   !done_ready_r[TRACKER_BITS'(i_job.tracker)])
  else $error("sal_snoop_engine: job for a tracker whose snoops are still open");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_accept |-> (i_job.targets & ~CLUSTER_MASK) == '0)
  else $error("sal_snoop_engine: job targets a cluster that does not exist");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(done_grant))
  else $error("sal_snoop_engine: done grant not one-hot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(dvm_count_r) <= DVM_SLOTS)
  else $error("sal_snoop_engine: DVM slots overflow");

  // Erring data reaches the line only as dirty data to write back, and never
  // counts as the data of its request
  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_error_data_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      response_valid[cluster] && i_cr[cluster].resp.error && response_write[cluster]
      |-> i_cr[cluster].resp.pass_dirty && !response_usable[cluster])
    else $error("sal_snoop_engine: erring clean data from cluster %0d written", cluster);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_valid[cluster] && o_data[cluster].error |-> o_data[cluster].pass_dirty)
    else $error("sal_snoop_engine: erring clean data from cluster %0d sent", cluster);
  end

  // A tracker counts data only from a usable response that wrote its line
  for (genvar tracker = 0; tracker < NUM_TRACKERS; tracker++) begin : g_data_seen_checks
    logic source;
    logic source_r;
    logic open_r;

    always_comb begin
      source = 1'b0;
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
        source |= response_usable[cluster] && response_write[cluster] &&
                  32'(response_entry[cluster].id) == tracker;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        source_r <= 1'b0;
        open_r   <= 1'b0;
      end else begin
        source_r <= source;
        open_r   <= !(job_accept && 32'(i_job.tracker) == tracker) && !data_seen_r[tracker];
      end
    end

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_r |-> data_seen_r[tracker] == source_r)
    else $error("sal_snoop_engine: tracker %0d data seen without a usable source", tracker);
  end

  // Registered room against the room of the present counts and DVM wait
  logic [NUM_CLUSTERS-1:0] dvm_hold;

  assign dvm_hold = {NUM_CLUSTERS{dvm_wait_r && dvm_slot_free}} & dvm_wait_targets_r;

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_job_room == ({NUM_CLUSTERS{running_r}} & queue_room_1 & ~dvm_hold) &&
    o_job_room_2 == ({NUM_CLUSTERS{running_r}} & queue_room_2 & ~dvm_hold))
  else $error("sal_snoop_engine: job room register disagrees with the queues");
`endif

endmodule
