// ============================================================================
// sal_review4_test_pkg.sv : tests of the progress review as built
// ============================================================================

package sal_review4_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_test_pkg::start;
  import sal_test_pkg::read_shared;
  import sal_review_test_pkg::new_request;
  import sal_review_test_pkg::io_port;
  import sal_review_test_pkg::settle;
  import sal_review_test_pkg::check_timeout;
  import sal_review_test_pkg::wait_issued;
  import sal_review_test_pkg::find_memory_read;
  import sal_review_test_pkg::give_back;
  import sal_error_test_pkg::clear_error_log;
  import sal_error_test_pkg::check_error_log;
  import sal_error_test_pkg::ADDR_NONE;
  import sal_progress_test_pkg::keep_requests;
  import sal_progress_test_pkg::FORWARD_LATENCY;
  import sal_bound_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================

  // Ready response behind started ones
  localparam line_t GAP_BASE = 34'h0_A000;
  localparam int GAP_READS = 8;
  localparam int GAP_ROUNDS = 24;
  localparam int FIRST_BEAT_LATENCY = 2;
  localparam int SPREAD_PERCENT = 75;
  localparam int SPACING_MAX = 12;

  // Line buffer storm
  localparam line_t STORM_BASE = 34'h0_A400;
  localparam line_t STORM_NO_SNOOP_BASE = 34'h0_A480;
  localparam int STORM_REQUESTS = 6000;
  localparam int STORM_WRITERS = 4;
  localparam int STORM_READERS = 3;

  // Sync behind a started response
  localparam line_t HELD_LINE = 34'h0_A800;
  localparam int SLOW_LINE_ANSWER = 160;
  localparam int SLOW_DVM_ANSWER = 40;
  localparam bit [7:0] FIRST_SYNC_ID = 8'h50;
  localparam bit [7:0] SECOND_SYNC_ID = 8'h51;
  localparam bit [7:0] READ_ID = 8'h02;

  // Sync passing a Sync that waits for room
  localparam line_t ROOM_BASE = 34'h0_AC00;
  localparam int ROOM_LINES = 16;
  localparam int ROOM_ANSWER = 150;
  localparam int LATE_COMPLETE = 400;
  localparam line_t PASSED_PAYLOAD = 34'h1_4200;
  localparam line_t PASSING_PAYLOAD = 34'h1_4000;
  localparam line_t ALONE_PAYLOAD = 34'h1_4100;
  localparam int PASS_DELAY = 40;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic sal_tb_snoop find_dvm_snoop(sal_tb_env env, int cluster, sal_snoop_op_e op,
                                                 line_t payload);
    foreach (env.cluster[cluster].snoop_log[index])
    if (env.cluster[cluster].snoop_log[index].op == op &&
        env.cluster[cluster].snoop_log[index].line == payload)
      return env.cluster[cluster].snoop_log[index];
    return null;
  endfunction

  // The SNP_DVM_COMPLETE that ends a Sync, the first after its handshake
  function automatic sal_tb_snoop finish_snoop(sal_tb_env env, sal_tb_request sync);
    sal_tb_cluster origin = env.cluster[sync.port];
    foreach (origin.snoop_log[index])
    if (origin.snoop_log[index].op == SNP_DVM_COMPLETE &&
        origin.snoop_log[index].accept_edge > sync.issue_edge)
      return origin.snoop_log[index];
    return null;
  endfunction

  task automatic wait_finish_answered(sal_tb_env env, sal_tb_request sync, int limit,
                                      output sal_tb_snoop finish);
    longint start_edge = current_edge;
    finish = null;
    while (finish == null || !finish.cr_taken) begin
      env.wait_edges(1);
      if (sync.issued) finish = finish_snoop(env, sync);
      check_timeout(start_edge, limit, $sformatf(
                    "%s got no SNP_DVM_COMPLETE answer", sync.describe()));
    end
  endtask

  // ==========================================================================
  // Ready response behind started responses (DR37)
  // ==========================================================================

  // IO0 sends eight ReadNoSnoop requests to lines of both memory ports, a
  // random number of cycles apart in each round. Memory returns beat 0 of
  // most reads at once and their last beat 32 cycles after AR, so a response
  // can start before its data is all in, and returns the other reads whole,
  // so a younger response can be ready before an older one. A response whose
  // data is all in may then wait behind at most one started response, for
  // one hold of section 6.2, plus the beats of ready responses ahead of it
  // and the bank waits of its own data.
  task automatic test_review4_ready_behind_started(sal_tb_env env);
    sal_tb_rng rng = new(env.seed, 700);
    longint    worst_wait = 0;
    int        worst_limit = 0;
    int        worst_started = 0;
    int        measured = 0;
    int        reached = 0;
    string     failures                 [$];

    env.memory.fast                = 1'b1;
    env.memory.fast_latency_min    = 1;
    env.memory.fast_latency_max    = FIRST_BEAT_LATENCY;
    env.memory.beat_spread_latency = HAMMER_MEMORY_LATENCY;
    env.memory.beat_spread_percent = SPREAD_PERCENT;
    start(env);
    settle(env);

    for (int round = 0; round < GAP_ROUNDS; round++) begin
      sal_tb_request  reads                                     [$];
      sal_tb_mem_read fills                                     [$];
      bit             started                                   [$];
      int             reads_before = env.memory.read_log.size();
      int             spacing = rng.range(0, SPACING_MAX);

      for (int index = 0; index < GAP_READS; index++) begin
        line_t         line = GAP_BASE + line_t'(16 * round) + line_t'(index);
        sal_tb_request request = new_request(io_port(0), OP_READ_NO_SNOOP, line, 8'(index));
        env.io[0].submit(request);
        reads.push_back(request);
        env.wait_edges(spacing);
      end
      foreach (reads[index]) env.wait_done(reads[index]);

      // A response started before its last memory beat
      foreach (reads[index]) begin
        sal_tb_mem_read fill = find_memory_read(env, reads[index].line, reads_before);
        if (fill == null || fill.last_beat_edge < 0)
          tb_fail($sformatf("%s made no memory read", reads[index].describe()));
        fills.push_back(fill);
        started.push_back(reads[index].first_response_edge < fill.last_beat_edge);
      end

      foreach (reads[index]) begin
        longint ready_edge = fills[index].last_beat_edge;
        longint waited = reads[index].first_r_valid_edge - ready_edge;
        int     started_ahead = 0;
        int     ready_ahead = 0;
        int     limit;

        if (started[index]) continue;
        foreach (reads[other]) begin
          if (other == index) continue;
          if (reads[other].first_response_edge >= reads[index].first_r_valid_edge ||
              reads[other].done_edge < ready_edge + longint'(FORWARD_LATENCY))
            continue;
          if (started[other]) started_ahead++;
          else ready_ahead++;
        end
        limit = FORWARD_LATENCY + WRITE_BANK_WAIT + data_hold(HAMMER_MEMORY_LATENCY) +
            READ_BANK_WAIT + responses_ahead(ready_ahead);
        measured++;
        if (started_ahead != 0) reached++;
        if (started_ahead > worst_started) worst_started = started_ahead;
        if (waited > worst_wait) begin
          worst_wait  = waited;
          worst_limit = limit;
        end
        if (started_ahead > 1)
          failures.push_back($sformatf(
                             "%s waited behind %0d started responses, at most one is allowed",
                             reads[index].describe(),
                             started_ahead
                             ));
        if (waited > longint'(limit))
          failures.push_back($sformatf(
                             "%s waited %0d cycles from its last memory beat, limit %0d with %0d whole responses ahead",
                             reads[index].describe(),
                             waited,
                             limit,
                             ready_ahead
                             ));
      end
    end

    $display(
        "READY_BEHIND_STARTED max_wait=%0d limit=%0d max_started_ahead=%0d ready_responses=%0d behind_started=%0d",
        worst_wait, worst_limit, worst_started, measured, reached);
    if (reached == 0)
      failures.push_back(
          "no ready response waited behind a started one, so the case was not shown");
    foreach (failures[index]) tb_note(failures[index]);
    if (failures.size() != 0)
      tb_fail($sformatf("%0d checks failed, the first: %s", failures.size(), failures[0]));
    env.finish();
  endtask

  // ==========================================================================
  // Line buffer storm (DR38)
  // ==========================================================================

  // Beats that reach and leave the line buffer in each cycle
  class sal_buffer_monitor;
    int unsigned writer_cycles;
    int unsigned busy_cycles;
    int          most_writers;
    int          most_readers;
    bit          enable;

    task run();
      forever begin
        int writers;
        int readers;
        @(posedge sys_vif.i_clk);
        writers = 0;
        readers = 0;
        if (!enable) continue;
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (port_vif[port].w_valid_q && port_vif[port].w_ready_q) writers++;
          if (port_vif[port].r_valid_q && port_vif[port].r_ready_q) readers++;
          if (port < NUM_CLUSTERS && port_vif[port].cd_valid_q && port_vif[port].cd_ready_q)
            writers++;
        end
        for (int port = 0; port < NUM_MEM_PORTS; port++) begin
          if (mem_vif[port].r_valid_q && mem_vif[port].r_ready_q) writers++;
          if (mem_vif[port].w_valid_q && mem_vif[port].w_ready_q) readers++;
        end
        if (writers > most_writers) most_writers = writers;
        if (readers > most_readers) most_readers = readers;
        if (writers >= STORM_WRITERS) writer_cycles++;
        if (writers >= STORM_WRITERS && readers >= STORM_READERS) busy_cycles++;
      end
    endtask
  endclass

  function automatic void storm_weights(sal_tb_env env);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].op_weight.delete();
      env.cluster[cluster].op_weight[OP_READ_SHARED]       = 3;
      env.cluster[cluster].op_weight[OP_READ_UNIQUE]       = 3;
      env.cluster[cluster].op_weight[OP_READ_CLEAN]        = 1;
      env.cluster[cluster].op_weight[OP_READ_ONCE]         = 1;
      env.cluster[cluster].op_weight[OP_CLEAN_UNIQUE]      = 1;
      env.cluster[cluster].op_weight[OP_WRITE_UNIQUE]      = 1;
      env.cluster[cluster].op_weight[OP_WRITE_LINE_UNIQUE] = 1;
      env.cluster[cluster].op_weight[OP_WRITE_BACK]        = 3;
      env.cluster[cluster].op_weight[OP_WRITE_CLEAN]       = 1;
      env.cluster[cluster].op_weight[OP_EVICT]             = 1;
    end
    for (int index = 0; index < NUM_IO_PORTS; index++) begin
      env.io[index].op_weight.delete();
      env.io[index].op_weight[OP_READ_ONCE]         = 3;
      env.io[index].op_weight[OP_READ_NO_SNOOP]     = 2;
      env.io[index].op_weight[OP_WRITE_UNIQUE]      = 2;
      env.io[index].op_weight[OP_WRITE_LINE_UNIQUE] = 2;
      env.io[index].op_weight[OP_WRITE_NO_SNOOP]    = 2;
    end
  endfunction

  // Every port at the hammer limits, with dirty lines moving between the
  // clusters, writes from every I/O port and memory bursts without gaps, so
  // that snoop data, W data and memory data are written into the line
  // buffer while R streams and memory writes read it. Every request must
  // stay within its bound of section 6.2.
  task automatic test_review4_line_buffer_storm(sal_tb_env env);
    line_t             lines           [$];
    line_t             no_snoop_lines  [$];
    sal_buffer_monitor monitor = new();
    sal_tb_request     slowest;
    longint            worst = 0;
    int                worst_bound = 0;
    int                over = 0;
    int                counted = 0;
    string             first_over;

    for (int index = 0; index < HAMMER_LINES; index++) lines.push_back(STORM_BASE + line_t'(index));
    for (int index = 0; index < HAMMER_MEMORY_LINES - HAMMER_LINES; index++)
      no_snoop_lines.push_back(STORM_NO_SNOOP_BASE + line_t'(index));
    check_tables();
    storm_weights(env);

    env.memory.fast              = 1'b1;
    env.memory.fast_latency_min  = 4;
    env.memory.fast_latency_max  = 12;
    env.memory.write_latency_max = 12;
    env.set_snoop_delay(1, 3);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].line_set           = lines;
      env.cluster[cluster].issue_percent      = 100;
      env.cluster[cluster].store_percent      = 50;
      env.cluster[cluster].clean_data_percent = 100;
      env.cluster[cluster].ack_delay_max      = HAMMER_ACK_DELAY;
      env.cluster[cluster].keep_snoop_log     = 1'b0;
    end
    for (int index = 0; index < NUM_IO_PORTS; index++) begin
      env.io[index].line_set        = lines;
      env.io[index].no_snoop_set    = no_snoop_lines;
      env.io[index].issue_percent   = 100;
      env.io[index].partial_percent = 25;
      env.io[index].max_outstanding = HAMMER_OUTSTANDING;
      env.io[index].id_count        = 16;
      env.io[index].distinct_ids    = 1'b1;
    end
    start(env);
    keep_requests(env);
    fork
      monitor.run();
    join_none
    monitor.enable = 1'b1;
    env.set_traffic(1'b1);
    while (env.completed() < STORM_REQUESTS) env.wait_edges(100);
    env.set_traffic(1'b0);
    env.wait_idle();
    monitor.enable = 1'b0;

    // Line requests against T(m), barriers and DVM have bounds of their own
    for (int port = 0; port < NUM_PORTS; port++)
      foreach (env.port[port].done_log[position]) begin
        sal_tb_request request = env.port[port].done_log[position];
        longint        took;
        int            bound;
        if (is_mbd_op(request.opcode)) continue;
        if (request.addr_valid_edge < 0)
          tb_fail($sformatf("%s has no first VALID", request.describe()));
        took  = request.done_edge - request.addr_valid_edge;
        bound = line_bound(hammer_terms(), request.hold_rank);
        counted++;
        if (took > worst) begin
          worst       = took;
          worst_bound = bound;
          slowest     = request;
        end
        if (took > longint'(bound)) begin
          if (over == 0)
            first_over = $sformatf(
                "%s of rank %0d took %0d cycles, bound %0d",
                request.describe(),
                request.hold_rank,
                took,
                bound
            );
          over++;
        end
      end

    $display(
        "LINE_BUFFER_STORM max_from_valid=%0d bound=%0d requests=%0d over_bound=%0d most_writers=%0d most_readers=%0d cycles_%0d_writers=%0d cycles_%0d_writers_%0d_readers=%0d",
        worst, worst_bound, counted, over, monitor.most_writers, monitor.most_readers,
        STORM_WRITERS, monitor.writer_cycles, STORM_WRITERS, STORM_READERS, monitor.busy_cycles);
    if (slowest != null) tb_note($sformatf("slowest request: %s", slowest.describe()));
    if (monitor.busy_cycles == 0)
      tb_fail($sformatf(
              "no cycle had %0d line buffer writers and %0d readers, so the case was not shown",
              STORM_WRITERS,
              STORM_READERS
              ));
    if (over != 0)
      tb_fail($sformatf("%0d requests took longer than their bound, the first: %s", over, first_over
              ));
    env.finish();
  endtask

  // ==========================================================================
  // Sync whose R waits behind a started response (DR40)
  // ==========================================================================

  // C1 and C2 share a line. C0 sends a Sync and then a ReadUnique of the
  // line. C1 answers at once with data, so the response of the ReadUnique
  // starts, and C2 answers the line snoop only after SLOW_LINE_ANSWER
  // cycles, which keeps it on the R channel. C3 answers DVM snoops after
  // SLOW_DVM_ANSWER cycles, so the R beat of the Sync is ready only after
  // that response has started. The targets complete the Sync, and C0
  // answers its SNP_DVM_COMPLETE while the R beat still waits.
  //
  // With at_once set, C0 sends a second Sync in the cycle after that CR.
  // The first Sync counts until its R handshake, so the second must be
  // refused. Otherwise the cluster model sends it under requester rule 9,
  // and it must be accepted.
  task automatic sync_behind_started(sal_tb_env env, bit at_once);
    sal_tb_request read;
    sal_tb_request first;
    sal_tb_request second;
    sal_tb_request request;
    sal_tb_snoop   finish;
    sal_tb_snoop   second_finish;
    longint        start_edge;
    longint        end_edge;
    string         label = at_once ? "second Sync at the CR" : "second Sync under rule 9";

    // Two holders, C1 fast with data and C2 slow without
    env.set_snoop_delay(1, 4);
    env.cluster[1].policy = SNOOP_POLICY_KEEP;
    env.cluster[2].policy = SNOOP_POLICY_KEEP;
    read_shared(env, 1, HELD_LINE, request);
    read_shared(env, 2, HELD_LINE, request);
    env.cluster[2].policy          = SNOOP_POLICY_QUIET;
    env.cluster[2].snoop_delay_min = SLOW_LINE_ANSWER;
    env.cluster[2].snoop_delay_max = SLOW_LINE_ANSWER;
    env.cluster[2].dvm_snoop_delay = 1;
    env.cluster[3].dvm_snoop_delay = SLOW_DVM_ANSWER;
    clear_error_log(env);

    // The Sync reaches C2 ahead of the line snoop, so its CR is not held
    first = new_request(0, OP_DVM_SYNC, 34'h1_3000 + line_t'(at_once), FIRST_SYNC_ID, 0, 0);
    env.cluster[0].submit(first);
    wait_issued(env, first);
    start_edge = current_edge;
    while (find_dvm_snoop(
        env, 2, SNP_DVM_SYNC, first.line
    ) == null) begin
      env.wait_edges(1);
      check_timeout(start_edge, 500, "C2 got no SNP_DVM_SYNC");
    end
    read    = env.cluster[0].make_request(OP_READ_UNIQUE, HELD_LINE);
    read.id = READ_ID;
    env.cluster[0].submit(read);

    // Second Sync at the CR of the SNP_DVM_COMPLETE
    wait_finish_answered(env, first, 2000, finish);
    if (at_once) begin
      second                = new_request(0, OP_DVM_SYNC, 34'h1_3100, SECOND_SYNC_ID, 0, 0);
      second.error_expected = 1'b1;
      second.rejected       = 1'b1;
    end else begin
      second = new_request(0, OP_DVM_SYNC, 34'h1_3100 + 34'h1, SECOND_SYNC_ID, 0, 0);
    end
    env.cluster[0].submit(second);

    env.wait_acked(first);
    env.wait_acked(read);
    env.wait_acked(second);
    end_edge = first.done_edge > finish.cr_edge ? first.done_edge : finish.cr_edge;
    tb_note($sformatf(
            "%s: read R %0d to %0d, Sync handshake %0d, SNP_DVM_COMPLETE CR %0d, Sync R %0d, second Sync taken %0d, %s",
            label,
            read.first_response_edge,
            read.done_edge,
            first.issue_edge,
            finish.cr_edge,
            first.done_edge,
            second.issue_edge,
            second.read_resp.resp.name()
            ));

    // The case: the R beat of the Sync waited behind the started response
    // past the CR
    if (!(read.first_response_edge < finish.cr_edge && read.done_edge > finish.cr_edge &&
          first.done_edge > read.done_edge))
      tb_fail($sformatf(
              "%s: the Sync R did not wait behind the started response past the CR, so the case was not shown",
              label
              ));

    if (at_once) begin
      if (second.issue_edge + 64'(SYNC_WINDOW) >= end_edge)
        tb_fail($sformatf(
                "%s: taken at %0d, inside the window before %0d, so the case was not shown",
                label,
                second.issue_edge,
                end_edge
                ));
      check_error_log(env, label, ERR_SECOND_OUTSTANDING, 0, int'(OP_DVM_SYNC), '0, ADDR_NONE);
      // The cluster model counts a DVM Complete for every Sync response
      env.cluster[0].dvm_complete_expected--;
    end else begin
      if (second.issue_edge <= end_edge)
        tb_fail($sformatf(
                "%s: taken at %0d, before the first Sync ended at %0d",
                label,
                second.issue_edge,
                end_edge
                ));
      wait_finish_answered(env, second, 2000, second_finish);
    end

    env.cluster[2].snoop_delay_min = 1;
    env.cluster[2].snoop_delay_max = 4;
    env.cluster[2].dvm_snoop_delay = -1;
    env.cluster[3].dvm_snoop_delay = -1;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) give_back(env, cluster, HELD_LINE);
    env.wait_idle();
  endtask

  task automatic test_review4_sync_behind_started(sal_tb_env env);
    start(env);
    settle(env);
    sync_behind_started(env, 1'b1);
    sync_behind_started(env, 1'b0);
    env.finish();
  endtask

  // ==========================================================================
  // Sync passing a Sync that waits for room (DR41)
  // ==========================================================================

  // C0 holds ROOM_LINES lines and answers line snoops after ROOM_ANSWER
  // cycles, and the I/O ports read them, so every snoop slot of C0 is taken.
  // A Sync of C0 alone first shows how soon its snoops reach the others. A
  // Sync of C2 then waits for room at C0, and a Sync of C0 sent after it
  // waits behind it, because DVM jobs are taken one at a time, so C1 sees
  // the two in job order. C1 sends each DVM Complete LATE_COMPLETE cycles
  // after its answer. A Sync may end only after every target has sent the
  // DVM Complete for its own SNP_DVM_SYNC.
  // The I/O ports read the lines of C0 until every snoop slot of C0 is taken
  task automatic fill_snoop_slots(sal_tb_env env, ref sal_tb_request reads[$]);
    longint start_edge;
    for (int index = 0; index < ROOM_LINES; index++) begin
      int io = index % NUM_IO_PORTS;
      sal_tb_request request = new_request(
          io_port(io), OP_READ_ONCE, ROOM_BASE + line_t'(index), 8'(index / NUM_IO_PORTS)
      );
      env.io[io].submit(request);
      reads.push_back(request);
    end
    start_edge = current_edge;
    while (env.cluster[0].snoops_in_flight() < SNOOPS_IN_FLIGHT) begin
      env.wait_edges(1);
      check_timeout(start_edge, 1000, "the snoop slots of C0 did not fill");
    end
  endtask

  task automatic test_review4_sync_passes_waiting(sal_tb_env env);
    sal_tb_request reads         [$];
    sal_tb_request syncs         [$];
    sal_tb_request alone;
    sal_tb_request request;
    sal_tb_snoop   alone_at_c1;
    sal_tb_snoop   passing_at_c1;
    sal_tb_snoop   passed_at_c1;
    sal_tb_snoop   finish;
    longint        start_edge;
    string         failures      [$];

    start(env);
    settle(env);
    env.set_snoop_delay(1, 4);
    for (int index = 0; index < ROOM_LINES; index++) begin
      request = env.cluster[0].make_request(OP_READ_UNIQUE, ROOM_BASE + line_t'(index));
      env.transact(request);
    end
    env.cluster[0].policy          = SNOOP_POLICY_QUIET;
    env.cluster[0].snoop_delay_min = ROOM_ANSWER;
    env.cluster[0].snoop_delay_max = ROOM_ANSWER;
    env.cluster[0].dvm_snoop_delay = 1;

    // A Sync of C0 alone while the slots of C0 are taken
    fill_snoop_slots(env, reads);
    alone = new_request(0, OP_DVM_SYNC, ALONE_PAYLOAD, 8'h53, 0, 0);
    env.cluster[0].submit(alone);
    env.wait_acked(alone);
    wait_finish_answered(env, alone, 20000, finish);
    foreach (reads[index]) env.wait_done(reads[index]);
    env.wait_idle();
    alone_at_c1 = find_dvm_snoop(env, 1, SNP_DVM_SYNC, ALONE_PAYLOAD);
    if (alone_at_c1 == null) tb_fail("C1 got no SNP_DVM_SYNC for the Sync of C0");
    tb_note($sformatf(
            "Sync of C0 alone: taken at %0d, accepted at C1 at %0d",
            alone.issue_edge,
            alone_at_c1.accept_edge
            ));

    // The Sync of C0 behind a Sync of C2 that waits for room at C0
    reads.delete();
    env.cluster[1].dvm_complete_delay = LATE_COMPLETE;
    fill_snoop_slots(env, reads);
    syncs.push_back(new_request(2, OP_DVM_SYNC, PASSED_PAYLOAD, 8'h52, 0, 0));
    env.cluster[2].submit(syncs[0]);
    wait_issued(env, syncs[0]);
    env.wait_edges(PASS_DELAY);
    syncs.push_back(new_request(0, OP_DVM_SYNC, PASSING_PAYLOAD, 8'h53, 0, 0));
    env.cluster[0].submit(syncs[1]);

    foreach (syncs[index]) begin
      env.wait_acked(syncs[index], 20000);
      wait_finish_answered(env, syncs[index], 20000, finish);
    end
    foreach (reads[index]) env.wait_done(reads[index]);
    env.wait_idle();

    // The case: C1 saw the Sync of C0 ahead of the older Sync of C2
    passing_at_c1 = find_dvm_snoop(env, 1, SNP_DVM_SYNC, PASSING_PAYLOAD);
    passed_at_c1  = find_dvm_snoop(env, 1, SNP_DVM_SYNC, PASSED_PAYLOAD);
    if (passing_at_c1 == null || passed_at_c1 == null)
      tb_fail("C1 did not get both SNP_DVM_SYNC snoops");
    tb_note($sformatf(
            "C1 accepted the Sync of C0 at %0d and that of C2 at %0d, C2 Sync taken at %0d, C0 Sync at %0d",
            passing_at_c1.accept_edge,
            passed_at_c1.accept_edge,
            syncs[0].issue_edge,
            syncs[1].issue_edge
            ));

    // Each Sync ends after the DVM Complete that each target sent for it
    foreach (syncs[index]) begin
      sal_tb_request sync = syncs[index];
      sal_tb_snoop   finish = finish_snoop(env, sync);
      for (int target = 0; target < NUM_CLUSTERS; target++) begin
        sal_tb_snoop snoop;
        if (target == sync.port) continue;
        snoop = find_dvm_snoop(env, target, SNP_DVM_SYNC, sync.line);
        if (snoop == null || snoop.reply == null || !snoop.reply.issued) begin
          failures.push_back($sformatf("C%0d sent no DVM Complete for %s", target, sync.describe()
                             ));
          continue;
        end
        tb_note($sformatf(
                "%s: C%0d sent its DVM Complete at %0d, SNP_DVM_COMPLETE valid at %0d",
                sync.describe(),
                target,
                snoop.reply.issue_edge,
                finish.valid_edge
                ));
        if (finish.valid_edge <= snoop.reply.issue_edge)
          failures.push_back($sformatf(
                             "%s ended with SNP_DVM_COMPLETE at %0d, before C%0d sent its DVM Complete for it at %0d",
                             sync.describe(),
                             finish.valid_edge,
                             target,
                             snoop.reply.issue_edge
                             ));
      end
    end
    // The snoop engine takes one DVM job at a time, so the Sync of C0 must
    // not reach C1 ahead of the older Sync of C2
    if (passing_at_c1.accept_edge <= passed_at_c1.accept_edge)
      failures.push_back("C1 saw the Sync of C0 ahead of the older Sync of C2, out of job order");
    foreach (failures[index]) tb_note(failures[index]);
    if (failures.size() != 0)
      tb_fail($sformatf("%0d checks failed, the first: %s", failures.size(), failures[0]));

    env.cluster[0].snoop_delay_min    = 1;
    env.cluster[0].snoop_delay_max    = 4;
    env.cluster[0].dvm_snoop_delay    = -1;
    env.cluster[1].dvm_complete_delay = 0;
    env.finish();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_review4_test(input string name, input sal_tb_env env, output bit found);
    found = 1'b1;
    case (name)
      "review4_ready_behind_started": test_review4_ready_behind_started(env);
      "review4_line_buffer_storm":    test_review4_line_buffer_storm(env);
      "review4_sync_behind_started":  test_review4_sync_behind_started(env);
      "review4_sync_passes_waiting":  test_review4_sync_passes_waiting(env);
      default:                        found = 1'b0;
    endcase
  endtask

endpackage
