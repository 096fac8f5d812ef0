// ============================================================================
// sal_cover_points.sv : test plan cover points at the block ports
// ============================================================================

module sal_cover_points
  import sal_pkg::*;
#(
    parameter int NUM_CLUSTERS    = 4,
    parameter int NUM_IO_PORTS    = 3,
    parameter int NUM_TRACKERS    = 64,
    parameter int NUM_RESERVED    = 8,
    parameter int WRITEBACK_LIMIT = 6,
    parameter int IO_LINE_LIMIT   = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Cluster ports
    input logic    [NUM_CLUSTERS-1:0] i_cluster_ar_valid,
    input logic    [NUM_CLUSTERS-1:0] o_cluster_ar_ready,
    input sal_ar_t [NUM_CLUSTERS-1:0] i_cluster_ar,
    input logic    [NUM_CLUSTERS-1:0] o_cluster_r_valid,
    input logic    [NUM_CLUSTERS-1:0] i_cluster_r_ready,
    input sal_r_t  [NUM_CLUSTERS-1:0] o_cluster_r,
    input logic    [NUM_CLUSTERS-1:0] i_cluster_aw_valid,
    input logic    [NUM_CLUSTERS-1:0] o_cluster_aw_ready,
    input sal_aw_t [NUM_CLUSTERS-1:0] i_cluster_aw,
    input logic    [NUM_CLUSTERS-1:0] i_cluster_w_valid,
    input logic    [NUM_CLUSTERS-1:0] o_cluster_w_ready,
    input sal_w_t  [NUM_CLUSTERS-1:0] i_cluster_w,
    input logic    [NUM_CLUSTERS-1:0] o_cluster_b_valid,
    input logic    [NUM_CLUSTERS-1:0] i_cluster_b_ready,
    input sal_b_t  [NUM_CLUSTERS-1:0] o_cluster_b,
    input logic    [NUM_CLUSTERS-1:0] o_cluster_ac_valid,
    input logic    [NUM_CLUSTERS-1:0] i_cluster_ac_ready,
    input sal_ac_t [NUM_CLUSTERS-1:0] o_cluster_ac,
    input logic    [NUM_CLUSTERS-1:0] i_cluster_cr_valid,
    input logic    [NUM_CLUSTERS-1:0] o_cluster_cr_ready,
    input sal_cr_t [NUM_CLUSTERS-1:0] i_cluster_cr,

    // I/O ports
    input logic    [NUM_IO_PORTS-1:0] i_io_ar_valid,
    input logic    [NUM_IO_PORTS-1:0] o_io_ar_ready,
    input sal_ar_t [NUM_IO_PORTS-1:0] i_io_ar,
    input logic    [NUM_IO_PORTS-1:0] o_io_r_valid,
    input logic    [NUM_IO_PORTS-1:0] i_io_r_ready,
    input sal_r_t  [NUM_IO_PORTS-1:0] o_io_r,
    input logic    [NUM_IO_PORTS-1:0] i_io_aw_valid,
    input logic    [NUM_IO_PORTS-1:0] o_io_aw_ready,
    input sal_aw_t [NUM_IO_PORTS-1:0] i_io_aw,
    input logic    [NUM_IO_PORTS-1:0] i_io_w_valid,
    input logic    [NUM_IO_PORTS-1:0] o_io_w_ready,
    input sal_w_t  [NUM_IO_PORTS-1:0] i_io_w,
    input logic    [NUM_IO_PORTS-1:0] o_io_b_valid,
    input logic    [NUM_IO_PORTS-1:0] i_io_b_ready,
    input sal_b_t  [NUM_IO_PORTS-1:0] o_io_b,

    // Memory ports
    input logic        [1:0] o_mem_aw_valid,
    input logic        [1:0] i_mem_aw_ready,
    input sal_mem_aw_t [1:0] o_mem_aw,
    input logic        [1:0] i_mem_b_valid,
    input logic        [1:0] o_mem_b_ready,
    input sal_mem_b_t  [1:0] i_mem_b,

    // APB
    input logic                      i_apb_psel,
    input logic                      i_apb_penable,
    input logic                      i_apb_pwrite,
    input logic [APB_ADDR_WIDTH-1:0] i_apb_paddr,
    input logic [APB_DATA_WIDTH-1:0] i_apb_pwdata,
    input logic                      o_apb_pready
);

  localparam int NUM_PORTS = NUM_CLUSTERS + NUM_IO_PORTS;
  localparam int MEM_IDS = 1 << MEM_ID_WIDTH;

  // ==========================================================================
  // Request records
  // ==========================================================================

  // One record per address handshake, kept until its last R beat or its B
  typedef struct packed {
    logic                       is_write;
    logic [REQ_ID_WIDTH-1:0]    id;
    logic [LINE_ADDR_WIDTH-1:0] line;
    sal_opcode_e                opcode;
    logic                       invalidated;
    logic                       snooped;
    logic [8:0]                 beats;
  } open_request_t;

  // Snoop answer classes
  localparam logic [1:0] ANSWER_NO_DATA = 2'd0;
  localparam logic [1:0] ANSWER_CLEAN = 2'd1;
  localparam logic [1:0] ANSWER_DIRTY = 2'd2;
  localparam logic [1:0] ANSWER_ERROR = 2'd3;

  function automatic logic is_line_op(sal_opcode_e opcode);
    return !(opcode inside {OP_DVM_MESSAGE, OP_DVM_SYNC, OP_DVM_COMPLETE, OP_BARRIER_MEMORY,
                            OP_BARRIER_SYNC});
  endfunction

  function automatic logic is_invalidating(sal_snoop_op_e snoop);
    return snoop inside {SNP_READ_UNIQUE, SNP_CLEAN_INVALID, SNP_MAKE_INVALID};
  endfunction

  function automatic logic carries_w(sal_opcode_e opcode);
    return !(opcode inside {OP_EVICT, OP_BARRIER_MEMORY, OP_BARRIER_SYNC});
  endfunction

  // ==========================================================================
  // Covergroups
  // ==========================================================================

  covergroup request_cg with function sample (sal_opcode_e opcode, logic from_io);
    cluster_request: coverpoint opcode iff (!from_io) {
      bins read_no_snoop = {OP_READ_NO_SNOOP};
      bins read_once = {OP_READ_ONCE};
      bins read_clean = {OP_READ_CLEAN};
      bins read_not_shared_dirty = {OP_READ_NOT_SHARED_DIRTY};
      bins read_shared = {OP_READ_SHARED};
      bins read_unique = {OP_READ_UNIQUE};
      bins clean_unique = {OP_CLEAN_UNIQUE};
      bins make_unique = {OP_MAKE_UNIQUE};
      bins clean_shared = {OP_CLEAN_SHARED};
      bins clean_invalid = {OP_CLEAN_INVALID};
      bins make_invalid = {OP_MAKE_INVALID};
      bins dvm_message = {OP_DVM_MESSAGE};
      bins dvm_sync = {OP_DVM_SYNC};
      bins dvm_complete = {OP_DVM_COMPLETE};
      bins write_no_snoop = {OP_WRITE_NO_SNOOP};
      bins write_unique = {OP_WRITE_UNIQUE};
      bins write_line_unique = {OP_WRITE_LINE_UNIQUE};
      bins write_back = {OP_WRITE_BACK};
      bins write_clean = {OP_WRITE_CLEAN};
      bins write_evict = {OP_WRITE_EVICT};
      bins evict = {OP_EVICT};
      bins barrier_memory = {OP_BARRIER_MEMORY};
      bins barrier_sync = {OP_BARRIER_SYNC};
    }
    io_request: coverpoint opcode iff (from_io) {
      bins read_no_snoop = {OP_READ_NO_SNOOP};
      bins read_once = {OP_READ_ONCE};
      bins clean_shared = {OP_CLEAN_SHARED};
      bins clean_invalid = {OP_CLEAN_INVALID};
      bins make_invalid = {OP_MAKE_INVALID};
      bins write_no_snoop = {OP_WRITE_NO_SNOOP};
      bins write_unique = {OP_WRITE_UNIQUE};
      bins write_line_unique = {OP_WRITE_LINE_UNIQUE};
      bins barrier_memory = {OP_BARRIER_MEMORY};
      bins barrier_sync = {OP_BARRIER_SYNC};
      bins cluster_only_refused = {
        OP_READ_CLEAN,
        OP_READ_NOT_SHARED_DIRTY,
        OP_READ_SHARED,
        OP_READ_UNIQUE,
        OP_CLEAN_UNIQUE,
        OP_MAKE_UNIQUE,
        OP_DVM_MESSAGE,
        OP_DVM_SYNC,
        OP_DVM_COMPLETE,
        OP_WRITE_BACK,
        OP_WRITE_CLEAN,
        OP_WRITE_EVICT,
        OP_EVICT
      };
    }
  endgroup

  // Read and write responses by the state they grant
  covergroup response_cg with function sample (
      sal_opcode_e opcode, logic is_shared, logic pass_dirty, logic error, logic [8:0] beats
  );
    shared_grant: coverpoint opcode iff (is_shared && !error) {
      bins read_clean = {OP_READ_CLEAN};
      bins read_not_shared_dirty = {OP_READ_NOT_SHARED_DIRTY};
      bins read_shared = {OP_READ_SHARED};
    }
    unique_grant: coverpoint opcode iff (!is_shared && !error) {
      bins read_clean = {OP_READ_CLEAN};
      bins read_not_shared_dirty = {OP_READ_NOT_SHARED_DIRTY};
      bins read_shared = {OP_READ_SHARED};
      bins read_unique = {OP_READ_UNIQUE};
      bins clean_unique = {OP_CLEAN_UNIQUE};
      bins make_unique = {OP_MAKE_UNIQUE};
    }
    dirty_grant: coverpoint opcode iff (pass_dirty && !error) {
      bins read_shared = {OP_READ_SHARED};
      bins read_unique = {OP_READ_UNIQUE};
      bins clean_unique_as_read_unique = {OP_CLEAN_UNIQUE};
    }
    error_response: coverpoint opcode iff (error) {
      bins line_read = {
        OP_READ_NO_SNOOP,
        OP_READ_ONCE,
        OP_READ_CLEAN,
        OP_READ_NOT_SHARED_DIRTY,
        OP_READ_SHARED,
        OP_READ_UNIQUE
      };
      bins dataless = {OP_CLEAN_UNIQUE, OP_MAKE_UNIQUE, OP_CLEAN_SHARED, OP_CLEAN_INVALID, OP_MAKE_INVALID};
      bins dvm = {OP_DVM_MESSAGE, OP_DVM_SYNC, OP_DVM_COMPLETE};
      bins write = {OP_WRITE_NO_SNOOP, OP_WRITE_UNIQUE, OP_WRITE_LINE_UNIQUE};
      bins writeback = {OP_WRITE_BACK, OP_WRITE_CLEAN, OP_WRITE_EVICT, OP_EVICT};
      bins barrier = {OP_BARRIER_MEMORY, OP_BARRIER_SYNC};
    }
    refused_long_read: coverpoint beats iff (error) {bins more_than_one_line = {[5 : 256]};}
  endgroup

  // Snoop opcode crossed with the answer class, legal pairs of Table 16 only
  covergroup snoop_cg with function sample (sal_snoop_op_e snoop, logic [1:0] answer);
    snoop_answer: coverpoint {
      snoop, answer
    } {
      bins read_once_no_data = {{SNP_READ_ONCE, ANSWER_NO_DATA}};
      bins read_once_clean = {{SNP_READ_ONCE, ANSWER_CLEAN}};
      bins read_once_dirty = {{SNP_READ_ONCE, ANSWER_DIRTY}};
      bins read_once_error = {{SNP_READ_ONCE, ANSWER_ERROR}};
      bins read_clean_no_data = {{SNP_READ_CLEAN, ANSWER_NO_DATA}};
      bins read_clean_clean = {{SNP_READ_CLEAN, ANSWER_CLEAN}};
      bins read_clean_dirty = {{SNP_READ_CLEAN, ANSWER_DIRTY}};
      bins read_clean_error = {{SNP_READ_CLEAN, ANSWER_ERROR}};
      bins read_not_shared_dirty_no_data = {{SNP_READ_NOT_SHARED_DIRTY, ANSWER_NO_DATA}};
      bins read_not_shared_dirty_clean = {{SNP_READ_NOT_SHARED_DIRTY, ANSWER_CLEAN}};
      bins read_not_shared_dirty_dirty = {{SNP_READ_NOT_SHARED_DIRTY, ANSWER_DIRTY}};
      bins read_not_shared_dirty_error = {{SNP_READ_NOT_SHARED_DIRTY, ANSWER_ERROR}};
      bins read_shared_no_data = {{SNP_READ_SHARED, ANSWER_NO_DATA}};
      bins read_shared_clean = {{SNP_READ_SHARED, ANSWER_CLEAN}};
      bins read_shared_dirty = {{SNP_READ_SHARED, ANSWER_DIRTY}};
      bins read_shared_error = {{SNP_READ_SHARED, ANSWER_ERROR}};
      bins read_unique_no_data = {{SNP_READ_UNIQUE, ANSWER_NO_DATA}};
      bins read_unique_clean = {{SNP_READ_UNIQUE, ANSWER_CLEAN}};
      bins read_unique_dirty = {{SNP_READ_UNIQUE, ANSWER_DIRTY}};
      bins read_unique_error = {{SNP_READ_UNIQUE, ANSWER_ERROR}};
      bins clean_invalid_no_data = {{SNP_CLEAN_INVALID, ANSWER_NO_DATA}};
      bins clean_invalid_clean = {{SNP_CLEAN_INVALID, ANSWER_CLEAN}};
      bins clean_invalid_dirty = {{SNP_CLEAN_INVALID, ANSWER_DIRTY}};
      bins clean_invalid_error = {{SNP_CLEAN_INVALID, ANSWER_ERROR}};
      bins clean_shared_no_data = {{SNP_CLEAN_SHARED, ANSWER_NO_DATA}};
      bins clean_shared_dirty = {{SNP_CLEAN_SHARED, ANSWER_DIRTY}};
      bins clean_shared_error = {{SNP_CLEAN_SHARED, ANSWER_ERROR}};
      bins make_invalid_no_data = {{SNP_MAKE_INVALID, ANSWER_NO_DATA}};
      bins make_invalid_error = {{SNP_MAKE_INVALID, ANSWER_ERROR}};
      bins dvm_message_no_data = {{SNP_DVM_MESSAGE, ANSWER_NO_DATA}};
      bins dvm_message_error = {{SNP_DVM_MESSAGE, ANSWER_ERROR}};
      bins dvm_sync_no_data = {{SNP_DVM_SYNC, ANSWER_NO_DATA}};
      bins dvm_sync_error = {{SNP_DVM_SYNC, ANSWER_ERROR}};
      bins dvm_complete_no_data = {{SNP_DVM_COMPLETE, ANSWER_NO_DATA}};
    }
  endgroup

  // Race rule 1 per writeback opcode, race rule 2 both ways
  covergroup race_cg with function sample (
      sal_opcode_e opcode, logic invalidated, logic snooped, logic [8:0] beats
  );
    writeback_stale: coverpoint opcode iff (invalidated) {
      bins write_back = {OP_WRITE_BACK};
      bins write_clean = {OP_WRITE_CLEAN};
      bins write_evict = {OP_WRITE_EVICT};
      bins evict = {OP_EVICT};
    }
    writeback_snooped_current: coverpoint opcode iff (snooped && !invalidated) {
      bins write_back = {OP_WRITE_BACK};
      bins write_clean = {OP_WRITE_CLEAN};
      bins write_evict = {OP_WRITE_EVICT};
      bins evict = {OP_EVICT};
    }
    clean_unique_lost: coverpoint beats iff (opcode == OP_CLEAN_UNIQUE && invalidated) {
      bins as_read_unique = {4};
    }
    clean_unique_kept: coverpoint beats iff (opcode == OP_CLEAN_UNIQUE && !invalidated && snooped) {
      bins dataless = {1};
    }
  endgroup

  // Single events: admission rules, barriers, DVM, modes and reset
  covergroup event_cg with function sample (int unsigned index);
    event_hit: coverpoint index {
      bins r1_read_behind_posted_write = {0};
      bins r2_cluster_write_unique_done = {1};
      bins r3_same_id_other_line = {2};
      bins r4_writeback_at_limit_trackers_full = {3};
      bins r5_disable_with_own_sync = {4};
      bins r6_io_second_on_line = {5};
      bins r7_ar_and_aw_together = {6};
      bins r7_aw_waits_for_w_room = {7};
      bins barrier_behind_open_request = {8};
      bins barrier_sync_behind_posted_write = {9};
      bins barrier_from_io = {10};
      bins dvm_sync_to_disabled_target = {11};
      bins mode_to_broadcast_in_traffic = {12};
      bins mode_to_filter_in_traffic = {13};
      bins disable_in_traffic = {14};
      bins reenable = {15};
      bins reset_in_traffic = {16};
      bins reset_first_cycle_access = {17};
      bins reset_during_clear = {18};
    }
  endgroup

  localparam int unsigned EVENT_R1 = 0;
  localparam int unsigned EVENT_R2 = 1;
  localparam int unsigned EVENT_R3 = 2;
  localparam int unsigned EVENT_R4 = 3;
  localparam int unsigned EVENT_R5 = 4;
  localparam int unsigned EVENT_R6 = 5;
  localparam int unsigned EVENT_R7_BOTH = 6;
  localparam int unsigned EVENT_R7_W_ROOM = 7;
  localparam int unsigned EVENT_BARRIER_OPEN = 8;
  localparam int unsigned EVENT_BARRIER_POSTED = 9;
  localparam int unsigned EVENT_BARRIER_IO = 10;
  localparam int unsigned EVENT_DVM_DISABLED = 11;
  localparam int unsigned EVENT_TO_BROADCAST = 12;
  localparam int unsigned EVENT_TO_FILTER = 13;
  localparam int unsigned EVENT_DISABLE = 14;
  localparam int unsigned EVENT_REENABLE = 15;
  localparam int unsigned EVENT_RESET_TRAFFIC = 16;
  localparam int unsigned EVENT_RESET_FIRST = 17;
  localparam int unsigned EVENT_RESET_CLEAR = 18;

  request_cg                  request_cover = new();
  response_cg                 response_cover = new();
  snoop_cg                    snoop_cover = new();
  race_cg                     race_cover = new();
  event_cg                    event_cover = new();

  // ==========================================================================
  // Port views
  // ==========================================================================

  logic       [NUM_PORTS-1:0] ar_fire;
  logic       [NUM_PORTS-1:0] ar_valid;
  sal_ar_t    [NUM_PORTS-1:0] ar;
  logic       [NUM_PORTS-1:0] aw_fire;
  logic       [NUM_PORTS-1:0] aw_valid;
  logic       [NUM_PORTS-1:0] aw_ready;
  sal_aw_t    [NUM_PORTS-1:0] aw;
  logic       [NUM_PORTS-1:0] w_last_fire;
  logic       [NUM_PORTS-1:0] r_fire;
  sal_r_t     [NUM_PORTS-1:0] r;
  logic       [NUM_PORTS-1:0] b_fire;
  sal_b_t     [NUM_PORTS-1:0] b;

  always_comb begin
    for (int port = 0; port < NUM_CLUSTERS; port++) begin
      ar_fire[port] = i_cluster_ar_valid[port] && o_cluster_ar_ready[port];
      ar_valid[port] = i_cluster_ar_valid[port];
      ar[port] = i_cluster_ar[port];
      aw_fire[port] = i_cluster_aw_valid[port] && o_cluster_aw_ready[port];
      aw_valid[port] = i_cluster_aw_valid[port];
      aw_ready[port] = o_cluster_aw_ready[port];
      aw[port] = i_cluster_aw[port];
      w_last_fire[port] = i_cluster_w_valid[port] && o_cluster_w_ready[port] && i_cluster_w[port].last;
      r_fire[port] = o_cluster_r_valid[port] && i_cluster_r_ready[port];
      r[port] = o_cluster_r[port];
      b_fire[port] = o_cluster_b_valid[port] && i_cluster_b_ready[port];
      b[port] = o_cluster_b[port];
    end
    for (int io = 0; io < NUM_IO_PORTS; io++) begin
      ar_fire[NUM_CLUSTERS+io]     = i_io_ar_valid[io] && o_io_ar_ready[io];
      ar_valid[NUM_CLUSTERS+io]    = i_io_ar_valid[io];
      ar[NUM_CLUSTERS+io]          = i_io_ar[io];
      aw_fire[NUM_CLUSTERS+io]     = i_io_aw_valid[io] && o_io_aw_ready[io];
      aw_valid[NUM_CLUSTERS+io]    = i_io_aw_valid[io];
      aw_ready[NUM_CLUSTERS+io]    = o_io_aw_ready[io];
      aw[NUM_CLUSTERS+io]          = i_io_aw[io];
      w_last_fire[NUM_CLUSTERS+io] = i_io_w_valid[io] && o_io_w_ready[io] && i_io_w[io].last;
      r_fire[NUM_CLUSTERS+io]      = o_io_r_valid[io] && i_io_r_ready[io];
      r[NUM_CLUSTERS+io]           = o_io_r[io];
      b_fire[NUM_CLUSTERS+io]      = o_io_b_valid[io] && i_io_b_ready[io];
      b[NUM_CLUSTERS+io]           = o_io_b[io];
    end
  end

  // ==========================================================================
  // Monitor
  // ==========================================================================

  open_request_t                       open_requests       [   NUM_PORTS] [      $];
  sal_snoop_op_e                       snoops_in_flight    [NUM_CLUSTERS] [      $];
  logic          [LINE_ADDR_WIDTH-1:0] mem_write_line      [           2] [MEM_IDS];
  logic                                mem_write_open      [           2] [MEM_IDS];
  logic          [   NUM_CLUSTERS-1:0] sync_open;
  logic          [   NUM_CLUSTERS-1:0] enable_shadow;
  logic                                broadcast_shadow;
  int                                  w_pending           [   NUM_PORTS];
  logic                                rst_n_q;
  logic                                ready_seen;
  int unsigned                         cycles_out_of_reset;

  function automatic int count_open();
    int total = 0;
    for (int port = 0; port < NUM_PORTS; port++) total += open_requests[port].size();
    return total;
  endfunction

  function automatic logic posted_write_open(input logic [LINE_ADDR_WIDTH-1:0] line,
                                             input logic any_line);
    for (int mem = 0; mem < 2; mem++) begin
      for (int id = 0; id < MEM_IDS; id++) begin
        if (mem_write_open[mem][id] && (any_line || mem_write_line[mem][id] == line)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic note_request(input int port, input logic is_write, input sal_addr_chan_t request);
    open_request_t record;
    logic [LINE_ADDR_WIDTH-1:0] line;
    int writebacks;
    int same_line;
    logic same_id_other_line;
    logic line_op;

    line = request.addr[ADDR_WIDTH-1:LINE_OFFSET_WIDTH];
    line_op = is_line_op(request.opcode);
    request_cover.sample(request.opcode, port >= NUM_CLUSTERS);

    writebacks = 0;
    same_line = 0;
    same_id_other_line = 1'b0;
    for (int other = 0; other < NUM_PORTS; other++) begin
      for (int index = 0; index < open_requests[other].size(); index++) begin
        if (is_writeback_op(open_requests[other][index].opcode)) writebacks++;
      end
    end
    for (int index = 0; index < open_requests[port].size(); index++) begin
      if (is_line_op(
              open_requests[port][index].opcode
          ) && open_requests[port][index].line == line) begin
        same_line++;
      end
      if (open_requests[port][index].is_write == is_write && open_requests[port][index].id == request.id &&
          open_requests[port][index].line != line && line_op &&
          is_line_op(
              open_requests[port][index].opcode
          )) begin
        same_id_other_line = 1'b1;
      end
    end

    if (!is_write && line_op && posted_write_open(line, 1'b0)) event_cover.sample(EVENT_R1);
    if (same_id_other_line) event_cover.sample(EVENT_R3);
    if (is_writeback_op(
            request.opcode
        ) && writebacks >= WRITEBACK_LIMIT && count_open() >= NUM_TRACKERS - NUM_RESERVED) begin
      event_cover.sample(EVENT_R4);
    end
    if (port >= NUM_CLUSTERS && line_op && same_line >= IO_LINE_LIMIT) event_cover.sample(EVENT_R6);
    if (request.opcode inside {OP_BARRIER_MEMORY, OP_BARRIER_SYNC}) begin
      for (int index = 0; index < open_requests[port].size(); index++) begin
        if (open_requests[port][index].is_write == is_write && is_line_op(
                open_requests[port][index].opcode
            )) begin
          event_cover.sample(EVENT_BARRIER_OPEN);
          break;
        end
      end
      if (request.opcode == OP_BARRIER_SYNC && posted_write_open('0, 1'b1)) begin
        event_cover.sample(EVENT_BARRIER_POSTED);
      end
      if (port >= NUM_CLUSTERS) event_cover.sample(EVENT_BARRIER_IO);
    end
    if (request.opcode == OP_DVM_SYNC && port < NUM_CLUSTERS) begin
      if ((~enable_shadow & ~(NUM_CLUSTERS'(1) << port)) != '0)
        event_cover.sample(EVENT_DVM_DISABLED);
      sync_open[port] <= 1'b1;
    end

    record.is_write    = is_write;
    record.id          = request.id;
    record.line        = line;
    record.opcode      = request.opcode;
    record.invalidated = 1'b0;
    record.snooped     = 1'b0;
    record.beats       = '0;
    open_requests[port].push_back(record);
  endtask

  task automatic note_response(input int port, input logic is_write,
                               input logic [REQ_ID_WIDTH-1:0] id, input sal_read_resp_t resp,
                               input logic last);
    open_request_t record;
    for (int index = 0; index < open_requests[port].size(); index++) begin
      if (open_requests[port][index].is_write == is_write && open_requests[port][index].id == id) begin
        if (!is_write) open_requests[port][index].beats = open_requests[port][index].beats + 9'd1;
        if (last) begin
          record = open_requests[port][index];
          open_requests[port].delete(index);
          response_cover.sample(record.opcode, resp.is_shared, resp.pass_dirty,
                                resp.resp == RESP_SLVERR, record.beats);
          if (record.opcode == OP_CLEAN_UNIQUE || is_writeback_op(record.opcode)) begin
            race_cover.sample(record.opcode, record.invalidated, record.snooped, record.beats);
          end
          if (port < NUM_CLUSTERS && resp.resp == RESP_OKAY &&
              record.opcode inside {OP_WRITE_UNIQUE, OP_WRITE_LINE_UNIQUE}) begin
            event_cover.sample(EVENT_R2);
          end
        end
        break;
      end
    end
  endtask

  always @(posedge i_clk) begin
    sal_read_resp_t write_resp;

    rst_n_q <= i_rst_n;

    if (!i_rst_n) begin
      if (rst_n_q && count_open() > 0) event_cover.sample(EVENT_RESET_TRAFFIC);
      if (rst_n_q && !ready_seen && cycles_out_of_reset > 1) event_cover.sample(EVENT_RESET_CLEAR);
      for (int port = 0; port < NUM_PORTS; port++) begin
        open_requests[port].delete();
        w_pending[port] = 0;
      end
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) snoops_in_flight[cluster].delete();
      for (int mem = 0; mem < 2; mem++) begin
        for (int id = 0; id < MEM_IDS; id++) mem_write_open[mem][id] <= 1'b0;
      end
      sync_open           <= '0;
      enable_shadow       <= '1;
      broadcast_shadow    <= 1'b0;
      ready_seen          <= 1'b0;
      cycles_out_of_reset <= 0;
    end else begin
      cycles_out_of_reset <= cycles_out_of_reset + 1;

      // First cycle after the filter clear
      if (!ready_seen && (o_cluster_ar_ready != '0 || o_io_ar_ready != '0 || o_cluster_aw_ready != '0 ||
                          o_io_aw_ready != '0)) begin
        ready_seen <= 1'b1;
        if (ar_fire != '0 || aw_fire != '0) event_cover.sample(EVENT_RESET_FIRST);
      end

      // Admission rule R7
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (ar_fire[port] && aw_fire[port]) begin
          event_cover.sample(EVENT_R7_BOTH);
        end
        if (aw_valid[port] && !aw_ready[port] && w_pending[port] >= 4)
          event_cover.sample(EVENT_R7_W_ROOM);
      end

      // Requests
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (ar_fire[port]) note_request(port, 1'b0, ar[port]);
        if (aw_fire[port]) begin
          note_request(port, 1'b1, aw[port]);
          if (carries_w(aw[port].opcode)) w_pending[port] = w_pending[port] + 1;
        end
        if (w_last_fire[port]) w_pending[port] = w_pending[port] - 1;
      end

      // Responses
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (r_fire[port]) note_response(port, 1'b0, r[port].id, r[port].resp, r[port].last);
        if (b_fire[port]) begin
          write_resp = '0;
          write_resp.resp = b[port].resp;
          note_response(port, 1'b1, b[port].id, write_resp, 1'b1);
        end
      end

      // Snoops and their answers
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
        if (i_cluster_cr_valid[cluster] && o_cluster_cr_ready[cluster] && snoops_in_flight[cluster].size() > 0) begin
          sal_snoop_resp_t answer;
          logic [1:0] answer_class;
          answer = i_cluster_cr[cluster].resp;
          if (answer.error) answer_class = ANSWER_ERROR;
          else if (answer.data_transfer && answer.pass_dirty) answer_class = ANSWER_DIRTY;
          else if (answer.data_transfer) answer_class = ANSWER_CLEAN;
          else answer_class = ANSWER_NO_DATA;
          snoop_cover.sample(snoops_in_flight[cluster][0], answer_class);
          if (snoops_in_flight[cluster][0] == SNP_DVM_COMPLETE) sync_open[cluster] <= 1'b0;
          void'(snoops_in_flight[cluster].pop_front());
        end
        if (o_cluster_ac_valid[cluster] && i_cluster_ac_ready[cluster]) begin
          snoops_in_flight[cluster].push_back(o_cluster_ac[cluster].snoop);
          for (int index = 0; index < open_requests[cluster].size(); index++) begin
            if (is_line_op(
                    open_requests[cluster][index].opcode
                ) && open_requests[cluster][index].line ==
                    o_cluster_ac[cluster].addr[ADDR_WIDTH-1:LINE_OFFSET_WIDTH] &&
                    o_cluster_ac[cluster].snoop < SNP_DVM_MESSAGE) begin
              open_requests[cluster][index].snooped = 1'b1;
              if (is_invalidating(o_cluster_ac[cluster].snoop))
                open_requests[cluster][index].invalidated = 1'b1;
            end
          end
        end
      end

      // Posted and requester writes at memory
      for (int mem = 0; mem < 2; mem++) begin
        if (i_mem_b_valid[mem] && o_mem_b_ready[mem]) mem_write_open[mem][i_mem_b[mem].id] <= 1'b0;
        if (o_mem_aw_valid[mem] && i_mem_aw_ready[mem]) begin
          mem_write_open[mem][o_mem_aw[mem].id] <= 1'b1;
          mem_write_line[mem][o_mem_aw[mem].id] <= o_mem_aw[mem].addr[ADDR_WIDTH-1:LINE_OFFSET_WIDTH];
        end
      end

      // Register writes
      if (i_apb_psel && i_apb_penable && i_apb_pwrite && o_apb_pready) begin
        if (i_apb_paddr == REG_MODE) begin
          if (i_apb_pwdata[0] != broadcast_shadow && count_open() > 0) begin
            event_cover.sample(i_apb_pwdata[0] ? EVENT_TO_BROADCAST : EVENT_TO_FILTER);
          end
          broadcast_shadow <= i_apb_pwdata[0];
        end
        if (i_apb_paddr == REG_CLUSTER_EN) begin
          for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
            if (enable_shadow[cluster] && !i_apb_pwdata[cluster]) begin
              if (count_open() > 0) event_cover.sample(EVENT_DISABLE);
              if (sync_open[cluster]) event_cover.sample(EVENT_R5);
            end
            if (!enable_shadow[cluster] && i_apb_pwdata[cluster])
              event_cover.sample(EVENT_REENABLE);
          end
          enable_shadow <= i_apb_pwdata[NUM_CLUSTERS-1:0];
        end
      end
    end
  end
endmodule
