// ============================================================================
// sal_test_pkg.sv : top-level directed and random tests
// ============================================================================

package sal_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;

  localparam int SF_SETS_FULL = 2048;

  // ==========================================================================
  // Common steps
  // ==========================================================================

  task automatic start(sal_tb_env env);
    env.reset_dut();
  endtask

  function automatic void expect_resp(sal_tb_request request, bit is_shared, bit pass_dirty);
    if (request.read_resp.is_shared != is_shared || request.read_resp.pass_dirty != pass_dirty)
      tb_fail($sformatf(
              "%s: IsShared=%0d PassDirty=%0d, expected %0d and %0d",
              request.describe(),
              request.read_resp.is_shared,
              request.read_resp.pass_dirty,
              is_shared,
              pass_dirty
              ));
  endfunction

  function automatic void expect_state(sal_tb_env env, int cluster, line_t line,
                                       cache_state_e state);
    cache_state_e seen = env.cluster[cluster].state_of(line);
    if (seen != state)
      tb_fail($sformatf(
              "C%0d holds line 0x%0h in %s, expected %s", cluster, line, seen.name(), state.name()
              ));
  endfunction

  function automatic int dirty_owners(sal_tb_env env, line_t line);
    int count = 0;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
    if (is_dirty_state(env.cluster[cluster].state_of(line))) count++;
    return count;
  endfunction

  function automatic int memory_reads_of(sal_tb_env env, line_t line);
    int count = 0;
    foreach (env.memory.read_log[index]) if (env.memory.read_log[index].line == line) count++;
    return count;
  endfunction

  function automatic int memory_writes_of(sal_tb_env env, line_t line);
    if (!env.memory.line_writes.exists(line)) return 0;
    return int'(env.memory.line_writes[line]);
  endfunction

  // First snoop logged at a cluster for the line from the given log position
  function automatic sal_tb_snoop find_snoop(sal_tb_env env, int cluster, line_t line, int from);
    for (int index = from; index < env.cluster[cluster].snoop_log.size(); index++)
    if (env.cluster[cluster].snoop_log[index].line == line)
      return env.cluster[cluster].snoop_log[index];
    return null;
  endfunction

  // Bring a line into one cluster in a unique state, dirty when asked
  task automatic make_unique(sal_tb_env env, int cluster, line_t line, bit dirty);
    sal_tb_request request = env.cluster[cluster].make_request(OP_READ_UNIQUE, line);
    env.transact(request);
    if (dirty) begin
      env.cluster[cluster].store(line, env.cluster[cluster].rng.line_data(), '1);
    end
  endtask

  task automatic read_shared(sal_tb_env env, int cluster, line_t line,
                             output sal_tb_request request);
    request = env.cluster[cluster].make_request(OP_READ_SHARED, line);
    env.transact(request);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_test(string name, sal_tb_env env);
    case (name)
      "readshared_cold_miss":     test_readshared_cold_miss(env);
      "readshared_hit_uc":        test_readshared_hit_uc(env);
      "readshared_hit_ud":        test_readshared_hit_ud(env);
      "readunique_dirty_forward": test_readunique_dirty_forward(env);
      "latency":                  test_latency(env);
      "readshared_random":        test_readshared_random(env, 1'b0);
      "readonce_io_random":       test_readshared_random(env, 1'b1);
      "ack_order":                test_ack_order(env);
      "same_id_order":            test_same_id_order(env);
      "register_id":              test_register_id(env);
      "readclean_hit_ud":         test_readclean_hit_ud(env);
      "writeunique_partial_sd":   test_writeunique_partial_sd(env);
      "cleanunique_lost_copy":    test_cleanunique_lost_copy(env);
      "victim_random":            test_victim_random(env);
      "reset_first_access":       test_reset_first_access(env);
      "reset_mid_traffic":        test_reset_mid_traffic(env);
      "coherent_mixed_random":    test_coherent_mixed_random(env);
      "bandwidth":                test_bandwidth(env);
      default:                    tb_fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // ==========================================================================
  // ReadShared, cold miss
  // ==========================================================================

  task automatic test_readshared_cold_miss(sal_tb_env env);
    line_t         line = 34'h0_1000;
    sal_tb_request request;

    start(env);
    read_shared(env, 0, line, request);
    expect_resp(request, 1'b0, 1'b0);
    expect_state(env, 0, line, STATE_UC);
    if (memory_reads_of(env, line) != 1)
      tb_fail($sformatf(
              "%0d memory reads of line 0x%0h, expected 1", memory_reads_of(env, line), line));
    if (env.cluster[1].snoop_log.size() + env.cluster[2].snoop_log.size() +
        env.cluster[3].snoop_log.size() != 0)
      tb_fail("a cold miss snooped another cluster");
    env.finish();
  endtask

  // ==========================================================================
  // ReadShared hitting UniqueClean
  // ==========================================================================

  task automatic test_readshared_hit_uc(sal_tb_env env);
    line_t         line = 34'h0_1100;
    sal_tb_request request;
    sal_tb_snoop   snoop;
    int            log_start;

    env.cluster[1].policy = SNOOP_POLICY_KEEP;
    start(env);

    read_shared(env, 1, line, request);
    expect_resp(request, 1'b0, 1'b0);
    expect_state(env, 1, line, STATE_UC);

    log_start = env.cluster[1].snoop_log.size();
    read_shared(env, 0, line, request);
    if (memory_reads_of(env, line) != 1) tb_fail("memory was read although C1 forwarded the line");
    snoop = find_snoop(env, 1, line, log_start);
    if (snoop == null) tb_fail("C1 was not snooped for the line it holds");
    if (snoop.op != SNP_READ_SHARED) tb_fail($sformatf("C1 got %s", snoop.op.name()));
    if (snoop.cd_beats_taken != BEATS_PER_LINE) tb_fail("C1 snoop data was not taken");
    expect_resp(request, 1'b1, 1'b0);
    expect_state(env, 0, line, STATE_SC);
    expect_state(env, 1, line, STATE_SC);
    env.finish();
  endtask

  // ==========================================================================
  // ReadShared hitting UniqueDirty, with the holder keeping or passing dirty
  // ==========================================================================

  task automatic test_readshared_hit_ud(sal_tb_env env);
    line_t         line;
    sal_tb_request request;
    sal_tb_snoop   snoop;
    int            log_start;

    start(env);
    for (int phase = 0; phase < 2; phase++) begin
      line = 34'h0_1200 + 34'(phase);
      env.cluster[1].policy = phase == 0 ? SNOOP_POLICY_KEEP : SNOOP_POLICY_PASS;

      make_unique(env, 1, line, 1'b1);
      expect_state(env, 1, line, STATE_UD);

      log_start = env.cluster[1].snoop_log.size();
      read_shared(env, 0, line, request);
      snoop = find_snoop(env, 1, line, log_start);
      if (snoop == null || snoop.cd_beats_taken != BEATS_PER_LINE)
        tb_fail("C1 did not forward its dirty line");
      if (memory_reads_of(env, line) != 1)
        tb_fail("memory was read although C1 forwarded the line");
      if (memory_writes_of(env, line) != 0)
        tb_fail("memory was written although the dirty line stayed cached");
      if (dirty_owners(env, line) != 1)
        tb_fail($sformatf(
                "%0d dirty owners after ReadShared of a dirty line", dirty_owners(env, line)));
      if (phase == 0) begin
        expect_resp(request, 1'b1, 1'b0);
        expect_state(env, 1, line, STATE_SD);
      end else begin
        expect_resp(request, 1'b1, 1'b1);
        expect_state(env, 0, line, STATE_SD);
      end
    end
    env.finish();
  endtask

  // ==========================================================================
  // ReadUnique with a dirty holder and a holder without data
  // ==========================================================================

  // C1 holds the line SharedDirty and C2 SharedClean. C2 answers first and
  // without data, so C1's dirty response is the first data-carrying one and
  // its dirty duty passes to the requester, with no memory write.
  task automatic test_readunique_dirty_forward(sal_tb_env env);
    sal_tb_request request;
    line_t         line;

    env.cluster[1].policy             = SNOOP_POLICY_KEEP;
    env.cluster[1].snoop_delay_min    = 12;
    env.cluster[1].snoop_delay_max    = 12;
    env.cluster[2].clean_data_percent = 0;
    env.cluster[2].snoop_delay_min    = 1;
    env.cluster[2].snoop_delay_max    = 1;
    start(env);

    for (int round = 0; round < 4; round++) begin
      line = 34'h0_1300 + 34'(round);
      make_unique(env, 1, line, 1'b1);
      read_shared(env, 2, line, request);
      expect_state(env, 1, line, STATE_SD);
      expect_state(env, 2, line, STATE_SC);

      request = env.cluster[0].make_request(OP_READ_UNIQUE, line);
      env.transact(request);
      expect_resp(request, 1'b0, 1'b1);
      if (memory_writes_of(env, line) != 0)
        tb_fail($sformatf("line 0x%0h written to memory although its dirty data was passed", line));
      env.cluster[0].store(line, env.cluster[0].rng.line_data(), '1);
      env.wait_edges(200);
      if (memory_writes_of(env, line) != 0)
        tb_fail($sformatf("line 0x%0h written to memory after the requester stored", line));
    end
    env.finish();
  endtask

  // ==========================================================================
  // Corner cases of the requirements
  // ==========================================================================

  // ReadClean may not take dirty data, so a holder that passes it leaves the
  // home to write it to memory, and a holder that keeps it stays the owner.
  task automatic test_readclean_hit_ud(sal_tb_env env);
    line_t         line;
    sal_tb_request request;

    start(env);
    for (int phase = 0; phase < 2; phase++) begin
      line = 34'h0_1400 + 34'(phase);
      env.cluster[1].policy = phase == 0 ? SNOOP_POLICY_KEEP : SNOOP_POLICY_PASS;
      make_unique(env, 1, line, 1'b1);
      request = env.cluster[0].make_request(OP_READ_CLEAN, line);
      env.transact(request);
      if (request.read_resp.pass_dirty) tb_fail("ReadClean granted PassDirty");
      if (is_dirty_state(env.cluster[0].state_of(line))) tb_fail("ReadClean left a dirty copy");
      if (phase == 0) expect_state(env, 1, line, STATE_SD);
      if (phase == 1 && dirty_owners(env, line) != 0)
        tb_fail("a passed dirty line still has an owner after ReadClean");
      if (phase == 1) begin
        env.wait_edges(100);
        if (memory_writes_of(env, line) != 1)
          tb_fail("the dirty data ReadClean could not take was not written to memory");
      end
    end
    env.finish();
  endtask

  // A partial WriteUnique over a SharedDirty line merges its bytes into the
  // snooped dirty data, and the next reader sees the merged line.
  task automatic test_writeunique_partial_sd(sal_tb_env env);
    line_t         line;
    sal_tb_request request;

    env.cluster[1].policy = SNOOP_POLICY_KEEP;
    start(env);
    for (int round = 0; round < 4; round++) begin
      line = 34'h0_1500 + 34'(round);
      make_unique(env, 1, line, 1'b1);
      read_shared(env, 2, line, request);
      expect_state(env, 1, line, STATE_SD);

      request = env.io[round%NUM_IO_PORTS].make_request(OP_WRITE_UNIQUE, line);
      request.first_beat = round;
      request.last_beat = BEATS_PER_LINE - 1;
      request.write_data = env.io[0].rng.line_data();
      request.write_strobe = beat_mask(round, BEATS_PER_LINE - 1) & env.io[0].random_strobe();
      request.write_strobe[round*STRB_WIDTH+:4] = 4'hf;
      env.transact(request);
      expect_state(env, 1, line, STATE_I);
      expect_state(env, 2, line, STATE_I);

      read_shared(env, 3, line, request);
    end
    env.finish();
  endtask

  // Two clusters hold a line shared and both issue CleanUnique. The loser has
  // lost its copy and gets the whole line as for ReadUnique.
  task automatic test_cleanunique_lost_copy(sal_tb_env env);
    line_t         line;
    sal_tb_request request;
    sal_tb_request winner;
    sal_tb_request loser;
    int            whole_lines = 0;

    env.cluster[0].policy = SNOOP_POLICY_KEEP;
    env.cluster[1].policy = SNOOP_POLICY_KEEP;
    start(env);
    for (int round = 0; round < 8; round++) begin
      line = 34'h0_1600 + 34'(round);
      read_shared(env, 0, line, request);
      read_shared(env, 1, line, request);
      winner = env.cluster[1].make_request(OP_CLEAN_UNIQUE, line);
      loser  = env.cluster[0].make_request(OP_CLEAN_UNIQUE, line);
      env.cluster[1].submit(winner);
      if (round % 2 == 1) env.wait_edges(2);
      env.cluster[0].submit(loser);
      env.wait_acked(winner);
      env.wait_acked(loser);
      if (loser.beats_received == BEATS_PER_LINE || winner.beats_received == BEATS_PER_LINE)
        whole_lines++;
      if (!is_unique_state(
              env.cluster[0].state_of(line)
          ) && !is_unique_state(
              env.cluster[1].state_of(line)
          ))
        tb_fail($sformatf("no cluster holds line 0x%0h unique after the race", line));
    end
    tb_note($sformatf("%0d of 8 CleanUnique requests were performed as ReadUnique", whole_lines));
    if (whole_lines == 0) tb_fail("no CleanUnique lost its copy in the queue");
    env.finish();
  endtask

  // Random traffic on lines that share one filter set, so that allocations
  // make victims while requests to the victim lines are in flight.
  task automatic test_victim_random(sal_tb_env env);
    line_t lines[$];

    for (int index = 0; index < 24; index++) lines.push_back(34'h0_b000 + 34'(index) * 34'd2048);
    env.set_backpressure(80);
    env.set_snoop_delay(1, 12);
    random_lines(env, lines, 10);
    run_traffic(env, 3000);
  endtask

  // ==========================================================================
  // Latency targets
  // ==========================================================================

  task automatic test_latency(sal_tb_env env);
    int miss_latency;
    int hit_latency;
    int forward_latency;
    int broadcast_miss;
    int broadcast_hit;
    int broadcast_forward;

    env.memory.fast = 1'b1;
    env.set_snoop_delay(1, 1);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].policy        = SNOOP_POLICY_KEEP;
      env.cluster[cluster].ack_delay_max = 0;
    end
    start(env);
    env.wait_edges(2 * FILTER_CLEAR_MAX);

    measure_latency(env, 34'h0_2000, miss_latency, hit_latency, forward_latency);

    // Broadcast figures are reported beside the targets and not checked
    env.apb.write(REG_MODE, 32'h1);
    measure_latency(env, 34'h0_2400, broadcast_miss, broadcast_hit, broadcast_forward);
    env.apb.write(REG_MODE, 32'h0);

    $display("LATENCY miss_to_arvalid=%0d target=6 (make test)", miss_latency);
    $display("LATENCY hit_to_acvalid=%0d target=5 (make test)", hit_latency);
    $display("LATENCY cd_to_rvalid=%0d target=3 (make test)", forward_latency);
    $display("LATENCY broadcast_miss_to_arvalid=%0d (make test)", broadcast_miss);
    $display("LATENCY broadcast_hit_to_acvalid=%0d (make test)", broadcast_hit);
    $display("LATENCY broadcast_cd_to_rvalid=%0d (make test)", broadcast_forward);
    if (miss_latency > 6) tb_fail($sformatf("miss latency %0d above 6", miss_latency));
    if (hit_latency > 5) tb_fail($sformatf("hit latency %0d above 5", hit_latency));
    if (forward_latency > 3) tb_fail($sformatf("forwarding latency %0d above 3", forward_latency));
    env.finish();
  endtask

  // Miss and hit from the request handshake, forwarding from the first CD
  // handshake. The hit is a ReadShared to a line C1 holds dirty, and the
  // forwarding figure also covers ReadOnce from each beat of the line.
  task automatic measure_latency(sal_tb_env env, line_t base, output int miss_latency,
                                 output int hit_latency, output int forward_latency);
    line_t          line;
    sal_tb_request  request;
    sal_tb_snoop    snoop;
    sal_tb_mem_read read;
    int             log_start;

    line = base;
    read_shared(env, 0, line, request);
    foreach (env.memory.read_log[index])
      if (env.memory.read_log[index].line == line) read = env.memory.read_log[index];
    if (read == null) tb_fail("the miss never reached memory");
    miss_latency    = int'(read.valid_edge - request.issue_edge);

    hit_latency     = 0;
    forward_latency = 0;
    for (int step = 0; step <= BEATS_PER_LINE; step++) begin
      line = base + 34'h10 + 34'(step);
      make_unique(env, 1, line, 1'b1);
      env.wait_edges(8);
      log_start = env.cluster[1].snoop_log.size();
      if (step == 0) begin
        read_shared(env, 0, line, request);
      end else begin
        request = env.io[0].make_request(OP_READ_ONCE, line);
        request.first_beat = step - 1;
        request.last_beat = BEATS_PER_LINE - 1;
        env.transact(request);
      end
      snoop = find_snoop(env, 1, line, log_start);
      if (snoop == null || snoop.first_cd_edge < 0) tb_fail("the hit was not forwarded from C1");
      if (snoop.first_beat != request.first_beat)
        tb_fail($sformatf(
                "AC named beat %0d for a read from beat %0d", snoop.first_beat, request.first_beat
                ));
      tb_note($sformatf(
              "%s: AC valid at %0d, first CD at %0d, RVALID at %0d",
              request.describe(),
              snoop.valid_edge - request.issue_edge,
              snoop.first_cd_edge - request.issue_edge,
              request.first_r_valid_edge - request.issue_edge
              ));
      if (step == 0) hit_latency = int'(snoop.valid_edge - request.issue_edge);
      if (request.first_r_valid_edge - snoop.first_cd_edge > longint'(forward_latency))
        forward_latency = int'(request.first_r_valid_edge - snoop.first_cd_edge);
    end
  endtask

  // ==========================================================================
  // Random coherent traffic on a few lines
  // ==========================================================================

  task automatic test_readshared_random(sal_tb_env env, bit with_io);
    line_t lines[$];
    int    target = 3000;

    for (int index = 0; index < 16; index++) lines.push_back(34'h0_3000 + 34'(index));
    env.set_backpressure(70);
    env.set_snoop_delay(1, 16);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].line_set        = lines;
      env.cluster[cluster].issue_percent   = 30;
      env.cluster[cluster].store_percent   = 20;
      env.cluster[cluster].max_outstanding = 6;
      env.cluster[cluster].ack_delay_max   = 4;
      env.cluster[cluster].keep_snoop_log  = 1'b0;
    end
    if (with_io)
      for (int index = 0; index < NUM_IO_PORTS; index++) begin
        env.io[index].line_set        = lines;
        env.io[index].issue_percent   = 15;
        env.io[index].max_outstanding = 4;
      end
    start(env);

    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      env.cluster[cluster].traffic_enable = 1'b1;
    if (with_io)
      for (int index = 0; index < NUM_IO_PORTS; index++) env.io[index].traffic_enable = 1'b1;
    while (env.completed() < target) env.wait_edges(100);
    env.finish();
  endtask

  // ==========================================================================
  // Random traffic over the whole transaction set
  // ==========================================================================

  function automatic void mixed_weights(sal_tb_env env);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].op_weight[OP_READ_SHARED]           = 4;
      env.cluster[cluster].op_weight[OP_READ_CLEAN]            = 1;
      env.cluster[cluster].op_weight[OP_READ_NOT_SHARED_DIRTY] = 1;
      env.cluster[cluster].op_weight[OP_READ_UNIQUE]           = 2;
      env.cluster[cluster].op_weight[OP_CLEAN_UNIQUE]          = 3;
      env.cluster[cluster].op_weight[OP_MAKE_UNIQUE]           = 1;
      env.cluster[cluster].op_weight[OP_READ_ONCE]             = 1;
      env.cluster[cluster].op_weight[OP_WRITE_UNIQUE]          = 1;
      env.cluster[cluster].op_weight[OP_WRITE_LINE_UNIQUE]     = 1;
      env.cluster[cluster].op_weight[OP_WRITE_BACK]            = 2;
      env.cluster[cluster].op_weight[OP_WRITE_CLEAN]           = 1;
      env.cluster[cluster].op_weight[OP_WRITE_EVICT]           = 1;
      env.cluster[cluster].op_weight[OP_EVICT]                 = 2;
      env.cluster[cluster].op_weight[OP_CLEAN_SHARED]          = 1;
      env.cluster[cluster].op_weight[OP_CLEAN_INVALID]         = 1;
      env.cluster[cluster].op_weight[OP_MAKE_INVALID]          = 1;
    end
    for (int index = 0; index < NUM_IO_PORTS; index++) begin
      env.io[index].op_weight[OP_READ_ONCE]         = 4;
      env.io[index].op_weight[OP_WRITE_UNIQUE]      = 2;
      env.io[index].op_weight[OP_WRITE_LINE_UNIQUE] = 1;
      env.io[index].op_weight[OP_READ_NO_SNOOP]     = 1;
      env.io[index].op_weight[OP_WRITE_NO_SNOOP]    = 1;
      env.io[index].op_weight[OP_CLEAN_SHARED]      = 1;
      env.io[index].op_weight[OP_CLEAN_INVALID]     = 1;
      env.io[index].op_weight[OP_MAKE_INVALID]      = 1;
    end
  endfunction

  // Every port issues random traffic on one line set
  function automatic void random_lines(sal_tb_env env, line_t lines[$], int io_percent);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].line_set       = lines;
      env.cluster[cluster].issue_percent  = 30;
      env.cluster[cluster].store_percent  = 20;
      env.cluster[cluster].keep_snoop_log = 1'b0;
    end
    for (int index = 0; index < NUM_IO_PORTS; index++) begin
      env.io[index].line_set      = lines;
      env.io[index].issue_percent = io_percent;
    end
  endfunction

  // Every cluster and I/O opcode on a small line set, with I/O barriers
  function automatic void mixed_traffic(sal_tb_env env, line_t lines[$], line_t no_snoop_lines[$]);
    mixed_weights(env);
    random_lines(env, lines, 15);
    for (int index = 0; index < NUM_IO_PORTS; index++) begin
      env.io[index].op_weight[OP_BARRIER_MEMORY] = 1;
      env.io[index].op_weight[OP_BARRIER_SYNC]   = 1;
      env.io[index].no_snoop_set                 = no_snoop_lines;
    end
  endfunction

  task automatic run_traffic(sal_tb_env env, int unsigned completions);
    start(env);
    env.set_traffic(1'b1);
    while (env.completed() < completions) env.wait_edges(100);
    env.finish();
  endtask

  task automatic test_coherent_mixed_random(sal_tb_env env);
    line_t lines[$];
    line_t no_snoop_lines[$];

    for (int index = 0; index < 16; index++) lines.push_back(34'h0_8000 + 34'(index));
    for (int index = 0; index < 4; index++) no_snoop_lines.push_back(34'h0_8800 + 34'(index));
    mixed_traffic(env, lines, no_snoop_lines);
    for (int index = 0; index < NUM_IO_PORTS; index++) env.io[index].w_early_percent = 30;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      env.cluster[cluster].w_early_percent = 30;
    env.set_backpressure(70);
    env.set_snoop_delay(1, 16);
    env.memory.interleave = 1'b1;
    run_traffic(env, 4000);
  endtask

  // ==========================================================================
  // Read bandwidth of both memory ports
  // ==========================================================================

  // All seven ports stream whole-line reads to lines used once. Bandwidth is
  // the memory R beats over twice the window, from the first R beat on.
  task automatic stream_bandwidth(sal_tb_env env, int phase, bit warm, bit single_id,
                                  output real bandwidth);
    longint      start_edge;
    int unsigned start_beats;
    int          window = 10000;

    for (int index = 0; index < NUM_PORTS; index++) begin
      int region = (phase + 1) * 16 + index;
      env.port[index].stream_next        = line_t'(region) << 16;
      env.port[index].stream_outstanding = 8;
      env.port[index].stream_enable      = 1'b1;
    end
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].stream_evict = warm;
      env.cluster[cluster].id_count     = single_id ? 1 : 4;
    end
    for (int index = 0; index < NUM_IO_PORTS; index++) env.io[index].id_count = single_id ? 1 : 4;

    start_beats = env.memory.read_beats;
    start_edge  = current_edge;
    while (env.memory.read_beats == start_beats) begin
      env.wait_edges(1);
      if (current_edge - start_edge > 5000) tb_fail("the read streams reached no memory port");
    end
    start_edge  = current_edge;
    start_beats = env.memory.read_beats;
    env.wait_edges(window);
    bandwidth = real'(env.memory.read_beats - start_beats) / real'(2 * (current_edge - start_edge));

    for (int index = 0; index < NUM_PORTS; index++) env.port[index].stream_enable = 1'b0;
    env.wait_idle();
  endtask

  task automatic test_bandwidth(sal_tb_env env);
    real cold;
    real warm;
    real single_id;
    real slow_memory;
    real broadcast;

    env.memory.fast             = 1'b1;
    env.memory.fast_latency_min = 16;
    env.memory.fast_latency_max = 32;
    env.set_snoop_delay(1, 8);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].keep_snoop_log = 1'b0;
      env.cluster[cluster].ack_delay_max  = 2;
    end
    start(env);

    stream_bandwidth(env, 0, 1'b0, 1'b0, cold);
    stream_bandwidth(env, 1, 1'b1, 1'b0, warm);
    stream_bandwidth(env, 2, 1'b0, 1'b1, single_id);
    env.memory.fast = 1'b0;
    stream_bandwidth(env, 3, 1'b0, 1'b0, slow_memory);
    env.memory.fast = 1'b1;
    env.apb.write(REG_MODE, 32'h1);
    stream_bandwidth(env, 4, 1'b0, 1'b0, broadcast);
    env.apb.write(REG_MODE, 32'h0);

    $display("BANDWIDTH cold=%0d%% target=90%% (make test)", int'(cold * 100.0));
    $display("BANDWIDTH warm=%0d%% target=90%% (make test)", int'(warm * 100.0));
    $display("BANDWIDTH single_id=%0d%% target=90%% (make test)", int'(single_id * 100.0));
    $display("BANDWIDTH memory_120=%0d%% (make test)", int'(slow_memory * 100.0));
    $display("BANDWIDTH broadcast=%0d%% (make test)", int'(broadcast * 100.0));
    if (cold < 0.9 || warm < 0.9 || single_id < 0.9)
      tb_fail("read bandwidth below 90% of both memory ports");
    env.finish();
  endtask

  // ==========================================================================
  // RACK and WACK matching, line held until the acknowledge
  // ==========================================================================

  task automatic test_ack_order(sal_tb_env env);
    line_t         slow_line = 34'h0_4000;
    line_t         fast_line = 34'h0_4101;
    line_t         dirty_line = 34'h0_4202;
    sal_tb_request reads                   [2];
    sal_tb_request first;
    sal_tb_request second;
    sal_tb_request chaser;
    sal_tb_request write_back;

    env.cluster[1].policy = SNOOP_POLICY_KEEP;
    start(env);
    make_unique(env, 1, fast_line, 1'b1);
    make_unique(env, 0, dirty_line, 1'b1);

    // A memory miss and a forwarded hit on different IDs, RACKs held back
    env.cluster[0].ack_delay_min = 60;
    env.cluster[0].ack_delay_max = 60;
    reads[0]    = env.cluster[0].make_request(OP_READ_SHARED, slow_line);
    reads[0].id = 8'h1;
    reads[1]    = env.cluster[0].make_request(OP_READ_SHARED, fast_line);
    reads[1].id = 8'h2;
    env.cluster[0].submit(reads[0]);
    env.cluster[0].submit(reads[1]);
    while (!reads[0].done && !reads[1].done) env.wait_edges(1);
    first  = reads[1].done ? reads[1] : reads[0];
    second = reads[1].done ? reads[0] : reads[1];
    tb_note($sformatf("first response: %s", first.describe()));

    // The next request to each line waits for the RACK of that line's read
    chaser = env.cluster[2].make_request(OP_READ_UNIQUE, first.line);
    env.transact(chaser);
    if (chaser.first_response_edge <= first.ack_edge)
      tb_fail("ReadUnique was answered before the RACK of the line's previous read");
    env.wait_done(second);
    chaser = env.cluster[2].make_request(OP_READ_UNIQUE, second.line);
    env.transact(chaser);
    if (chaser.first_response_edge <= second.ack_edge)
      tb_fail("ReadUnique was answered before the RACK of the line's previous read");

    // WriteBack keeps the line until its WACK
    write_back = env.cluster[0].make_request(OP_WRITE_BACK, dirty_line);
    env.cluster[0].submit(write_back);
    env.wait_done(write_back);
    chaser = env.cluster[3].make_request(OP_READ_SHARED, dirty_line);
    env.transact(chaser);
    if (chaser.first_response_edge <= write_back.ack_edge)
      tb_fail("ReadShared was answered before the WACK of the line's WriteBack");
    env.finish();
  endtask

  // ==========================================================================
  // Same-ID reads on one port return in request order
  // ==========================================================================

  task automatic test_same_id_order(sal_tb_env env);
    line_t         lines   [4];
    sal_tb_request requests[$];
    sal_tb_request request;

    start(env);
    for (int index = 0; index < 4; index++) lines[index] = 34'h0_5000 + 34'(index * 3);
    make_unique(env, 1, lines[1], 1'b1);
    make_unique(env, 1, lines[3], 1'b1);

    // Misses to memory first, forwarded hits behind them on the same ID
    for (int index = 0; index < 4; index++) begin
      request    = env.cluster[0].make_request(OP_READ_SHARED, lines[index]);
      request.id = 8'h5;
      env.cluster[0].submit(request);
      requests.push_back(request);
    end
    for (int index = 0; index < 4; index++) env.wait_acked(requests[index]);

    // The same on an I/O port with ReadOnce
    for (int index = 0; index < 4; index++) begin
      request    = env.io[1].make_request(OP_READ_ONCE, lines[index] + 34'h100 * 34'(index % 2));
      request.id = 8'h7;
      env.io[1].submit(request);
      requests.push_back(request);
    end
    for (int index = 4; index < 8; index++) env.wait_done(requests[index]);

    for (int index = 1; index < 8; index++)
      if (index != 4 && requests[index].first_response_edge <= requests[index-1].done_edge)
        tb_fail($sformatf(
                "%s answered before the end of %s",
                requests[index].describe(),
                requests[index-1].describe()
                ));
    env.finish();
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Requests valid from the first cycle after reset are taken once the
  // filter clear is over, at most SF_SETS / 2 + 4 edges after release.
  function automatic void check_first_access(sal_tb_env env, sal_tb_request requests[$]);
    longint limit = longint'(SF_SETS_FULL) / 2 + 4;
    foreach (requests[index]) begin
      if (requests[index].addr_valid_edge != env.reset_release_edge + 1)
        tb_fail($sformatf(
                "%s was not valid in the first cycle after reset", requests[index].describe()));
      if (requests[index].issue_edge - env.reset_release_edge > limit)
        tb_fail($sformatf(
                "%s taken %0d edges after reset, the limit is %0d",
                requests[index].describe(),
                requests[index].issue_edge - env.reset_release_edge,
                limit
                ));
    end
  endfunction

  task automatic test_reset_first_access(sal_tb_env env);
    sal_tb_request requests[$];

    for (int round = 0; round < 2; round++) begin
      requests.delete();
      env.reset_assert();
      requests.push_back(env.cluster[0].make_request(OP_READ_SHARED, 34'h0_6000 + 34'(round)));
      requests.push_back(env.cluster[3].make_request(OP_READ_UNIQUE, 34'h0_6010 + 34'(round)));
      requests.push_back(env.io[2].make_request(OP_READ_ONCE, 34'h0_6021 + 34'(round)));
      foreach (requests[index]) env.port[requests[index].port].submit(requests[index]);
      env.reset_release();
      foreach (requests[index]) env.wait_acked(requests[index]);
      check_first_access(env, requests);
    end
    env.finish();
  endtask

  // Reset with traffic in flight. Caches and outstanding requests are lost
  // with the block, memory keeps what it took, and traffic resumes at once.
  task automatic test_reset_mid_traffic(sal_tb_env env);
    line_t       lines[$];
    int unsigned mark;

    for (int index = 0; index < 16; index++) lines.push_back(34'h0_7000 + 34'(index));
    env.set_backpressure(80);
    env.set_snoop_delay(1, 16);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].line_set       = lines;
      env.cluster[cluster].issue_percent  = 30;
      env.cluster[cluster].store_percent  = 20;
      env.cluster[cluster].keep_snoop_log = 1'b0;
    end
    for (int index = 0; index < NUM_IO_PORTS; index++) begin
      env.io[index].line_set      = lines;
      env.io[index].issue_percent = 10;
    end
    start(env);
    env.set_traffic(1'b1);

    for (int round = 0; round < 3; round++) begin
      mark = env.completed();
      while (env.completed() < mark + 300) env.wait_edges(10);
      env.reset_assert(8 + 7 * round);
      env.reset_release();
    end
    mark = env.completed();
    while (env.completed() < mark + 500) env.wait_edges(10);
    env.finish();
  endtask

  // ==========================================================================
  // Register file
  // ==========================================================================

  task automatic test_register_id(sal_tb_env env);
    logic [APB_DATA_WIDTH-1:0] value;
    start(env);
    env.apb.read(REG_ID, value);
    if (value !== SAL_ID_VALUE)
      tb_fail($sformatf("ID register reads 0x%08h, expected 0x%08h", value, SAL_ID_VALUE));
    env.finish();
  endtask

  // ==========================================================================
  // Register checks
  // ==========================================================================

  task automatic expect_register(sal_tb_env env, logic [APB_ADDR_WIDTH-1:0] addr,
                                 logic [APB_DATA_WIDTH-1:0] mask,
                                 logic [APB_DATA_WIDTH-1:0] expected, string name);
    logic [APB_DATA_WIDTH-1:0] value;
    env.apb.read(addr, value);
    if ((value & mask) !== expected)
      tb_fail($sformatf(
              "%s reads 0x%08h, expected 0x%08h under mask 0x%08h", name, value, expected, mask));
  endtask

endpackage
