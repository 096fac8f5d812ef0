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
    input  logic             i_request_valid,
    output logic             o_request_ready,
    input  sal_mbd_request_t i_request,

    // Outstanding work behind barriers
    input logic           [   NUM_PORTS-1:0][ NUM_TRACKERS-1:0] i_port_pending,
    input logic           [NUM_TRACKERS-1:0]                    i_posted_owed,
    input logic           [             1:0][MEM_WRITE_IDS-1:0] i_posted_pending,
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
    output sal_read_stream_t                    o_stream,
    output logic                [NUM_PORTS-1:0] o_b_valid,
    input  logic                [NUM_PORTS-1:0] i_b_ready,
    output sal_write_response_t [NUM_PORTS-1:0] o_b,

    output logic       [NUM_CLUSTERS-1:0] o_cluster_busy,
    output logic                          o_error_valid,
    output sal_error_t                    o_error
);

  // Barrier slot 2p holds the AR half of port p, slot 2p+1 the AW half
  localparam int NUM_SLOTS = 2 * NUM_PORTS;
  localparam int SLOT_WIDTH = $clog2(NUM_SLOTS);
  localparam int POSTED_WIDTH = 2 * MEM_WRITE_IDS;
  localparam int CLUSTER_WIDTH = NUM_CLUSTERS > 1 ? $clog2(NUM_CLUSTERS) : 1;
  localparam int DVM_RESPONSES = 3 * NUM_CLUSTERS;

  // R sources in arbiter order: barriers by port, DVM records, error
  localparam int STREAM_DVM = NUM_PORTS;
  localparam int STREAM_ERROR = NUM_PORTS + DVM_RESPONSES;
  localparam int STREAM_SOURCES = STREAM_ERROR + 1;

  typedef enum logic [2:0] {
    BARRIER_IDLE,
    BARRIER_TRACKERS,
    BARRIER_OWED,
    BARRIER_POSTED,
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

  // R beats owed by kind, each until its handshake at the port
  typedef struct packed {
    logic message;
    logic sync;
    logic complete;
    logic error;
  } owed_t;

  // ==========================================================================
  // Request register
  // ==========================================================================

  logic             request_valid_r;
  sal_mbd_request_t request_r;
  logic             absorb;

  assign o_request_ready = !request_valid_r || absorb;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_valid_r <= 1'b0;
    end else if (o_request_ready) begin
      request_valid_r <= i_request_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_request_ready && i_request_valid) begin
      request_r <= i_request;
    end
  end

  // ==========================================================================
  // Request decode
  // ==========================================================================

  barrier_state_e [    NUM_SLOTS-1:0] barrier_state_r;
  logic           [ NUM_CLUSTERS-1:0] message_busy;
  logic           [ NUM_CLUSTERS-1:0] sync_busy;
  logic           [ NUM_CLUSTERS-1:0] complete_owed;
  logic           [ NUM_CLUSTERS-1:0] complete_response_busy;
  logic                               error_response_valid_r;
  owed_t          [    NUM_PORTS-1:0] owed_r;
  owed_t                              owed_here;
  logic                               error_free;

  logic                               request_barrier;
  logic                               request_message;
  logic                               request_sync;
  logic                               request_complete;
  logic           [   SLOT_WIDTH-1:0] request_slot;
  logic           [CLUSTER_WIDTH-1:0] request_cluster;
  logic                               slot_busy;
  logic                               reject;

  logic           [    NUM_SLOTS-1:0] barrier_allocate;
  logic           [ NUM_CLUSTERS-1:0] message_allocate;
  logic           [ NUM_CLUSTERS-1:0] sync_allocate;
  logic           [ NUM_CLUSTERS-1:0] complete_arrive;

  assign request_barrier  = request_r.opcode inside {OP_BARRIER_MEMORY, OP_BARRIER_SYNC};
  assign request_message  = request_r.opcode == OP_DVM_MESSAGE;
  assign request_sync     = request_r.opcode == OP_DVM_SYNC;
  assign request_complete = request_r.opcode == OP_DVM_COMPLETE;
  assign request_slot     = SLOT_WIDTH'({request_r.port, request_r.is_write});
  assign request_cluster  = CLUSTER_WIDTH'(request_r.port);
  assign owed_here        = owed_r[request_r.port];
  assign error_free       = !error_response_valid_r && !owed_here.error;

  // A second barrier or Sync becomes an error response, which needs the error
  // register. A message or Complete waits for its own record instead. A Sync
  // counts until its R handshake, and a message or Complete record is not
  // reused before that handshake, so one R beat of each kind is owed at most.
  always_comb begin
    slot_busy = 1'b0;
    absorb    = 1'b0;
    reject    = 1'b0;
    if (request_barrier) begin
      slot_busy = barrier_state_r[request_slot] != BARRIER_IDLE;
    end else if (request_message) begin
      slot_busy = message_busy[request_cluster] || owed_here.message;
    end else if (request_sync) begin
      slot_busy = sync_busy[request_cluster] || owed_here.sync;
    end else if (request_complete) begin
      slot_busy = complete_response_busy[request_cluster] || owed_here.complete;
    end

    if (request_valid_r) begin
      if (request_barrier || request_sync) begin
        absorb = !slot_busy || error_free;
        reject = slot_busy && error_free;
      end else if (request_message || request_complete) begin
        absorb = !slot_busy;
      end else begin
        absorb = 1'b1;
      end
    end
  end

  always_comb begin
    barrier_allocate = '0;
    message_allocate = '0;
    sync_allocate    = '0;
    complete_arrive  = '0;
    if (absorb && !reject) begin
      if (request_barrier) begin
        barrier_allocate[request_slot] = 1'b1;
      end else if (request_message) begin
        message_allocate[request_cluster] = 1'b1;
      end else if (request_sync) begin
        sync_allocate[request_cluster] = 1'b1;
      end else if (request_complete) begin
        complete_arrive[request_cluster] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Error response and report
  // ==========================================================================

  logic                    error_response_write_r;
  logic [  PORT_WIDTH-1:0] error_response_port_r;
  logic [REQ_ID_WIDTH-1:0] error_response_id_r;
  logic [             7:0] error_response_len_r;
  logic                    error_response_taken;
  logic                    unexpected_complete;

  assign unexpected_complete = absorb && request_complete && !complete_owed[request_cluster];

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
      error_response_write_r <= request_r.is_write;
      error_response_port_r  <= request_r.port;
      error_response_id_r    <= request_r.id;
      error_response_len_r   <= request_r.len;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_error_valid <= 1'b0;
    end else begin
      o_error_valid <= reject || unexpected_complete;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reject || unexpected_complete) begin
      o_error.kind   <= reject ? ERR_SECOND_OUTSTANDING : ERR_UNEXPECTED_ACK;
      o_error.port   <= request_r.port;
      o_error.opcode <= request_r.opcode;
      o_error.addr   <= request_r.addr;
    end
  end

  // ==========================================================================
  // R beats owed
  // ==========================================================================

  owed_t [NUM_PORTS-1:0] owed_set;
  owed_t [NUM_PORTS-1:0] handshake_r;

  function automatic logic source_done(input logic valid, input sal_read_done_t done,
                                       input stream_source_e source);
    return valid && !done.from_tracker && done.tracker == TRACKER_WIDTH'(source);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handshake_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        handshake_r[port].message <= source_done(
            i_read_done_valid[port], i_read_done[port], SOURCE_MESSAGE
        );
        handshake_r[port].sync <= source_done(
            i_read_done_valid[port], i_read_done[port], SOURCE_SYNC
        );
        handshake_r[port].complete <= source_done(
            i_read_done_valid[port], i_read_done[port], SOURCE_COMPLETE
        );
        handshake_r[port].error <= source_done(
            i_read_done_valid[port], i_read_done[port], SOURCE_ERROR
        );
      end
    end
  end

  always_comb begin
    owed_set = '0;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      owed_set[cluster].message  = message_allocate[cluster];
      owed_set[cluster].sync     = sync_allocate[cluster];
      owed_set[cluster].complete = complete_arrive[cluster];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      owed_set[port].error = reject && !request_r.is_write && request_r.port == PORT_WIDTH'(port);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= (owed_r & ~handshake_r) | owed_set;
    end
  end

  // ==========================================================================
  // Barrier table
  // ==========================================================================

  logic [POSTED_WIDTH-1:0] posted_pending;
  logic [NUM_SLOTS-1:0]    barrier_respond;
  logic [NUM_SLOTS-1:0]    barrier_taken;

  logic [NUM_SLOTS-1:0][REQ_ID_WIDTH-1:0] barrier_id_r;

  assign posted_pending = i_posted_pending;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_barrier
    localparam int PORT = slot / 2;

    logic                     sync_r;
    logic  [NUM_TRACKERS-1:0] trackers_r;
    logic  [POSTED_WIDTH-1:0] posted_r;
    owed_t                    owed_wait_r;

    // The masks start full and are narrowed every cycle, so the first cycle
    // in each state takes the snapshot. A tracker, write ID or R beat that
    // goes idle once has answered and stays cleared even if it is reused.
    // A synchronization barrier then reuses the tracker mask for the posted
    // writes still owed by trackers, and snapshots the write IDs only after
    // those have all been given one.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        barrier_state_r[slot] <= BARRIER_IDLE;
        trackers_r            <= '0;
        posted_r              <= '0;
        owed_wait_r           <= '0;
      end else begin
        unique case (barrier_state_r[slot])
          BARRIER_IDLE: begin
            if (barrier_allocate[slot]) begin
              barrier_state_r[slot] <= BARRIER_TRACKERS;
              trackers_r            <= '1;
              posted_r              <= '1;
              owed_wait_r           <= '1;
            end
          end
          BARRIER_TRACKERS: begin
            trackers_r  <= trackers_r & i_port_pending[PORT];
            owed_wait_r <= owed_wait_r & owed_r[PORT];
            if (trackers_r == '0 && owed_wait_r == '0) begin
              barrier_state_r[slot] <= sync_r ? BARRIER_OWED : BARRIER_RESPOND;
              trackers_r            <= '1;
            end
          end
          BARRIER_OWED: begin
            trackers_r <= trackers_r & i_posted_owed;
            if (trackers_r == '0) begin
              barrier_state_r[slot] <= BARRIER_POSTED;
            end
          end
          BARRIER_POSTED: begin
            posted_r <= posted_r & posted_pending;
            if (posted_r == '0) begin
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
        sync_r             <= request_r.opcode == OP_BARRIER_SYNC;
        barrier_id_r[slot] <= request_r.id;
      end
    end

    assign barrier_respond[slot] = barrier_state_r[slot] == BARRIER_RESPOND;
  end

  // ==========================================================================
  // DVM records
  // ==========================================================================

  logic [DVM_RESPONSES-1:0]                   dvm_response_valid;
  logic [DVM_RESPONSES-1:0][REQ_ID_WIDTH-1:0] dvm_response_id;
  logic [DVM_RESPONSES-1:0]                   dvm_response_error;
  logic [DVM_RESPONSES-1:0]                   dvm_response_taken;
  logic [ NUM_CLUSTERS-1:0]                   dvm_cluster_busy;

  sal_mbd_dvm #(
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_dvm (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_in_domain             (i_in_domain),
      .i_message_allocate      (message_allocate),
      .i_sync_allocate         (sync_allocate),
      .i_complete_arrive       (complete_arrive),
      .i_request_id            (request_r.id),
      .i_request_addr          (request_r.addr),
      .o_message_busy          (message_busy),
      .o_sync_busy             (sync_busy),
      .o_complete_owed         (complete_owed),
      .o_complete_response_busy(complete_response_busy),
      .o_dvm_job_valid         (o_dvm_job_valid),
      .i_dvm_job_ready         (i_dvm_job_ready),
      .o_dvm_job               (o_dvm_job),
      .i_dvm_done_valid        (i_dvm_done_valid),
      .i_dvm_done              (i_dvm_done),
      .i_complete_cr           (i_dvm_complete_cr),
      .o_response_valid        (dvm_response_valid),
      .o_response_id           (dvm_response_id),
      .o_response_error        (dvm_response_error),
      .i_response_taken        (dvm_response_taken),
      .o_cluster_busy          (dvm_cluster_busy)
  );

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
  logic                                                            stream_take;
  logic                                                            stream_valid_r;
  sal_read_stream_t                                                stream_r;
  sal_read_stream_t                                                stream_nxt;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      stream_request[port] = barrier_respond[2*port];
      stream_port[port]    = PORT_WIDTH'(port);
      stream_id[port]      = barrier_id_r[2*port];
      stream_error[port]   = 1'b0;
    end
    for (int index = 0; index < DVM_RESPONSES; index++) begin
      stream_request[STREAM_DVM+index] = dvm_response_valid[index];
      stream_port[STREAM_DVM+index]    = PORT_WIDTH'(index % NUM_CLUSTERS);
      stream_id[STREAM_DVM+index]      = dvm_response_id[index];
      stream_error[STREAM_DVM+index]   = dvm_response_error[index];
    end
    stream_request[STREAM_ERROR] = error_response_valid_r && !error_response_write_r;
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

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_b
    logic b_free;
    logic b_error_request;

    assign b_free = !o_b_valid[port] || i_b_ready[port];
    assign b_error_request = error_response_valid_r && error_response_write_r &&
        error_response_port_r == PORT_WIDTH'(port);

    assign b_barrier_take[port] = b_free && barrier_respond[2*port+1];
    assign b_error_take[port] = b_free && b_error_request && !barrier_respond[2*port+1];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_b_valid[port] <= 1'b0;
      end else if (b_free) begin
        o_b_valid[port] <= b_barrier_take[port] || b_error_take[port];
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
          (request_valid_r && request_r.port == PORT_WIDTH'(cluster)) ||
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

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    barrier_allocate != '0 |-> barrier_state_r[request_slot] == BARRIER_IDLE)
  else $error("sal_mbd: barrier allocated over an outstanding one");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (owed_set & owed_r) == '0)
  else $error("sal_mbd: R beat owed twice on one port");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (handshake_r & ~owed_r) == '0)
  else $error("sal_mbd: R handshake of a beat that was not owed");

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
