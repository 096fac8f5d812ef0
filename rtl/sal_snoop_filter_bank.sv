// ============================================================================
// sal_snoop_filter_bank.sv : one snoop filter bank, read-modify-write pipeline
// ============================================================================

module sal_snoop_filter_bank
  import sal_pkg::*;
#(
    parameter int NUM_CLUSTERS = 4,
    parameter int NUM_PORTS    = 7,
    parameter int NUM_TRACKERS = 64,
    parameter int SF_SETS      = 2048,
    parameter int SF_WAYS      = 16,
    parameter int BANK_INDEX   = 0
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    output logic                                 o_clear_done,
    input  logic                                 i_broadcast_mode,
    input  logic             [ NUM_CLUSTERS-1:0] i_in_domain,
    input  logic                                 i_request_valid,
    output logic                                 o_request_ready,
    input  sal_sf_request_t                      i_request,
    input  logic                                 i_cancel,
    output logic                                 o_lookup_valid,
    output logic             [TRACKER_WIDTH-1:0] o_lookup_tracker,
    output logic                                 o_response_valid,
    output sal_sf_response_t                     o_response,
    output logic                                 o_victim_valid,
    output sal_victim_t                          o_victim,
    input  logic                                 i_victim_grant,
    input  logic                                 i_victim_placed
);

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam int SET_BITS = $clog2(SF_SETS);
  localparam int ROW_BITS = SET_BITS - 1;
  localparam int BANK_ROWS = SF_SETS / 2;
  localparam int TAG_WIDTH = LINE_ADDR_WIDTH - SET_BITS;
  localparam int WAY_BITS = SF_WAYS > 1 ? $clog2(SF_WAYS) : 1;
  localparam int CLUSTER_BITS = NUM_CLUSTERS > 1 ? $clog2(NUM_CLUSTERS) : 1;
  localparam int ENTRY_WIDTH = TAG_WIDTH + NUM_CLUSTERS + 1;
  localparam int ROW_WIDTH = ENTRY_WIDTH * SF_WAYS;
  localparam int CLOSED_SLOTS = 2;

  localparam logic [ROW_BITS-1:0] LAST_ROW = ROW_BITS'(BANK_ROWS - 1);
  localparam logic [WAY_BITS-1:0] LAST_WAY = WAY_BITS'(SF_WAYS - 1);
  localparam logic [CLUSTER_BITS-1:0] LAST_CLUSTER = CLUSTER_BITS'(NUM_CLUSTERS - 1);

  typedef struct packed {
    logic [TAG_WIDTH-1:0]    tag;
    logic [NUM_CLUSTERS-1:0] presence;
    logic                    unique_hint;
  } entry_t;

  typedef entry_t [SF_WAYS-1:0] row_t;

  // ==========================================================================
  // Opcode classes
  // ==========================================================================

  function automatic logic is_shared_read(sal_opcode_e opcode);
    return opcode inside {OP_READ_SHARED, OP_READ_CLEAN, OP_READ_NOT_SHARED_DIRTY};
  endfunction

  function automatic logic is_unique_request(sal_opcode_e opcode);
    return opcode inside {OP_READ_UNIQUE, OP_CLEAN_UNIQUE, OP_MAKE_UNIQUE};
  endfunction

  function automatic logic is_one_holder_read(sal_opcode_e opcode);
    return opcode inside {OP_READ_ONCE, OP_READ_CLEAN, OP_READ_NOT_SHARED_DIRTY, OP_READ_SHARED};
  endfunction

  function automatic logic is_write_unique(sal_opcode_e opcode);
    return opcode inside {OP_WRITE_UNIQUE, OP_WRITE_LINE_UNIQUE};
  endfunction

  function automatic logic is_invalidating_maintenance(sal_opcode_e opcode);
    return opcode inside {OP_CLEAN_INVALID, OP_MAKE_INVALID};
  endfunction

  function automatic logic is_requester_eviction(sal_opcode_e opcode);
    return opcode inside {OP_WRITE_BACK, OP_WRITE_EVICT, OP_EVICT};
  endfunction

  function automatic logic is_snooping(sal_opcode_e opcode);
    return !is_writeback_op(opcode) && !is_non_snooping_op(opcode) && !is_mbd_op(opcode);
  endfunction

  // ==========================================================================
  // Clear after reset
  // ==========================================================================

  logic                clearing_r;
  logic [ROW_BITS-1:0] clear_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r  <= 1'b1;
      clear_row_r <= '0;
    end else if (clearing_r) begin
      clear_row_r <= clear_row_r + 1'b1;
      if (clear_row_r == LAST_ROW) begin
        clearing_r <= 1'b0;
      end
    end
  end

  assign o_clear_done = !clearing_r;

  // ==========================================================================
  // Pipeline state
  // ==========================================================================

  // Hold slot for an op that could not read its row in the cycle it arrived
  logic                            hold_valid_r;
  logic                            hold_fresh_r;
  sal_sf_request_t                 hold_op_r;

  // Decide stage: the row read last cycle is on the RAM output
  logic                            decide_valid_r;
  logic                            decide_fresh_r;
  sal_sf_request_t                 decide_op_r;
  logic            [ ROW_BITS-1:0] decide_row;
  logic            [TAG_WIDTH-1:0] decide_tag;

  assign decide_row = decide_op_r.line[SET_BITS-1:1];
  assign decide_tag = decide_op_r.line[LINE_ADDR_WIDTH-1:SET_BITS];

  // Pending write, which takes the RAM ahead of any read
  logic                                             write_valid_r;
  logic            [    ROW_BITS-1:0]               write_row_r;
  row_t                                             write_data_r;

  // Sets closed to reads while their victims wait to be placed
  logic            [CLOSED_SLOTS-1:0]               closed_valid_r;
  logic            [CLOSED_SLOTS-1:0][ROW_BITS-1:0] closed_row_r;
  logic                                             closed_head_r;
  logic                                             closed_tail_r;

  // Rotating pointers
  logic            [    WAY_BITS-1:0]               victim_pointer_r;
  logic            [CLUSTER_BITS-1:0]               holder_pointer_r;

  // ==========================================================================
  // Read launch
  // ==========================================================================

  logic                                             accept;
  logic                                             hold_cancelled;
  logic                                             candidate_valid;
  sal_sf_request_t                                  candidate;
  logic            [    ROW_BITS-1:0]               candidate_row;
  logic                                             candidate_closed;
  logic                                             candidate_blocked;
  logic                                             launch;
  logic                                             decide_cancelled;

  assign o_request_ready  = !clearing_r && !hold_valid_r;
  assign accept           = i_request_valid && o_request_ready;

  assign hold_cancelled   = hold_valid_r && hold_fresh_r && i_cancel;
  assign decide_cancelled = decide_valid_r && decide_fresh_r && i_cancel;

  assign candidate_valid  = hold_valid_r ? !hold_cancelled : accept;
  assign candidate        = hold_valid_r ? hold_op_r : i_request;
  assign candidate_row    = candidate.line[SET_BITS-1:1];

  always_comb begin
    candidate_closed = 1'b0;
    for (int slot = 0; slot < CLOSED_SLOTS; slot++) begin
      if (closed_valid_r[slot] && closed_row_r[slot] == candidate_row) begin
        candidate_closed = 1'b1;
      end
    end
  end

  // A same-set op in the decide stage has not written yet, so the read waits
  // rather than forwarding; this also keeps a victim's set from being read
  // before it is closed.
  assign candidate_blocked = write_valid_r || candidate_closed ||
                             (decide_valid_r && decide_row == candidate_row);

  assign launch = candidate_valid && !candidate_blocked;

  assign o_lookup_valid = launch;
  assign o_lookup_tracker = candidate.tracker;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      hold_fresh_r <= 1'b0;
    end else if (hold_valid_r) begin
      hold_valid_r <= !hold_cancelled && !launch;
      hold_fresh_r <= 1'b0;
    end else begin
      hold_valid_r <= accept && !launch;
      hold_fresh_r <= accept && !launch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      hold_op_r <= i_request;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decide_valid_r <= 1'b0;
      decide_fresh_r <= 1'b0;
    end else begin
      decide_valid_r <= launch;
      decide_fresh_r <= launch && !hold_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (launch) begin
      decide_op_r <= candidate;
    end
  end

  // ==========================================================================
  // Row RAM
  // ==========================================================================

  logic                ram_enable;
  logic                ram_write;
  logic [ROW_BITS-1:0] ram_address;
  row_t                ram_write_data;
  row_t                ram_read_data;

  always_comb begin
    ram_enable     = 1'b0;
    ram_write      = 1'b0;
    ram_address    = candidate_row;
    ram_write_data = write_data_r;
    if (clearing_r) begin
      ram_enable     = 1'b1;
      ram_write      = 1'b1;
      ram_address    = clear_row_r;
      ram_write_data = '0;
    end else if (write_valid_r) begin
      ram_enable  = 1'b1;
      ram_write   = 1'b1;
      ram_address = write_row_r;
    end else if (launch) begin
      ram_enable = 1'b1;
    end
  end

  sal_ram_sp #(
      .DEPTH(BANK_ROWS),
      .WIDTH(ROW_WIDTH)
  ) u_row_ram (
      .i_clk       (i_clk),
      .i_enable    (ram_enable),
      .i_write     (ram_write),
      .i_address   (ram_address),
      .i_write_data(ram_write_data),
      .o_read_data (ram_read_data)
  );

  // ==========================================================================
  // Compare
  // ==========================================================================

  logic [NUM_CLUSTERS-1:0] requester;
  logic [     SF_WAYS-1:0] hit_ways;
  logic [     SF_WAYS-1:0] free_ways;
  logic                    hit;
  logic [    WAY_BITS-1:0] hit_way;
  logic                    free_found;
  logic [    WAY_BITS-1:0] free_way;

  always_comb begin
    requester = '0;
    if (32'(decide_op_r.port) < NUM_CLUSTERS) begin
      requester[decide_op_r.port[CLUSTER_BITS-1:0]] = 1'b1;
    end
  end

  always_comb begin
    for (int way = 0; way < SF_WAYS; way++) begin
      hit_ways[way]  = ram_read_data[way].tag == decide_tag && ram_read_data[way].presence != '0;
      free_ways[way] = (ram_read_data[way].presence & i_in_domain) == '0;
    end
  end

  always_comb begin
    hit        = 1'b0;
    hit_way    = '0;
    free_found = 1'b0;
    free_way   = '0;
    for (int way = SF_WAYS - 1; way >= 0; way--) begin
      if (hit_ways[way]) begin
        hit     = 1'b1;
        hit_way = WAY_BITS'(way);
      end
      if (free_ways[way]) begin
        free_found = 1'b1;
        free_way   = WAY_BITS'(way);
      end
    end
  end

  // ==========================================================================
  // Decide
  // ==========================================================================

  sal_opcode_e                    opcode;
  entry_t                         old_entry;
  entry_t                         new_entry;
  logic        [   TAG_WIDTH-1:0] victim_tag;
  logic        [NUM_CLUSTERS-1:0] victim_presence;
  logic                           allocating;
  logic                           allocate;
  logic                           needs_victim;
  logic                           retry;
  logic        [    WAY_BITS-1:0] way;
  logic        [NUM_CLUSTERS-1:0] present;
  logic        [NUM_CLUSTERS-1:0] holders;
  logic        [NUM_CLUSTERS-1:0] remaining;
  logic        [NUM_CLUSTERS-1:0] all_targets;
  logic        [NUM_CLUSTERS-1:0] targets;
  logic        [NUM_CLUSTERS-1:0] second_targets;
  logic                           one_holder;
  logic        [CLUSTER_BITS-1:0] picked;
  logic                           row_changed;
  row_t                           new_row;
  logic                           decided;

  assign opcode          = decide_op_r.opcode;
  assign allocating      = (is_shared_read(opcode) || is_unique_request(opcode)) && requester != '0;

  assign way             = hit ? hit_way : free_found ? free_way : victim_pointer_r;
  assign old_entry       = ram_read_data[way];
  assign victim_tag      = ram_read_data[victim_pointer_r].tag;
  assign victim_presence = ram_read_data[victim_pointer_r].presence;

  assign allocate        = allocating && !hit;
  assign needs_victim    = allocate && !free_found;
  assign retry           = needs_victim && (!i_victim_grant || closed_valid_r == '1);

  assign present         = hit ? old_entry.presence : '0;
  assign holders         = present & i_in_domain & ~requester;

  // Entry after the write
  always_comb begin
    new_entry = old_entry;
    if (allocate) begin
      new_entry.tag         = decide_tag;
      new_entry.presence    = requester;
      new_entry.unique_hint = 1'b1;
    end else if (hit) begin
      if (is_shared_read(opcode) && allocating) begin
        new_entry.presence    = old_entry.presence | requester;
        new_entry.unique_hint = holders == '0;
      end else if (is_unique_request(opcode) && allocating) begin
        new_entry.presence    = requester;
        new_entry.unique_hint = 1'b1;
      end else if (is_write_unique(opcode)) begin
        new_entry.presence    = old_entry.presence & requester;
        new_entry.unique_hint = 1'b0;
      end else if (is_invalidating_maintenance(opcode)) begin
        new_entry.presence = old_entry.presence & requester;
      end else if (is_requester_eviction(opcode)) begin
        new_entry.presence = old_entry.presence & ~requester;
      end
      if (new_entry.presence == '0) begin
        new_entry.unique_hint = 1'b0;
      end
    end
  end

  assign remaining = new_entry.presence & i_in_domain & ~requester;

  always_comb begin
    new_row      = ram_read_data;
    new_row[way] = new_entry;
  end

  assign row_changed = (hit || allocate) && new_entry != old_entry;

  // Snoop targets
  assign all_targets = !is_snooping(
      opcode
  ) ? '0 : i_broadcast_mode ? i_in_domain & ~requester : holders;

  assign one_holder = !i_broadcast_mode && is_one_holder_read(
      opcode
  ) && !old_entry.unique_hint && holders != '0;

  // First holder at or after the pointer
  always_comb begin
    logic                    found;
    logic [CLUSTER_BITS-1:0] index;
    found  = 1'b0;
    picked = '0;
    index  = holder_pointer_r;
    for (int step = 0; step < NUM_CLUSTERS; step++) begin
      if (!found && holders[index]) begin
        found  = 1'b1;
        picked = index;
      end
      index = index == LAST_CLUSTER ? '0 : index + 1'b1;
    end
  end

  always_comb begin
    targets        = all_targets;
    second_targets = '0;
    if (one_holder) begin
      targets         = '0;
      targets[picked] = 1'b1;
      second_targets  = holders & ~targets;
    end
  end

  assign decided = decide_valid_r && !decide_cancelled;

  // ==========================================================================
  // Response, victim and write-back registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_response_valid <= 1'b0;
      o_victim_valid   <= 1'b0;
      write_valid_r    <= 1'b0;
    end else begin
      o_response_valid <= decided;
      o_victim_valid   <= decided && needs_victim && !retry;
      write_valid_r    <= decided && !retry && row_changed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (decided) begin
      o_response.tracker           <= decide_op_r.tracker;
      o_response.retry             <= retry;
      o_response.requester_present <= (present & requester) != '0;
      o_response.holders           <= MAX_CLUSTERS'(holders);
      o_response.unique_hint       <= hit && old_entry.unique_hint;
      o_response.targets           <= MAX_CLUSTERS'(targets);
      o_response.second_targets    <= MAX_CLUSTERS'(second_targets);
      o_response.grant_shared      <= remaining != '0;

      o_victim.cause               <= decide_op_r.tracker;
      o_victim.line                <= {victim_tag, decide_row, 1'(BANK_INDEX)};
      o_victim.holders             <= MAX_CLUSTERS'(victim_presence & i_in_domain);

      write_row_r                  <= decide_row;
      write_data_r                 <= new_row;
    end
  end

  // ==========================================================================
  // Pointers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      victim_pointer_r <= '0;
      holder_pointer_r <= '0;
    end else if (decided && !retry) begin
      if (needs_victim) begin
        victim_pointer_r <= victim_pointer_r == LAST_WAY ? '0 : victim_pointer_r + 1'b1;
      end
      if (one_holder) begin
        holder_pointer_r <= picked == LAST_CLUSTER ? '0 : picked + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Closed sets
  // ==========================================================================

  logic close_set;

  assign close_set = decided && needs_victim && !retry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_valid_r <= '0;
      closed_head_r  <= 1'b0;
      closed_tail_r  <= 1'b0;
    end else begin
      if (close_set) begin
        closed_valid_r[closed_tail_r] <= 1'b1;
        closed_row_r[closed_tail_r]   <= decide_row;
        closed_tail_r                 <= !closed_tail_r;
      end
      if (i_victim_placed) begin
        closed_valid_r[closed_head_r] <= 1'b0;
        closed_head_r                 <= !closed_head_r;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (SF_SETS >= 4 && (1 << SET_BITS) == SF_SETS)
    else $fatal(1, "sal_snoop_filter_bank: SF_SETS must be a power of two, at least 4");
    assert (SF_WAYS >= 1 && (1 << $clog2(SF_WAYS)) == SF_WAYS)
    else $fatal(1, "sal_snoop_filter_bank: SF_WAYS must be a power of two");
    assert (NUM_CLUSTERS <= MAX_CLUSTERS && NUM_TRACKERS <= MAX_TRACKERS)
    else $fatal(1, "sal_snoop_filter_bank: too many clusters or trackers");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_request_valid && !o_request_ready |=> i_request_valid && $stable(
      i_request
  ))
  else $error("sal_snoop_filter_bank: op changed before it was accepted");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_request_valid |-> i_request.line[0] == 1'(BANK_INDEX))
  else $error("sal_snoop_filter_bank: op sent to the wrong bank");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_request_valid |-> 32'(i_request.tracker) < NUM_TRACKERS && 32'(i_request.port) < NUM_PORTS)
  else $error("sal_snoop_filter_bank: op tracker or port out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cancel |-> $past(accept))
  else $error("sal_snoop_filter_bank: cancel without an op accepted last cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide_valid_r |-> $onehot0(hit_ways))
  else $error("sal_snoop_filter_bank: line present in two ways");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_valid_r && launch))
  else $error("sal_snoop_filter_bank: read launched over a pending write");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_victim_placed |-> closed_valid_r[closed_head_r] || o_victim_valid)
  else $error("sal_snoop_filter_bank: victim placed with none outstanding");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_victim_valid |-> o_response_valid && !o_response.retry && o_victim.holders != '0)
  else $error("sal_snoop_filter_bank: victim without a matching response");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_response_valid |-> $onehot0(
      o_response.targets
  ) || o_response.second_targets == '0)
  else $error("sal_snoop_filter_bank: second round after a multi-target first round");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_response_valid |-> (o_response.targets & o_response.second_targets) == '0)
  else $error("sal_snoop_filter_bank: second round repeats a first-round target");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decided && allocating && new_entry.unique_hint |->
        $countones(
      new_entry.presence & i_in_domain
  ) <= 1)
  else $error("sal_snoop_filter_bank: unique hint granted on a shared entry");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clearing_r |-> !i_request_valid || !o_request_ready)
  else $error("sal_snoop_filter_bank: op accepted during the clear");
`endif

endmodule
