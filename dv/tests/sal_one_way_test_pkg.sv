// ============================================================================
// sal_one_way_test_pkg.sv : tests of a direct-mapped snoop filter
// ============================================================================

package sal_one_way_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic line_t line_in_set(int set, int tag);
    return line_t'(longint'(tag) * FILTER_SETS + longint'(set));
  endfunction

  function automatic int victim_snoops(sal_tb_env env, int cluster, line_t line, int from);
    int count = 0;
    for (int index = from; index < env.cluster[cluster].snoop_log.size(); index++) begin
      sal_tb_snoop snoop = env.cluster[cluster].snoop_log[index];
      if (snoop.line == line && snoop.op == SNP_CLEAN_INVALID && snoop.first_beat == 0) count++;
    end
    return count;
  endfunction

  typedef int marks_t[NUM_CLUSTERS];

  function automatic marks_t snoop_marks(sal_tb_env env);
    marks_t marks;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      marks[cluster] = env.cluster[cluster].snoop_log.size();
    return marks;
  endfunction

  function automatic int memory_writes_of(sal_tb_env env, line_t line);
    if (!env.memory.line_writes.exists(line)) return 0;
    return int'(env.memory.line_writes[line]);
  endfunction

  // A victim's posted write leaves after the last CD beat, and no model is
  // busy meanwhile, so wait_idle can return before it reaches memory.
  task automatic wait_written(sal_tb_env env, line_t line, int writes_before);
    longint start_edge = current_edge;
    while (memory_writes_of(
        env, line
    ) <= writes_before) begin
      env.wait_edges(1);
      if (current_edge - start_edge > 2000) break;
    end
  endtask

  // With one way, an inclusive filter lets the clusters cache at most one
  // line of a set, so two held lines of one set are a lost victim.
  function automatic void check_one_line_per_set(sal_tb_env env, string when);
    line_t held[int];
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      foreach (env.cluster[cluster].lines[line]) begin
        int set = int'(line % line_t'(FILTER_SETS));
        if (env.cluster[cluster].lines[line].state == STATE_I) continue;
        if (held.exists(set) && held[set] != line)
          tb_fail($sformatf(
                  "%s: lines 0x%0h and 0x%0h of set 0x%0h are both cached",
                  when,
                  held[set],
                  line,
                  set
                  ));
        held[set] = line;
      end
    end
  endfunction

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_one_way_test(string name, sal_tb_env env, int filter_ways, output bit found);
    found = 1'b1;
    case (name)
      "victim_one_way": begin
        if (filter_ways != 1)
          tb_fail($sformatf("victim_one_way needs a testbench built with SF_WAYS 1, not %0d",
                            filter_ways));
        test_victim_one_way(env);
      end
      default: found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Victims of a direct-mapped filter
  // ==========================================================================

  // Every allocating miss on a set whose one way another cluster holds must
  // back-invalidate the held line, and dirty data must reach memory.
  task automatic allocating_round(sal_tb_env env, int set, sal_opcode_e opcode, int holder,
                                  bit dirty);
    int            requester = (holder + 1) % NUM_CLUSTERS;
    int            reader = (holder + 2) % NUM_CLUSTERS;
    line_t         held = line_in_set(set, 1);
    line_t         fresh = line_in_set(set, 2);
    marks_t        marks;
    int            writes;
    sal_tb_request request;

    request = env.cluster[holder].make_request(OP_READ_UNIQUE, held);
    env.transact(request);
    if (dirty) env.cluster[holder].store(held, env.cluster[holder].rng.line_data(), '1);
    marks  = snoop_marks(env);
    writes = memory_writes_of(env, held);

    request = env.cluster[requester].make_request(opcode, fresh);
    env.transact(request);
    env.wait_idle();
    if (dirty) wait_written(env, held, writes);

    if (victim_snoops(env, holder, held, marks[holder]) != 1)
      tb_fail($sformatf("%s made %0d victim snoops of line 0x%0h, expected 1",
                        request.describe(), victim_snoops(env, holder, held, marks[holder]), held));
    if (env.cluster[holder].state_of(held) != STATE_I)
      tb_fail($sformatf("C%0d kept line 0x%0h after its victim", holder, held));
    if (env.cluster[requester].state_of(fresh) == STATE_I)
      tb_fail($sformatf("%s left the line invalid", request.describe()));
    if (dirty && memory_writes_of(env, held) != writes + 1)
      tb_fail($sformatf("dirty victim of line 0x%0h written %0d times, expected once", held,
                        memory_writes_of(env, held) - writes));

    // Read the victim back, the reference model checks its data
    request = env.cluster[reader].make_request(OP_READ_SHARED, held);
    env.transact(request);
    check_one_line_per_set(env, opcode.name());
  endtask

  // CleanUnique allocates only when its copy is invalidated while it waits. A
  // ReadShared of another line of the set makes that victim, and the
  // CleanUnique behind it then evicts the reader's line in turn.
  task automatic clean_unique_rounds(sal_tb_env env, int first_set);
    int lost = 0;

    for (int round = 0; round < 16; round++) begin
      int            set = first_set + round;
      line_t         shared = line_in_set(set, 1);
      line_t         other = line_in_set(set, 2);
      marks_t        marks;
      sal_tb_request request;
      sal_tb_request reader;
      sal_tb_request clean_unique;

      request = env.cluster[0].make_request(OP_READ_SHARED, shared);
      env.transact(request);
      request = env.cluster[1].make_request(OP_READ_SHARED, shared);
      env.transact(request);
      if (env.cluster[0].state_of(shared) != STATE_SC)
        tb_fail($sformatf("C0 holds line 0x%0h in %s, expected SC", shared,
                          env.cluster[0].state_of(shared).name()));
      marks = snoop_marks(env);

      reader       = env.cluster[2].make_request(OP_READ_SHARED, other);
      clean_unique = env.cluster[0].make_request(OP_CLEAN_UNIQUE, shared);
      env.cluster[2].submit(reader);
      env.wait_edges(round % 8);
      env.cluster[0].submit(clean_unique);
      env.wait_acked(reader);
      env.wait_acked(clean_unique);
      env.wait_idle();

      // A CleanUnique ahead of the victim keeps its copy, and the ReadShared
      // then evicts it.
      if (clean_unique.beats_received == BEATS_PER_LINE) begin
        lost++;
        if (!is_unique_state(env.cluster[0].state_of(shared)))
          tb_fail($sformatf("%s did not leave the line unique", clean_unique.describe()));
        if (victim_snoops(env, 2, other, marks[2]) != 1)
          tb_fail($sformatf("%s lost its copy but made no victim of line 0x%0h",
                            clean_unique.describe(), other));
      end else begin
        if (env.cluster[0].state_of(shared) != STATE_I)
          tb_fail($sformatf("line 0x%0h kept after %s and a later allocation", shared,
                            clean_unique.describe()));
        if (env.cluster[2].state_of(other) == STATE_I)
          tb_fail($sformatf("%s left the line invalid", reader.describe()));
      end
      check_one_line_per_set(env, "CleanUnique");
    end
    tb_note($sformatf("%0d of 16 CleanUnique requests lost their copy and allocated", lost));
    if (lost == 0) tb_fail("no CleanUnique allocated after losing its copy");
  endtask

  // A request of each looking-up opcode meets an allocating miss that makes a
  // victim of its line. Whatever the order, the set ends with the new line
  // alone.
  task automatic lookup_round(sal_tb_env env, int set, sal_opcode_e opcode, int issuer);
    int            holder = 0;
    line_t         held = line_in_set(set, 1);
    line_t         fresh = line_in_set(set, 2);
    sal_tb_request request;
    sal_tb_request allocation;
    sal_tb_request other;

    request = env.cluster[holder].make_request(OP_READ_UNIQUE, held);
    env.transact(request);
    if (opcode inside {OP_WRITE_BACK, OP_WRITE_CLEAN})
      env.cluster[holder].store(held, env.cluster[holder].rng.line_data(), '1);

    allocation = env.cluster[3].make_request(OP_READ_SHARED, fresh);
    if (issuer < NUM_CLUSTERS) other = env.cluster[issuer].make_request(opcode, held);
    else other = env.io[issuer-NUM_CLUSTERS].make_request(opcode, held);
    env.cluster[3].submit(allocation);
    env.port[issuer].submit(other);
    env.wait_acked(allocation);
    env.wait_acked(other);
    env.wait_idle();

    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
    if (env.cluster[cluster].state_of(held) != STATE_I)
      tb_fail($sformatf("C%0d holds line 0x%0h after %s and the allocation of its set", cluster,
                        held, other.describe()));
    if (env.cluster[3].state_of(fresh) == STATE_I)
      tb_fail($sformatf("%s left the line invalid", allocation.describe()));
    check_one_line_per_set(env, opcode.name());
  endtask

  task automatic test_victim_one_way(sal_tb_env env);
    sal_opcode_e allocating[] = '{
        OP_READ_SHARED,
        OP_READ_CLEAN,
        OP_READ_NOT_SHARED_DIRTY,
        OP_READ_UNIQUE,
        OP_MAKE_UNIQUE
    };
    sal_opcode_e cluster_lookups[] = '{
        OP_READ_ONCE,
        OP_CLEAN_SHARED,
        OP_CLEAN_INVALID,
        OP_MAKE_INVALID,
        OP_WRITE_UNIQUE,
        OP_WRITE_LINE_UNIQUE
    };
    sal_opcode_e evictions[] = '{OP_WRITE_BACK, OP_WRITE_CLEAN, OP_WRITE_EVICT, OP_EVICT};
    sal_opcode_e io_lookups[] = '{
        OP_READ_ONCE,
        OP_CLEAN_SHARED,
        OP_CLEAN_INVALID,
        OP_MAKE_INVALID,
        OP_WRITE_UNIQUE,
        OP_WRITE_LINE_UNIQUE
    };
    int          set = 'h300;

    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      env.cluster[cluster].policy = SNOOP_POLICY_KEEP;
    env.reset_dut();

    // Allocating opcodes, clean and dirty victims
    foreach (allocating[index]) begin
      allocating_round(env, set++, allocating[index], index % NUM_CLUSTERS, 1'b0);
      allocating_round(env, set++, allocating[index], (index + 1) % NUM_CLUSTERS, 1'b1);
    end
    clean_unique_rounds(env, set);
    set += 16;

    // Lookups that meet a victim of their line
    foreach (cluster_lookups[index]) lookup_round(env, set++, cluster_lookups[index], 1);
    foreach (evictions[index]) lookup_round(env, set++, evictions[index], 0);
    foreach (io_lookups[index])
      lookup_round(env, set++, io_lookups[index], NUM_CLUSTERS + index % NUM_IO_PORTS);

    env.wait_idle();
    check_one_line_per_set(env, "end of test");
    env.finish();
  endtask

endpackage
