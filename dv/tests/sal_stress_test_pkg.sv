// ============================================================================
// sal_stress_test_pkg.sv : random traffic under harder stalls and resets
// ============================================================================

package sal_stress_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_test_pkg::*;

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_stress_test(input string name, input sal_tb_env env, output bit found);
    found = 1'b1;
    case (name)
      "stress_mixed_stalled": test_stress_mixed_stalled(env);
      "stress_victim_mixed":  test_stress_victim_mixed(env);
      "stress_reset_mixed":   test_stress_reset_mixed(env);
      "stress_fill_row_reuse": test_stress_fill_row_reuse(env);
      default:                found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Traffic setup
  // ==========================================================================

  // Stalls on every channel, W beats held back, B out of order and slow
  // acknowledges, none of which the other random tests combine
  function automatic void hard_stalls(sal_tb_env env);
    env.stall_percent            = 50;
    env.w_stall_percent          = 30;
    env.w_early_percent          = 30;
    env.ack_delay_max            = 40;
    env.snoop_delay_max          = 40;
    env.memory_write_latency_max = 60;
    env.memory_interleave        = 1'b1;
    env.memory_b_reorder         = 1'b1;
  endfunction

  // ==========================================================================
  // Mixed traffic under hard stalls
  // ==========================================================================

  task automatic test_stress_mixed_stalled(sal_tb_env env);
    line_t lines[$];
    line_t no_snoop_lines[$];

    for (int index = 0; index < 8; index++) lines.push_back(34'h1_6000 + 34'(index));
    for (int index = 0; index < 2; index++) no_snoop_lines.push_back(34'h1_6800 + 34'(index));
    mixed_traffic(env, lines, no_snoop_lines);
    hard_stalls(env);
    env.set_backpressure(70);
    env.set_snoop_delay(1, 16);
    run_traffic(env, 3000);
  endtask

  // ==========================================================================
  // Victims under every opcode
  // ==========================================================================

  // Twenty lines in one filter set of sixteen ways, so that allocations by
  // any opcode make victims while requests to the victim lines are queued
  task automatic test_stress_victim_mixed(sal_tb_env env);
    line_t lines[$];
    line_t no_snoop_lines[$];

    for (int index = 0; index < 20; index++)
      lines.push_back(34'h1_7000 + 34'(index) * 34'(FILTER_SETS));
    for (int index = 0; index < 2; index++) no_snoop_lines.push_back(34'h1_7001 + 34'(index));
    mixed_traffic(env, lines, no_snoop_lines);
    env.set_backpressure(80);
    env.set_snoop_delay(1, 12);
    run_traffic(env, 4000);
  endtask

  // ==========================================================================
  // Reset under mixed traffic
  // ==========================================================================

  // Three resets, each in the middle of mixed traffic with barriers, W beats
  // held back and acknowledges pending. Requesters and memory are reset with
  // the block and traffic resumes in the first cycle after the clear.
  task automatic test_stress_reset_mixed(sal_tb_env env);
    line_t       lines                    [$];
    line_t       no_snoop_lines           [$];
    int unsigned mark;
    sal_tb_rng   rng = new(env.seed, 300);

    for (int index = 0; index < 12; index++) lines.push_back(34'h1_8000 + 34'(index));
    for (int index = 0; index < 2; index++) no_snoop_lines.push_back(34'h1_8800 + 34'(index));
    mixed_traffic(env, lines, no_snoop_lines);
    hard_stalls(env);
    env.set_backpressure(80);
    env.set_snoop_delay(1, 16);
    start(env);
    env.set_traffic(1'b1);

    for (int round = 0; round < 3; round++) begin
      mark = env.completed();
      while (env.completed() < mark + 400) env.wait_edges(1);
      env.wait_edges(int'(rng.below(40)));
      env.reset_assert(4 + 9 * round);
      env.reset_release();
    end
    mark = env.completed();
    while (env.completed() < mark + 600) env.wait_edges(10);
    env.finish();
  endtask

  // ==========================================================================
  // Fill beats still waiting for their bank
  // ==========================================================================

  // Partial I/O reads from memory end before their last fill beat is in the
  // line buffer, and W and snoop data keep the bank slots busy, so that a
  // fill beat held back from its bank meets the next allocation of its row
  task automatic test_stress_fill_row_reuse(sal_tb_env env);
    line_t lines[$];

    for (int index = 0; index < 64; index++) lines.push_back(34'h1_9000 + 34'(index));
    random_lines(env, lines, 60);
    for (int index = 0; index < NUM_IO_PORTS; index++) begin
      env.io[index].op_weight[OP_READ_ONCE]    = 4;
      env.io[index].op_weight[OP_WRITE_UNIQUE] = 1;
    end
    env.memory.fast       = 1'b1;
    env.memory_interleave = 1'b1;
    env.set_snoop_delay(1, 4);
    run_traffic(env, 4000);
  endtask

endpackage
