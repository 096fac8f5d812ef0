// ============================================================================
// sal_coverage_test_pkg.sv : directed tests for coverage holes
// ============================================================================

package sal_coverage_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_test_pkg::*;
  import sal_error_test_pkg::*;

  localparam int SF_SETS = 2048;
  localparam int SF_WAYS = 16;
  localparam logic [7:0] DVM_ID = 8'hD0;

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_coverage_test(input string name, input sal_tb_env env, output bit found);
    found = 1'b1;
    case (name)
      "snoop_error_kinds":      test_snoop_error_kinds(env);
      "error_log_same_cycle":   test_error_log_same_cycle(env);
      "reset_during_clear":     test_reset_during_clear(env);
      "barrier_b_backpressure": test_barrier_b_backpressure(env);
      "memport_write_chain":    test_memport_write_chain(env);
      "victim_burst_one_bank":  test_victim_burst_one_bank(env);
      default:                  found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Snoop errors on every snoop kind
  // ==========================================================================

  // C1 holds the line alone and answers the one snoop of the request with
  // Error. The request gets SLVERR and the log names C1 and the request.
  task automatic line_snoop_error(sal_tb_env env, int port, sal_opcode_e opcode,
                                  sal_snoop_op_e snoop_op, bit with_data, line_t line);
    sal_tb_request request;
    sal_tb_request setup;
    sal_tb_snoop   snoop;
    int            log_start;

    env.cluster[1].policy = SNOOP_POLICY_KEEP;
    setup = env.cluster[1].make_request(OP_READ_SHARED, line);
    env.transact(setup);
    holder_answers(env, 1, with_data);

    if (port < NUM_CLUSTERS) request = env.cluster[port].make_request(opcode, line);
    else request = env.io[port-NUM_CLUSTERS].make_request(opcode, line);
    request.error_expected = 1'b1;
    clear_error_log(env);
    log_start = env.cluster[1].snoop_log.size();
    env.cluster[1].snoop_error_lines[line] = 1'b1;
    env.transact(request);

    snoop = find_snoop(env, 1, line, log_start);
    if (snoop == null || snoop.op != snoop_op || !snoop.resp.error)
      tb_fail($sformatf("C1 did not answer %s to %s with Error", snoop_op.name(), request.describe()
              ));
    if (request.last_beat_resp != RESP_SLVERR)
      tb_fail($sformatf("%s: the last R beat does not carry the snoop error", request.describe()));
    check_error_log(env, $sformatf("snoop error on %s, data %0d", opcode.name(), with_data),
                    ERR_SNOOP_RESPONSE, 1, int'(opcode), line_address(line), ADDR_LINE);
  endtask

  // C1 answers the DVM snoop of a message or Sync from C0 with Error
  task automatic dvm_snoop_error(sal_tb_env env, sal_opcode_e opcode, line_t payload);
    sal_tb_request request;

    clear_error_log(env);
    env.cluster[1].dvm_error_answers = 1;
    request = new_request(0, opcode, payload, DVM_ID, 0, 0);
    request.error_expected = 1'b1;
    env.transact(request);
    if (env.cluster[1].dvm_error_answers != 0)
      tb_fail($sformatf("C1 got no DVM snoop for %s", request.describe()));
    check_error_log(env, $sformatf("DVM snoop error on %s", opcode.name()), ERR_SNOOP_RESPONSE, 1,
                    -1, '0, ADDR_NONE);
    env.wait_idle();
  endtask

  task automatic test_snoop_error_kinds(sal_tb_env env);
    line_t line = 34'h0_C100;

    env.memory.fast = 1'b1;
    env.set_snoop_delay(1, 8);
    start(env);
    for (int with_data = 0; with_data < 2; with_data++) begin
      line_snoop_error(env, NUM_CLUSTERS, OP_READ_ONCE, SNP_READ_ONCE, with_data[0], line);
      line_snoop_error(env, 0, OP_READ_CLEAN, SNP_READ_CLEAN, with_data[0], line + 1);
      line_snoop_error(env, 2, OP_READ_NOT_SHARED_DIRTY, SNP_READ_NOT_SHARED_DIRTY, with_data[0],
                       line + 2);
      line += 8;
    end
    line_snoop_error(env, NUM_CLUSTERS + 1, OP_CLEAN_SHARED, SNP_CLEAN_SHARED, 1'b0, line);
    line_snoop_error(env, NUM_CLUSTERS + 2, OP_MAKE_INVALID, SNP_MAKE_INVALID, 1'b0, line + 1);
    dvm_snoop_error(env, OP_DVM_MESSAGE, 34'h0_0DA0);
    dvm_snoop_error(env, OP_DVM_SYNC, 34'h0_0DA4);
    env.finish();
  endtask

  // ==========================================================================
  // Errors from two sources in one cycle
  // ==========================================================================

  // A stray CR from C3 and a stray WACK from C2 are sent at a range of
  // offsets, so that in some round both reach the log in the same cycle.
  // Each error counts once and the second sets the overflow bit, whether the
  // two arrive together or apart.
  task automatic test_error_log_same_cycle(sal_tb_env env);
    error_log_t    log;
    sal_tb_request request;

    // RACK and WACK are ignored during the filter clear, so one read ends it first
    start(env);
    request = env.cluster[0].make_request(OP_READ_SHARED, 34'h0_C500);
    env.transact(request);
    for (int offset = -3; offset <= 3; offset++) begin
      clear_error_log(env);
      if (offset < 0) begin
        env.cluster[2].stray_wack = 1;
        env.wait_edges(-offset);
        env.cluster[3].stray_cr = 1;
      end else begin
        env.cluster[3].stray_cr = 1;
        env.wait_edges(offset);
        env.cluster[2].stray_wack = 1;
      end
      env.wait_edges(40);
      read_error_log(env, log);
      tb_note($sformatf(
              "offset %0d: kind %0d port %0d count %0d overflow %0d",
              offset,
              log.kind,
              log.port,
              log.count,
              log.overflow
              ));
      if (!log.valid || !log.overflow || log.count != 2 || !log.irq_status)
        tb_fail($sformatf(
                "offset %0d: valid %0d overflow %0d count %0d interrupt %0d, expected 1, 1, 2, 1",
                offset,
                log.valid,
                log.overflow,
                log.count,
                log.irq_status
                ));
      if (!(log.kind inside {ERR_UNEXPECTED_CR, ERR_UNEXPECTED_ACK}))
        tb_fail($sformatf("offset %0d: kind %0d logged", offset, log.kind));
      if (log.kind == ERR_UNEXPECTED_CR && log.port != 3 || log.kind == ERR_UNEXPECTED_ACK && log.port != 2)
        tb_fail($sformatf("offset %0d: port %0d logged for kind %0d", offset, log.port, log.kind));
    end
    env.finish();
  endtask

  // ==========================================================================
  // Reset again during the filter clear
  // ==========================================================================

  // A second reset cuts the clear short. The clear starts over at its
  // release, so READY rises SF_SETS / 2 to SF_SETS / 2 + 4 cycles after it,
  // and a line that a cluster held before the resets reads from memory.
  task automatic test_reset_during_clear(sal_tb_env env);
    longint        limit = longint'(SF_SETS) / 2 + 4;
    longint        clear_cycles;
    sal_tb_request request;
    sal_tb_request early;
    line_t         line = 34'h0_C200;

    start(env);
    make_unique(env, 0, line, 1'b0);

    for (int cut = 1; cut <= 3; cut++) begin
      env.reset_assert(4);
      env.reset_release();
      env.wait_edges(cut * SF_SETS / 8);
      env.reset_assert(2);
      early = env.io[0].make_request(OP_READ_ONCE, line + 34'(cut));
      env.io[0].submit(early);
      env.reset_release();
      env.wait_done(early);
      clear_cycles = early.issue_edge - env.reset_release_edge;
      tb_note($sformatf("cut %0d: request taken %0d cycles after the last reset", cut, clear_cycles
              ));
      if (clear_cycles < longint'(SF_SETS) / 2 || clear_cycles > limit)
        tb_fail($sformatf(
                "READY rose %0d cycles after reset, expected %0d to %0d",
                clear_cycles,
                SF_SETS / 2,
                limit
                ));
    end

    // The filter is empty, so C1 reads the line from memory without a snoop
    request = env.cluster[1].make_request(OP_READ_SHARED, line);
    env.transact(request);
    expect_resp(request, 1'b0, 1'b0);
    env.finish();
  endtask

  // ==========================================================================
  // Barrier responses under B backpressure
  // ==========================================================================

  // Writes and barriers from one I/O port and one cluster, with every B and
  // R channel stalled at random, so a barrier B waits for its channel. Then a
  // second barrier is refused while the B channel of IO0 is held.
  task automatic test_barrier_b_backpressure(sal_tb_env env);
    sal_tb_request requests          [$];
    sal_tb_request request;
    line_t         line = 34'h0_C300;

    env.memory.fast = 1'b1;
    env.set_backpressure(30);
    start(env);
    for (int round = 0; round < 24; round++) begin
      foreach (env.port[port]) begin
        if (port != 0 && port != NUM_CLUSTERS) continue;
        if (port == 0) request = env.cluster[0].make_request(OP_WRITE_UNIQUE, line + 34'(round));
        else request = env.io[0].make_request(OP_WRITE_NO_SNOOP, line + 34'(64 + round));
        request.id = 8'h10;
        env.port[port].submit(request);
        requests.push_back(request);
        for (int half = 0; half < 2; half++) begin
          request = new_request(port, round % 2 == 0 ? OP_BARRIER_MEMORY : OP_BARRIER_SYNC, '0,
                                8'h40, 0, 0);
          request.is_write = half == 1;
          env.port[port].submit(request);
          requests.push_back(request);
        end
      end
      foreach (requests[index]) env.wait_done(requests[index]);
      requests.delete();
    end
    env.wait_idle();
    env.set_backpressure(100);

    // The B of a write waits at IO0 while the AW half of a second barrier is
    // refused, so the refusal's B finds the channel taken. The AR half of the
    // first barrier is done by then, so the second AR half is served.
    env.memory.b_valid_percent = 0;
    request = env.io[0].make_request(OP_WRITE_NO_SNOOP, line + 34'd200);
    request.id = 8'h11;
    env.io[0].submit(request);
    requests.push_back(request);
    for (int half = 0; half < 2; half++) begin
      request = new_request(NUM_CLUSTERS, OP_BARRIER_MEMORY, '0, 8'h40, 0, 0);
      request.is_write = half == 1;
      env.io[0].submit(request);
      requests.push_back(request);
    end
    foreach (requests[index]) wait_issued(env, requests[index]);
    env.wait_done(requests[1]);
    env.io[0].b_ready_percent  = 0;
    env.memory.b_valid_percent = 100;
    env.wait_edges(100);
    if (requests[0].done)
      tb_fail($sformatf("%s answered while B was stalled", requests[0].describe()));
    for (int half = 0; half < 2; half++) begin
      request                = new_request(NUM_CLUSTERS, OP_BARRIER_MEMORY, '0, 8'h41, 0, 0);
      request.is_write       = half == 1;
      request.rejected       = half == 1;
      request.error_expected = half == 1;
      env.io[0].submit(request);
      requests.push_back(request);
    end
    env.wait_edges(100);
    env.io[0].set_backpressure(100);
    foreach (requests[index]) env.wait_done(requests[index]);
    env.wait_idle();
    env.finish();
  endtask

  // ==========================================================================
  // Writes of one line chained at a memory port
  // ==========================================================================

  // Memory holds every B. IO0 and IO1 write one line, which releases the line
  // at each post, so the second write waits at the memory port behind the
  // first and a read from IO2 waits behind the second. When the Bs flow, the
  // read must return the second write's data.
  task automatic test_memport_write_chain(sal_tb_env env);
    sal_tb_request writes            [2];
    sal_tb_request read;
    line_t         line = 34'h0_C400;

    env.memory.fast = 1'b1;
    start(env);
    for (int round = 0; round < 4; round++) begin
      env.memory.b_valid_percent = 0;
      foreach (writes[index]) begin
        writes[index] = new_request(NUM_CLUSTERS + index, OP_WRITE_UNIQUE, line, 8'h20);
        fill_write(env, writes[index]);
        env.io[index].submit(writes[index]);
        wait_issued(env, writes[index]);
        env.wait_edges(40);
      end
      read = new_request(NUM_CLUSTERS + 2, OP_READ_ONCE, line, 8'h21);
      env.io[2].submit(read);
      env.wait_edges(200);
      if (read.done) tb_fail($sformatf("%s answered before the B of the writes", read.describe()));
      env.memory.b_valid_percent = 100;
      foreach (writes[index]) env.wait_done(writes[index]);
      env.wait_done(read);
      line += 2;
    end
    env.finish();
  endtask

  // ==========================================================================
  // Victims in bursts on one filter bank
  // ==========================================================================

  // The four clusters fill two sets of bank 0 and two of bank 1, then all
  // miss in those sets at once. Every miss replaces an entry, so victims
  // arrive back to back in both banks. Each replaced line must get its
  // CleanInvalid snoop.
  task automatic test_victim_burst_one_bank(sal_tb_env env);
    int            sets          [           4] = '{10, 12, 11, 13};
    sal_tb_request requests      [           $];
    sal_tb_request request;
    int            victim_snoops;
    int            log_start     [NUM_CLUSTERS];

    env.memory.fast = 1'b1;
    env.set_snoop_delay(1, 4);
    start(env);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      env.cluster[cluster].policy = SNOOP_POLICY_RANDOM;

    // Fill, each set by one cluster
    foreach (sets[index]) begin
      for (int tag = 0; tag < SF_WAYS; tag++) begin
        request = env.cluster[index].make_request(OP_READ_SHARED, set_line(sets[index], 32 + tag));
        env.cluster[index].submit(request);
        requests.push_back(request);
      end
    end
    foreach (requests[index]) env.wait_acked(requests[index]);
    requests.delete();
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      log_start[cluster] = env.cluster[cluster].snoop_log.size();

    // Misses in every filled set from the other clusters at once
    for (int tag = 0; tag < 4; tag++) begin
      foreach (sets[index]) begin
        int cluster = (index + 1 + tag % 3) % NUM_CLUSTERS;
        request =
            env.cluster[cluster].make_request(OP_READ_SHARED, set_line(sets[index], 64 + tag));
        env.cluster[cluster].submit(request);
        requests.push_back(request);
      end
    end
    foreach (requests[index]) env.wait_acked(requests[index]);
    env.wait_idle();

    victim_snoops = 0;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      for (int index = log_start[cluster]; index < env.cluster[cluster].snoop_log.size(); index++)
        if (env.cluster[cluster].snoop_log[index].op == SNP_CLEAN_INVALID) victim_snoops++;
    tb_note($sformatf(
            "%0d victim snoops for %0d misses in full sets", victim_snoops, requests.size()));
    if (victim_snoops < requests.size())
      tb_fail($sformatf(
              "%0d victim snoops for %0d misses in full sets", victim_snoops, requests.size()));
    env.finish();
  endtask

endpackage
