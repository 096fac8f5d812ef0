// ============================================================================
// sal_mutant_test_pkg.sv : directed tests for narrow races and corners
// ============================================================================

package sal_mutant_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_test_pkg::*;
  import sal_model_test_pkg::*;

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_mutant_test(input string name, input sal_tb_env env, output bit found);
    found = 1'b1;
    case (name)
      "victim_set_race":        test_victim_set_race(env);
      "posted_write_row_reuse": test_posted_write_row_reuse(env);
      "line_queues_full":       test_line_queues_full(env);
      "victim_wait_set_reads":  test_victim_wait_set_reads(env);
      default:                  found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Reads of a set right behind its victim
  // ==========================================================================

  // The cluster holds every line of the set dirty, so a read that misses the
  // filter and goes to memory returns stale data
  task automatic fill_set_dirty(sal_tb_env env, int cluster, int set, output line_t lines[$]);
    sal_tb_request fills[$];

    lines.delete();
    for (int way = 0; way < SF_WAYS; way++) begin
      sal_tb_request request = env.cluster[cluster].make_request(
          OP_READ_UNIQUE, line_in_set(set, way + 1)
      );
      env.cluster[cluster].submit(request);
      fills.push_back(request);
      lines.push_back(request.line);
    end
    foreach (fills[index]) env.wait_acked(fills[index]);
    foreach (lines[index])
      env.cluster[cluster].store(lines[index], env.cluster[cluster].rng.line_data(), '1);
  endtask

  // Every cluster sends a seventeenth line to its own full set in one cycle,
  // two sets per bank, so four victims wait for their places at once and the
  // later ones wait longest. The I/O ports then read resident lines of the
  // sets that are written second in each bank, and the ways they read rotate
  // with the round, so over the rounds they meet the replaced entries.
  // Section 5.6 of the interface specification gives the outcome for a read
  // that meets a victim of its line: it waits behind the victim and then
  // finds no entry. The reference model checks the data every read returns.
  localparam int RACE_SETS = NUM_CLUSTERS;

  task automatic victim_race_round(sal_tb_env env, int first_set, int round);
    line_t         lines    [   RACE_SETS] [$];
    sal_tb_request newcomers[   RACE_SETS];
    sal_tb_request racers   [NUM_IO_PORTS];

    for (int index = 0; index < RACE_SETS; index++)
      fill_set_dirty(env, (index + 1) % NUM_CLUSTERS, first_set + index, lines[index]);

    foreach (newcomers[index]) begin
      newcomers[index] = env.cluster[index].make_request(
          OP_READ_SHARED, line_in_set(first_set + index, SF_WAYS + 1));
      env.cluster[index].submit(newcomers[index]);
    end

    env.wait_edges(round % 3);
    foreach (racers[index]) begin
      int set = 2 + index % 2;
      int way = (2 * round + (index < 2 ? 1 : 0)) % SF_WAYS;
      racers[index] = new_request(NUM_CLUSTERS + index, OP_READ_ONCE, lines[set][way], 8'h2);
      env.io[index].submit(racers[index]);
    end

    foreach (newcomers[index]) env.wait_acked(newcomers[index]);
    foreach (racers[index]) env.wait_done(racers[index]);
  endtask

  task automatic test_victim_set_race(sal_tb_env env);
    env.memory.fast = 1'b1;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      env.cluster[cluster].policy = SNOOP_POLICY_PASS;
    start(env);

    for (int round = 0; round < 48; round++)
      victim_race_round(env, 'h100 + RACE_SETS * round, round);
    env.finish();
  endtask

  // ==========================================================================
  // Posted writes held at the memory port while trackers turn over
  // ==========================================================================

  localparam int HELD_WRITES = 16;
  localparam int FILL_READS = 48;

  // C0 holds lines of memory port 0 dirty and C1 reads them with ReadClean,
  // so each read owes a posted write of dirty data that the port cannot send
  // while W is held. Rule R1 of the interface specification keeps each line,
  // and its tracker, until the port has taken the write's W beats. Reads of
  // other lines on port 1 meanwhile turn over every free tracker. The
  // reference model then checks every write that reaches memory.
  task automatic test_posted_write_row_reuse(sal_tb_env env);
    sal_tb_request readers[$];
    sal_tb_request fills  [$];

    env.memory.fast       = 1'b1;
    env.cluster[0].policy = SNOOP_POLICY_PASS;
    start(env);

    for (int index = 0; index < HELD_WRITES; index++)
      make_unique(env, 0, 34'h0_C000 + 34'(2 * index), 1'b1);

    env.memory.w_ready_percent = 0;
    for (int index = 0; index < HELD_WRITES; index++) begin
      sal_tb_request request = env.cluster[1].make_request(
          OP_READ_CLEAN, 34'h0_C000 + 34'(2 * index)
      );
      env.cluster[1].submit(request);
      readers.push_back(request);
    end
    foreach (readers[index]) env.wait_acked(readers[index]);

    for (int index = 0; index < FILL_READS; index++) begin
      int port = NUM_CLUSTERS + index % NUM_IO_PORTS;
      sal_tb_request request = new_request(
          port, OP_READ_ONCE, 34'h0_D001 + 34'(2 * index), 8'(index)
      );
      env.io[index%NUM_IO_PORTS].submit(request);
      fills.push_back(request);
    end
    foreach (fills[index]) env.wait_done(fills[index]);

    env.memory.w_ready_percent = 100;
    env.finish();
  endtask

  // ==========================================================================
  // Every normal tracker in a line queue
  // ==========================================================================

  localparam int QUEUED_LINES = 8;
  localparam int HEAD_ACK_DELAY = 3000;

  // C0 heads eight lines and holds each with a late RACK. The six other ports
  // queue one read on every line, so the 56 trackers that the interface
  // specification leaves to normal requests (NUM_TRACKERS less NUM_RESERVED)
  // are all in line queues. Once the RACKs arrive, every queued read must
  // become the head of its line in turn and complete.
  task automatic test_line_queues_full(sal_tb_env env);
    sal_tb_request heads      [$];
    sal_tb_request queued     [$];
    longint        start_edge;

    env.memory.fast              = 1'b1;
    env.cluster[0].ack_delay_min = HEAD_ACK_DELAY;
    env.cluster[0].ack_delay_max = HEAD_ACK_DELAY;
    start(env);

    for (int index = 0; index < QUEUED_LINES; index++) begin
      sal_tb_request request = env.cluster[0].make_request(OP_READ_SHARED, 34'h0_E000 + 34'(index));
      env.cluster[0].submit(request);
      heads.push_back(request);
    end
    foreach (heads[index]) env.wait_done(heads[index]);

    start_edge = current_edge;
    for (int port = 1; port < NUM_PORTS; port++) begin
      for (int index = 0; index < QUEUED_LINES; index++) begin
        line_t         line = 34'h0_E000 + 34'(index);
        sal_tb_request request;
        if (port < NUM_CLUSTERS) request = env.cluster[port].make_request(OP_READ_SHARED, line);
        else request = new_request(port, OP_READ_ONCE, line, 8'(index));
        env.port[port].submit(request);
        queued.push_back(request);
      end
    end
    foreach (queued[index]) wait_issued(env, queued[index]);
    if (heads[0].acked || current_edge - start_edge > longint'(HEAD_ACK_DELAY) / 2)
      tb_fail("the queued reads were not all accepted while the heads held their lines");

    foreach (heads[index]) env.wait_acked(heads[index]);
    foreach (queued[index]) env.wait_acked(queued[index]);
    env.finish();
  endtask

  // ==========================================================================
  // Set reads while victims of both banks wait for their places
  // ==========================================================================

  localparam int WAIT_FIRST_SET = 'h300;
  localparam int WAIT_SETS = 8;
  localparam int WAIT_ROUNDS = 80;
  localparam int WAIT_MISSES = 6;
  localparam int WAIT_RACE_WAYS = 4;

  // Eight sets, four per bank, are held dirty and full, so every miss into
  // them replaces an entry. Each round the clusters send six misses to sets
  // and at gaps of zero to two cycles drawn at random, so that victims of
  // both banks meet in one cycle, a second victim of one bank arrives while
  // the first still waits for its place, and misses to one set follow each
  // other. Only one victim is placed per cycle. The I/O ports meanwhile read
  // resident and replaced lines of the same sets. Section 5.6 of the
  // interface specification gives the outcome of a read that meets a victim
  // of its line, and the reference model checks the data of every read and
  // the memory at the end.
  task automatic victim_wait_round(sal_tb_env env, sal_tb_rng rng, ref int tags[WAIT_SETS]);
    int            miss_set  [WAIT_MISSES];
    int            miss_edge [WAIT_MISSES];
    sal_tb_request misses    [WAIT_MISSES];
    sal_tb_request racers    [          $];
    int            race_edge;
    int            last_edge;

    // Draw the round
    foreach (misses[index]) begin
      miss_set[index]  = rng.below(WAIT_SETS);
      miss_edge[index] = index == 0 ? 0 : miss_edge[index-1] + rng.range(0, 2);
    end
    race_edge = rng.range(1, 8);
    last_edge = race_edge > miss_edge[WAIT_MISSES-1] ? race_edge : miss_edge[WAIT_MISSES-1];

    // Misses and racing reads
    for (int edge_count = 0; edge_count <= last_edge; edge_count++) begin
      foreach (misses[index]) begin
        if (miss_edge[index] == edge_count) begin
          int set = miss_set[index];
          int cluster = rng.below(NUM_CLUSTERS);
          misses[index] = env.cluster[cluster].make_request(
              OP_READ_SHARED, line_in_set(WAIT_FIRST_SET + set, tags[set]));
          env.cluster[cluster].submit(misses[index]);
          tags[set]++;
        end
      end
      if (race_edge == edge_count) begin
        for (int port = 0; port < NUM_IO_PORTS; port++) begin
          for (int way = 0; way < WAIT_RACE_WAYS; way++) begin
            int set = rng.below(WAIT_SETS);
            int depth = tags[set] - 1 < SF_WAYS + 2 ? tags[set] - 1 : SF_WAYS + 2;
            int tag = tags[set] - 1 - rng.below(depth);
            sal_tb_request request = new_request(
                NUM_CLUSTERS + port, OP_READ_ONCE, line_in_set(WAIT_FIRST_SET + set, tag), 8'(way)
            );
            env.io[port].submit(request);
            racers.push_back(request);
          end
        end
      end
      env.wait_edges(1);
    end

    foreach (misses[index]) env.wait_acked(misses[index]);
    foreach (racers[index]) env.wait_done(racers[index]);

    // The new lines become dirty, so the victims of later rounds carry data
    foreach (misses[index]) begin
      int cluster = misses[index].port;
      if (is_unique_state(env.cluster[cluster].state_of(misses[index].line)))
        env.cluster[cluster].store(misses[index].line, env.cluster[cluster].rng.line_data(), '1);
    end
  endtask

  task automatic test_victim_wait_set_reads(sal_tb_env env);
    sal_tb_rng rng = new(env.seed, 500);
    line_t     lines                    [           $];
    int        tags                     [   WAIT_SETS];
    int        victim_snoops;
    int        log_start                [NUM_CLUSTERS];

    env.memory.fast = 1'b1;
    env.set_snoop_delay(1, 6);
    start(env);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      env.cluster[cluster].policy = SNOOP_POLICY_PASS;

    for (int set = 0; set < WAIT_SETS; set++) begin
      fill_set_dirty(env, set % NUM_CLUSTERS, WAIT_FIRST_SET + set, lines);
      tags[set] = SF_WAYS + 1;
    end
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      log_start[cluster] = env.cluster[cluster].snoop_log.size();

    // Backpressure on R, B, AC, CD and memory from here on
    env.set_backpressure(70);
    for (int round = 0; round < WAIT_ROUNDS; round++) victim_wait_round(env, rng, tags);
    env.wait_idle();

    // The sets stay full, so every miss replaces an entry and snoops its holder
    victim_snoops = 0;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      for (int index = log_start[cluster]; index < env.cluster[cluster].snoop_log.size(); index++)
        if (env.cluster[cluster].snoop_log[index].op == SNP_CLEAN_INVALID) victim_snoops++;
    tb_note(
        $sformatf(
        "%0d victim snoops for %0d misses in full sets", victim_snoops, WAIT_MISSES * WAIT_ROUNDS));
    if (victim_snoops < WAIT_MISSES * WAIT_ROUNDS)
      tb_fail(
          $sformatf(
          "%0d victim snoops for %0d misses in full sets", victim_snoops, WAIT_MISSES * WAIT_ROUNDS
          ));
    env.finish();
  endtask

endpackage
