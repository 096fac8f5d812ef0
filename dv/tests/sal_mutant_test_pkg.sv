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

endpackage
