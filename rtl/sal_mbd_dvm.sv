// ============================================================================
// sal_mbd_dvm.sv : DVM message and Sync records, Complete collection
// ============================================================================

module sal_mbd_dvm
  import sal_pkg::*;
#(
    parameter int NUM_CLUSTERS   = 4,
    parameter int COMPLETE_DEPTH = 4
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic [NUM_CLUSTERS-1:0] i_in_domain,

    // Requests taken by sal_mbd
    input  logic [NUM_CLUSTERS-1:0]                   i_message_allocate,
    input  logic [NUM_CLUSTERS-1:0]                   i_sync_allocate,
    input  logic [NUM_CLUSTERS-1:0]                   i_complete_arrive,
    input  logic [NUM_CLUSTERS-1:0][REQ_ID_WIDTH-1:0] i_request_id,
    input  logic [NUM_CLUSTERS-1:0][  ADDR_WIDTH-1:0] i_request_addr,
    output logic [NUM_CLUSTERS-1:0]                   o_message_busy,
    output logic [NUM_CLUSTERS-1:0]                   o_sync_busy,
    output logic [NUM_CLUSTERS-1:0]                   o_complete_owed,

    // DVM snoops through the snoop engine
    output logic                             o_dvm_job_valid,
    input  logic                             i_dvm_job_ready,
    output sal_dvm_job_t                     o_dvm_job,
    input  logic                             i_dvm_done_valid,
    input  sal_dvm_done_t                    i_dvm_done,
    input  logic          [NUM_CLUSTERS-1:0] i_complete_cr,

    // R beats owed: message, Sync and DVM Complete, one group per kind
    output logic [3*NUM_CLUSTERS-1:0]                   o_response_valid,
    output logic [3*NUM_CLUSTERS-1:0][REQ_ID_WIDTH-1:0] o_response_id,
    output logic [3*NUM_CLUSTERS-1:0]                   o_response_error,
    input  logic [3*NUM_CLUSTERS-1:0]                   i_response_taken,

    output logic [NUM_CLUSTERS-1:0] o_cluster_busy
);

  localparam int CLUSTER_WIDTH = NUM_CLUSTERS > 1 ? $clog2(NUM_CLUSTERS) : 1;
  localparam int JOB_SOURCES = 3 * NUM_CLUSTERS;
  localparam int JOB_INDEX_WIDTH = $clog2(JOB_SOURCES);

  typedef logic [CLUSTER_WIDTH-1:0] cluster_index_t;

  typedef struct packed {
    logic                    error;
    logic [REQ_ID_WIDTH-1:0] id;
  } complete_response_t;

  typedef enum logic [1:0] {
    MESSAGE_IDLE,
    MESSAGE_FORWARD,
    MESSAGE_WAIT,
    MESSAGE_RESPOND
  } message_state_e;

  typedef enum logic [2:0] {
    SYNC_IDLE,
    SYNC_FORWARD,
    SYNC_WAIT,
    SYNC_RESPOND,
    SYNC_RESPONDED
  } sync_state_e;

  typedef enum logic [2:0] {
    COMPLETE_IDLE,
    COMPLETE_TARGETS,
    COMPLETE_ISSUE,
    COMPLETE_WAIT,
    COMPLETE_DONE
  } complete_state_e;

  typedef enum logic [1:0] {
    JOB_MESSAGE,
    JOB_SYNC,
    JOB_COMPLETE
  } job_kind_e;

  message_state_e  [   NUM_CLUSTERS-1:0]                 message_state_r;
  sync_state_e     [   NUM_CLUSTERS-1:0]                 sync_state_r;
  complete_state_e [   NUM_CLUSTERS-1:0]                 complete_state_r;

  logic            [   NUM_CLUSTERS-1:0][ADDR_WIDTH-1:0] message_addr_r;
  logic            [   NUM_CLUSTERS-1:0][ADDR_WIDTH-1:0] sync_addr_r;

  // ==========================================================================
  // DVM job issue
  // ==========================================================================

  logic            [    JOB_SOURCES-1:0]                 job_request;
  logic            [    JOB_SOURCES-1:0]                 job_grant;
  logic            [JOB_INDEX_WIDTH-1:0]                 unused_job_index;
  logic                                                  job_grant_valid;
  logic                                                  job_free;
  logic                                                  job_take;
  logic                                                  job_load;
  cluster_index_t                                        job_cluster;
  job_kind_e                                             job_kind;
  logic            [   NUM_CLUSTERS-1:0]                 forward_targets;
  sal_dvm_job_t                                          job_nxt;
  logic                                                  dvm_job_valid_r;
  sal_dvm_job_t                                          dvm_job_r;

  always_comb begin
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      job_request[cluster]                = message_state_r[cluster] == MESSAGE_FORWARD;
      job_request[NUM_CLUSTERS+cluster]   = sync_state_r[cluster] == SYNC_FORWARD;
      job_request[2*NUM_CLUSTERS+cluster] = complete_state_r[cluster] == COMPLETE_ISSUE;
    end
  end

  assign job_free = !dvm_job_valid_r || i_dvm_job_ready;
  assign job_take = job_free && job_grant_valid;

  sal_rr_arbiter #(
      .N(JOB_SOURCES)
  ) u_job_arbiter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (job_request),
      .i_advance    (job_take),
      .o_grant      (job_grant),
      .o_grant_index(unused_job_index),
      .o_grant_valid(job_grant_valid)
  );

  // The target set is fixed here. A forward with no target skips the snoop
  // engine and completes at once.
  always_comb begin
    job_cluster = '0;
    job_kind    = JOB_MESSAGE;
    for (int source = 0; source < JOB_SOURCES; source++) begin
      if (job_grant[source]) begin
        job_cluster = job_cluster | CLUSTER_WIDTH'(source % NUM_CLUSTERS);
      end
    end
    if (job_grant[2*NUM_CLUSTERS-1:NUM_CLUSTERS] != '0) begin
      job_kind = JOB_SYNC;
    end else if (job_grant[3*NUM_CLUSTERS-1:2*NUM_CLUSTERS] != '0) begin
      job_kind = JOB_COMPLETE;
    end
    forward_targets = i_in_domain & ~(NUM_CLUSTERS'(1) << job_cluster);

    job_nxt         = '0;
    job_nxt.origin  = PORT_WIDTH'(job_cluster);
    unique case (job_kind)
      JOB_MESSAGE: begin
        job_nxt.snoop   = SNP_DVM_MESSAGE;
        job_nxt.addr    = message_addr_r[job_cluster];
        job_nxt.targets = MAX_CLUSTERS'(forward_targets);
      end
      JOB_SYNC: begin
        job_nxt.snoop   = SNP_DVM_SYNC;
        job_nxt.addr    = sync_addr_r[job_cluster];
        job_nxt.targets = MAX_CLUSTERS'(forward_targets);
      end
      default: begin
        job_nxt.snoop   = SNP_DVM_COMPLETE;
        job_nxt.targets = MAX_CLUSTERS'(NUM_CLUSTERS'(1) << job_cluster);
      end
    endcase
  end

  assign job_load = job_take && job_nxt.targets != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dvm_job_valid_r <= 1'b0;
    end else if (job_free) begin
      dvm_job_valid_r <= job_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_load) begin
      dvm_job_r <= job_nxt;
    end
  end

  assign o_dvm_job_valid = dvm_job_valid_r;
  assign o_dvm_job       = dvm_job_r;

  // ==========================================================================
  // Syncs awaiting each target's DVM Complete
  // ==========================================================================

  logic           [NUM_CLUSTERS-1:0]                             target_fifo_push;
  logic           [NUM_CLUSTERS-1:0]                             target_fifo_room;
  logic           [NUM_CLUSTERS-1:0]                             target_fifo_pop;
  logic           [NUM_CLUSTERS-1:0]                             target_fifo_valid;
  cluster_index_t [NUM_CLUSTERS-1:0]                             target_fifo_head;

  logic           [NUM_CLUSTERS-1:0][$clog2(NUM_CLUSTERS+1)-1:0] target_fifo_count;

  // A DVM Complete pops the Sync whose snoop reached its cluster first. That
  // is job order only because the snoop engine takes one DVM job at a time
  // from the register above, into every target queue at once, and issues
  // each queue in order. An engine that let one DVM job pass another would
  // have to report its AC order here.
  assign target_fifo_push = job_take && job_kind == JOB_SYNC ? forward_targets : '0;
  assign target_fifo_pop  = i_complete_arrive & target_fifo_valid;

  for (genvar target = 0; target < NUM_CLUSTERS; target++) begin : g_target_fifo
    sal_fifo #(
        .T    (cluster_index_t),
        .DEPTH(NUM_CLUSTERS)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(target_fifo_push[target]),
        .o_ready(target_fifo_room[target]),
        .i_data (job_cluster),
        .o_valid(target_fifo_valid[target]),
        .i_ready(target_fifo_pop[target]),
        .o_data (target_fifo_head[target]),
        .o_count(target_fifo_count[target])
    );
  end

  assign o_complete_owed = target_fifo_valid;

  // ==========================================================================
  // Records per originating cluster
  // ==========================================================================

  logic [NUM_CLUSTERS-1:0]                   message_error_r;
  logic [NUM_CLUSTERS-1:0][REQ_ID_WIDTH-1:0] message_id_r;
  logic [NUM_CLUSTERS-1:0]                   sync_error_r;
  logic [NUM_CLUSTERS-1:0][REQ_ID_WIDTH-1:0] sync_id_r;
  logic [NUM_CLUSTERS-1:0][NUM_CLUSTERS-1:0] complete_wait_r;
  logic [NUM_CLUSTERS-1:0][NUM_CLUSTERS-1:0] complete_clear;
  logic [NUM_CLUSTERS-1:0]                   complete_waiting;
  logic [NUM_CLUSTERS-1:0]                   complete_response_valid;
  logic [NUM_CLUSTERS-1:0]                   complete_room;

  always_comb begin
    complete_clear = '0;
    for (int target = 0; target < NUM_CLUSTERS; target++) begin
      if (target_fifo_pop[target]) begin
        complete_clear[target_fifo_head[target]][target] = 1'b1;
      end
    end
  end

  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_cluster
    logic message_granted;
    logic sync_granted;
    logic complete_granted;
    logic done_here;
    logic complete_cr_here;

    assign message_granted = job_take && job_grant[cluster];
    assign sync_granted = job_take && job_grant[NUM_CLUSTERS+cluster];
    assign complete_granted = job_take && job_grant[2*NUM_CLUSTERS+cluster];
    assign done_here = i_dvm_done_valid && i_dvm_done.origin == PORT_WIDTH'(cluster);
    assign complete_waiting[cluster] = complete_state_r[cluster] == COMPLETE_WAIT;
    assign complete_cr_here = i_complete_cr[cluster] && complete_waiting[cluster];

    // Message
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        message_state_r[cluster] <= MESSAGE_IDLE;
        message_error_r[cluster] <= 1'b0;
      end else begin
        unique case (message_state_r[cluster])
          MESSAGE_IDLE: begin
            if (i_message_allocate[cluster]) begin
              message_state_r[cluster] <= MESSAGE_FORWARD;
              message_error_r[cluster] <= 1'b0;
            end
          end
          MESSAGE_FORWARD: begin
            if (message_granted) begin
              message_state_r[cluster] <= forward_targets == '0 ? MESSAGE_RESPOND : MESSAGE_WAIT;
            end
          end
          MESSAGE_WAIT: begin
            if (done_here && i_dvm_done.snoop == SNP_DVM_MESSAGE) begin
              message_state_r[cluster] <= MESSAGE_RESPOND;
              message_error_r[cluster] <= i_dvm_done.error_seen;
            end
          end
          MESSAGE_RESPOND: begin
            if (i_response_taken[cluster]) begin
              message_state_r[cluster] <= MESSAGE_IDLE;
            end
          end
          default: begin
            message_state_r[cluster] <= MESSAGE_IDLE;
          end
        endcase
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_message_allocate[cluster]) begin
        message_id_r[cluster]   <= i_request_id[cluster];
        message_addr_r[cluster] <= i_request_addr[cluster];
      end
    end

    // Sync, answered on R once the forwarded Sync has all its CRs
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sync_state_r[cluster] <= SYNC_IDLE;
        sync_error_r[cluster] <= 1'b0;
      end else begin
        unique case (sync_state_r[cluster])
          SYNC_IDLE: begin
            if (i_sync_allocate[cluster]) begin
              sync_state_r[cluster] <= SYNC_FORWARD;
              sync_error_r[cluster] <= 1'b0;
            end
          end
          SYNC_FORWARD: begin
            if (sync_granted) begin
              sync_state_r[cluster] <= forward_targets == '0 ? SYNC_RESPOND : SYNC_WAIT;
            end
          end
          SYNC_WAIT: begin
            if (done_here && i_dvm_done.snoop == SNP_DVM_SYNC) begin
              sync_state_r[cluster] <= SYNC_RESPOND;
              sync_error_r[cluster] <= i_dvm_done.error_seen;
            end
          end
          SYNC_RESPOND: begin
            if (i_response_taken[NUM_CLUSTERS+cluster]) begin
              sync_state_r[cluster] <= SYNC_RESPONDED;
            end
          end
          SYNC_RESPONDED: begin
            if (complete_state_r[cluster] == COMPLETE_DONE || complete_cr_here) begin
              sync_state_r[cluster] <= SYNC_IDLE;
            end
          end
          default: begin
            sync_state_r[cluster] <= SYNC_IDLE;
          end
        endcase
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_sync_allocate[cluster]) begin
        sync_id_r[cluster]   <= i_request_id[cluster];
        sync_addr_r[cluster] <= i_request_addr[cluster];
      end
    end

    // Completion of the same Sync: every target's DVM Complete, then DVM
    // Complete on AC to the originator and its CR
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        complete_state_r[cluster] <= COMPLETE_IDLE;
        complete_wait_r[cluster]  <= '0;
      end else begin
        complete_wait_r[cluster] <= complete_wait_r[cluster] & ~complete_clear[cluster];
        unique case (complete_state_r[cluster])
          COMPLETE_IDLE: begin
            if (sync_granted) begin
              complete_state_r[cluster] <= forward_targets == '0 ? COMPLETE_ISSUE : COMPLETE_TARGETS;
              complete_wait_r[cluster] <= forward_targets;
            end
          end
          COMPLETE_TARGETS: begin
            if (complete_wait_r[cluster] == '0) begin
              complete_state_r[cluster] <= COMPLETE_ISSUE;
            end
          end
          COMPLETE_ISSUE: begin
            if (complete_granted) begin
              complete_state_r[cluster] <= COMPLETE_WAIT;
            end
          end
          COMPLETE_WAIT: begin
            if (complete_cr_here) begin
              complete_state_r[cluster] <= sync_state_r[cluster] == SYNC_RESPONDED ?
                  COMPLETE_IDLE : COMPLETE_DONE;
            end
          end
          COMPLETE_DONE: begin
            if (sync_state_r[cluster] == SYNC_RESPONDED) begin
              complete_state_r[cluster] <= COMPLETE_IDLE;
            end
          end
          default: begin
            complete_state_r[cluster] <= COMPLETE_IDLE;
          end
        endcase
      end
    end

    // R beats for the DVM Completes this cluster sent, in arrival order,
    // SLVERR when none was owed. sal_mbd limits the beats owed to the depth.
    complete_response_t complete_entry;
    complete_response_t complete_head;

    assign complete_entry.id    = i_request_id[cluster];
    assign complete_entry.error = !target_fifo_valid[cluster];

    /* verilator lint_off PINCONNECTEMPTY */
    sal_fifo #(
        .T    (complete_response_t),
        .DEPTH(COMPLETE_DEPTH)
    ) u_complete_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_complete_arrive[cluster]),
        .o_ready(complete_room[cluster]),
        .i_data (complete_entry),
        .o_valid(complete_response_valid[cluster]),
        .i_ready(i_response_taken[2*NUM_CLUSTERS+cluster]),
        .o_data (complete_head),
        .o_count()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign o_response_valid[cluster] = message_state_r[cluster] == MESSAGE_RESPOND;
    assign o_response_id[cluster] = message_id_r[cluster];
    assign o_response_error[cluster] = message_error_r[cluster];
    assign o_response_valid[NUM_CLUSTERS+cluster] = sync_state_r[cluster] == SYNC_RESPOND;
    assign o_response_id[NUM_CLUSTERS+cluster] = sync_id_r[cluster];
    assign o_response_error[NUM_CLUSTERS+cluster] = sync_error_r[cluster];
    assign o_response_valid[2*NUM_CLUSTERS+cluster] = complete_response_valid[cluster];
    assign o_response_id[2*NUM_CLUSTERS+cluster] = complete_head.id;
    assign o_response_error[2*NUM_CLUSTERS+cluster] = complete_head.error;

    assign o_message_busy[cluster] = message_state_r[cluster] != MESSAGE_IDLE;
    assign o_sync_busy[cluster] = sync_state_r[cluster] != SYNC_IDLE;

    // A job still in the output register counts for its origin and targets
    assign o_cluster_busy[cluster] = o_message_busy[cluster] || o_sync_busy[cluster] ||
        target_fifo_valid[cluster] || complete_response_valid[cluster] ||
        (dvm_job_valid_r && (dvm_job_r.targets[cluster] ||
                             dvm_job_r.origin == PORT_WIDTH'(cluster)));
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dvm_job_valid && !i_dvm_job_ready |=> o_dvm_job_valid && $stable(
      o_dvm_job
  ))
  else $error("sal_mbd_dvm: DVM job changed before it was taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dvm_job_valid |-> o_dvm_job.targets != '0 &&
      o_dvm_job.targets[$clog2(
      MAX_CLUSTERS
  )'(o_dvm_job.origin)] == (o_dvm_job.snoop == SNP_DVM_COMPLETE))
  else $error("sal_mbd_dvm: DVM job with a bad target set");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (target_fifo_push & ~target_fifo_room) == '0)
  else $error("sal_mbd_dvm: target FIFO overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_response_taken & ~o_response_valid) == '0)
  else $error("sal_mbd_dvm: response taken that was not owed");

  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_request_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {i_message_allocate[cluster], i_sync_allocate[cluster], i_complete_arrive[cluster]}
    ))
    else $error("sal_mbd_dvm: more than one request of cluster %0d in a cycle", cluster);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_message_allocate & o_message_busy) == '0 && (i_sync_allocate & o_sync_busy) == '0)
  else $error("sal_mbd_dvm: request allocated over a busy record");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_complete_arrive & ~complete_room) == '0)
  else $error("sal_mbd_dvm: DVM Complete response FIFO overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dvm_done_valid |-> 32'(i_dvm_done.origin) < NUM_CLUSTERS)
  else $error("sal_mbd_dvm: DVM done for an I/O port");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dvm_done_valid && i_dvm_done.snoop == SNP_DVM_MESSAGE
      |-> message_state_r[CLUSTER_WIDTH'(i_dvm_done.origin)] == MESSAGE_WAIT)
  else $error("sal_mbd_dvm: DVM message done with no message waiting");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dvm_done_valid && i_dvm_done.snoop == SNP_DVM_SYNC
      |-> sync_state_r[CLUSTER_WIDTH'(i_dvm_done.origin)] == SYNC_WAIT)
  else $error("sal_mbd_dvm: DVM Sync done with no Sync waiting");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_complete_cr & ~complete_waiting) == '0)
  else $error("sal_mbd_dvm: CR to a DVM Complete with no Complete waiting");

  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_checks
    // At most one Sync per originator, so a target owes fewer Completes than
    // there are clusters
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(target_fifo_count[cluster]) < NUM_CLUSTERS)
    else $error("sal_mbd_dvm: cluster %0d owes too many DVM Completes", cluster);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      complete_state_r[cluster] != COMPLETE_IDLE |-> sync_state_r[cluster] != SYNC_IDLE)
    else $error("sal_mbd_dvm: Sync completion running without its Sync");
  end
`endif

endmodule
