// ============================================================================
// sal_mbd.sv : barrier completion, DVM forwarding and Sync collection
// ============================================================================

module sal_mbd
  import sal_pkg::*;
#(
    parameter int NUM_CLUSTERS  = 4,
    parameter int NUM_PORTS     = 7,
    parameter int NUM_TRACKERS  = 64,
    parameter int MEM_WRITE_IDS = 16
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic [NUM_CLUSTERS-1:0] i_in_domain,

    // Requests from the ingress
    input  logic                             i_request_valid,
    output logic                             o_request_ready,
    input  sal_mbd_request_t                 i_request,
    output logic             [NUM_PORTS-1:0] o_port_ready,

    // Outstanding work behind barriers
    input logic           [   NUM_PORTS-1:0][ NUM_TRACKERS-1:0] i_port_pending,
    input logic           [NUM_TRACKERS-1:0]                    i_posted_owed,
    input logic           [             1:0][MEM_WRITE_IDS-1:0] i_posted_pending,
    input logic           [             1:0][MEM_WRITE_IDS-1:0] i_posted_issue,
    input logic           [             1:0][TRACKER_WIDTH-1:0] i_posted_issue_tracker,
    input logic           [   NUM_PORTS-1:0]                    i_read_done_valid,
    input sal_read_done_t [   NUM_PORTS-1:0]                    i_read_done,

    // DVM snoops through the snoop engine
    output logic                             o_dvm_job_valid,
    input  logic                             i_dvm_job_ready,
    output sal_dvm_job_t                     o_dvm_job,
    input  logic                             i_dvm_done_valid,
    input  sal_dvm_done_t                    i_dvm_done,
    input  logic          [NUM_CLUSTERS-1:0] i_dvm_complete_cr,

    // Responses
    output logic                                o_stream_valid,
    input  logic                                i_stream_ready,
    input  logic                [NUM_PORTS-1:0] i_stream_room,
    output sal_read_stream_t                    o_stream,
    output logic                [NUM_PORTS-1:0] o_b_valid,
    input  logic                [NUM_PORTS-1:0] i_b_ready,
    output sal_write_response_t [NUM_PORTS-1:0] o_b,
    input  logic                [NUM_PORTS-1:0] i_b_sent,

    output logic       [     NUM_CLUSTERS-1:0] o_cluster_busy,
    output logic                               o_error_valid,
    output logic       [ERROR_COUNT_WIDTH-1:0] o_error_count,
    output sal_error_t                         o_error
);

  // Barrier slot 2p holds the AR half of port p, slot 2p+1 the AW half
  localparam int NUM_SLOTS = 2 * NUM_PORTS;
  localparam int PORT_INDEX_WIDTH = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam int POSTED_WIDTH = 2 * MEM_WRITE_IDS;
  localparam int TRACKER_INDEX_WIDTH = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1;
  localparam int DVM_RESPONSES = 3 * NUM_CLUSTERS;

  // DVM Complete R beats a cluster may owe at once, one for the Sync of every
  // other cluster and one more
  localparam int COMPLETE_DEPTH = NUM_CLUSTERS;
  localparam int COMPLETE_COUNT_WIDTH = $clog2(COMPLETE_DEPTH + 1);

  // R sources in arbiter order: barriers by port, DVM records, error
  localparam int STREAM_DVM = NUM_PORTS;
  localparam int STREAM_ERROR = NUM_PORTS + DVM_RESPONSES;
  localparam int STREAM_SOURCES = STREAM_ERROR + 1;

  typedef enum logic [1:0] {
    BARRIER_IDLE,
    BARRIER_WAIT,
    BARRIER_RESPOND
  } barrier_state_e;

  // R beat sources, carried in the tracker field of a dataless stream
  typedef enum logic [2:0] {
    SOURCE_BARRIER,
    SOURCE_MESSAGE,
    SOURCE_SYNC,
    SOURCE_COMPLETE,
    SOURCE_ERROR
  } stream_source_e;

  // Responses owed by kind, each until its handshake at the port
  typedef struct packed {
    logic barrier_read;
    logic barrier_write;
    logic message;
    logic sync;
    logic error;
    logic error_write;
  } owed_t;

  typedef logic [COMPLETE_COUNT_WIDTH-1:0] complete_count_t;

  localparam complete_count_t COMPLETE_FULL = complete_count_t'(COMPLETE_DEPTH);

  // ==========================================================================
  // Request registers
  // ==========================================================================

  // Each port has its own request register, and the ingress passes a request
  // only to a port whose register is free. A request that waits for its
  // record therefore holds back no other port.
  logic             [NUM_PORTS-1:0] request_valid_r;
  sal_mbd_request_t [NUM_PORTS-1:0] request_r;
  logic             [NUM_PORTS-1:0] request_load;
  logic             [NUM_PORTS-1:0] absorb;

  assign o_request_ready = 1'b1;
  assign o_port_ready    = ~request_valid_r;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      request_load[port] = i_request_valid && i_request.port == PORT_WIDTH'(port);
    end
  end

  // The ready of a port falls only when its request has left the ingress
  // register. The ingress covers that cycle, since it loads that register at
  // most every other cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_valid_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        request_valid_r[port] <= request_load[port] || (request_valid_r[port] && !absorb[port]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (request_load[port]) begin
        request_r[port] <= i_request;
      end
    end
  end

  // ==========================================================================
  // Request decode
  // ==========================================================================

  barrier_state_e   [       NUM_SLOTS-1:0] barrier_state_r;
  logic             [    NUM_CLUSTERS-1:0] message_busy;
  logic             [    NUM_CLUSTERS-1:0] sync_busy;
  logic             [    NUM_CLUSTERS-1:0] complete_owed;
  complete_count_t  [    NUM_CLUSTERS-1:0] complete_count_r;
  logic                                    error_response_valid_r;
  owed_t            [       NUM_PORTS-1:0] owed_r;

  logic             [       NUM_PORTS-1:0] accept;
  logic             [       NUM_PORTS-1:0] reject_request;
  logic             [       NUM_PORTS-1:0] reject_grant;
  logic             [       NUM_PORTS-1:0] port_barrier;
  logic             [       NUM_PORTS-1:0] partner;
  logic                                    reject;
  logic             [PORT_INDEX_WIDTH-1:0] unused_reject_index;
  sal_mbd_request_t                        reject_entry;

  logic             [       NUM_SLOTS-1:0] barrier_allocate;
  logic             [    NUM_CLUSTERS-1:0] message_allocate;
  logic             [    NUM_CLUSTERS-1:0] sync_allocate;
  logic             [    NUM_CLUSTERS-1:0] complete_arrive;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_decode
    logic request_barrier;
    logic request_message;
    logic request_sync;
    logic request_complete;
    logic message_full;
    logic sync_full;
    logic complete_full;
    logic slot_busy;
    logic error_free;
    logic unpaired_valid_r;
    logic unpaired_write_r;
    logic unpaired_accepted_r;

    assign request_barrier = request_r[port].opcode inside {OP_BARRIER_MEMORY, OP_BARRIER_SYNC};
    assign request_message = request_r[port].opcode == OP_DVM_MESSAGE;
    assign request_sync = request_r[port].opcode == OP_DVM_SYNC;
    assign request_complete = request_r[port].opcode == OP_DVM_COMPLETE;
    assign error_free = !error_response_valid_r && !owed_r[port].error && !owed_r[port].error_write;

    if (port < NUM_CLUSTERS) begin : g_cluster
      assign message_full           = message_busy[port] || owed_r[port].message;
      assign sync_full              = sync_busy[port] || owed_r[port].sync;
      assign complete_full          = complete_count_r[port] == COMPLETE_FULL;
      assign message_allocate[port] = accept[port] && request_message;
      assign sync_allocate[port]    = accept[port] && request_sync;
      assign complete_arrive[port]  = accept[port] && request_complete;
    end else begin : g_io
      assign message_full  = 1'b0;
      assign sync_full     = 1'b0;
      assign complete_full = 1'b0;
    end

    // A second barrier or Sync becomes an error response, which needs the
    // error register. A message waits for its own record instead, and a
    // Complete waits only while COMPLETE_DEPTH of its R beats are owed. A
    // barrier half and a Sync count until their handshake at the port, and a
    // message record is not reused before its R handshake, so one response
    // of each of these kinds is owed at most.
    always_comb begin
      slot_busy = 1'b0;
      if (request_barrier) begin
        slot_busy = request_r[port].is_write ? owed_r[port].barrier_write :
                                               owed_r[port].barrier_read;
      end else if (request_message) begin
        slot_busy = message_full;
      end else if (request_sync) begin
        slot_busy = sync_full;
      end else if (request_complete) begin
        slot_busy = complete_full;
      end
    end

    assign accept[port] = request_valid_r[port] && !slot_busy;
    assign reject_request[port] = request_valid_r[port] && slot_busy &&
        (request_barrier || request_sync) && error_free;
    assign absorb[port] = accept[port] || reject_grant[port];

    assign port_barrier[port] = accept[port] && request_barrier;

    // Barrier pairing
    // The halves of the port pair up in arrival order, refused ones included.
    // An accepted half skips the other channel only when that channel holds
    // its own partner, accepted and not yet paired. Where rule 8 is broken
    // and the pairing is in doubt, the half waits instead. A half never waits
    // for a later one, so this cannot deadlock.
    assign partner[port] = unpaired_valid_r && unpaired_accepted_r &&
        unpaired_write_r != request_r[port].is_write;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        unpaired_valid_r    <= 1'b0;
        unpaired_write_r    <= 1'b0;
        unpaired_accepted_r <= 1'b0;
      end else if (absorb[port] && request_barrier) begin
        if (unpaired_valid_r && unpaired_write_r != request_r[port].is_write) begin
          unpaired_valid_r <= 1'b0;
        end else begin
          unpaired_valid_r    <= 1'b1;
          unpaired_write_r    <= request_r[port].is_write;
          unpaired_accepted_r <= accept[port] && !unpaired_valid_r;
        end
      end
    end
  end

  // One refusal a cycle, since the error register is shared
  sal_rr_arbiter #(
      .N(NUM_PORTS)
  ) u_reject_arbiter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (reject_request),
      .i_advance    (reject),
      .o_grant      (reject_grant),
      .o_grant_index(unused_reject_index),
      .o_grant_valid(reject)
  );

  always_comb begin
    reject_entry = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (reject_grant[port]) begin
        reject_entry = reject_entry | request_r[port];
      end
    end
  end

  always_comb begin
    barrier_allocate = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      barrier_allocate[2*port+int'(request_r[port].is_write)] = port_barrier[port];
    end
  end

  // ==========================================================================
  // Error response and report
  // ==========================================================================

  logic                                error_response_write_r;
  logic        [       PORT_WIDTH-1:0] error_response_port_r;
  logic        [     REQ_ID_WIDTH-1:0] error_response_id_r;
  logic        [                  7:0] error_response_len_r;
  logic                                error_response_taken;

  logic        [     NUM_CLUSTERS-1:0] unexpected_complete;
  logic                                error_event;
  logic        [ERROR_COUNT_WIDTH-1:0] error_event_count;
  logic        [       PORT_WIDTH-1:0] error_port;
  sal_opcode_e                         error_opcode;
  logic        [       ADDR_WIDTH-1:0] error_addr;

  assign unexpected_complete = complete_arrive & ~complete_owed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_response_valid_r <= 1'b0;
    end else if (reject) begin
      error_response_valid_r <= 1'b1;
    end else if (error_response_taken) begin
      error_response_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reject) begin
      error_response_write_r <= reject_entry.is_write;
      error_response_port_r  <= reject_entry.port;
      error_response_id_r    <= reject_entry.id;
      error_response_len_r   <= reject_entry.len;
    end
  end

  // Several ports can report in one cycle. All are counted, and the log
  // keeps the refusal or else the lowest cluster.
  always_comb begin
    error_event_count = ERROR_COUNT_WIDTH'(reject);
    error_port        = reject_entry.port;
    error_opcode      = reject_entry.opcode;
    error_addr        = reject_entry.addr;
    for (int cluster = NUM_CLUSTERS - 1; cluster >= 0; cluster--) begin
      error_event_count = error_event_count + ERROR_COUNT_WIDTH'(unexpected_complete[cluster]);
      if (unexpected_complete[cluster] && !reject) begin
        error_port   = request_r[cluster].port;
        error_opcode = request_r[cluster].opcode;
        error_addr   = request_r[cluster].addr;
      end
    end
    error_event = reject || unexpected_complete != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_error_valid <= 1'b0;
      o_error_count <= '0;
    end else begin
      o_error_valid <= error_event;
      o_error_count <= error_event_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (error_event) begin
      o_error.kind   <= reject ? ERR_SECOND_OUTSTANDING : ERR_UNEXPECTED_ACK;
      o_error.port   <= error_port;
      o_error.opcode <= error_opcode;
      o_error.addr   <= error_addr;
    end
  end

  // ==========================================================================
  // Responses owed
  // ==========================================================================

  owed_t [   NUM_PORTS-1:0] owed_set;
  owed_t [   NUM_PORTS-1:0] handshake_r;
  logic  [NUM_CLUSTERS-1:0] complete_handshake_r;
  logic  [   NUM_PORTS-1:0] b_flight_r;
  logic  [   NUM_PORTS-1:0] b_barrier_r;

  function automatic logic source_done(input logic valid, input sal_read_done_t done,
                                       input stream_source_e source);
    return valid && !done.from_tracker && done.tracker == TRACKER_WIDTH'(source);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handshake_r          <= '0;
      complete_handshake_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        handshake_r[port].message <= source_done(
            i_read_done_valid[port], i_read_done[port], SOURCE_MESSAGE
        );
        handshake_r[port].sync <= source_done(
            i_read_done_valid[port], i_read_done[port], SOURCE_SYNC
        );
        handshake_r[port].error <= source_done(
            i_read_done_valid[port], i_read_done[port], SOURCE_ERROR
        );
        handshake_r[port].barrier_read <= source_done(
            i_read_done_valid[port], i_read_done[port], SOURCE_BARRIER
        );
        handshake_r[port].barrier_write <= i_b_sent[port] && b_barrier_r[port];
        handshake_r[port].error_write <= i_b_sent[port] && !b_barrier_r[port];
      end
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
        complete_handshake_r[cluster] <=
            source_done(i_read_done_valid[cluster], i_read_done[cluster], SOURCE_COMPLETE);
      end
    end
  end

  always_comb begin
    owed_set = '0;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      owed_set[cluster].message = message_allocate[cluster];
      owed_set[cluster].sync    = sync_allocate[cluster];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      owed_set[port].barrier_read  = barrier_allocate[2*port];
      owed_set[port].barrier_write = barrier_allocate[2*port+1];
      owed_set[port].error         = reject_grant[port] && !request_r[port].is_write;
      owed_set[port].error_write   = reject_grant[port] && request_r[port].is_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= (owed_r & ~handshake_r) | owed_set;
    end
  end

  // DVM Complete beats leave in arrival order, one source per cluster
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      complete_count_r <= '0;
    end else begin
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
        complete_count_r[cluster] <= complete_count_r[cluster] +
            COMPLETE_COUNT_WIDTH'(complete_arrive[cluster]) -
            COMPLETE_COUNT_WIDTH'(complete_handshake_r[cluster]);
      end
    end
  end

  // ==========================================================================
  // Barrier table
  // ==========================================================================

  logic [POSTED_WIDTH-1:0] posted_pending;
  logic [NUM_SLOTS-1:0]    barrier_respond;
  logic [NUM_SLOTS-1:0]    barrier_idle;
  logic [NUM_SLOTS-1:0]    barrier_taken;

  logic [NUM_SLOTS-1:0][REQ_ID_WIDTH-1:0] barrier_id_r;

  assign posted_pending = i_posted_pending;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_barrier
    localparam int PORT = slot / 2;
    localparam bit IS_WRITE = slot % 2 == 1;
    localparam owed_t READ_HALF = '{barrier_read: 1'b1, default: 1'b0};
    localparam owed_t WRITE_HALF = '{barrier_write: 1'b1, default: 1'b0};
    localparam owed_t OWN_HALF = IS_WRITE ? WRITE_HALF : READ_HALF;
    localparam owed_t OTHER_HALF = IS_WRITE ? READ_HALF : WRITE_HALF;

    logic                               sync_r;
    logic            [NUM_TRACKERS-1:0] trackers_r;
    logic            [NUM_TRACKERS-1:0] trackers_keep;
    logic            [POSTED_WIDTH-1:0] posted_r;
    logic            [POSTED_WIDTH-1:0] posted_added;
    owed_t                              owed_wait_r;
    owed_t                              owed_wait_start;
    complete_count_t                    complete_wait_r;
    complete_count_t                    complete_owed_now;
    logic                               complete_handshake;
    logic                               barrier_done;

    // DVM Complete beats are counted, not masked, because a cluster may send
    // more of them while its barrier waits
    if (PORT < NUM_CLUSTERS) begin : g_complete_wait
      assign complete_owed_now  = complete_count_r[PORT] -
                                  COMPLETE_COUNT_WIDTH'(complete_handshake_r[PORT]);
      assign complete_handshake = complete_handshake_r[PORT];
    end else begin : g_no_complete_wait
      assign complete_owed_now  = '0;
      assign complete_handshake = 1'b0;
    end

    // A synchronization barrier also keeps every tracker that owes a posted
    // write, but only trackers already in its mask, so posted writes owed
    // after the snapshot by requests of other ports are never waited for.
    // The port's own trackers stay in the mask through their response and
    // keep it as long as they owe a posted write.
    assign trackers_keep = i_port_pending[PORT] | (sync_r ? i_posted_owed : '0);

    // A posted write that takes its ID for a tracker of the mask joins the
    // write IDs to wait for
    always_comb begin
      for (int bank = 0; bank < 2; bank++) begin
        posted_added[bank*MEM_WRITE_IDS+:MEM_WRITE_IDS] =
            trackers_r[i_posted_issue_tracker[bank][TRACKER_INDEX_WIDTH-1:0]] ?
            i_posted_issue[bank] : '0;
      end
    end

    // Every owed response of the port but those of this half and its partner.
    // The half itself is owed from its allocation, so the check leaves it out.
    assign owed_wait_start = partner[PORT] ? ~OTHER_HALF : '1;

    assign barrier_done = trackers_r == '0 && (owed_wait_r & ~OWN_HALF) == '0 &&
        complete_wait_r == '0 && (!sync_r || posted_r == '0);

    // The masks start full and are narrowed every cycle, so the first cycle
    // of the wait takes the snapshot. A tracker, write ID or R beat that
    // leaves its mask once has answered and stays cleared even if it is
    // reused.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        barrier_state_r[slot] <= BARRIER_IDLE;
        trackers_r            <= '0;
        posted_r              <= '0;
        owed_wait_r           <= '0;
        complete_wait_r       <= '0;
      end else begin
        unique case (barrier_state_r[slot])
          BARRIER_IDLE: begin
            if (barrier_allocate[slot]) begin
              barrier_state_r[slot] <= BARRIER_WAIT;
              trackers_r            <= '1;
              posted_r              <= '1;
              owed_wait_r           <= owed_wait_start;
              complete_wait_r       <= complete_owed_now;
            end
          end
          BARRIER_WAIT: begin
            trackers_r  <= trackers_r & trackers_keep;
            posted_r    <= (posted_r & posted_pending) | posted_added;
            owed_wait_r <= owed_wait_r & owed_r[PORT];
            if (complete_handshake && complete_wait_r != '0) begin
              complete_wait_r <= complete_wait_r - 1'b1;
            end
            if (barrier_done) begin
              barrier_state_r[slot] <= BARRIER_RESPOND;
            end
          end
          BARRIER_RESPOND: begin
            if (barrier_taken[slot]) begin
              barrier_state_r[slot] <= BARRIER_IDLE;
            end
          end
          default: begin
            barrier_state_r[slot] <= BARRIER_IDLE;
          end
        endcase
      end
    end

    always_ff @(posedge i_clk) begin
      if (barrier_allocate[slot]) begin
        sync_r             <= request_r[PORT].opcode == OP_BARRIER_SYNC;
        barrier_id_r[slot] <= request_r[PORT].id;
      end
    end

    assign barrier_respond[slot] = barrier_state_r[slot] == BARRIER_RESPOND;
    assign barrier_idle[slot]    = barrier_state_r[slot] == BARRIER_IDLE;
  end

  // ==========================================================================
  // DVM records
  // ==========================================================================

  logic [DVM_RESPONSES-1:0]                   dvm_response_valid;
  logic [DVM_RESPONSES-1:0][REQ_ID_WIDTH-1:0] dvm_response_id;
  logic [DVM_RESPONSES-1:0]                   dvm_response_error;
  logic [DVM_RESPONSES-1:0]                   dvm_response_taken;
  logic [ NUM_CLUSTERS-1:0]                   dvm_cluster_busy;
  logic [ NUM_CLUSTERS-1:0][REQ_ID_WIDTH-1:0] dvm_request_id;
  logic [ NUM_CLUSTERS-1:0][  ADDR_WIDTH-1:0] dvm_request_addr;

  always_comb begin
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      dvm_request_id[cluster]   = request_r[cluster].id;
      dvm_request_addr[cluster] = request_r[cluster].addr;
    end
  end

  sal_mbd_dvm #(
      .NUM_CLUSTERS  (NUM_CLUSTERS),
      .COMPLETE_DEPTH(COMPLETE_DEPTH)
  ) u_dvm (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_in_domain       (i_in_domain),
      .i_message_allocate(message_allocate),
      .i_sync_allocate   (sync_allocate),
      .i_complete_arrive (complete_arrive),
      .i_request_id      (dvm_request_id),
      .i_request_addr    (dvm_request_addr),
      .o_message_busy    (message_busy),
      .o_sync_busy       (sync_busy),
      .o_complete_owed   (complete_owed),
      .o_dvm_job_valid   (o_dvm_job_valid),
      .i_dvm_job_ready   (i_dvm_job_ready),
      .o_dvm_job         (o_dvm_job),
      .i_dvm_done_valid  (i_dvm_done_valid),
      .i_dvm_done        (i_dvm_done),
      .i_complete_cr     (i_dvm_complete_cr),
      .o_response_valid  (dvm_response_valid),
      .o_response_id     (dvm_response_id),
      .o_response_error  (dvm_response_error),
      .i_response_taken  (dvm_response_taken),
      .o_cluster_busy    (dvm_cluster_busy)
  );

  // ==========================================================================
  // DVM responses behind barriers
  // ==========================================================================

  // A message or Sync that a cluster sends while its barrier is outstanding
  // breaks rule 8. Its R beat then waits for the barrier halves that were
  // owed when it was taken, and for no later ones.
  logic [DVM_RESPONSES-1:0] dvm_behind_barrier;

  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_dvm_order
    logic [1:0] halves_owed;
    logic [1:0] message_wait_r;
    logic [1:0] sync_wait_r;

    assign halves_owed = {owed_r[cluster].barrier_write, owed_r[cluster].barrier_read};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        message_wait_r <= '0;
        sync_wait_r    <= '0;
      end else begin
        message_wait_r <= message_allocate[cluster] ? halves_owed : message_wait_r & halves_owed;
        sync_wait_r <= sync_allocate[cluster] ? halves_owed : sync_wait_r & halves_owed;
      end
    end

    assign dvm_behind_barrier[cluster]                = message_wait_r != '0;
    assign dvm_behind_barrier[NUM_CLUSTERS+cluster]   = sync_wait_r != '0;
    assign dvm_behind_barrier[2*NUM_CLUSTERS+cluster] = 1'b0;
  end

  // ==========================================================================
  // R responses
  // ==========================================================================

  logic             [        STREAM_SOURCES-1:0]                   stream_request;
  logic             [        STREAM_SOURCES-1:0]                   stream_grant;
  logic             [$clog2(STREAM_SOURCES)-1:0]                   stream_grant_index;
  logic                                                            stream_grant_valid;
  logic             [        STREAM_SOURCES-1:0][  PORT_WIDTH-1:0] stream_port;
  logic             [        STREAM_SOURCES-1:0][REQ_ID_WIDTH-1:0] stream_id;
  logic             [        STREAM_SOURCES-1:0]                   stream_error;
  stream_source_e                                                  stream_source;
  logic                                                            error_room;
  logic                                                            stream_take;
  logic                                                            stream_valid_r;
  sal_read_stream_t                                                stream_r;
  sal_read_stream_t                                                stream_nxt;

  // A response is offered only while the R queue of its port has room, so
  // that a port whose R channel is busy does not hold the output register
  // against the responses of other ports
  always_comb begin
    error_room = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (error_response_port_r == PORT_WIDTH'(port)) begin
        error_room = i_stream_room[port];
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      stream_request[port] = barrier_respond[2*port] && i_stream_room[port];
      stream_port[port]    = PORT_WIDTH'(port);
      stream_id[port]      = barrier_id_r[2*port];
      stream_error[port]   = 1'b0;
    end
    for (int index = 0; index < DVM_RESPONSES; index++) begin
      stream_request[STREAM_DVM+index] = dvm_response_valid[index] &&
          !dvm_behind_barrier[index] && i_stream_room[index%NUM_CLUSTERS];
      stream_port[STREAM_DVM+index] = PORT_WIDTH'(index % NUM_CLUSTERS);
      stream_id[STREAM_DVM+index] = dvm_response_id[index];
      stream_error[STREAM_DVM+index] = dvm_response_error[index];
    end
    stream_request[STREAM_ERROR] = error_response_valid_r && !error_response_write_r && error_room;
    stream_port[STREAM_ERROR]    = error_response_port_r;
    stream_id[STREAM_ERROR]      = error_response_id_r;
    stream_error[STREAM_ERROR]   = 1'b1;
  end

  // Source of the granted response, in the DVM record order of sal_mbd_dvm
  always_comb begin
    stream_source = SOURCE_BARRIER;
    if (stream_grant[STREAM_ERROR]) begin
      stream_source = SOURCE_ERROR;
    end else if (stream_grant[STREAM_DVM+2*NUM_CLUSTERS+:NUM_CLUSTERS] != '0) begin
      stream_source = SOURCE_COMPLETE;
    end else if (stream_grant[STREAM_DVM+NUM_CLUSTERS+:NUM_CLUSTERS] != '0) begin
      stream_source = SOURCE_SYNC;
    end else if (stream_grant[STREAM_DVM+:NUM_CLUSTERS] != '0) begin
      stream_source = SOURCE_MESSAGE;
    end
  end

  assign stream_take = stream_grant_valid && (!stream_valid_r || i_stream_ready);

  sal_rr_arbiter #(
      .N(STREAM_SOURCES)
  ) u_stream_arbiter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (stream_request),
      .i_advance    (stream_take),
      .o_grant      (stream_grant),
      .o_grant_index(stream_grant_index),
      .o_grant_valid(stream_grant_valid)
  );

  // Dataless responses, never gated by a tracker. The tracker field names the
  // source instead, so that the R handshake comes back to the right owed beat.
  // A refused read gets all of its ARLEN + 1 beats.
  always_comb begin
    stream_nxt          = '0;
    stream_nxt.tracker  = TRACKER_WIDTH'(stream_source);
    stream_nxt.port     = stream_port[stream_grant_index];
    stream_nxt.id       = stream_id[stream_grant_index];
    stream_nxt.dataless = 1'b1;
    stream_nxt.resp     = stream_error[stream_grant_index] ? RESP_SLVERR : RESP_OKAY;
    if (stream_grant[STREAM_ERROR]) begin
      stream_nxt.dataless_len = error_response_len_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_valid_r <= 1'b0;
    end else if (stream_take) begin
      stream_valid_r <= 1'b1;
    end else if (i_stream_ready) begin
      stream_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stream_take) begin
      stream_r <= stream_nxt;
    end
  end

  assign o_stream_valid     = stream_valid_r;
  assign o_stream           = stream_r;
  assign dvm_response_taken = stream_take ? stream_grant[STREAM_DVM+:DVM_RESPONSES] : '0;

  // ==========================================================================
  // B responses
  // ==========================================================================

  logic [NUM_PORTS-1:0] b_barrier_take;
  logic [NUM_PORTS-1:0] b_error_take;

  // One B of sal_mbd per port is on its way to the port at a time, so each
  // B handshake reported back belongs to the B sent last
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_b
    logic b_free;
    logic b_error_request;

    assign b_free = !b_flight_r[port];
    assign b_error_request = error_response_valid_r && error_response_write_r &&
        error_response_port_r == PORT_WIDTH'(port);

    assign b_barrier_take[port] = b_free && barrier_respond[2*port+1];
    assign b_error_take[port] = b_free && b_error_request && !barrier_respond[2*port+1];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_b_valid[port]  <= 1'b0;
        b_flight_r[port] <= 1'b0;
      end else begin
        if (b_barrier_take[port] || b_error_take[port]) begin
          o_b_valid[port] <= 1'b1;
        end else if (i_b_ready[port]) begin
          o_b_valid[port] <= 1'b0;
        end
        if (b_barrier_take[port] || b_error_take[port]) begin
          b_flight_r[port] <= 1'b1;
        end else if (handshake_r[port].barrier_write || handshake_r[port].error_write) begin
          b_flight_r[port] <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (b_barrier_take[port] || b_error_take[port]) begin
        b_barrier_r[port] <= b_barrier_take[port];
      end
    end

    always_ff @(posedge i_clk) begin
      if (b_barrier_take[port]) begin
        o_b[port].id   <= barrier_id_r[2*port+1];
        o_b[port].resp <= RESP_OKAY;
      end else if (b_error_take[port]) begin
        o_b[port].id   <= error_response_id_r;
        o_b[port].resp <= RESP_SLVERR;
      end
    end

    assign barrier_taken[2*port]   = stream_take && stream_grant[port];
    assign barrier_taken[2*port+1] = b_barrier_take[port];
  end

  assign error_response_taken = (stream_take && stream_grant[STREAM_ERROR]) || b_error_take != '0;

  // ==========================================================================
  // Cluster busy
  // ==========================================================================

  always_comb begin
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      o_cluster_busy[cluster] =
          dvm_cluster_busy[cluster] ||
          barrier_state_r[2*cluster] != BARRIER_IDLE ||
          barrier_state_r[2*cluster+1] != BARRIER_IDLE ||
          (error_response_valid_r && error_response_port_r == PORT_WIDTH'(cluster)) ||
          request_valid_r[cluster] ||
          (stream_valid_r && stream_r.port == PORT_WIDTH'(cluster)) ||
          o_b_valid[cluster];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_request_valid && i_request.opcode inside {OP_DVM_MESSAGE, OP_DVM_SYNC, OP_DVM_COMPLETE}
      |-> 32'(i_request.port) < NUM_CLUSTERS)
  else $error("sal_mbd: DVM request from an I/O port");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_request_valid |-> is_mbd_op(
      i_request.opcode
  ) && 32'(i_request.port) < NUM_PORTS)
  else $error("sal_mbd: request that is neither barrier nor DVM");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stream_valid && !i_stream_ready |=> o_stream_valid && $stable(
      o_stream
  ))
  else $error("sal_mbd: R stream changed before it was taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (barrier_taken & ~barrier_respond) == '0)
  else $error("sal_mbd: barrier response without a completed barrier");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (barrier_allocate & ~barrier_idle) == '0)
  else $error("sal_mbd: barrier allocated over an outstanding one");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (request_load & request_valid_r) == '0)
  else $error("sal_mbd: request for a port whose register is not free");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      reject_grant
  ) && (reject_grant & ~reject_request) == '0)
  else $error("sal_mbd: refusal without a request or on more than one port");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (owed_set & owed_r) == '0)
  else $error("sal_mbd: R beat owed twice on one port");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (handshake_r & ~owed_r) == '0)
  else $error("sal_mbd: R handshake of a beat that was not owed");

  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_complete_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      complete_handshake_r[cluster] |-> complete_count_r[cluster] != '0)
    else $error("sal_mbd: DVM Complete beat of cluster %0d handshaken but not owed", cluster);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(complete_count_r[cluster]) <= COMPLETE_DEPTH)
    else $error("sal_mbd: cluster %0d owes more DVM Complete beats than the depth", cluster);
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !barrier_idle[slot] |-> (slot % 2 == 1 ? owed_r[slot/2].barrier_write :
                                               owed_r[slot/2].barrier_read))
    else $error("sal_mbd: barrier slot %0d outstanding but not owed", slot);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_b_sent & ~b_flight_r) == '0)
  else $error("sal_mbd: B handshake with no B of sal_mbd on its way");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_b_valid & ~b_flight_r) == '0)
  else $error("sal_mbd: B offered outside its flight");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(b_error_take))
  else $error("sal_mbd: error B on more than one port");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_b_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_b_valid[port] && !i_b_ready[port] |=> o_b_valid[port] && $stable(
        o_b[port]
    ))
    else $error("sal_mbd: B on port %0d changed before it was taken", port);
  end
`endif

endmodule
