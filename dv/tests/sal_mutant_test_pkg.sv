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
      "victim_set_race": test_victim_set_race(env);
      default:           found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Reads of a set right behind its victim
  // ==========================================================================

  // C0 holds every line of the set dirty, so a read that misses the filter
  // and goes to memory returns stale data
  task automatic fill_set_dirty(sal_tb_env env, int set, output line_t lines[$]);
    sal_tb_request fills[$];

    lines.delete();
    for (int way = 0; way < SF_WAYS; way++) begin
      sal_tb_request request = env.cluster[0].make_request(
          OP_READ_UNIQUE, line_in_set(set, way + 1)
      );
      env.cluster[0].submit(request);
      fills.push_back(request);
      lines.push_back(request.line);
    end
    foreach (fills[index]) env.wait_acked(fills[index]);
    foreach (lines[index]) env.cluster[0].store(lines[index], env.cluster[0].rng.line_data(), '1);
  endtask

  function automatic sal_tb_request read_of(sal_tb_env env, int port, line_t line);
    if (port < NUM_CLUSTERS) return env.cluster[port].make_request(OP_READ_SHARED, line);
    return new_request(port, OP_READ_ONCE, line, 8'h2);
  endfunction

  // A seventeenth line evicts one entry of each full set, in one bank or in
  // both banks at once. Reads of resident lines follow one and two cycles
  // later from other ports. Over the rounds every line is read at each
  // offset, so whichever entry the filter replaces, some read of it lands
  // while its victim waits to be placed. Section 5.6 of the interface
  // specification gives the outcome: the read waits behind the victim and
  // then finds no entry, and the reference model checks the data it returns.
  task automatic victim_race_round(sal_tb_env env, int set, int round, bit both_banks);
    line_t lines[2][$];
    sal_tb_request newcomers[$];
    sal_tb_request racers[$];
    int racer_port[2][2] = '{'{2, NUM_CLUSTERS}, '{NUM_CLUSTERS + 1, NUM_CLUSTERS + 2}};
    int sets = both_banks ? 2 : 1;

    for (int index = 0; index < sets; index++) fill_set_dirty(env, set + index, lines[index]);

    newcomers.push_back(env.cluster[1].make_request(OP_READ_SHARED, line_in_set(set, SF_WAYS + 1)));
    if (both_banks)
      newcomers.push_back(env.cluster[3].make_request(
                          OP_READ_SHARED, line_in_set(set + 1, SF_WAYS + 1)));
    foreach (newcomers[index]) env.port[newcomers[index].port].submit(newcomers[index]);

    for (int offset = 0; offset < 2; offset++) begin
      env.wait_edges(1);
      for (int index = 0; index < sets; index++) begin
        int            port = racer_port[index][offset];
        sal_tb_request racer = read_of(env, port, lines[index][(round+7*offset)%SF_WAYS]);
        env.port[port].submit(racer);
        racers.push_back(racer);
      end
    end

    foreach (newcomers[index]) env.wait_acked(newcomers[index]);
    foreach (racers[index]) env.wait_acked(racers[index]);
  endtask

  task automatic test_victim_set_race(sal_tb_env env);
    env.memory.fast = 1'b1;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      env.cluster[cluster].policy = SNOOP_POLICY_PASS;
    start(env);

    for (int round = 0; round < SF_WAYS; round++) begin
      victim_race_round(env, 'h100 + 3 * round, round, 1'b0);
      victim_race_round(env, 'h200 + 4 * round, round, 1'b1);
    end
    env.finish();
  endtask

endpackage
