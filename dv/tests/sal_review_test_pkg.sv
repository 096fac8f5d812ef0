// ============================================================================
// sal_review_test_pkg.sv : directed tests for the design review cases
// ============================================================================

package sal_review_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_test_pkg::*;

  // ==========================================================================
  // Full-size configuration
  // ==========================================================================

  localparam int NUM_TRACKERS = 64;
  localparam int NUM_RESERVED = 8;
  localparam int NUM_VICTIM_RESERVED = 2;
  localparam int SF_SETS = 2048;
  localparam int SF_WAYS = 16;
  localparam int MEM_WRITE_IDS = 16;
  localparam int IO_LINE_LIMIT = 1;
  // Admission of a woken held request, t_A of section 6.2 with seven ports
  localparam int HELD_ADMIT_CYCLES = 12;

  // ==========================================================================
  // Progress bounds
  // ==========================================================================

  // Memory and snoops answer within 32 cycles, as in the hammer conditions
  // of the Salado-HN Interface Specification, section 6.3
  localparam int ADMISSION_WAIT = 30;
  localparam int MEMORY_LATENCY = 32;
  localparam int SNOOP_LATENCY = 32;
  localparam int ACK_DELAY = 4;
  localparam int MISS_LATENCY = 6;
  localparam int HAMMER_BOUND = 1940;

  // Section 6.2: t_A, then S for K lines in use, K_M of them with memory
  // traffic and O outstanding requests per port, then T = (N + 1) x (S + t_A)
  function automatic int admission_wait();
    return 3 + (NUM_PORTS - 1) + NUM_IO_PORTS;
  endfunction

  function automatic int service_time(int lines, int memory_lines, int outstanding);
    int lookup = 3 + 2 * (lines - 1);
    int snoop_round = (lines - 1) + 2 + SNOOP_LATENCY;
    int memory_access = (memory_lines - 1) + 6 + MEMORY_LATENCY;
    int snoops_or_write = 2 * snoop_round > MEMORY_LATENCY ? 2 * snoop_round : MEMORY_LATENCY;
    return lookup + snoops_or_write + memory_access + 4 * outstanding + ACK_DELAY;
  endfunction

  function automatic int progress_bound(int lines, int memory_lines, int outstanding);
    int predecessors = NUM_CLUSTERS + NUM_IO_PORTS * (IO_LINE_LIMIT + 1) - 1;
    return (predecessors + 1) * (service_time(lines, memory_lines, outstanding) + admission_wait());
  endfunction

  // The formula must give Table 28 for the terms of Table 27
  function automatic void check_bound_formula();
    int bound = progress_bound(8, 10, 8);
    if (bound != HAMMER_BOUND)
      tb_fail($sformatf(
              "the bound formula gives %0d for the hammer terms, not %0d", bound, HAMMER_BOUND));
  endfunction

  // ==========================================================================
  // Types and helpers
  // ==========================================================================

  localparam bit [7:0] SYNC_ID = 8'h20;

  typedef enum int {
    HOLD_WRITE_IDS,
    HOLD_W_READY
  } memory_hold_e;

  typedef enum int {
    CLEAR_AFTER_RESPONSE,
    CLEAR_BEFORE_FORWARD,
    CLEAR_AFTER_FORWARD
  } clear_point_e;

  function automatic line_t set_line(int set, int tag);
    return line_t'(longint'(tag) * SF_SETS + longint'(set));
  endfunction

  function automatic int io_port(int io);
    return NUM_CLUSTERS + io;
  endfunction

  function automatic sal_tb_request new_request(int port, sal_opcode_e opcode, line_t line,
                                                bit [7:0] id, int first_beat = 0,
                                                int last_beat = BEATS_PER_LINE - 1);
    sal_tb_request request = new(port, opcode, line, first_beat, last_beat);
    request.id = id;
    return request;
  endfunction

  // Evict or write back whatever the cluster still holds of the line
  task automatic give_back(sal_tb_env env, int cluster, line_t line);
    cache_state_e state = env.cluster[cluster].state_of(line);
    sal_opcode_e  opcode = is_dirty_state(state) ? OP_WRITE_BACK : OP_EVICT;
    if (state != STATE_I) env.transact(env.cluster[cluster].make_request(opcode, line));
  endtask

  function automatic string progress_name(bit done);
    if (done) return "answered";
    return "waiting";
  endfunction

  // One transaction that ends after the filter clear, so that timing starts
  // from an open block
  task automatic settle(sal_tb_env env);
    env.transact(new_request(io_port(2), OP_READ_NO_SNOOP, 34'h0_0FFF, 8'h0));
  endtask

  // A posted write may leave after the response, so wait for it at the port
  task automatic wait_line_written(sal_tb_env env, line_t line, int writes_before);
    longint start_edge = current_edge;
    int     writes = memory_writes_of(env, line);
    while (writes <= writes_before) begin
      env.wait_edges(1);
      writes = memory_writes_of(env, line);
      check_timeout(start_edge, 2000, $sformatf("line 0x%0h was not written to memory", line));
    end
  endtask

  function automatic void check_timeout(longint start_edge, int limit, string what);
    if (current_edge - start_edge > longint'(limit))
      tb_fail($sformatf("%s within %0d cycles", what, limit));
  endfunction

  function automatic void expect_data(sal_tb_request request, line_data_t expected, string what);
    for (int beat = request.first_beat; beat <= request.last_beat; beat++) begin
      logic [DATA_WIDTH-1:0] seen = beat_of(request.read_data, beat);
      logic [DATA_WIDTH-1:0] wanted = beat_of(expected, beat);
      if (seen != wanted) begin
        tb_note($sformatf("beat %0d got 0x%h expected 0x%h", beat, seen, wanted));
        tb_fail($sformatf("%s: %s returned the wrong data", what, request.describe()));
      end
    end
  endfunction

  function automatic sal_tb_mem_read find_memory_read(sal_tb_env env, line_t line, int from);
    for (int index = from; index < env.memory.read_log.size(); index++)
    if (env.memory.read_log[index].line == line) return env.memory.read_log[index];
    return null;
  endfunction

  function automatic sal_tb_snoop find_snoop_op(sal_tb_env env, int cluster, sal_snoop_op_e op,
                                                int from);
    for (int index = from; index < env.cluster[cluster].snoop_log.size(); index++)
    if (env.cluster[cluster].snoop_log[index].op == op)
      return env.cluster[cluster].snoop_log[index];
    return null;
  endfunction

  task automatic wait_issued(sal_tb_env env, sal_tb_request request, int limit = 5000);
    longint start_edge = current_edge;
    while (!request.issued) begin
      env.wait_edges(1);
      check_timeout(start_edge, limit, $sformatf("%s not accepted", request.describe()));
    end
  endtask

  task automatic wait_answered(sal_tb_env env, int cluster, line_t line, int from,
                               output sal_tb_snoop snoop);
    longint start_edge = current_edge;
    snoop = null;
    while (snoop == null || !snoop.answered) begin
      env.wait_edges(1);
      snoop = find_snoop(env, cluster, line, from);
      check_timeout(start_edge, 3000, $sformatf(
                    "C%0d answered no snoop to line 0x%0h", cluster, line));
    end
  endtask

  // ==========================================================================
  // Posted write before line release (rule R1)
  // ==========================================================================

  // Every write ID of one memory port is taken by a WriteNoSnoop from IO2
  // whose B is held, so the next write to that port cannot be issued.
  task automatic occupy_write_ids(sal_tb_env env, int mem_port, output sal_tb_request writes[$]);
    longint start_edge;

    writes.delete();
    env.memory.b_valid_percent = 0;
    for (int index = 0; index < MEM_WRITE_IDS; index++) begin
      int            offset = 2 * index + mem_port;
      line_t         line = 34'h0_A100 + line_t'(offset);
      sal_tb_request request = new_request(io_port(2), OP_WRITE_NO_SNOOP, line, 8'(index));
      request.write_data   = env.io[2].rng.line_data();
      request.write_strobe = '1;
      env.io[2].submit(request);
      writes.push_back(request);
    end

    start_edge = current_edge;
    while (env.memory.responses[mem_port].size() < MEM_WRITE_IDS) begin
      env.wait_edges(1);
      check_timeout(start_edge, 3000, $sformatf(
                    "memory port %0d did not take %0d writes", mem_port, MEM_WRITE_IDS));
    end
  endtask

  task automatic release_memory(sal_tb_env env);
    env.memory.b_valid_percent = 100;
    env.memory.w_ready_percent = 100;
  endtask

  // C0 holds the line dirty. A first read takes the dirty data without
  // taking ownership, so the home owes a posted write that the memory port
  // cannot take yet. A ReadOnce from IO1 follows and no cache supplies data.
  task automatic posted_write_case(sal_tb_env env, line_t line, memory_hold_e hold, int first_port);
    sal_tb_request blockers          [$];
    sal_tb_request first;
    sal_tb_request second;
    sal_tb_snoop   snoop;
    line_data_t    dirty;
    longint        start_edge;
    int            log_start;
    int            reads_before;
    int            second_reads;
    string         first_progress;
    string         second_progress;
    int            hold_cycles = 400;

    env.cluster[0].policy             = SNOOP_POLICY_PASS;
    env.cluster[0].clean_data_percent = 70;
    make_unique(env, 0, line, 1'b1);
    dirty = env.cluster[0].data_of(line);

    if (hold == HOLD_WRITE_IDS) occupy_write_ids(env, int'(line[0]), blockers);
    else env.memory.w_ready_percent = 0;

    // First read, answered with PassDirty
    log_start = env.cluster[0].snoop_log.size();
    if (first_port < NUM_CLUSTERS)
      first = env.cluster[first_port].make_request(OP_READ_CLEAN, line);
    else first = new_request(first_port, OP_READ_ONCE, line, 8'h1);
    env.port[first_port].submit(first);
    wait_answered(env, 0, line, log_start, snoop);
    if (!snoop.resp.pass_dirty) tb_fail("C0 kept its dirty line, so no posted write was owed");

    // From here no cache returns clean data
    env.cluster[0].policy             = SNOOP_POLICY_RANDOM;
    env.cluster[0].clean_data_percent = 0;

    // Second read once the first is answered, or when the hold runs out
    start_edge                        = current_edge;
    while (!(first.done && (first_port >= NUM_CLUSTERS || first.acked)) &&
           current_edge - start_edge < longint'(hold_cycles))
      env.wait_edges(1);
    reads_before = memory_reads_of(env, line);
    second       = new_request(io_port(1), OP_READ_ONCE, line, 8'h2);
    env.io[1].submit(second);
    env.wait_edges(hold_cycles);
    first_progress  = progress_name(first.done);
    second_progress = progress_name(second.done);
    tb_note($sformatf(
            "%s: first read %s, second read %s after %0d cycles",
            hold.name(),
            first_progress,
            second_progress,
            hold_cycles
            ));

    release_memory(env);
    env.wait_acked(first);
    env.wait_done(second);
    foreach (blockers[index]) env.wait_done(blockers[index]);

    expect_data(first, dirty, "first read of the dirty line");
    expect_data(second, dirty, "read behind the posted write");
    second_reads = memory_reads_of(env, line) - reads_before;
    tb_note($sformatf(
            "%s answered %0d cycles after issue, %0d memory reads of the line",
            second.describe(),
            second.done_edge - second.issue_edge,
            second_reads
            ));

    env.wait_idle();
    if (dirty_owners(env, line) == 0 && env.memory.peek(line) != dirty)
      tb_fail($sformatf("the dirty data of line 0x%0h never reached memory", line));
  endtask

  task automatic test_posted_write_before_release(sal_tb_env env);
    env.cluster[1].policy             = SNOOP_POLICY_RANDOM;
    env.cluster[1].clean_data_percent = 0;
    start(env);

    posted_write_case(env, 34'h0_A001, HOLD_WRITE_IDS, io_port(0));
    posted_write_case(env, 34'h0_A002, HOLD_W_READY, io_port(0));
    posted_write_case(env, 34'h0_A003, HOLD_WRITE_IDS, 1);
    posted_write_case(env, 34'h0_A004, HOLD_W_READY, 1);
    env.finish();
  endtask

  // ==========================================================================
  // WriteUnique that keeps the writer's copy (rule R2)
  // ==========================================================================

  // The cluster model drops its copy on WriteUnique. The ACE state model also
  // lets a SharedClean writer keep it with the written bytes merged in, which
  // is done here by hand once the write has completed.
  task automatic write_keeping_copy(sal_tb_env env, int cluster, line_t line, sal_opcode_e opcode);
    sal_tb_cache_line record = env.cluster[cluster].line_record(line);
    line_data_t       original = record.data;
    sal_tb_request    request;

    if (record.state != STATE_SC)
      tb_fail($sformatf("C%0d holds line 0x%0h in %s, not SC", cluster, line, record.state.name()));
    request = env.cluster[cluster].make_request(opcode, line);
    env.transact(request);

    record.data  = merge_bytes(original, request.write_data, request.write_strobe);
    record.state = STATE_SC;
    env.ref_model.check_owners(line, $sformatf("C%0d keeping its copy", cluster));
    if (record.data != env.ref_model.value(line))
      tb_fail($sformatf(
              "line 0x%0h after %s differs from the writer's merged copy", line, request.describe()
              ));
  endtask

  task automatic unique_after_write(sal_tb_env env, int keeper, int reader, line_t line);
    sal_tb_request request;
    sal_tb_snoop   snoop;
    int            log_start = env.cluster[keeper].snoop_log.size();

    request = env.cluster[reader].make_request(OP_READ_UNIQUE, line);
    env.transact(request);
    snoop = find_snoop(env, keeper, line, log_start);
    if (snoop == null)
      tb_fail($sformatf(
              "C%0d kept its copy of line 0x%0h and was not snooped by %s",
              keeper,
              line,
              request.describe()
              ));
    if (snoop.op != SNP_READ_UNIQUE)
      tb_fail($sformatf("C%0d got %s for %s", keeper, snoop.op.name(), request.describe()));
    if (snoop.cr_edge < 0 || snoop.cr_edge >= request.done_edge)
      tb_fail($sformatf("%s completed before C%0d answered its snoop", request.describe(), keeper));
    expect_state(env, keeper, line, STATE_I);
    expect_resp(request, 1'b0, 1'b0);

    // The new owner writes and the old holder reads it back
    env.cluster[reader].store(line, env.cluster[reader].rng.line_data(), '1);
    read_shared(env, keeper, line, request);
  endtask

  task automatic test_writeunique_keeps_copy(sal_tb_env env);
    line_t         shared_line = 34'h0_B000;
    line_t         sole_line = 34'h0_B001;
    sal_tb_request request;

    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      env.cluster[cluster].policy = SNOOP_POLICY_KEEP;
    start(env);

    // WriteUnique with a second sharer
    read_shared(env, 1, shared_line, request);
    read_shared(env, 0, shared_line, request);
    write_keeping_copy(env, 0, shared_line, OP_WRITE_UNIQUE);
    unique_after_write(env, 0, 1, shared_line);

    // WriteLineUnique by the only marked holder
    read_shared(env, 0, sole_line, request);
    read_shared(env, 1, sole_line, request);
    env.transact(env.cluster[1].make_request(OP_EVICT, sole_line));
    write_keeping_copy(env, 0, sole_line, OP_WRITE_LINE_UNIQUE);
    unique_after_write(env, 0, 2, sole_line);
    env.finish();
  endtask

  // ==========================================================================
  // Same-ID reads that need filter victims (rule R3)
  // ==========================================================================

  task automatic test_same_id_victim(sal_tb_env env);
    int            set = 'h2A5;
    int            read_count = NUM_TRACKERS - NUM_RESERVED - 1;
    line_t         lines                                        [$];
    sal_tb_request requests                                     [$];
    sal_tb_request blocker;
    int            victims = 0;

    for (int index = 0; index < read_count; index++) lines.push_back(set_line(set, index + 1));
    env.cluster[1].ack_delay_min = 300;
    env.cluster[1].ack_delay_max = 300;
    start(env);

    // C1 holds the first line until a late RACK
    blocker = env.cluster[1].make_request(OP_READ_UNIQUE, lines[0]);
    env.cluster[1].submit(blocker);
    wait_issued(env, blocker);
    env.wait_edges(4);

    // One ID, the oldest read queued behind C1, the rest overfilling the set
    foreach (lines[index]) begin
      sal_tb_request request = env.cluster[0].make_request(OP_READ_SHARED, lines[index]);
      request.id = 8'h5;
      env.cluster[0].submit(request);
      requests.push_back(request);
    end
    foreach (requests[index]) env.wait_acked(requests[index], 40000);
    env.wait_acked(blocker);

    for (int index = 1; index < requests.size(); index++)
      if (requests[index].first_response_edge <= requests[index-1].done_edge)
        tb_fail($sformatf(
                "%s answered before the end of %s",
                requests[index].describe(),
                requests[index-1].describe()
                ));

    for (int cluster = 0; cluster < 2; cluster++)
      foreach (env.cluster[cluster].snoop_log[index]) begin
        sal_tb_snoop snoop = env.cluster[cluster].snoop_log[index];
        if (snoop.op == SNP_CLEAN_INVALID && snoop.line[10:0] == 11'(set)) victims++;
      end
    $display("SAME_ID_VICTIM reads=%0d victim_snoops=%0d last_response=%0d", requests.size(),
             victims, requests[$].done_edge - requests[0].issue_edge);
    if (victims == 0) tb_fail("no filter victim was made, so the case was not reached");
    env.finish();
  endtask

  // ==========================================================================
  // WriteBack flood and an I/O read waiting for a tracker (rule R4)
  // ==========================================================================

  // Once the ReadOnce waits, no further writeback is admitted, so it waits at
  // most for the writebacks already holding trackers to drain. Their W beats
  // take (NUM_TRACKERS - NUM_VICTIM_RESERVED) x 4 / 2 cycles on the two
  // memory ports, followed by one write latency, the acknowledge, the
  // admission term and the miss latency up to the memory AR.
  task automatic test_writeback_flood(sal_tb_env env);
    int lines_per_cluster = 96;
    int start_delay = 150;
    int drain = (NUM_TRACKERS - NUM_VICTIM_RESERVED) * BEATS_PER_LINE / NUM_MEM_PORTS;
    int bound = ADMISSION_WAIT + drain + MEMORY_LATENCY + ACK_DELAY + MISS_LATENCY;
    line_t probe_line = 34'h2_0000;
    sal_tb_request fills[$];
    sal_tb_request backs[$];
    sal_tb_request probe;
    sal_tb_mem_read probe_read;
    longint flood_start;
    longint flood_end = 0;
    longint wait_cycles;
    int held = 0;

    env.memory.fast = 1'b1;
    start(env);

    // Every cluster owns its lines dirty
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      for (int index = 0; index < lines_per_cluster; index++) begin
        int    offset = cluster * 'h1000 + index;
        line_t line = 34'h1_0000 + line_t'(offset);
        sal_tb_request request = env.cluster[cluster].make_request(OP_READ_UNIQUE, line);
        env.cluster[cluster].submit(request);
        fills.push_back(request);
      end
    foreach (fills[index]) env.wait_acked(fills[index]);
    foreach (fills[index]) begin
      sal_tb_cluster owner = env.cluster[fills[index].port];
      owner.store(fills[index].line, owner.rng.line_data(), '1);
    end

    // Flood, then the ReadOnce once the trackers are full
    foreach (fills[index]) begin
      sal_tb_cluster owner = env.cluster[fills[index].port];
      sal_tb_request request = owner.make_request(OP_WRITE_BACK, fills[index].line);
      owner.submit(request);
      backs.push_back(request);
    end
    flood_start = current_edge;
    env.wait_edges(start_delay);
    foreach (backs[index]) if (backs[index].issued && !backs[index].done) held++;
    probe = new_request(io_port(0), OP_READ_ONCE, probe_line, 8'h3);
    env.io[0].submit(probe);
    env.wait_done(probe);

    foreach (backs[index]) begin
      env.wait_acked(backs[index]);
      if (backs[index].done_edge > flood_end) flood_end = backs[index].done_edge;
    end
    probe_read = find_memory_read(env, probe_line, 0);
    if (probe_read == null) tb_fail("the ReadOnce never read memory");
    wait_cycles = probe_read.valid_edge - probe.addr_valid_edge;

    $display(
        "WRITEBACK_FLOOD readonce_wait=%0d bound=%0d flood=%0d left_after_admission=%0d held=%0d",
        wait_cycles, bound, flood_end - flood_start, flood_end - probe_read.valid_edge, held);
    if (held < NUM_TRACKERS - NUM_RESERVED)
      tb_fail($sformatf(
              "only %0d writebacks held when the ReadOnce came, the trackers were not full", held));
    if (wait_cycles > longint'(bound))
      tb_fail($sformatf(
              "the ReadOnce waited %0d cycles for admission, above %0d", wait_cycles, bound));
    if (flood_end - probe_read.valid_edge < longint'(bound))
      tb_fail("the flood ended too soon after the ReadOnce to show the case");
    env.finish();
  endtask

  // ==========================================================================
  // DVM Sync and the drain (rule R5)
  // ==========================================================================

  task automatic read_drained(sal_tb_env env, output bit [NUM_CLUSTERS-1:0] drained,
                              output longint read_edge);
    logic [APB_DATA_WIDTH-1:0] value;
    env.apb.read(REG_DRAINED, value);
    drained   = value[NUM_CLUSTERS-1:0];
    read_edge = current_edge;
  endtask

  task automatic set_enables(sal_tb_env env, bit [NUM_CLUSTERS-1:0] enables);
    env.apb.write(REG_CLUSTER_EN, APB_DATA_WIDTH'(enables));
  endtask

  task automatic expect_not_drained(sal_tb_env env, int cluster, int cycles, string reason);
    bit     [NUM_CLUSTERS-1:0] drained;
    longint                    read_edge;
    longint                    stop_edge = current_edge + longint'(cycles);

    while (current_edge < stop_edge) begin
      read_drained(env, drained, read_edge);
      if (drained[cluster])
        tb_fail($sformatf("DRAINED reads 1 for C%0d while %s", cluster, reason));
    end
  endtask

  task automatic wait_drained(sal_tb_env env, int cluster, output longint drained_edge);
    bit     [NUM_CLUSTERS-1:0] drained;
    longint                    start_edge = current_edge;

    do begin
      read_drained(env, drained, drained_edge);
      check_timeout(start_edge, 4000, $sformatf("C%0d did not drain", cluster));
    end while (!drained[cluster]);
  endtask

  task automatic enable_all(sal_tb_env env, int cluster);
    bit     [NUM_CLUSTERS-1:0] drained;
    longint                    read_edge;

    set_enables(env, '1);
    read_drained(env, drained, read_edge);
    if (drained[cluster])
      tb_fail($sformatf("DRAINED stays 1 for C%0d after its enable is set", cluster));
    env.wait_idle();
  endtask

  function automatic sal_tb_request queued_dvm_complete(sal_tb_env env, int cluster);
    foreach (env.cluster[cluster].ar_queue[index])
    if (env.cluster[cluster].ar_queue[index].opcode == OP_DVM_COMPLETE)
      return env.cluster[cluster].ar_queue[index];
    return null;
  endfunction

  task automatic wait_dvm_complete_queued(sal_tb_env env, int cluster,
                                          output sal_tb_request complete);
    longint start_edge = current_edge;
    complete = null;
    while (complete == null) begin
      env.wait_edges(1);
      complete = queued_dvm_complete(env, cluster);
      check_timeout(start_edge, 2000, $sformatf("C%0d queued no DVM Complete", cluster));
    end
  endtask

  // C0 sends a Sync, C1 holds back its DVM Complete and C0 starts to drain
  task automatic sync_originator_drains(sal_tb_env env, clear_point_e clear_point);
    sal_tb_request sync = new_request(0, OP_DVM_SYNC, '0, SYNC_ID, 0, 0);
    sal_tb_request complete;
    sal_tb_snoop   finish_snoop;
    sal_tb_snoop   forwarded;
    longint        start_edge;
    longint        drained_edge;
    int            origin_log = env.cluster[0].snoop_log.size();
    int            target_log = env.cluster[1].snoop_log.size();

    env.cluster[1].ar_valid_percent = 0;
    if (clear_point == CLEAR_BEFORE_FORWARD)
      for (int cluster = 1; cluster < NUM_CLUSTERS; cluster++)
        env.cluster[cluster].ac_ready_percent = 0;
    if (clear_point == CLEAR_AFTER_FORWARD) begin
      env.cluster[1].snoop_delay_min = 100;
      env.cluster[1].snoop_delay_max = 100;
    end
    env.cluster[0].submit(sync);
    wait_issued(env, sync);

    // Clear the enable of C0 at the chosen point
    case (clear_point)
      CLEAR_BEFORE_FORWARD: begin
        env.wait_edges(16);
        if (find_snoop_op(env, 1, SNP_DVM_SYNC, target_log) != null)
          tb_fail("the Sync reached C1 while its AC was held");
        set_enables(env, 4'hE);
        expect_not_drained(env, 0, 60, "its Sync is not yet forwarded");
        for (int cluster = 1; cluster < NUM_CLUSTERS; cluster++)
        env.cluster[cluster].ac_ready_percent = 100;
      end
      CLEAR_AFTER_FORWARD: begin
        start_edge = current_edge;
        forwarded  = null;
        while (forwarded == null) begin
          env.wait_edges(1);
          forwarded = find_snoop_op(env, 1, SNP_DVM_SYNC, target_log);
          check_timeout(start_edge, 2000, "the Sync was not forwarded to C1");
        end
        set_enables(env, 4'hE);
        if (sync.done) tb_fail("the Sync was answered before C1 sent its CR");
        expect_not_drained(env, 0, 60, "its Sync waits for the CR of C1");
      end
      default: begin
        env.wait_done(sync);
        set_enables(env, 4'hE);
      end
    endcase

    // C1 has answered the Sync snoop and holds its DVM Complete
    wait_dvm_complete_queued(env, 1, complete);
    expect_not_drained(env, 0, 200, "its Sync waits for the DVM Complete of C1");
    env.cluster[1].ar_valid_percent = 100;
    env.cluster[1].snoop_delay_min  = 1;
    env.cluster[1].snoop_delay_max  = 8;

    wait_drained(env, 0, drained_edge);
    env.wait_done(sync);
    env.wait_done(complete);
    finish_snoop = find_snoop_op(env, 0, SNP_DVM_COMPLETE, origin_log);
    if (finish_snoop == null || !finish_snoop.cr_taken || finish_snoop.cr_edge > drained_edge)
      tb_fail("DRAINED rose for C0 before it answered the DVM Complete for its Sync");
    if (finish_snoop.valid_edge <= complete.issue_edge)
      tb_fail("C0 got DVM Complete before C1 sent its own");
    tb_note($sformatf(
            "%s: C1 DVM Complete at %0d, C0 CR at %0d, drained read at %0d",
            clear_point.name(),
            complete.issue_edge,
            finish_snoop.cr_edge,
            drained_edge
            ));

    // A Sync from a cluster out of the domain is refused
    if (clear_point == CLEAR_AFTER_RESPONSE) begin
      sync                = new_request(0, OP_DVM_SYNC, '0, SYNC_ID, 0, 0);
      sync.error_expected = 1'b1;
      target_log          = env.cluster[1].snoop_log.size();
      env.cluster[0].submit(sync);
      env.wait_acked(sync);

      // The cluster model expects a DVM Complete after any Sync response,
      // including this SLVERR, so the count is taken back here.
      env.cluster[0].dvm_complete_expected--;
      if (find_snoop_op(env, 1, SNP_DVM_SYNC, target_log) != null)
        tb_fail("a refused Sync was forwarded to C1");
    end
    enable_all(env, 0);
  endtask

  // C0 sends a Sync and the target C1 starts to drain before its DVM Complete
  task automatic sync_target_drains(sal_tb_env env);
    sal_tb_request sync = new_request(0, OP_DVM_SYNC, '0, SYNC_ID, 0, 0);
    sal_tb_request complete;
    sal_tb_snoop   finish_snoop;
    longint        drained_edge;
    longint        start_edge;
    int            origin_log = env.cluster[0].snoop_log.size();

    env.cluster[1].ar_valid_percent = 0;
    env.cluster[0].submit(sync);
    env.wait_done(sync);
    wait_dvm_complete_queued(env, 1, complete);
    set_enables(env, 4'hD);
    expect_not_drained(env, 1, 200, "a Sync waits for its DVM Complete");

    // A disabled cluster's DVM Complete is still served
    env.cluster[1].ar_valid_percent = 100;
    env.wait_done(complete);
    wait_drained(env, 1, drained_edge);
    if (complete.issue_edge > drained_edge)
      tb_fail("DRAINED rose for C1 before it sent its DVM Complete");

    start_edge = current_edge;
    do begin
      env.wait_edges(1);
      finish_snoop = find_snoop_op(env, 0, SNP_DVM_COMPLETE, origin_log);
      check_timeout(start_edge, 2000, "C0 got no DVM Complete for its Sync");
    end while (finish_snoop == null || !finish_snoop.cr_taken);
    if (finish_snoop.valid_edge <= complete.issue_edge)
      tb_fail("C0 got DVM Complete before C1 sent its own");
    tb_note($sformatf(
            "target drain: C1 DVM Complete at %0d, drained read at %0d, C0 CR at %0d",
            complete.issue_edge,
            drained_edge,
            finish_snoop.cr_edge
            ));
    enable_all(env, 1);
  endtask

  task automatic test_dvm_sync_drain(sal_tb_env env);
    env.set_snoop_delay(1, 8);
    start(env);
    sync_originator_drains(env, CLEAR_AFTER_RESPONSE);
    sync_originator_drains(env, CLEAR_BEFORE_FORWARD);
    sync_originator_drains(env, CLEAR_AFTER_FORWARD);
    sync_target_drains(env);
    env.finish();
  endtask

  // ==========================================================================
  // I/O requests per line (rule R6)
  // ==========================================================================

  // The line is released at the acknowledge of a cluster request and at the
  // last R beat of an I/O read (Table 18)
  function automatic longint release_edge(sal_tb_request request);
    if (request.port < NUM_CLUSTERS) return request.ack_edge;
    return request.done_edge;
  endfunction

  // An I/O request handshaken while an earlier request of its port still
  // holds the line is held by rule R6 until that release, its wake
  function automatic longint wake_edge(sal_tb_request requests[$], sal_tb_request request);
    longint wake = 0;
    if (request.port < NUM_CLUSTERS) return 0;
    foreach (requests[index]) begin
      sal_tb_request earlier = requests[index];
      if (earlier.port != request.port || earlier.issue_edge >= request.issue_edge) continue;
      if (release_edge(earlier) > request.issue_edge && release_edge(earlier) > wake)
        wake = release_edge(earlier);
    end
    return wake;
  endfunction

  // Requests handshaken in different cycles are served in that order, and
  // none shows a response before its older neighbour has released the line.
  // A held request keeps no place (section 5.2), so requests handshaken before
  // its wake and its admission time t_A after it may pass it.
  function automatic void check_line_order(sal_tb_request requests[$], line_t line);
    foreach (requests[older])
    foreach (requests[younger]) begin
      sal_tb_request first = requests[older];
      sal_tb_request second = requests[younger];
      longint        wake = wake_edge(requests, first);
      if (first.issue_edge >= second.issue_edge) continue;
      if (wake != 0 && second.issue_edge <= wake + longint'(HELD_ADMIT_CYCLES)) continue;
      if (second.first_response_edge <= release_edge(first))
        tb_fail($sformatf(
                "line 0x%0h: %s answered at %0d before %s, handshaken earlier, released it at %0d",
                line,
                second.describe(),
                second.first_response_edge,
                first.describe(),
                release_edge(
                    first
                )
                ));
    end
  endfunction

  // Rules R6 and R7 at one I/O port: at most IO_LINE_LIMIT requests of the
  // line in the queue and one more at the ingress, and a request held by R6
  // keeps the port closed until the request it waits for has released the line
  function automatic void check_port_share(sal_tb_request requests[$], int port);
    sal_tb_request own[$];

    foreach (requests[index]) if (requests[index].port == port) own.push_back(requests[index]);
    own.sort() with (item.issue_edge);
    foreach (own[index]) begin
      int open = 0;
      foreach (own[other])
      if (own[other].issue_edge <= own[index].issue_edge && release_edge(
              own[other]
          ) > own[index].issue_edge)
        open++;
      if (open > IO_LINE_LIMIT + 1)
        tb_fail($sformatf(
                "%s: %0d requests of the line handshaken and not released at %s",
                port_name(
                    port
                ),
                open,
                own[index].describe()
                ));
      if (index + 2 < own.size() && own[index+1].issue_edge < release_edge(
              own[index]
          ) && own[index+2].issue_edge <= release_edge(
              own[index]
          ))
        tb_fail($sformatf(
                "%s: %s handshaken at %0d while %s was held behind %s",
                port_name(
                    port
                ),
                own[index+2].describe(),
                own[index+2].issue_edge,
                own[index+1].describe(),
                own[index].describe()
                ));
    end
  endfunction

  task automatic test_io_line_limit(sal_tb_env env);
    int            rounds = 4;
    int            burst = 6;
    line_t         hot_line = 34'h0_C100;
    int            bound = progress_bound(2, 2, 8);
    longint        cluster_worst = 0;
    longint        io_worst = 0;
    sal_tb_request request;

    check_bound_formula();
    env.memory.fast              = 1'b1;
    env.memory.fast_latency_min  = 16;
    env.memory.fast_latency_max  = 28;
    env.memory.write_latency_max = 28;
    env.set_snoop_delay(1, 24);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) env.cluster[cluster].ack_delay_max = 4;
    start(env);
    settle(env);

    // Bursts on one line, C0 handshaken in the middle of them
    for (int round = 0; round < rounds; round++) begin
      line_t         line = 34'h0_C000 + line_t'(round);
      sal_tb_request requests                           [$];

      for (int io = 0; io < NUM_IO_PORTS; io++)
      for (int index = 0; index < burst; index++) begin
        request = new_request(io_port(io), OP_READ_ONCE, line, 8'(index));
        env.io[io].submit(request);
        requests.push_back(request);
      end
      env.wait_edges(12 + round);
      request = env.cluster[0].make_request(OP_READ_SHARED, line);
      env.cluster[0].submit(request);
      requests.push_back(request);
      foreach (requests[index]) env.wait_acked(requests[index]);

      check_line_order(requests, line);
      for (int io = 0; io < NUM_IO_PORTS; io++) check_port_share(requests, io_port(io));
      foreach (requests[index]) begin
        longint took = requests[index].done_edge - requests[index].issue_edge;
        if (took > longint'(bound))
          tb_fail($sformatf("%s took %0d cycles, above %0d", requests[index].describe(), took, bound
                  ));
      end
      tb_note($sformatf(
              "round %0d: C0 answered %0d cycles after its handshake",
              round,
              request.done_edge - request.issue_edge
              ));
      give_back(env, 0, line);
    end

    // Steady ReadOnce traffic on one line, C0 reading it in between
    for (int io = 0; io < NUM_IO_PORTS; io++) begin
      env.io[io].line_set.delete();
      env.io[io].line_set.push_back(hot_line);
      env.io[io].issue_percent   = 50;
      env.io[io].max_outstanding = 8;
      env.io[io].id_count        = 16;
      env.io[io].distinct_ids    = 1'b1;
      env.io[io].traffic_enable  = 1'b1;
    end
    env.wait_edges(200);
    for (int index = 0; index < 8; index++) begin
      request = env.cluster[0].make_request(OP_READ_SHARED, hot_line);
      env.transact(request);
      if (request.done_edge - request.issue_edge > cluster_worst)
        cluster_worst = request.done_edge - request.issue_edge;
      give_back(env, 0, hot_line);
      env.wait_edges(20);
    end
    env.set_traffic(1'b0);
    env.wait_idle();

    for (int io = 0; io < NUM_IO_PORTS; io++)
      if (env.io[io].max_completion > io_worst) io_worst = env.io[io].max_completion;
    $display("IO_LINE_LIMIT cluster_max=%0d io_max=%0d bound=%0d", cluster_worst, io_worst, bound);
    if (cluster_worst > longint'(bound))
      tb_fail($sformatf("C0 waited %0d cycles on the hot line, above %0d", cluster_worst, bound));
    if (io_worst > longint'(bound))
      tb_fail($sformatf("an I/O read took %0d cycles, above %0d", io_worst, bound));
    env.finish();
  endtask

  // ==========================================================================
  // ReadClean hitting UniqueDirty
  // ==========================================================================

  task automatic test_readclean_hit_ud(sal_tb_env env);
    sal_tb_request request;
    line_data_t    dirty;
    int            writes_before;

    start(env);
    for (int phase = 0; phase < 2; phase++) begin
      line_t line = 34'h0_D100 + line_t'(phase);

      env.cluster[0].policy = phase == 0 ? SNOOP_POLICY_PASS : SNOOP_POLICY_KEEP;
      make_unique(env, 0, line, 1'b1);
      dirty         = env.cluster[0].data_of(line);
      writes_before = memory_writes_of(env, line);
      request       = env.cluster[1].make_request(OP_READ_CLEAN, line);
      env.transact(request);

      // C0 stays marked, so the grant is shared and clean
      expect_resp(request, 1'b1, 1'b0);
      expect_data(request, dirty, "ReadClean of a dirty line");
      expect_state(env, 1, line, STATE_SC);
      if (phase == 0) begin
        if (dirty_owners(env, line) != 0)
          tb_fail("a dirty owner remains after PassDirty to the home");
        wait_line_written(env, line, writes_before);
        env.wait_idle();
        if (env.memory.peek(line) != dirty)
          tb_fail("the passed dirty data was not written to memory");
      end else begin
        expect_state(env, 0, line, STATE_SD);
      end
    end
    env.finish();
  endtask

  // ==========================================================================
  // ReadUnique with one slow snoop (DR1)
  // ==========================================================================

  task automatic test_readunique_slow_snoop(sal_tb_env env);
    line_t         line = 34'h0_D200;
    line_t         fillers           [$];
    sal_tb_request readers           [$];
    sal_tb_request request;
    sal_tb_snoop   slow;
    sal_tb_snoop   fast;
    longint        start_edge;
    int            slow_log;
    int            fast_log;

    for (int index = 0; index < SNOOPS_IN_FLIGHT - 1; index++)
      fillers.push_back(34'h0_D210 + line_t'(index));
    env.cluster[0].policy = SNOOP_POLICY_KEEP;
    env.cluster[1].policy = SNOOP_POLICY_KEEP;
    start(env);

    read_shared(env, 0, line, request);
    read_shared(env, 1, line, request);
    foreach (fillers[index]) read_shared(env, 1, fillers[index], request);

    // C1 answers slowly, with its snoop slots filled by C3
    env.cluster[1].snoop_delay_min = 200;
    env.cluster[1].snoop_delay_max = 200;
    slow_log = env.cluster[1].snoop_log.size();
    fast_log = env.cluster[0].snoop_log.size();
    foreach (fillers[index]) begin
      request = env.cluster[3].make_request(OP_READ_SHARED, fillers[index]);
      env.cluster[3].submit(request);
      readers.push_back(request);
    end
    start_edge = current_edge;
    while (env.cluster[1].snoops.size() < fillers.size()) begin
      env.wait_edges(1);
      check_timeout(start_edge, 500, "C1 did not take the filler snoops");
    end

    request = env.cluster[2].make_request(OP_READ_UNIQUE, line);
    env.transact(request);
    slow = find_snoop(env, 1, line, slow_log);
    fast = find_snoop(env, 0, line, fast_log);
    if (slow == null || fast == null) tb_fail("the ReadUnique did not snoop both sharers");
    if (!slow.cr_taken || request.done_edge <= slow.cr_edge)
      tb_fail($sformatf(
              "the last R beat of %s came at %0d, before the CR of C1 at %0d",
              request.describe(),
              request.done_edge,
              slow.cr_edge
              ));
    tb_note($sformatf(
            "C0 first CD at %0d, first RVALID at %0d, C1 CR at %0d, last R beat at %0d",
            fast.first_cd_edge,
            request.first_r_valid_edge,
            slow.cr_edge,
            request.done_edge
            ));
    expect_state(env, 0, line, STATE_I);
    expect_state(env, 1, line, STATE_I);
    expect_resp(request, 1'b0, 1'b0);
    foreach (readers[index]) env.wait_acked(readers[index]);

    // The beats before the last still go out as soon as C0 has supplied them
    if (fast.first_cd_edge < 0) tb_fail("C0 returned no data for the ReadUnique");
    if (request.first_r_valid_edge - fast.first_cd_edge > 3)
      tb_fail($sformatf(
              "the first R beat waited %0d edges after the first CD beat of C0, above 3",
              request.first_r_valid_edge - fast.first_cd_edge
              ));
    env.finish();
  endtask

  // ==========================================================================
  // Drain with writebacks in flight (DR6)
  // ==========================================================================

  task automatic test_drain_writeback(sal_tb_env env);
    int                               line_count = 16;
    sal_tb_request                    fills           [$];
    sal_tb_request                    backs           [$];
    sal_tb_request                    readers         [$];
    bit            [NUM_CLUSTERS-1:0] drained;
    longint                           read_edge;
    longint                           start_edge;
    int                               unissued = 0;

    start(env);
    for (int index = 0; index < line_count; index++) begin
      line_t         line = 34'h0_E000 + line_t'(index);
      sal_tb_request request = env.cluster[0].make_request(OP_READ_UNIQUE, line);
      env.cluster[0].submit(request);
      fills.push_back(request);
    end
    foreach (fills[index]) begin
      env.wait_acked(fills[index]);
      env.cluster[0].store(fills[index].line, env.cluster[0].rng.line_data(), '1);
    end

    // Slow B keeps the writebacks in their trackers
    env.memory.write_latency_min = 150;
    env.memory.write_latency_max = 150;
    foreach (fills[index]) begin
      sal_tb_request request = env.cluster[0].make_request(OP_WRITE_BACK, fills[index].line);
      env.cluster[0].submit(request);
      backs.push_back(request);
    end
    env.wait_edges(3);
    set_enables(env, 4'hE);
    foreach (backs[index]) if (!backs[index].issued) unissued++;

    // C1 reads every line at once
    foreach (fills[index]) begin
      sal_tb_request request = env.cluster[1].make_request(OP_READ_SHARED, fills[index].line);
      env.cluster[1].submit(request);
      readers.push_back(request);
    end

    // Drained only once every writeback is acknowledged
    start_edge = current_edge;
    do begin
      read_drained(env, drained, read_edge);
      check_timeout(start_edge, 6000, "C0 did not drain");
      if (drained[0])
        foreach (backs[index])
        if (!backs[index].acked || backs[index].ack_edge > read_edge)
          tb_fail($sformatf("C0 drained before the WACK of %s", backs[index].describe()));
    end while (!drained[0]);
    foreach (readers[index]) env.wait_acked(readers[index]);
    foreach (backs[index]) env.wait_acked(backs[index]);
    tb_note($sformatf("%0d writebacks were still at C0 when its enable was cleared", unissued));

    env.memory.write_latency_min = 4;
    env.memory.write_latency_max = 24;
    enable_all(env, 0);
    env.finish();
  endtask

  // ==========================================================================
  // Filter victims on lines with ReadNoSnoop in flight (DR7)
  // ==========================================================================

  task automatic test_victim_nosnoop(sal_tb_env env);
    int            set = 'h3C1;
    line_t         held        [$];
    line_t         fresh       [$];
    sal_tb_request fills       [$];
    sal_tb_request no_snoops   [$];
    sal_tb_request readers     [$];
    longint        start_edge;
    int            read_start;
    int            log_start;
    int            victims = 0;

    for (int index = 0; index < SF_WAYS; index++) begin
      held.push_back(set_line(set, index + 1));
      fresh.push_back(set_line(set, SF_WAYS + index + 1));
    end
    start(env);

    // C1 fills the set with clean lines
    foreach (held[index]) begin
      sal_tb_request request = env.cluster[1].make_request(OP_READ_SHARED, held[index]);
      env.cluster[1].submit(request);
      fills.push_back(request);
    end
    foreach (fills[index]) env.wait_acked(fills[index]);

    // A ReadNoSnoop reading memory on every line of the set
    read_start = env.memory.read_log.size();
    foreach (held[index]) begin
      int                  port = io_port(index % NUM_IO_PORTS);
      bit            [7:0] id = 8'(index / NUM_IO_PORTS);
      sal_tb_request       request = new_request(port, OP_READ_NO_SNOOP, held[index], id);
      env.port[request.port].submit(request);
      no_snoops.push_back(request);
    end
    start_edge = current_edge;
    foreach (held[index]) begin
      sal_tb_mem_read read = find_memory_read(env, held[index], read_start);
      while (read == null) begin
        env.wait_edges(1);
        read = find_memory_read(env, held[index], read_start);
        check_timeout(start_edge, 2000, "the ReadNoSnoop requests did not all reach memory");
      end
    end

    // New lines in the full set evict the lines under the ReadNoSnoops
    log_start = env.cluster[1].snoop_log.size();
    foreach (fresh[index]) begin
      sal_tb_request request = env.cluster[2].make_request(OP_READ_SHARED, fresh[index]);
      env.cluster[2].submit(request);
      readers.push_back(request);
    end
    foreach (readers[index]) env.wait_acked(readers[index]);
    foreach (no_snoops[index]) env.wait_done(no_snoops[index]);

    for (int index = log_start; index < env.cluster[1].snoop_log.size(); index++) begin
      sal_tb_snoop snoop = env.cluster[1].snoop_log[index];
      foreach (no_snoops[entry])
      if (snoop.op == SNP_CLEAN_INVALID && snoop.line == no_snoops[entry].line) begin
        victims++;
        if (snoop.valid_edge <= no_snoops[entry].done_edge)
          tb_fail($sformatf(
                  "victim snoop of line 0x%0h at %0d while %s was still active until %0d",
                  snoop.line,
                  snoop.valid_edge,
                  no_snoops[entry].describe(),
                  no_snoops[entry].done_edge
                  ));
      end
    end
    $display("VICTIM_NOSNOOP victim_snoops=%0d lines=%0d", victims, held.size());
    if (victims == 0) tb_fail("no victim was made for a line under a ReadNoSnoop");
    env.finish();
  endtask

  // ==========================================================================
  // Snoop data forwarding at every beat offset (DR11)
  // ==========================================================================

  task automatic forward_case(sal_tb_env env, int reader, line_t line, int first_beat,
                              int last_beat, inout longint worst);
    sal_tb_request request;
    sal_tb_snoop   snoop;
    longint        latency;
    int            log_start;

    make_unique(env, 1, line, 1'b1);
    env.wait_edges(8);
    log_start = env.cluster[1].snoop_log.size();
    if (reader < NUM_CLUSTERS) begin
      request            = env.cluster[reader].make_request(OP_READ_ONCE, line);
      request.first_beat = first_beat;
      request.last_beat  = last_beat;
    end else begin
      request = new_request(reader, OP_READ_ONCE, line, 8'h1, first_beat, last_beat);
    end
    env.transact(request);

    snoop = find_snoop(env, 1, line, log_start);
    if (snoop == null || snoop.first_cd_edge < 0)
      tb_fail($sformatf("%s was not forwarded from C1", request.describe()));
    if (snoop.first_beat != first_beat)
      tb_fail($sformatf("AC named beat %0d for %s", snoop.first_beat, request.describe()));
    expect_data(request, env.cluster[1].data_of(line), "forwarded read");
    latency = request.first_r_valid_edge - snoop.first_cd_edge;
    tb_note($sformatf("%s: first CD to RVALID %0d edges", request.describe(), latency));
    if (latency > worst) worst = latency;
  endtask

  task automatic test_forward_offsets(sal_tb_env env);
    longint worst = 0;
    int     index = 0;

    env.memory.fast = 1'b1;
    env.set_snoop_delay(1, 1);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].policy        = SNOOP_POLICY_KEEP;
      env.cluster[cluster].ack_delay_max = 0;
    end
    start(env);

    for (int first_beat = 0; first_beat < BEATS_PER_LINE; first_beat++)
      for (int last_beat = first_beat; last_beat < BEATS_PER_LINE; last_beat++)
        forward_case(env, io_port(0), 34'h0_F000 + line_t'(index++), first_beat, last_beat, worst);
    for (int first_beat = 0; first_beat < BEATS_PER_LINE; first_beat++)
      forward_case(env, 0, 34'h0_F000 + line_t'(index++), first_beat, BEATS_PER_LINE - 1, worst);

    $display("FORWARD_OFFSETS cd_to_rvalid=%0d target=3", worst);
    if (worst > 3) tb_fail($sformatf("forwarding took %0d edges, above 3", worst));
    env.finish();
  endtask

  // ==========================================================================
  // CleanUnique that loses its copy in the queue (DR2, race rule 2)
  // ==========================================================================

  task automatic test_cleanunique_lost_copy(sal_tb_env env);
    line_t         lost_line = 34'h0_D300;
    line_t         kept_line = 34'h0_D301;
    sal_tb_request winner;
    sal_tb_request loser;
    sal_tb_request request;
    sal_tb_snoop   snoop;
    int            log_start;

    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      env.cluster[cluster].policy = SNOOP_POLICY_KEEP;
    start(env);

    // C1 wins the line and dirties it
    read_shared(env, 0, lost_line, request);
    read_shared(env, 1, lost_line, request);
    log_start = env.cluster[1].snoop_log.size();
    winner = env.cluster[1].make_request(OP_CLEAN_UNIQUE, lost_line);
    loser = env.cluster[0].make_request(OP_CLEAN_UNIQUE, lost_line);
    env.cluster[1].submit(winner);
    wait_issued(env, winner);
    env.cluster[0].submit(loser);
    env.wait_done(winner);
    if (winner.beats_received != 1) tb_fail($sformatf("%s returned data", winner.describe()));

    // C1 stores in the cycle of its RACK, ahead of any snoop for the loser
    while (!winner.acked) env.wait_edges(1);
    env.cluster[1].store(lost_line, env.cluster[1].rng.line_data(), '1);
    env.wait_acked(loser);

    // The loser is served as ReadUnique and takes the dirty line
    snoop = find_snoop(env, 1, lost_line, log_start);
    if (snoop == null || snoop.op != SNP_READ_UNIQUE)
      tb_fail($sformatf("C1 was not snooped with SNP_READ_UNIQUE for %s", loser.describe()));
    if (loser.beats_received != BEATS_PER_LINE)
      tb_fail($sformatf(
              "%s returned %0d beats after losing its copy", loser.describe(), loser.beats_received
              ));
    expect_resp(loser, 1'b0, 1'b1);
    expect_state(env, 0, lost_line, STATE_UD);
    expect_state(env, 1, lost_line, STATE_I);

    // One-holder variant: C0 is the only holder and a ReadShared queued
    // ahead of its CleanUnique snoops it. The random policy may drop the line
    // on that snoop, and the outstanding CleanUnique is what keeps it.
    read_shared(env, 0, kept_line, request);
    read_shared(env, 1, kept_line, request);
    env.transact(env.cluster[1].make_request(OP_EVICT, kept_line));
    env.cluster[0].policy = SNOOP_POLICY_RANDOM;
    log_start             = env.cluster[0].snoop_log.size();
    request               = env.cluster[2].make_request(OP_READ_SHARED, kept_line);
    env.cluster[2].submit(request);
    wait_issued(env, request);
    loser = env.cluster[0].make_request(OP_CLEAN_UNIQUE, kept_line);
    env.cluster[0].submit(loser);
    env.wait_acked(request);
    env.wait_acked(loser);
    snoop = find_snoop(env, 0, kept_line, log_start);
    if (snoop == null || snoop.op != SNP_READ_SHARED)
      tb_fail("C0 was not snooped by the ReadShared queued ahead of its CleanUnique");
    if (loser.beats_received != 1)
      tb_fail($sformatf("%s returned data although C0 kept its copy", loser.describe()));
    expect_state(env, 0, kept_line, STATE_UC);
    expect_state(env, 2, kept_line, STATE_I);
    env.finish();
  endtask

  // ==========================================================================
  // Full sets, dirty victims and writebacks on the same lines (DR3)
  // ==========================================================================

  task automatic test_victim_reserve(sal_tb_env env);
    int sets[4] = '{'h101, 'h102, 'h203, 'h304};
    int miss_count = (NUM_TRACKERS - NUM_RESERVED) / 4;
    line_t held[$];
    sal_tb_request fills[$];
    sal_tb_request traffic[$];
    int victims = 0;

    foreach (sets[index])
      for (int tag = 1; tag <= SF_WAYS; tag++) held.push_back(set_line(sets[index], tag));
    start(env);

    // C1 owns every way of four sets, dirty
    foreach (held[index]) begin
      sal_tb_request request = env.cluster[1].make_request(OP_READ_UNIQUE, held[index]);
      env.cluster[1].submit(request);
      fills.push_back(request);
    end
    foreach (fills[index]) begin
      env.wait_acked(fills[index]);
      env.cluster[1].store(fills[index].line, env.cluster[1].rng.line_data(), '1);
    end

    // Misses that need victims and writebacks of the victim lines, together
    foreach (sets[index])
      for (int tag = 0; tag < miss_count; tag++) begin
        line_t         fresh = set_line(sets[index], SF_WAYS + 1 + tag);
        sal_tb_request miss = env.cluster[0].make_request(OP_READ_SHARED, fresh);
        sal_tb_request back = env.cluster[1].make_request(OP_WRITE_BACK, held[index*SF_WAYS+tag]);
        env.cluster[0].submit(miss);
        env.cluster[1].submit(back);
        traffic.push_back(miss);
        traffic.push_back(back);
      end
    foreach (traffic[index]) env.wait_acked(traffic[index], 40000);

    foreach (env.cluster[1].snoop_log[index])
      if (env.cluster[1].snoop_log[index].op == SNP_CLEAN_INVALID) victims++;
    $display("VICTIM_RESERVE misses=%0d writebacks=%0d victim_snoops=%0d", traffic.size() / 2,
             traffic.size() / 2, victims);
    if (victims == 0) tb_fail("no filter victim was made, so the case was not reached");
    env.finish();
  endtask

  // ==========================================================================
  // Waits outside the progress bound (DR19 to DR21)
  // ==========================================================================

  // Every snoop answers 28 cycles after AC with its CD beats by 32, memory
  // ends its R burst by 32 and clusters acknowledge after 4
  function automatic void slow_answers(sal_tb_env env);
    env.memory.fast              = 1'b1;
    env.memory.fast_latency_min  = 28;
    env.memory.fast_latency_max  = 28;
    env.memory.write_latency_min = 28;
    env.memory.write_latency_max = 28;
    env.set_snoop_delay(28, 28);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].ack_delay_min  = ACK_DELAY;
      env.cluster[cluster].ack_delay_max  = ACK_DELAY;
      env.cluster[cluster].keep_snoop_log = 1'b0;
    end
  endfunction

  // C2 and C3 share the line and then answer without clean data, so every
  // ReadOnce of it takes two snoop rounds and a memory read
  task automatic two_quiet_holders(sal_tb_env env, line_t line);
    sal_tb_request request;
    env.cluster[2].policy = SNOOP_POLICY_KEEP;
    env.cluster[3].policy = SNOOP_POLICY_KEEP;
    read_shared(env, 2, line, request);
    read_shared(env, 3, line, request);
    env.cluster[2].policy = SNOOP_POLICY_QUIET;
    env.cluster[3].policy = SNOOP_POLICY_QUIET;
  endtask

  // ReadOnce from IO1 and IO2, per_port each, and from the clusters from
  // first_cluster to C1
  function automatic void fill_line(sal_tb_env env, line_t line, int id_base, int per_port,
                                    int first_cluster, ref sal_tb_request requests[$]);
    sal_tb_request request;
    for (int io = 1; io < NUM_IO_PORTS; io++)
    for (int index = 0; index < per_port; index++) begin
      request = new_request(io_port(io), OP_READ_ONCE, line, 8'(id_base + index));
      env.io[io].submit(request);
      requests.push_back(request);
    end
    for (int cluster = first_cluster; cluster < 2; cluster++) begin
      request = env.cluster[cluster].make_request(OP_READ_ONCE, line);
      env.cluster[cluster].submit(request);
      requests.push_back(request);
    end
  endfunction

  // The cluster model issues maintenance only from Invalid, so the
  // CleanShared of a holder is built here. It snoops the other holder once.
  function automatic void holder_clean_shared(sal_tb_env env, int cluster, line_t line,
                                              bit [7:0] id, ref sal_tb_request requests[$]);
    sal_tb_cache_line record = env.cluster[cluster].line_record(line);
    sal_tb_request    request = new_request(cluster, OP_CLEAN_SHARED, line, id, 0, 0);
    record.pending = request;
    record.last    = request;
    env.cluster[cluster].submit(request);
    requests.push_back(request);
  endfunction

  // ==========================================================================
  // Writeback behind an older request of its line (section 5.2)
  // ==========================================================================

  // The pipeline model's counterexample for line-ordered admission. I/O reads
  // that memory does not take fill the ordinary trackers, so a ReadShared of
  // C0 to line A waits at the ingress for a tracker. A WriteBack of A from C1
  // follows. Writebacks may use the reserved trackers, but this one must stay
  // behind the ReadShared, which is then served first and snoops C1.
  task automatic test_writeback_behind_waiting_read(sal_tb_env env);
    line_t         line = 34'h0_EA00;
    int            fillers = NUM_TRACKERS - NUM_RESERVED + 1;
    sal_tb_request blockers                                  [$];
    sal_tb_request read;
    sal_tb_request writeback;
    int            index = 0;

    start(env);
    settle(env);
    env.cluster[1].policy = SNOOP_POLICY_PASS;
    make_unique(env, 1, line, 1'b1);

    env.memory.ar_ready_percent = 0;
    while (blockers.size() < fillers) begin
      int io = index % NUM_IO_PORTS;
      sal_tb_request request = new_request(
          io_port(io), OP_READ_ONCE, 34'h0_EB00 + line_t'(index), 8'(index / NUM_IO_PORTS)
      );
      env.io[io].submit(request);
      blockers.push_back(request);
      index++;
    end
    foreach (blockers[index]) wait_issued(env, blockers[index]);

    read = env.cluster[0].make_request(OP_READ_SHARED, line);
    env.cluster[0].submit(read);
    wait_issued(env, read);
    writeback = env.cluster[1].make_request(OP_WRITE_BACK, line);
    env.cluster[1].submit(writeback);
    wait_issued(env, writeback);
    env.wait_edges(100);

    env.memory.ar_ready_percent = 100;
    env.wait_acked(read);
    env.wait_acked(writeback);
    foreach (blockers[index]) env.wait_done(blockers[index]);
    tb_note($sformatf(
            "ReadShared answered at %0d, WriteBack at %0d",
            read.first_response_edge,
            writeback.first_response_edge
            ));
    if (writeback.first_response_edge < read.first_response_edge)
      tb_fail($sformatf(
              "%s, handshaken after %s, was answered first", writeback.describe(), read.describe()
              ));
    env.finish();
  endtask

  // ==========================================================================
  // DVM Complete IDs (requester rule 9)
  // ==========================================================================

  // C0 has reads outstanding on every ID its line traffic uses when the Sync
  // of C1 reaches it. Its DVM Complete must take another ID, or its R beat
  // would be taken for part of a read.
  task automatic test_dvm_complete_id(sal_tb_env env);
    env.memory.fast = 1'b0;
    start(env);
    settle(env);

    for (int round = 0; round < 6; round++) begin
      sal_tb_request reads[$];
      sal_tb_request sync;
      sal_tb_request complete;

      for (int index = 0; index < env.cluster[0].id_count; index++) begin
        line_t         line = 34'h0_E800 + line_t'(8 * round) + line_t'(index);
        sal_tb_request request = env.cluster[0].make_request(OP_READ_SHARED, line);
        request.id = 8'(index);
        env.cluster[0].submit(request);
        reads.push_back(request);
      end
      foreach (reads[index]) wait_issued(env, reads[index]);

      sync = new_request(1, OP_DVM_SYNC, line_t'(round), SYNC_ID, 0, 0);
      env.cluster[1].submit(sync);
      wait_dvm_complete_queued(env, 0, complete);
      wait_issued(env, complete);
      foreach (reads[index])
      if (reads[index].done_edge >= 0 && reads[index].done_edge < complete.issue_edge)
        tb_fail($sformatf(
                "%s ended before the DVM Complete, so no ID was in use", reads[index].describe()));
      tb_note($sformatf(
              "round %0d: DVM Complete on ID 0x%0h with IDs 0 to %0d in use",
              round,
              complete.id,
              env.cluster[0].id_count - 1
              ));
      env.wait_done(complete);
      env.wait_acked(sync);
      foreach (reads[index]) env.wait_acked(reads[index]);
      env.wait_idle();
      foreach (reads[index]) give_back(env, 0, reads[index].line);
    end
    env.finish();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_review_test(input string name, input sal_tb_env env, output bit found);
    found = 1'b1;
    case (name)
      "posted_write_before_release":   test_posted_write_before_release(env);
      "writeunique_keeps_copy":        test_writeunique_keeps_copy(env);
      "same_id_victim":                test_same_id_victim(env);
      "writeback_flood":               test_writeback_flood(env);
      "dvm_sync_drain":                test_dvm_sync_drain(env);
      "io_line_limit":                 test_io_line_limit(env);
      "readclean_hit_ud_memory":       test_readclean_hit_ud(env);
      "readunique_slow_snoop":         test_readunique_slow_snoop(env);
      "drain_writeback":               test_drain_writeback(env);
      "victim_nosnoop":                test_victim_nosnoop(env);
      "forward_offsets":               test_forward_offsets(env);
      "cleanunique_lost_copy_queue":   test_cleanunique_lost_copy(env);
      "victim_reserve":                test_victim_reserve(env);
      "dvm_complete_id":               test_dvm_complete_id(env);
      "writeback_behind_waiting_read": test_writeback_behind_waiting_read(env);
      default:                         found = 1'b0;
    endcase
  endtask

endpackage
