// ============================================================================
// sal_model_test_pkg.sv : model counterexample tests and all-opcode random traffic
// ============================================================================

package sal_model_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_test_pkg::*;
  import sal_bound_pkg::SYNC_WINDOW;

  // ==========================================================================
  // Full-size filter geometry
  // ==========================================================================

  localparam int SF_SETS = 2048;
  localparam int SF_WAYS = 16;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic line_t line_in_set(int set, int tag);
    return line_t'(longint'(tag) * SF_SETS + longint'(set));
  endfunction

  function automatic sal_tb_request new_request(int port, sal_opcode_e opcode, line_t line,
                                                bit [7:0] id, int first_beat = 0,
                                                int last_beat = BEATS_PER_LINE - 1);
    sal_tb_request request = new(port, opcode, line, first_beat, last_beat);
    request.id = id;
    return request;
  endfunction

  task automatic wait_issued(sal_tb_env env, sal_tb_request request, int limit = 5000);
    longint start_edge = current_edge;
    while (!request.issued) begin
      env.wait_edges(1);
      if (current_edge - start_edge > longint'(limit))
        tb_fail($sformatf("%s not accepted within %0d cycles", request.describe(), limit));
    end
  endtask

  function automatic void check_data(sal_tb_request request, line_data_t expected, string what);
    for (int beat = request.first_beat; beat <= request.last_beat; beat++)
    if (beat_of(request.read_data, beat) != beat_of(expected, beat)) begin
      tb_note($sformatf(
              "beat %0d got 0x%h expected 0x%h",
              beat,
              beat_of(
                  request.read_data, beat
              ),
              beat_of(
                  expected, beat
              )
              ));
      tb_fail($sformatf("%s: %s returned the wrong data", what, request.describe()));
    end
  endfunction

  function automatic int memory_reads_since(sal_tb_env env, line_t line, int from);
    int count = 0;
    for (int index = from; index < env.memory.read_log.size(); index++)
    if (env.memory.read_log[index].line == line) count++;
    return count;
  endfunction

  // The cluster model keeps a unique copy across SNP_READ_ONCE. The shared
  // state is an equally legal answer with the same CR bits, so it is set
  // here once the read is over.
  function automatic void share_copy(sal_tb_env env, int cluster, line_t line);
    sal_tb_cache_line record = env.cluster[cluster].line_record(line);
    case (record.state)
      STATE_UC: record.state = STATE_SC;
      STATE_UD: record.state = STATE_SD;
      default:
      tb_fail($sformatf(
              "C%0d holds line 0x%0h in %s, a unique state was expected",
              cluster,
              line,
              state_name(
                  record.state
              )
              ));
    endcase
  endfunction

  function automatic int snoop_log_size(sal_tb_env env, int cluster);
    return env.cluster[cluster].snoop_log.size();
  endfunction

  function automatic bit is_victim_snoop(sal_tb_snoop snoop);
    return snoop.op == SNP_CLEAN_INVALID && snoop.first_beat == 0;
  endfunction

  // First visible action of a read
  function automatic longint first_action(sal_tb_env env, sal_tb_request request, int read_from);
    longint earliest = -1;

    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
    foreach (env.cluster[cluster].snoop_log[index]) begin
      sal_tb_snoop snoop = env.cluster[cluster].snoop_log[index];
      if (snoop.line != request.line || !snoop_matches(snoop.op, request.opcode)) continue;
      if (snoop.valid_edge <= request.issue_edge) continue;
      if (request.done && snoop.valid_edge > request.done_edge) continue;
      if (earliest < 0 || snoop.valid_edge < earliest) earliest = snoop.valid_edge;
    end

    for (int index = read_from; index < env.memory.read_log.size(); index++) begin
      sal_tb_mem_read read = env.memory.read_log[index];
      if (read.line != request.line || read.valid_edge <= request.issue_edge) continue;
      if (request.done && read.valid_edge > request.done_edge) continue;
      if (earliest < 0 || read.valid_edge < earliest) earliest = read.valid_edge;
    end
    return earliest;
  endfunction

  // Every victim snoop on a request's line either ends before the request
  // does anything, or starts after the request's acknowledge.
  function automatic void check_victims_apart(sal_tb_env env, sal_tb_request requests[$],
                                              int log_from[NUM_CLUSTERS], int read_from,
                                              output int ahead, output int behind);
    ahead  = 0;
    behind = 0;
    foreach (requests[entry]) begin
      sal_tb_request request = requests[entry];
      longint        start_edge = first_action(env, request, read_from);

      if (start_edge < 0)
        tb_fail($sformatf("%s made no snoop and no memory read", request.describe()));
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      for (
          int index = log_from[cluster]; index < env.cluster[cluster].snoop_log.size(); index++
      ) begin
        sal_tb_snoop snoop = env.cluster[cluster].snoop_log[index];
        if (snoop.line != request.line || !is_victim_snoop(snoop)) continue;
        if (snoop.cr_edge >= 0 && snoop.cr_edge < start_edge) begin
          ahead++;
        end else if (snoop.valid_edge > request.ack_edge) begin
          behind++;
        end else begin
          tb_fail($sformatf(
                  "victim %s at C%0d (valid %0d, CR %0d) overlaps %s (active %0d to %0d)",
                  snoop.describe(),
                  cluster,
                  snoop.valid_edge,
                  snoop.cr_edge,
                  request.describe(),
                  start_edge,
                  request.ack_edge
                  ));
        end
      end
    end
  endfunction

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_model_test(input string name, input sal_tb_env env, output bit found);
    found = 1'b1;
    case (name)
      "writeunique_keeps_writer_bit":       test_writeunique_keeps_writer_bit(env);
      "io_writeunique_then_read":           test_io_writeunique_then_read(env);
      "cleanunique_keeps_copy_on_readonce": test_cleanunique_keeps_copy_on_readonce(env);
      "ack_holds_line":                     test_ack_holds_line(env);
      "victim_ahead_of_idle_head":          test_victim_ahead_of_idle_head(env);
      "victim_behind_started_head":         test_victim_behind_started_head(env);
      "coherent_all_ops_random":            test_coherent_all_ops_random(env);
      "dvm_sync_concurrent":                test_dvm_sync_concurrent(env);
      default:                              found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // WriteUnique keeps the writer's presence bit
  // ==========================================================================

  task automatic writer_bit_case(sal_tb_env env, line_t line);
    sal_tb_cache_line record = env.cluster[1].line_record(line);
    sal_tb_request    request;
    sal_tb_request    write;
    sal_tb_snoop      snoop;
    line_data_t       original;
    int               log_start;

    // C1 shared after a ReadOnce
    read_shared(env, 1, line, request);
    expect_resp(request, 1'b0, 1'b0);
    env.transact(new_request(NUM_CLUSTERS, OP_READ_ONCE, line, 8'h1));
    share_copy(env, 1, line);

    // Partial WriteUnique kept by C1
    original = record.data;
    write    = env.cluster[1].make_request(OP_WRITE_UNIQUE, line);
    env.transact(write);
    record.data  = merge_bytes(original, write.write_data, write.write_strobe);
    record.state = STATE_SC;
    if (record.data != env.ref_model.value(line))
      tb_fail($sformatf("line 0x%0h after %s differs from C1's merged copy", line, write.describe()
              ));

    // ReadUnique must snoop C1
    log_start = snoop_log_size(env, 1);
    request   = env.cluster[0].make_request(OP_READ_UNIQUE, line);
    env.transact(request);
    snoop = find_snoop(env, 1, line, log_start);
    if (snoop == null)
      tb_fail($sformatf(
              "C1 kept its copy after its WriteUnique and was not snooped by %s", request.describe()
              ));
    if (snoop.op != SNP_READ_UNIQUE) tb_fail($sformatf("C1 got %s", snoop.op.name()));
    if (snoop.cr_edge < 0 || snoop.cr_edge >= request.done_edge)
      tb_fail($sformatf("%s completed before C1 answered its snoop", request.describe()));
    expect_resp(request, 1'b0, 1'b0);
    expect_state(env, 0, line, STATE_UC);
    expect_state(env, 1, line, STATE_I);

    // New owner stores, writer rereads
    env.cluster[0].store(line, env.cluster[0].rng.line_data(), '1);
    read_shared(env, 1, line, request);
    check_data(request, env.cluster[0].data_of(line), "read after the new owner stored");
  endtask

  task automatic test_writeunique_keeps_writer_bit(sal_tb_env env);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      env.cluster[cluster].policy = SNOOP_POLICY_KEEP;
    start(env);

    writer_bit_case(env, 34'h1_0A10);
    writer_bit_case(env, 34'h1_0A11);
    env.finish();
  endtask

  // ==========================================================================
  // I/O WriteUnique followed by a ReadShared of the line
  // ==========================================================================

  typedef enum int {
    HOLD_AW,
    HOLD_W,
    SLOW_B
  } write_hold_e;

  task automatic release_memory(sal_tb_env env);
    env.memory.aw_ready_percent  = 100;
    env.memory.w_ready_percent   = 100;
    env.memory.write_latency_min = 4;
    env.memory.write_latency_max = 24;
  endtask

  task automatic writeunique_then_read(sal_tb_env env, line_t line, write_hold_e hold);
    sal_tb_request write;
    sal_tb_request reader;
    line_data_t    expected;
    int            read_mark = env.memory.read_log.size();
    int            write_mark = memory_writes_of(env, line);
    longint        start_edge;

    write              = new_request(NUM_CLUSTERS, OP_WRITE_UNIQUE, line, 8'h3, 1, 2);
    write.write_data   = env.io[0].rng.line_data();
    write.write_strobe = beat_mask(1, 2) & env.io[0].random_strobe();
    if ($countones(write.write_strobe) < 4) write.write_strobe = beat_mask(1, 2);
    expected = merge_bytes(env.memory.peek(line), write.write_data, write.write_strobe);

    case (hold)
      HOLD_AW: env.memory.aw_ready_percent = 0;
      HOLD_W:  env.memory.w_ready_percent = 0;
      SLOW_B: begin
        env.memory.write_latency_min = 400;
        env.memory.write_latency_max = 400;
      end
      default: ;
    endcase

    env.io[0].submit(write);
    wait_issued(env, write);
    reader = env.cluster[2].make_request(OP_READ_SHARED, line);
    env.cluster[2].submit(reader);
    wait_issued(env, reader);

    // Read waits for the write
    if (hold == SLOW_B) begin
      start_edge = current_edge;
      while (memory_writes_of(
          env, line
      ) == write_mark) begin
        env.wait_edges(1);
        if (current_edge - start_edge > 2000) tb_fail("the I/O write never reached memory");
      end
    end
    env.wait_edges(300);
    if (reader.done)
      tb_fail($sformatf("%s answered while the I/O write was still owed", reader.describe()));
    if (hold != SLOW_B && memory_reads_since(env, line, read_mark) != 0)
      tb_fail($sformatf("line 0x%0h read from memory ahead of the I/O write", line));

    release_memory(env);
    env.wait_acked(reader);
    env.wait_done(write);
    check_data(reader, expected, "ReadShared after an I/O WriteUnique");
    expect_resp(reader, 1'b0, 1'b0);
    expect_state(env, 2, line, STATE_UC);
    tb_note($sformatf(
            "%s: I/O B at %0d, ReadShared answered at %0d",
            hold.name(),
            write.done_edge,
            reader.first_response_edge
            ));
  endtask

  task automatic test_io_writeunique_then_read(sal_tb_env env);
    env.memory.fast = 1'b1;
    start(env);

    writeunique_then_read(env, 34'h1_1B20, HOLD_AW);
    writeunique_then_read(env, 34'h1_1B21, HOLD_W);
    writeunique_then_read(env, 34'h1_1B22, SLOW_B);
    env.finish();
  endtask

  // ==========================================================================
  // CleanUnique keeps its copy on a ReadOnce snoop
  // ==========================================================================

  task automatic cleanunique_case(sal_tb_env env, line_t line, bit dirty, snoop_policy_e policy);
    sal_tb_request request;
    sal_tb_request read_once;
    sal_tb_request clean_unique;
    sal_tb_snoop   snoop;
    int            log_start;
    int            write_mark;

    env.cluster[1].policy = SNOOP_POLICY_KEEP;
    if (dirty) begin
      make_unique(env, 1, line, 1'b1);
    end else begin
      read_shared(env, 1, line, request);
      expect_resp(request, 1'b0, 1'b0);
    end
    env.transact(new_request(NUM_CLUSTERS, OP_READ_ONCE, line, 8'h1));
    share_copy(env, 1, line);

    // ReadOnce queued ahead of CleanUnique
    env.cluster[1].policy          = policy;
    env.cluster[1].snoop_delay_min = 40;
    env.cluster[1].snoop_delay_max = 40;
    log_start                      = snoop_log_size(env, 1);
    write_mark                     = memory_writes_of(env, line);
    read_once                      = new_request(NUM_CLUSTERS + 1, OP_READ_ONCE, line, 8'h2);
    env.io[1].submit(read_once);
    wait_issued(env, read_once);
    clean_unique = env.cluster[1].make_request(OP_CLEAN_UNIQUE, line);
    env.cluster[1].submit(clean_unique);
    env.wait_acked(clean_unique);
    env.wait_done(read_once);
    env.cluster[1].snoop_delay_min = 1;
    env.cluster[1].snoop_delay_max = 8;

    snoop = find_snoop(env, 1, line, log_start);
    if (snoop == null || snoop.op != SNP_READ_ONCE)
      tb_fail($sformatf("C1 got no SNP_READ_ONCE for %s", read_once.describe()));
    if (!(clean_unique.issue_edge < snoop.cr_edge))
      tb_fail("the ReadOnce snoop was answered before the CleanUnique was accepted");
    if (snoop.state_after == STATE_I) tb_fail("C1 dropped its copy with a CleanUnique outstanding");

    if (clean_unique.beats_received != 1)
      tb_fail($sformatf(
              "%s got %0d R beats, one dataless beat expected",
              clean_unique.describe(),
              clean_unique.beats_received
              ));
    expect_resp(clean_unique, 1'b0, 1'b0);
    expect_state(env, 1, line, snoop.state_after == STATE_SD ? STATE_UD : STATE_UC);

    // Passed dirty data reaches memory
    if (memory_writes_of(env, line) != write_mark + int'(snoop.resp.pass_dirty))
      tb_fail($sformatf(
              "%0d memory writes of line 0x%0h, expected %0d",
              memory_writes_of(
                  env, line
              ) - write_mark,
              line,
              int'(snoop.resp.pass_dirty)
              ));
  endtask

  task automatic test_cleanunique_keeps_copy_on_readonce(sal_tb_env env);
    start(env);

    cleanunique_case(env, 34'h1_2C30, 1'b0, SNOOP_POLICY_KEEP);
    cleanunique_case(env, 34'h1_2C31, 1'b1, SNOOP_POLICY_KEEP);
    cleanunique_case(env, 34'h1_2C32, 1'b1, SNOOP_POLICY_PASS);
    env.finish();
  endtask

  // ==========================================================================
  // The line stays locked until the acknowledge
  // ==========================================================================

  task automatic ack_hold_case(sal_tb_env env, line_t line, bit shared_before);
    sal_tb_request request;
    sal_tb_request make;
    sal_tb_request reader;
    sal_tb_snoop   snoop;
    int            log_start;
    int            read_mark;
    int            write_mark;

    if (shared_before) begin
      read_shared(env, 0, line, request);
      read_shared(env, 1, line, request);
    end
    read_mark                      = env.memory.read_log.size();
    write_mark                     = memory_writes_of(env, line);
    log_start                      = snoop_log_size(env, 1);

    // Late response and RACK
    env.cluster[1].r_ready_percent = 0;
    env.cluster[1].ack_delay_min   = 100;
    env.cluster[1].ack_delay_max   = 100;
    make                           = env.cluster[1].make_request(OP_MAKE_UNIQUE, line);
    env.cluster[1].submit(make);
    wait_issued(env, make);
    reader = env.cluster[2].make_request(OP_READ_UNIQUE, line);
    env.cluster[2].submit(reader);
    wait_issued(env, reader);
    env.wait_edges(150);
    if (reader.done)
      tb_fail($sformatf("%s answered before C1 took its response", reader.describe()));
    env.cluster[1].r_ready_percent = 100;
    env.wait_acked(make);
    env.cluster[1].ack_delay_min = 0;
    env.cluster[1].ack_delay_max = 2;
    env.wait_acked(reader);

    snoop = find_snoop(env, 1, line, log_start);
    if (snoop == null || snoop.op != SNP_READ_UNIQUE)
      tb_fail($sformatf("C1 got no SNP_READ_UNIQUE for %s", reader.describe()));
    if (snoop.valid_edge <= make.ack_edge)
      tb_fail($sformatf("C1 snooped at %0d, before its RACK at %0d", snoop.valid_edge, make.ack_edge
              ));
    if (reader.first_response_edge <= make.ack_edge)
      tb_fail($sformatf("%s answered before the RACK of %s", reader.describe(), make.describe()));
    expect_resp(reader, 1'b0, 1'b1);
    expect_state(env, 2, line, STATE_UD);
    expect_state(env, 1, line, STATE_I);
    if (memory_reads_since(env, line, read_mark) != 0)
      tb_fail($sformatf("line 0x%0h read from memory although C1 held it dirty", line));
    if (memory_writes_of(env, line) != write_mark)
      tb_fail($sformatf("line 0x%0h written to memory although its dirty data was passed", line));
  endtask

  task automatic test_ack_holds_line(sal_tb_env env);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      env.cluster[cluster].policy = SNOOP_POLICY_KEEP;
    start(env);

    ack_hold_case(env, 34'h1_3D40, 1'b0);
    ack_hold_case(env, 34'h1_3D41, 1'b1);
    env.finish();
  endtask

  // ==========================================================================
  // Filter victim ahead of a head that has not started
  // ==========================================================================

  // C1 holds every way of the set dirty. Reads of all sixteen lines from C0
  // share one ID behind a read held in another line's queue, so none of them
  // may start. The seventeenth line then evicts one of the sixteen, whichever
  // way the replacement pointer names.
  task automatic victim_ahead_case(sal_tb_env env, int set);
    line_t         lines                                      [           $];
    sal_tb_request readers                                    [           $];
    sal_tb_request blocker;
    sal_tb_request predecessor;
    sal_tb_request newcomer;
    sal_tb_request evicted;
    sal_tb_snoop   victim;
    line_t         blocked_line = line_in_set(set ^ 'h400, 3);
    int            log_from                                   [NUM_CLUSTERS];
    int            read_from;
    int            ahead;
    int            behind;
    longint        start_edge;

    for (int way = 0; way < SF_WAYS; way++) lines.push_back(line_in_set(set, way + 1));

    // Fill the set
    foreach (lines[index]) make_unique(env, 1, lines[index], 1'b1);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      log_from[cluster] = snoop_log_size(env, cluster);
    read_from = env.memory.read_log.size();

    // Blocker with a late RACK
    env.cluster[3].ack_delay_min = 1000;
    env.cluster[3].ack_delay_max = 1000;
    blocker = env.cluster[3].make_request(OP_READ_UNIQUE, blocked_line);
    env.cluster[3].submit(blocker);
    env.wait_done(blocker);

    // Same-ID reads behind the blocker
    predecessor    = env.cluster[0].make_request(OP_READ_SHARED, blocked_line);
    predecessor.id = 8'h5;
    env.cluster[0].submit(predecessor);
    foreach (lines[index]) begin
      sal_tb_request request = env.cluster[0].make_request(OP_READ_SHARED, lines[index]);
      request.id = 8'h5;
      env.cluster[0].submit(request);
      readers.push_back(request);
    end
    foreach (readers[index]) wait_issued(env, readers[index]);
    env.wait_edges(50);
    foreach (readers[index])
      if (first_action(env, readers[index], read_from) >= 0)
        tb_fail($sformatf("%s started before its same-ID predecessor", readers[index].describe()));

    // Seventeenth line evicts one
    newcomer = env.cluster[2].make_request(OP_READ_SHARED, line_in_set(set, SF_WAYS + 1));
    env.transact(newcomer);
    start_edge = current_edge;
    victim     = null;
    while (victim == null) begin
      for (int index = log_from[1]; index < env.cluster[1].snoop_log.size(); index++)
      if (is_victim_snoop(
              env.cluster[1].snoop_log[index]
          ) && env.cluster[1].snoop_log[index].cr_taken)
        victim = env.cluster[1].snoop_log[index];
      if (victim == null) env.wait_edges(1);
      if (blocker.acked || current_edge - start_edge > 600)
        tb_fail("no victim ran while the reads of the set were held");
    end
    env.wait_edges(20);

    evicted = null;
    foreach (readers[index]) if (readers[index].line == victim.line) evicted = readers[index];
    if (evicted == null) tb_fail($sformatf("victim of line 0x%0h outside the set", victim.line));
    if (evicted.done || first_action(env, evicted, read_from) >= 0)
      tb_fail($sformatf("%s acted before the RACK that holds its predecessor", evicted.describe()));
    tb_note($sformatf(
            "victim of line 0x%0h answered at %0d while %s waited",
            victim.line,
            victim.cr_edge,
            evicted.describe()
            ));

    // Release the chain, check overlaps
    env.wait_acked(blocker);
    env.cluster[3].ack_delay_min = 0;
    env.cluster[3].ack_delay_max = 2;
    env.wait_acked(predecessor);
    foreach (readers[index]) env.wait_acked(readers[index]);

    expect_resp(evicted, 1'b0, 1'b0);
    if (memory_reads_since(env, evicted.line, read_from) == 0)
      tb_fail($sformatf("%s did not allocate again from memory", evicted.describe()));
    check_victims_apart(env, readers, log_from, read_from, ahead, behind);
    $display("VICTIM_AHEAD set=0x%0h evicted=0x%0h victims_ahead=%0d victims_behind=%0d", set,
             evicted.line, ahead, behind);
    if (ahead == 0) tb_fail("no victim was placed ahead of a waiting head");
  endtask

  task automatic test_victim_ahead_of_idle_head(sal_tb_env env);
    env.memory.fast       = 1'b1;
    env.cluster[1].policy = SNOOP_POLICY_PASS;
    start(env);

    victim_ahead_case(env, 'h154);
    victim_ahead_case(env, 'h2A5);
    env.finish();
  endtask

  // ==========================================================================
  // Filter victim behind a head that has started
  // ==========================================================================

  // Sixteen cold reads fill the set and all reach memory before the
  // seventeenth line evicts one of them, so the victim's line always has a
  // started head in flight.
  task automatic victim_behind_case(sal_tb_env env, int set);
    sal_tb_request readers                                [           $];
    sal_tb_request newcomer;
    int            log_from                               [NUM_CLUSTERS];
    int            read_from = env.memory.read_log.size();
    int            ahead;
    int            behind;
    longint        start_edge;

    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      log_from[cluster] = snoop_log_size(env, cluster);

    for (int way = 0; way < SF_WAYS; way++) begin
      sal_tb_request request = env.cluster[0].make_request(
          OP_READ_SHARED, line_in_set(set, way + 1)
      );
      request.id = 8'(way % 4);
      env.cluster[0].submit(request);
      readers.push_back(request);
    end
    foreach (readers[index]) wait_issued(env, readers[index]);
    start_edge = current_edge;
    foreach (readers[index])
      while (memory_reads_since(
          env, readers[index].line, read_from
      ) == 0) begin
        env.wait_edges(1);
        if (current_edge - start_edge > 1000) tb_fail("the reads of the set did not reach memory");
      end
    foreach (readers[index])
      if (readers[index].done)
        tb_fail($sformatf("%s answered before the set was full", readers[index].describe()));

    newcomer = env.cluster[2].make_request(OP_READ_SHARED, line_in_set(set, SF_WAYS + 1));
    env.transact(newcomer);
    foreach (readers[index]) env.wait_acked(readers[index]);
    env.wait_edges(200);

    check_victims_apart(env, readers, log_from, read_from, ahead, behind);
    $display("VICTIM_BEHIND set=0x%0h victims_ahead=%0d victims_behind=%0d", set, ahead, behind);
    if (behind == 0) tb_fail("no victim was made for a line with a started head");
    if (ahead != 0) tb_fail("a victim ran ahead of a head that had started");
  endtask

  task automatic test_victim_behind_started_head(sal_tb_env env);
    env.cluster[0].ack_delay_min = 60;
    env.cluster[0].ack_delay_max = 60;
    start(env);

    victim_behind_case(env, 'h0C8);
    victim_behind_case(env, 'h3E3);
    env.finish();
  endtask

  // ==========================================================================
  // Random traffic over every opcode from every port
  // ==========================================================================

  localparam bit [7:0] DVM_COMPLETE_ID = 8'h00;
  localparam bit [7:0] DVM_MESSAGE_ID = 8'h30;
  localparam bit [7:0] DVM_SYNC_ID = 8'h31;
  localparam int SYNC_COMPLETE_DELAY = 40;
  localparam bit [7:0] BARRIER_ID = 8'h40;
  localparam int LINE_IDS = 4;

  // A Sync is outstanding until the cluster's CR to its SNP_DVM_COMPLETE
  function automatic bit sync_outstanding(sal_tb_env env, int cluster, sal_tb_request sync);
    if (sync != null && !sync.done) return 1'b1;
    if (env.cluster[cluster].dvm_complete_expected != 0) return 1'b1;
    foreach (env.cluster[cluster].snoops[entry])
    if (env.cluster[cluster].snoops[entry].op == SNP_DVM_COMPLETE) return 1'b1;
    return 1'b0;
  endfunction

  // Traffic of all seven ports. Line requests use IDs 1 to LINE_IDS, so the
  // DVM Complete that the cluster model issues on ID 0 never shares an ID
  // with an outstanding read.
  class sal_all_ops_traffic;
    sal_tb_env     env;
    sal_tb_rng     rng;
    line_t         lines                       [           $];
    line_t         no_snoop_lines              [           $];
    bit            enable;

    int            issue_percent                               = 30;
    int            store_percent                               = 20;
    int            max_outstanding                             = 6;
    int            cluster_weight              [sal_opcode_e];
    int            io_weight                   [sal_opcode_e];

    sal_tb_request barrier_read                [   NUM_PORTS];
    sal_tb_request barrier_write               [   NUM_PORTS];
    sal_tb_request dvm_message                 [NUM_CLUSTERS];
    sal_tb_request dvm_sync                    [NUM_CLUSTERS];
    sal_tb_request no_snoop_reads              [           $];
    bit            complete_seen[int unsigned];
    int unsigned   cluster_count               [sal_opcode_e];
    int unsigned   io_count                    [sal_opcode_e];

    function new(sal_tb_env env);
      this.env = env;
      this.rng = new(env.seed, 200);
    endfunction

    // ========================================================================
    // Domains
    // ========================================================================

    function sal_domain_e pick_domain(sal_opcode_e opcode);
      if (is_non_snooping_op(opcode)) return rng.chance(50) ? DOMAIN_NON_SHAREABLE : DOMAIN_SYSTEM;
      if (is_mbd_op(opcode)) return sal_domain_e'(rng.below(4));
      if (opcode inside {OP_CLEAN_SHARED, OP_CLEAN_INVALID, OP_MAKE_INVALID})
        return sal_domain_e'(rng.range(1, 3));
      return sal_domain_e'(rng.range(1, 2));
    endfunction

    // ========================================================================
    // Issue
    // ========================================================================

    function void count(int port, sal_opcode_e opcode);
      if (port < NUM_CLUSTERS) cluster_count[opcode]++;
      else io_count[opcode]++;
    endfunction

    function void issue(sal_tb_request request);
      request.domain = pick_domain(request.opcode);
      count(request.port, request.opcode);
      env.port[request.port].submit(request);
    endfunction

    function void issue_barrier(int port);
      sal_opcode_e opcode = rng.chance(50) ? OP_BARRIER_MEMORY : OP_BARRIER_SYNC;
      barrier_read[port]           = new_request(port, opcode, '0, BARRIER_ID);
      barrier_write[port]          = new_request(port, opcode, '0, BARRIER_ID);
      barrier_write[port].is_write = 1'b1;
      issue(barrier_read[port]);
      barrier_write[port].domain = barrier_read[port].domain;
      env.port[port].submit(barrier_write[port]);
    endfunction

    function bit barrier_open(int port);
      if (barrier_read[port] == null) return 1'b0;
      if (barrier_read[port].done && barrier_write[port].done) begin
        barrier_read[port]  = null;
        barrier_write[port] = null;
        return 1'b0;
      end
      return 1'b1;
    endfunction

    // ReadNoSnoop and WriteNoSnoop
    function sal_tb_request no_snoop_request(int port, sal_opcode_e opcode, line_t line);
      sal_tb_request request;
      int            first_beat = rng.range(0, BEATS_PER_LINE - 1);
      int            last_beat = rng.range(first_beat, BEATS_PER_LINE - 1);

      request = new_request(port, opcode, line, 8'(rng.range(1, LINE_IDS)), first_beat, last_beat);
      if (opcode == OP_WRITE_NO_SNOOP) begin
        request.write_data = rng.line_data();
        request.write_strobe = beat_mask(first_beat, last_beat) &
            line_mask_t'({rng.next(), rng.next()});
        if ($countones(request.write_strobe) < 4)
          request.write_strobe = beat_mask(first_beat, last_beat);
      end
      return request;
    endfunction

    function sal_opcode_e pick_opcode(int weights[sal_opcode_e], sal_tb_cluster cluster,
                                      cache_state_e state, output bit found);
      int          total = 0;
      int          pick;
      sal_opcode_e choice;

      found = 1'b0;
      foreach (weights[opcode])
      if (cluster == null || cluster.may_issue(state, opcode)) total += weights[opcode];
      if (total == 0) return OP_READ_ONCE;
      pick = rng.below(total);
      foreach (weights[opcode]) begin
        if (cluster != null && !cluster.may_issue(state, opcode)) continue;
        if (pick < weights[opcode]) begin
          choice = opcode;
          found  = 1'b1;
          break;
        end
        pick -= weights[opcode];
      end
      return choice;
    endfunction

    // ========================================================================
    // Clusters
    // ========================================================================

    function bit sync_allowed(int index);
      return !sync_outstanding(env, index, dvm_sync[index]);
    endfunction

    function void cluster_step(int index);
      sal_tb_cluster cluster = env.cluster[index];
      line_t         line;
      int            pick;
      bit            found;
      sal_opcode_e   opcode;

      if (rng.chance(store_percent)) begin
        line = lines[rng.below(lines.size())];
        if (cluster.line_free(line) && is_unique_state(cluster.state_of(line)))
          cluster.store(line, rng.line_data(), line_mask_t'({rng.next(), rng.next()}));
      end

      if (barrier_open(index) || cluster.outstanding() >= max_outstanding) return;
      if (!rng.chance(issue_percent)) return;
      pick = rng.below(100);

      // Barrier, DVM message and DVM Sync
      if (pick < 3) begin
        issue_barrier(index);
        return;
      end
      if (pick < 6) begin
        if (dvm_message[index] != null && !dvm_message[index].done) return;
        dvm_message[index] =
            new_request(index, OP_DVM_MESSAGE, line_t'(rng.next()), DVM_MESSAGE_ID);
        issue(dvm_message[index]);
        return;
      end
      if (pick < 8) begin
        if (!sync_allowed(index)) return;
        dvm_sync[index] = new_request(index, OP_DVM_SYNC, line_t'(rng.next()), DVM_SYNC_ID);
        issue(dvm_sync[index]);
        return;
      end

      // Non-snooping lines
      if (pick < 16) begin
        sal_tb_request    request;
        sal_tb_cache_line record;
        line   = no_snoop_lines[rng.below(no_snoop_lines.size())];
        opcode = rng.chance(50) ? OP_READ_NO_SNOOP : OP_WRITE_NO_SNOOP;
        if (!cluster.line_free(line)) return;
        request        = no_snoop_request(index, opcode, line);
        record         = cluster.line_record(line);
        record.pending = request;
        record.last    = request;
        if (opcode == OP_READ_NO_SNOOP) no_snoop_reads.push_back(request);
        issue(request);
        return;
      end

      // Coherent line requests
      line = lines[rng.below(lines.size())];
      if (!cluster.line_free(line)) return;
      opcode = pick_opcode(cluster_weight, cluster, cluster.state_of(line), found);
      if (!found) return;
      begin
        sal_tb_request request = cluster.make_request(opcode, line);
        request.id = 8'(rng.range(1, LINE_IDS));
        issue(request);
      end
    endfunction

    // ========================================================================
    // I/O ports
    // ========================================================================

    function void io_step(int index);
      sal_tb_io_master io = env.io[index];
      int              port = NUM_CLUSTERS + index;
      bit              found;
      sal_opcode_e     opcode;
      sal_tb_request   request;

      if (barrier_open(port) || io.outstanding() >= max_outstanding) return;
      if (!rng.chance(issue_percent)) return;
      if (rng.chance(4)) begin
        issue_barrier(port);
        return;
      end
      opcode = pick_opcode(io_weight, null, STATE_I, found);
      if (!found) return;
      if (is_non_snooping_op(opcode))
        request = no_snoop_request(port, opcode, no_snoop_lines[rng.below(no_snoop_lines.size())]);
      else request = io.make_request(opcode, lines[rng.below(lines.size())]);
      request.id = 8'(rng.range(1, LINE_IDS + 2));
      issue(request);
    endfunction

    // ========================================================================
    // Clocked loop
    // ========================================================================

    // DVM Complete is issued by the cluster model itself, so it is counted
    // when it appears at the port.
    function void count_dvm_completes();
      for (int index = 0; index < NUM_CLUSTERS; index++) begin
        foreach (env.cluster[index].ar_queue[entry])
        note_complete(env.cluster[index].ar_queue[entry]);
        foreach (env.cluster[index].reads[entry]) note_complete(env.cluster[index].reads[entry]);
      end
    endfunction

    function void note_complete(sal_tb_request request);
      if (request.opcode != OP_DVM_COMPLETE || complete_seen.exists(request.serial)) return;
      if (request.id != DVM_COMPLETE_ID)
        tb_fail($sformatf("%s uses an ID of the line requests", request.describe()));
      complete_seen[request.serial] = 1'b1;
      cluster_count[OP_DVM_COMPLETE]++;
    endfunction

    // Cluster ReadNoSnoop data is checked here, as the cluster model leaves it
    function void check_no_snoop_reads();
      for (int index = no_snoop_reads.size() - 1; index >= 0; index--) begin
        if (!no_snoop_reads[index].done) continue;
        env.ref_model.check_read(no_snoop_reads[index], 1'b0);
        no_snoop_reads.delete(index);
      end
    endfunction

    task run();
      forever begin
        env.wait_edges(1);
        check_no_snoop_reads();
        count_dvm_completes();
        if (!enable) continue;
        for (int index = 0; index < NUM_CLUSTERS; index++) cluster_step(index);
        for (int index = 0; index < NUM_IO_PORTS; index++) io_step(index);
      end
    endtask

    function bit dvm_pending();
      for (int index = 0; index < NUM_CLUSTERS; index++)
      if (env.cluster[index].dvm_complete_expected != 0) return 1'b1;
      return 1'b0;
    endfunction

    // ========================================================================
    // Opcode coverage
    // ========================================================================

    function void report();
      sal_opcode_e unweighted[] = '{
          OP_READ_NO_SNOOP,
          OP_WRITE_NO_SNOOP,
          OP_DVM_MESSAGE,
          OP_DVM_SYNC,
          OP_DVM_COMPLETE,
          OP_BARRIER_MEMORY,
          OP_BARRIER_SYNC
      };
      string missing = "";

      foreach (cluster_weight[opcode])
      if (!cluster_count.exists(opcode)) missing = {missing, " C:", opcode.name()};
      foreach (unweighted[index])
      if (!cluster_count.exists(unweighted[index]))
        missing = {missing, " C:", unweighted[index].name()};
      foreach (io_weight[opcode])
      if (!io_count.exists(opcode)) missing = {missing, " IO:", opcode.name()};
      if (!io_count.exists(OP_BARRIER_MEMORY)) missing = {missing, " IO:OP_BARRIER_MEMORY"};
      if (!io_count.exists(OP_BARRIER_SYNC)) missing = {missing, " IO:OP_BARRIER_SYNC"};
      foreach (cluster_count[opcode])
      $display("ALL_OPS cluster %-26s %0d", opcode.name(), cluster_count[opcode]);
      foreach (io_count[opcode])
      $display("ALL_OPS io      %-26s %0d", opcode.name(), io_count[opcode]);
      if (missing != "") tb_fail({"opcodes never issued:", missing});
    endfunction
  endclass

  task automatic test_coherent_all_ops_random(sal_tb_env env);
    sal_all_ops_traffic traffic = new(env);
    longint             start_edge;

    for (int index = 0; index < 8; index++) traffic.lines.push_back(34'h1_4E00 + 34'(index));
    for (int index = 0; index < 3; index++)
      traffic.no_snoop_lines.push_back(34'h1_4F00 + 34'(index));

    // Line opcode weights
    traffic.cluster_weight[OP_READ_ONCE]             = 1;
    traffic.cluster_weight[OP_READ_CLEAN]            = 1;
    traffic.cluster_weight[OP_READ_NOT_SHARED_DIRTY] = 1;
    traffic.cluster_weight[OP_READ_SHARED]           = 4;
    traffic.cluster_weight[OP_READ_UNIQUE]           = 2;
    traffic.cluster_weight[OP_CLEAN_UNIQUE]          = 3;
    traffic.cluster_weight[OP_MAKE_UNIQUE]           = 1;
    traffic.cluster_weight[OP_CLEAN_SHARED]          = 1;
    traffic.cluster_weight[OP_CLEAN_INVALID]         = 1;
    traffic.cluster_weight[OP_MAKE_INVALID]          = 1;
    traffic.cluster_weight[OP_WRITE_UNIQUE]          = 1;
    traffic.cluster_weight[OP_WRITE_LINE_UNIQUE]     = 1;
    traffic.cluster_weight[OP_WRITE_BACK]            = 2;
    traffic.cluster_weight[OP_WRITE_CLEAN]           = 1;
    traffic.cluster_weight[OP_WRITE_EVICT]           = 1;
    traffic.cluster_weight[OP_EVICT]                 = 2;
    traffic.io_weight[OP_READ_NO_SNOOP]              = 1;
    traffic.io_weight[OP_READ_ONCE]                  = 4;
    traffic.io_weight[OP_CLEAN_SHARED]               = 1;
    traffic.io_weight[OP_CLEAN_INVALID]              = 1;
    traffic.io_weight[OP_MAKE_INVALID]               = 1;
    traffic.io_weight[OP_WRITE_NO_SNOOP]             = 1;
    traffic.io_weight[OP_WRITE_UNIQUE]               = 2;
    traffic.io_weight[OP_WRITE_LINE_UNIQUE]          = 1;

    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].id_count        = 1;
      env.cluster[cluster].keep_snoop_log  = 1'b0;
      env.cluster[cluster].ack_delay_max   = 4;
      env.cluster[cluster].w_early_percent = 30;
    end
    for (int index = 0; index < NUM_IO_PORTS; index++) env.io[index].w_early_percent = 30;
    env.set_backpressure(70);
    env.set_snoop_delay(1, 16);
    env.memory.interleave = 1'b1;
    start(env);

    fork
      traffic.run();
    join_none
    traffic.enable = 1'b1;
    while (env.completed() < 8000) env.wait_edges(100);
    traffic.enable = 1'b0;

    // DVM Syncs finish with a snoop after their R, which the idle check misses
    start_edge = current_edge;
    while (env.busy() || traffic.dvm_pending()) begin
      env.wait_edges(10);
      if (current_edge - start_edge > 20000) begin
        env.report_outstanding();
        tb_fail("traffic did not drain");
      end
    end
    env.wait_edges(10);
    traffic.report();
    env.finish();
  endtask

  // ==========================================================================
  // DVM Syncs from two clusters at once
  // ==========================================================================

  // The DVM Complete snoop that ends a Sync, the first one after its handshake
  function automatic sal_tb_snoop sync_complete(sal_tb_env env, sal_tb_request sync);
    foreach (env.cluster[sync.port].snoop_log[index])
    if (env.cluster[sync.port].snoop_log[index].op == SNP_DVM_COMPLETE &&
        env.cluster[sync.port].snoop_log[index].accept_edge > sync.issue_edge)
      return env.cluster[sync.port].snoop_log[index];
    return null;
  endfunction

  // A second Sync taken more than the window before the later of the first
  // Sync's DVM Complete CR and R handshake is refused, and one taken in that
  // cycle or after it is accepted. Inside the window the outcome is free.
  function automatic void check_sync_pair(sal_tb_env env, sal_tb_request first,
                                          sal_tb_request second);
    sal_tb_snoop complete = sync_complete(env, first);
    longint      later;

    if (complete == null || !complete.cr_taken)
      tb_fail($sformatf("%s got no DVM Complete snoop answer", first.describe()));
    later = first.done_edge > complete.cr_edge ? first.done_edge : complete.cr_edge;
    if (second.rejected && second.issue_edge + 64'(SYNC_WINDOW) >= later)
      tb_fail($sformatf(
              "%s was taken at %0d, inside the window before %0d, so the case was not shown",
              second.describe(),
              second.issue_edge,
              later
              ));
    if (!second.rejected && second.issue_edge < later)
      tb_fail($sformatf(
              "%s was taken at %0d, before the previous Sync ended at %0d",
              second.describe(),
              second.issue_edge,
              later
              ));
  endfunction

  // Each of C1 and C3 issues its next Sync as soon as its previous one has
  // ended, while the other's Sync is in flight. Every Sync must get OKAY.
  // Every fourth round, a second Sync follows the handshake of the first at
  // once and must get SLVERR. The targets send their DVM Complete after
  // SYNC_COMPLETE_DELAY cycles, which keeps that second Sync well outside the
  // window before the first ends.
  task automatic test_dvm_sync_concurrent(sal_tb_env env);
    int            origins     [           2] = '{1, 3};
    int            rounds = 40;
    sal_tb_request syncs       [NUM_CLUSTERS];
    sal_tb_request early       [NUM_CLUSTERS];
    sal_tb_request early_after [NUM_CLUSTERS];
    int            issued      [NUM_CLUSTERS];
    sal_tb_request firsts      [$];
    sal_tb_request seconds     [$];
    int            refused = 0;

    env.set_snoop_delay(1, 16);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      env.cluster[cluster].dvm_complete_delay = SYNC_COMPLETE_DELAY;
    start(env);

    while (issued[origins[0]] < rounds || issued[origins[1]] < rounds) begin
      env.wait_edges(1);
      foreach (origins[entry]) begin
        int cluster = origins[entry];

        // The cluster model counts a DVM Complete for every Sync response
        if (early[cluster] != null && early[cluster].done) begin
          env.cluster[cluster].dvm_complete_expected--;
          refused++;
          early[cluster] = null;
        end
        if (syncs[cluster] != null && syncs[cluster].issued && !syncs[cluster].done &&
            early[cluster] == null && issued[cluster] % 4 == 2 &&
            early_after[cluster] != syncs[cluster]) begin
          early[cluster] = new_request(cluster, OP_DVM_SYNC, line_t'(34'h100 + 34'(issued[cluster])),
                                       DVM_SYNC_ID + 8'h1);
          early[cluster].error_expected = 1'b1;
          early[cluster].rejected       = 1'b1;
          env.cluster[cluster].submit(early[cluster]);
          early_after[cluster] = syncs[cluster];
          firsts.push_back(syncs[cluster]);
          seconds.push_back(early[cluster]);
        end

        if (issued[cluster] == rounds || early[cluster] != null ||
            sync_outstanding(env, cluster, syncs[cluster]))
          continue;
        if (syncs[cluster] != null) begin
          sal_tb_request next =
              new_request(cluster, OP_DVM_SYNC, line_t'(34'(issued[cluster] + 1)), DVM_SYNC_ID);
          env.cluster[cluster].submit(next);
          firsts.push_back(syncs[cluster]);
          seconds.push_back(next);
          syncs[cluster] = next;
        end else begin
          syncs[cluster] =
              new_request(cluster, OP_DVM_SYNC, line_t'(34'(issued[cluster] + 1)), DVM_SYNC_ID);
          env.cluster[cluster].submit(syncs[cluster]);
        end
        issued[cluster]++;
      end
    end
    foreach (origins[entry])
      while (sync_outstanding(env, origins[entry], syncs[origins[entry]]) ||
             early[origins[entry]] != null) begin
        env.wait_edges(1);
        if (early[origins[entry]] != null && early[origins[entry]].done) begin
          env.cluster[origins[entry]].dvm_complete_expected--;
          refused++;
          early[origins[entry]] = null;
        end
      end
    foreach (firsts[index]) check_sync_pair(env, firsts[index], seconds[index]);
    tb_note($sformatf("%0d Sync pairs checked, %0d second Syncs refused", firsts.size(), refused));
    if (refused == 0) tb_fail("no second Sync was sent, so the refused side was not shown");
    env.finish();
  endtask

endpackage
