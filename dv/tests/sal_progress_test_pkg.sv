// ============================================================================
// sal_progress_test_pkg.sv : progress bound tests from the first VALID
// ============================================================================

package sal_progress_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_test_pkg::*;
  import sal_review_test_pkg::slow_answers;
  import sal_review_test_pkg::two_quiet_holders;
  import sal_review_test_pkg::fill_line;
  import sal_review_test_pkg::holder_clean_shared;
  import sal_review_test_pkg::new_request;
  import sal_review_test_pkg::io_port;
  import sal_review_test_pkg::settle;
  import sal_review_test_pkg::give_back;
  import sal_review_test_pkg::check_timeout;
  import sal_review_test_pkg::wait_issued;
  import sal_review_test_pkg::find_snoop_op;
  import sal_review_test_pkg::find_memory_read;
  import sal_review_test_pkg::wait_dvm_complete_queued;
  import sal_review_test_pkg::SYNC_ID;
  import sal_error_test_pkg::holder_answers;
  import sal_bound_pkg::*;

  // ==========================================================================
  // Progress bound
  // ==========================================================================

  // Memory R data to the first R beat of an unloaded response
  localparam int FORWARD_LATENCY = 3;

  // m of a request is hold_rank, the earlier requests of its port to the
  // line still open at its first VALID, or the m of the request ahead in the
  // port's register plus those
  function automatic int request_bound(sal_tb_request request, terms_t terms);
    return line_bound(terms, request.hold_rank);
  endfunction

  // ==========================================================================
  // Measurement
  // ==========================================================================

  // Maxima per class: clusters, I/O requests of rank 0 and held I/O requests
  class progress_tally;
    string  name;
    longint from_valid[3];
    longint from_handshake[3];
    string  slowest[3];
    int     count[3];
    int     highest_rank;

    function new(string name);
      this.name = name;
    endfunction

    static function int class_of(sal_tb_request request);
      if (request.port < NUM_CLUSTERS) return 0;
      return request.hold_rank == 0 ? 1 : 2;
    endfunction

    // Every request against its own bound and against the limit given, held
    // I/O requests only if held_limit is set
    function void add(sal_tb_request request, int bound, int limit, bit held_limit = 1'b1);
      int     kind = class_of(request);
      longint took = request.done_edge - request.addr_valid_edge;
      if (request.addr_valid_edge < 0 || !request.done)
        tb_fail($sformatf("%s: %s has no first VALID or no response", name, request.describe()));
      count[kind]++;
      if (request.hold_rank > highest_rank) highest_rank = request.hold_rank;
      if (took > from_valid[kind]) begin
        from_valid[kind] = took;
        slowest[kind]    = request.describe();
      end
      if (request.done_edge - request.issue_edge > from_handshake[kind])
        from_handshake[kind] = request.done_edge - request.issue_edge;
      if (took > longint'(bound))
        tb_fail($sformatf(
                "%s: %s of rank %0d took %0d cycles from its first VALID, above its bound of %0d",
                name,
                request.describe(),
                request.hold_rank,
                took,
                bound
                ));
      if ((kind != 2 || held_limit) && limit > 0 && took > longint'(limit))
        tb_fail($sformatf(
                "%s: %s of rank %0d took %0d cycles from its first VALID, above %0d",
                name,
                request.describe(),
                request.hold_rank,
                took,
                limit
                ));
    endfunction

    // Bounds of a request that is not held and of the highest rank seen
    function void report(int bound, int held_bound);
      string labels[3] = '{"cluster", "io", "held_io"};
      for (int kind = 0; kind < 3; kind++) begin
        $display("%s %s_max_from_valid=%0d handshake_to_response=%0d requests=%0d bound=%0d",
                 name, labels[kind], from_valid[kind], from_handshake[kind], count[kind],
                 kind == 2 ? held_bound : bound);
        if (count[kind] != 0) tb_note($sformatf("slowest %s request: %s", labels[kind],
                                                slowest[kind]));
      end
    endfunction
  endclass

  function automatic void keep_requests(sal_tb_env env);
    for (int index = 0; index < NUM_PORTS; index++) begin
      env.port[index].keep_done = 1'b1;
      env.port[index].done_log.delete();
    end
  endfunction

  // Line requests only, because barriers and DVM have bounds of their own
  function automatic void tally_ports(sal_tb_env env, progress_tally tally, terms_t terms,
                                      int limit, bit held_limit = 1'b1);
    for (int index = 0; index < NUM_PORTS; index++)
    foreach (env.port[index].done_log[position]) begin
      sal_tb_request request = env.port[index].done_log[position];
      if (is_mbd_op(request.opcode)) continue;
      tally.add(request, request_bound(request, terms), limit, held_limit);
    end
  endfunction

  // ==========================================================================
  // Hammer: seven ports on eight lines
  // ==========================================================================

  task automatic test_hammer(sal_tb_env env, bit broadcast = 1'b0);
    line_t         lines          [$];
    line_t         no_snoop_lines [$];
    progress_tally tally;
    terms_t        terms = hammer_terms();
    int            bound = line_bound(terms, 0);

    check_tables();
    tally = new(broadcast ? "HAMMER_BROADCAST" : "HAMMER");
    for (int index = 0; index < 8; index++) lines.push_back(34'h0_9000 + 34'(index));
    for (int index = 0; index < 2; index++) no_snoop_lines.push_back(34'h0_9800 + 34'(index));
    mixed_weights(env);

    // Memory ends its R burst and B within 32 cycles, clusters answer within 32
    env.memory.fast              = 1'b1;
    env.memory.fast_latency_min  = 4;
    env.memory.fast_latency_max  = 28;
    env.memory.write_latency_max = 28;
    env.set_snoop_delay(1, 24);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].line_set       = lines;
      env.cluster[cluster].issue_percent  = 50;
      env.cluster[cluster].store_percent  = 20;
      env.cluster[cluster].ack_delay_max  = HAMMER_ACK_DELAY;
      env.cluster[cluster].keep_snoop_log = 1'b0;
    end
    for (int index = 0; index < NUM_IO_PORTS; index++) begin
      env.io[index].line_set        = lines;
      env.io[index].no_snoop_set    = no_snoop_lines;
      env.io[index].issue_percent   = 50;
      env.io[index].max_outstanding = HAMMER_OUTSTANDING;
      env.io[index].id_count        = 16;
      env.io[index].distinct_ids    = 1'b1;
    end
    start(env);
    if (broadcast) env.apb.write(REG_MODE, 32'h1);
    keep_requests(env);
    env.set_traffic(1'b1);
    while (env.completed() < 6000) env.wait_edges(100);
    env.set_traffic(1'b0);
    env.wait_idle();

    // Broadcast mode holds its held I/O requests to their bound alone
    tally_ports(env, tally, terms, HAMMER_LIMIT, !broadcast);
    tally.report(bound, line_bound(terms, tally.highest_rank));
    env.finish();
  endtask

  // ==========================================================================
  // Hammer with I/O requests held by rule R6
  // ==========================================================================

  // Each I/O port sends three ReadOnce to one line that two clusters share,
  // so the second and third of each port are held. CleanShared from both
  // holders and ReadShared from the others join the line.
  task automatic held_io_round(sal_tb_env env, int round, line_t line, progress_tally tally);
    sal_tb_request requests[$];
    sal_tb_request request;
    sal_tb_rng     rng = new(env.seed, 400 + round);

    for (int cluster = 0; cluster < 2; cluster++) begin
      env.cluster[cluster].policy = SNOOP_POLICY_KEEP;
      request = env.cluster[cluster].make_request(OP_READ_SHARED, line);
      env.transact(request);
    end
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) holder_answers(env, cluster, 1'b0);

    for (int io = 0; io < NUM_IO_PORTS; io++)
    for (int index = 0; index <= 2; index++) begin
      request = new_request(io_port(io), OP_READ_ONCE, line, 8'(index));
      env.io[io].submit(request);
      requests.push_back(request);
    end
    env.wait_edges(rng.range(2, 24));
    // The cluster model issues maintenance only from Invalid, so the
    // CleanShared of a holder is built here
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      if (cluster < 2) begin
        sal_tb_cache_line record = env.cluster[cluster].line_record(line);
        request        = new_request(cluster, OP_CLEAN_SHARED, line, 8'h0, 0, 0);
        record.pending = request;
        record.last    = request;
      end else begin
        request = env.cluster[cluster].make_request(OP_READ_SHARED, line);
      end
      env.cluster[cluster].submit(request);
      requests.push_back(request);
      env.wait_edges(rng.range(0, 6));
    end
    foreach (requests[index]) env.wait_acked(requests[index], 20000);

    // One line, memory for it alone, at most three requests of a port
    foreach (requests[index]) tally.add(requests[index], request_bound(requests[index], line_terms(1, 1, 3)),
                                        HAMMER_LIMIT);

    // Return every copy so the next round starts from two holders
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) give_back(env, cluster, line);
  endtask

  task automatic test_hammer_held_io(sal_tb_env env);
    progress_tally tally = new("HAMMER_HELD_IO");

    // Memory ends its R burst and B within 32 cycles, clusters answer within 32
    env.memory.fast              = 1'b1;
    env.memory.fast_latency_min  = 28;
    env.memory.fast_latency_max  = 28;
    env.memory.write_latency_min = 28;
    env.memory.write_latency_max = 28;
    env.set_snoop_delay(24, 24);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].ack_delay_min  = HAMMER_ACK_DELAY;
      env.cluster[cluster].ack_delay_max  = HAMMER_ACK_DELAY;
      env.cluster[cluster].keep_snoop_log = 1'b0;
    end
    start(env);
    for (int round = 0; round < 16; round++)
      held_io_round(env, round, 34'h1_2000 + 34'(round * 5), tally);
    tally.report(line_bound(line_terms(1, 1, 3), 0),
                 line_bound(line_terms(1, 1, 3), tally.highest_rank));
    if (tally.count[2] == 0) tb_fail("no I/O request was held");
    env.finish();
  endtask

  // ==========================================================================
  // Hot line with eight requests outstanding on every I/O port
  // ==========================================================================

  // Half of the I/O requests go to one line and the rest to seven others,
  // which the clusters read and write too. Every request is held to the bound
  // of its rank and to 2,000 cycles.
  task automatic test_hot_line_io_storm(sal_tb_env env);
    line_t         hot_line = 34'h0_F000;
    line_t         cluster_lines [$];
    line_t         io_lines      [$];
    progress_tally tally = new("HOT_LINE_IO_STORM");
    terms_t        terms = line_terms(HAMMER_LINES, HAMMER_LINES, HAMMER_OUTSTANDING);
    int            bound = line_bound(terms, 0);
    int            hot_requests = 0;
    int            ranked = 0;

    check_tables();
    cluster_lines.push_back(hot_line);
    for (int index = 1; index < 8; index++) cluster_lines.push_back(hot_line + line_t'(index));
    io_lines = cluster_lines;
    for (int index = 1; index < 8; index++) io_lines.push_back(hot_line);
    mixed_weights(env);
    for (int index = 0; index < NUM_IO_PORTS; index++) begin
      env.io[index].op_weight[OP_READ_NO_SNOOP]  = 0;
      env.io[index].op_weight[OP_WRITE_NO_SNOOP] = 0;
    end

    env.memory.fast              = 1'b1;
    env.memory.fast_latency_min  = 4;
    env.memory.fast_latency_max  = 28;
    env.memory.write_latency_max = 28;
    env.set_snoop_delay(1, 24);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].line_set       = cluster_lines;
      env.cluster[cluster].issue_percent  = 50;
      env.cluster[cluster].store_percent  = 20;
      env.cluster[cluster].ack_delay_max  = HAMMER_ACK_DELAY;
      env.cluster[cluster].keep_snoop_log = 1'b0;
    end
    for (int index = 0; index < NUM_IO_PORTS; index++) begin
      env.io[index].line_set        = io_lines;
      env.io[index].issue_percent   = 100;
      env.io[index].max_outstanding = HAMMER_OUTSTANDING;
      env.io[index].id_count        = 16;
      env.io[index].distinct_ids    = 1'b1;
    end
    start(env);
    keep_requests(env);
    env.set_traffic(1'b1);
    while (env.completed() < 3000) env.wait_edges(100);
    env.set_traffic(1'b0);
    env.wait_idle();

    tally_ports(env, tally, terms, HAMMER_LIMIT);
    for (int io = 0; io < NUM_IO_PORTS; io++)
    foreach (env.io[io].done_log[position]) begin
      if (env.io[io].done_log[position].line == hot_line) hot_requests++;
      if (env.io[io].done_log[position].hold_rank > 0) ranked++;
    end
    tally.report(bound, line_bound(terms, tally.highest_rank));
    $display("HOT_LINE_IO_STORM hot_io_requests=%0d held_io_requests=%0d highest_rank=%0d",
             hot_requests, ranked, tally.highest_rank);
    if (tally.count[0] == 0 || tally.count[1] == 0 || tally.count[2] == 0)
      tb_fail("some class of request never completed, so the case was not reached");
    env.finish();
  endtask

  // ==========================================================================
  // Request behind a held request of its own port (DR19)
  // ==========================================================================

  // IO0 queues A1 on line A behind one request of each other port and A2
  // behind A1, which rule R6 holds, so B1 on line B waits with its VALID high
  // until A2 leaves the address register. Line B is filled when A1 reads
  // memory, so B1 then waits behind a full queue again.
  task automatic test_held_port_wait(sal_tb_env env);
    progress_tally tally = new("HELD_PORT_WAIT");
    sal_tb_request measured_all[$];

    check_tables();
    slow_answers(env);
    start(env);
    settle(env);

    for (int round = 0; round < 4; round++) begin
      line_t         line_a = 34'h0_E100 + line_t'(4 * round);
      line_t         line_b = line_a + 1;
      sal_tb_request fill_a                                   [$];
      sal_tb_request fill_b                                   [$];
      sal_tb_request all                                      [$];
      sal_tb_request first;
      sal_tb_request held;
      sal_tb_request measured;
      longint        start_edge;
      int            reads_before;
      int            line_a_reads;

      // Answers without data may take 30 cycles, those with data 28
      env.set_snoop_delay(28, 28);
      two_quiet_holders(env, line_a);
      two_quiet_holders(env, line_b);
      env.set_snoop_delay(HAMMER_SNOOP_LATENCY - 2, HAMMER_SNOOP_LATENCY - 2);
      reads_before = memory_reads_of(env, line_a);
      line_a_reads = 0;
      fill_line(env, line_a, 0, 1, 0, fill_a);
      holder_clean_shared(env, 2, line_a, 8'h4, fill_a);
      holder_clean_shared(env, 3, line_a, 8'h4, fill_a);
      foreach (fill_a[index]) wait_issued(env, fill_a[index]);
      first    = new_request(io_port(0), OP_READ_ONCE, line_a, 8'h0);
      held     = new_request(io_port(0), OP_READ_ONCE, line_a, 8'h1);
      measured = new_request(io_port(0), OP_READ_ONCE, line_b, 8'h2);
      env.io[0].submit(first);
      env.io[0].submit(held);
      env.io[0].submit(measured);

      // Line B fills once A1 has made its memory read
      wait_issued(env, held);
      start_edge = current_edge;
      while (line_a_reads < 5) begin
        env.wait_edges(1);
        line_a_reads = memory_reads_of(env, line_a) - reads_before;
        check_timeout(start_edge, 10000, "A1 made no memory read");
      end
      fill_line(env, line_b, 2, 2, 0, fill_b);
      holder_clean_shared(env, 2, line_b, 8'h5, fill_b);
      holder_clean_shared(env, 3, line_b, 8'h5, fill_b);

      all = {fill_a, fill_b};
      all.push_back(first);
      all.push_back(held);
      all.push_back(measured);
      foreach (all[index]) env.wait_acked(all[index]);

      // Rules R6 and R7 keep the port of IO0 closed until A1 releases line A
      if (measured.issue_edge <= first.done_edge)
        tb_fail($sformatf(
                "%s handshaken at %0d, before %s released line A at %0d",
                measured.describe(),
                measured.issue_edge,
                first.describe(),
                first.done_edge
                ));
      if (held.hold_rank != 1 || measured.hold_rank != 1)
        tb_fail($sformatf("A2 ranks %0d and B1 %0d, both must rank 1", held.hold_rank,
                          measured.hold_rank));

      // Two lines with memory traffic, four requests of a port at most
      foreach (all[index]) tally.add(all[index], request_bound(all[index], line_terms(2, 2, 4)), 0);
      measured_all.push_back(measured);
      tb_note($sformatf(
              "round %0d: B1 valid %0d, handshake %0d, answered %0d, A1 released %0d",
              round,
              measured.addr_valid_edge,
              measured.issue_edge,
              measured.done_edge,
              first.done_edge
              ));
      for (int cluster = 2; cluster < NUM_CLUSTERS; cluster++) begin
        give_back(env, cluster, line_a);
        give_back(env, cluster, line_b);
      end
    end

    begin
      longint worst = 0;
      longint worst_before = 0;
      foreach (measured_all[index])
      if (measured_all[index].done_edge - measured_all[index].addr_valid_edge > worst) begin
        worst        = measured_all[index].done_edge - measured_all[index].addr_valid_edge;
        worst_before = measured_all[index].issue_edge - measured_all[index].addr_valid_edge;
      end
      $display("HELD_PORT_WAIT max_from_valid=%0d before_handshake=%0d bound=%0d", worst,
               worst_before, line_bound(line_terms(2, 2, 4), 1));
    end
    tally.report(line_bound(line_terms(2, 2, 4), 0),
                 line_bound(line_terms(2, 2, 4), tally.highest_rank));
    env.finish();
  endtask

  // ==========================================================================
  // R channel held by collation (DR20)
  // ==========================================================================

  // C1 and C2 share lines B0 to B6, C1 answers at once with data and C2 only
  // after 28 cycles without. C0 reads them unique a few cycles apart, so the
  // first beats of each response can go while the last waits for C2. A
  // ReadShared of C0 to an idle line is issued among them, and its memory
  // data arrives while those responses wait for collation. From its last
  // memory beat its first R beat may wait for one collation hold and the
  // beats of the other responses of C0, and no more.
  task automatic test_collation_holds_r(sal_tb_env env);
    int     count = 7;
    longint worst = 0;
    int     worst_limit = 0;
    int     reached = 0;

    slow_answers(env);
    env.memory.fast_latency_min = 4;
    env.memory.fast_latency_max = 4;
    start(env);
    settle(env);

    for (int round = 0; round < 4; round++) begin
      line_t          base = 34'h0_E400 + line_t'(16 * round);
      line_t          idle_line = 34'h0_E500 + line_t'(round);
      sal_tb_request  unique_reads[$];
      sal_tb_request  plain;
      sal_tb_request  request;
      sal_tb_mem_read fill;
      int             reads_before;
      int             outstanding;
      int             lines = count + 1;
      longint         data_edge;
      longint         start_edge;
      longint         waited;
      int             limit;
      bit             pending_collation;

      fill              = null;
      data_edge         = -1;
      pending_collation = 1'b0;
      reads_before      = env.memory.read_log.size();
      env.cluster[1].policy          = SNOOP_POLICY_KEEP;
      env.cluster[2].policy          = SNOOP_POLICY_KEEP;
      env.cluster[1].snoop_delay_min = 28;
      env.cluster[1].snoop_delay_max = 28;
      for (int index = 0; index < count; index++) begin
        read_shared(env, 1, base + line_t'(index), request);
        read_shared(env, 2, base + line_t'(index), request);
      end
      env.cluster[1].snoop_delay_min = 1;
      env.cluster[1].snoop_delay_max = 1;
      env.cluster[2].policy          = SNOOP_POLICY_QUIET;

      // ReadUnique a few cycles apart, the ReadShared after the first few
      for (int index = 0; index < count; index++) begin
        request    = env.cluster[0].make_request(OP_READ_UNIQUE, base + line_t'(index));
        request.id = 8'(index);
        env.cluster[0].submit(request);
        unique_reads.push_back(request);
        if (index == round) begin
          plain    = env.cluster[0].make_request(OP_READ_SHARED, idle_line);
          plain.id = 8'h10;
          env.cluster[0].submit(plain);
        end
        env.wait_edges(4 + round);
      end

      // Last memory beat of the ReadShared, and whether a ReadUnique of C0
      // still waited for C2 then
      start_edge = current_edge;
      while (data_edge < 0) begin
        if (fill == null) fill = find_memory_read(env, idle_line, reads_before);
        if (fill != null && fill.beats_sent == fill.beats) begin
          data_edge   = current_edge;
          outstanding = env.cluster[0].reads.size();
          foreach (unique_reads[index])
          if (!unique_reads[index].done && unique_reads[index].first_response_edge >= 0)
            pending_collation = 1'b1;
          if (!pending_collation)
            foreach (unique_reads[index])
            if (!unique_reads[index].done && unique_reads[index].issued) pending_collation = 1'b1;
        end
        env.wait_edges(1);
        check_timeout(start_edge, 5000, "the ReadShared of C0 read no memory");
      end
      env.wait_acked(plain);
      foreach (unique_reads[index]) env.wait_acked(unique_reads[index]);

      // The first R beat goes out after the wait
      waited = plain.first_r_valid_edge - data_edge;
      limit  = collation_hold(line_terms(lines, lines, outstanding)) +
          responses_ahead(outstanding - 1) + FORWARD_LATENCY;
      tb_note($sformatf(
              "round %0d: memory data at %0d, first R VALID at %0d, %0d responses of C0 open",
              round,
              data_edge,
              plain.first_r_valid_edge,
              outstanding
              ));
      if (pending_collation) reached++;
      if (waited > worst) begin
        worst       = waited;
        worst_limit = limit;
      end
      if (waited > longint'(limit))
        tb_fail($sformatf(
                "%s waited %0d cycles from its memory data to its first R beat, above t_C + t_O(%0d) + %0d = %0d",
                plain.describe(),
                waited,
                outstanding - 1,
                FORWARD_LATENCY,
                limit
                ));

      for (int index = 0; index < count; index++)
      for (int cluster = 0; cluster < 3; cluster++) give_back(env, cluster, base + line_t'(index));
      give_back(env, 0, idle_line);
    end

    $display("COLLATION_HOLDS_R max_wait=%0d limit=%0d collation_hold=%0d rounds_reached=%0d",
             worst, worst_limit, collation_hold(line_terms(count + 1, count + 1, 1)), reached);
    if (reached == 0)
      tb_fail("no ReadShared found a ReadUnique of C0 waiting for collation, case not reached");
    env.finish();
  endtask

  // ==========================================================================
  // DVM Complete while a request of another port is held (DR21)
  // ==========================================================================

  // IO0 has a WriteUnique queued on line A behind a full queue and a ReadOnce
  // held by rule R6. A ReadShared of C0 to line A is admitted at the tail past
  // the held request, so C0 can send the DVM Complete for the Sync of C1 at
  // once. The DVM Complete must be handshaken within t_A of its first VALID
  // and answered within T_DC.
  task automatic test_dvm_complete_behind_held(sal_tb_env env);
    int            bound = dvm_complete_bound(hammer_terms(1'b1), 0);
    line_t         line = 34'h0_E600;
    sal_tb_request fill                            [$];
    sal_tb_request write;
    sal_tb_request held;
    sal_tb_request blocked;
    sal_tb_request sync;
    sal_tb_request complete;
    sal_tb_snoop   finish_snoop;
    longint        start_edge;
    longint        from_valid;
    longint        to_handshake;
    longint        write_taken = -1;
    int            origin_log;

    slow_answers(env);
    env.cluster[1].keep_snoop_log = 1'b1;
    start(env);
    settle(env);
    two_quiet_holders(env, line);

    fill_line(env, line, 0, 2, 1, fill);
    env.wait_edges(2);
    write = new_request(io_port(0), OP_WRITE_UNIQUE, line, 8'h0, 1, 2);
    write.write_data = env.io[0].rng.line_data();
    write.write_strobe = beat_mask(1, 2);
    held = new_request(io_port(0), OP_READ_ONCE, line, 8'h1);
    env.io[0].submit(write);
    wait_issued(env, write);
    env.io[0].submit(held);
    wait_issued(env, held);

    // C0 joins the line while the read of IO0 is held, then C1 sends its Sync
    blocked = env.cluster[0].make_request(OP_READ_SHARED, line);
    env.cluster[0].submit(blocked);
    wait_issued(env, blocked);
    origin_log = env.cluster[1].snoop_log.size();
    sync       = new_request(1, OP_DVM_SYNC, '0, SYNC_ID, 0, 0);
    env.cluster[1].submit(sync);
    wait_dvm_complete_queued(env, 0, complete);
    wait_issued(env, complete, 10000);
    env.wait_done(complete);
    env.wait_acked(sync);

    start_edge   = current_edge;
    finish_snoop = null;
    while (finish_snoop == null) begin
      env.wait_edges(1);
      finish_snoop = find_snoop_op(env, 1, SNP_DVM_COMPLETE, origin_log);
      check_timeout(start_edge, 10000, "C1 got no SNP_DVM_COMPLETE");
    end
    foreach (fill[index]) env.wait_acked(fill[index]);
    env.wait_done(write);
    env.wait_done(held);
    env.wait_acked(blocked);

    // The read of IO0 was still held when the DVM Complete was first valid,
    // because it waits until the write has been taken
    foreach (env.memory.write_log[index])
      if (env.memory.write_log[index].line == line && write_taken < 0)
        write_taken = env.memory.write_log[index].accept_edge;
    if (write_taken < 0) tb_fail("the WriteUnique of IO0 never reached memory");
    if (complete.addr_valid_edge >= write_taken)
      tb_fail($sformatf(
              "the DVM Complete of C0 was first valid at %0d, after the write of IO0 was taken at %0d, so nothing was held",
              complete.addr_valid_edge,
              write_taken
              ));
    if (blocked.issue_edge >= complete.addr_valid_edge)
      tb_fail("the ReadShared of C0 was not ahead of its DVM Complete");

    to_handshake = complete.issue_edge - complete.addr_valid_edge;
    from_valid   = complete.done_edge - complete.addr_valid_edge;
    $display(
        "DVM_COMPLETE_BEHIND_HELD to_handshake=%0d t_A=%0d from_valid=%0d sync_to_complete=%0d bound=%0d",
        to_handshake, ADMISSION_WAIT, from_valid, finish_snoop.valid_edge - sync.issue_edge,
        bound);
    if (to_handshake > longint'(ADMISSION_WAIT))
      tb_fail($sformatf(
              "the DVM Complete of C0 was handshaken %0d cycles after its first VALID, above t_A = %0d",
              to_handshake,
              ADMISSION_WAIT
              ));
    if (from_valid > longint'(bound))
      tb_fail($sformatf(
              "the DVM Complete of C0 took %0d cycles from its first VALID, above %0d",
              from_valid,
              bound
              ));
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) give_back(env, cluster, line);
    env.finish();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_progress_test(input string name, input sal_tb_env env, output bit found);
    found = 1'b1;
    case (name)
      "hammer":                   test_hammer(env);
      "hammer_broadcast":         test_hammer(env, 1'b1);
      "hammer_held_io":           test_hammer_held_io(env);
      "hot_line_io_storm":        test_hot_line_io_storm(env);
      "held_port_wait":           test_held_port_wait(env);
      "collation_holds_r":        test_collation_holds_r(env);
      "dvm_complete_behind_held": test_dvm_complete_behind_held(env);
      default:                    found = 1'b0;
    endcase
  endtask

endpackage
