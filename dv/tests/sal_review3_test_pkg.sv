// ============================================================================
// sal_review3_test_pkg.sv : tracker, snoop, filter and barrier review tests
// ============================================================================

package sal_review3_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_test_pkg::start;
  import sal_test_pkg::make_unique;
  import sal_error_test_pkg::error_log_t;
  import sal_error_test_pkg::read_error_log;
  import sal_error_test_pkg::note_error_log;
  import sal_error_test_pkg::clear_error_log;
  import sal_review_test_pkg::new_request;
  import sal_review_test_pkg::wait_issued;
  import sal_review_test_pkg::check_timeout;
  import sal_system_test_pkg::payload;
  import sal_bound_pkg::terms_t;
  import sal_bound_pkg::hammer_terms;
  import sal_bound_pkg::dvm_message_bound;
  import sal_bound_pkg::SYNC_WINDOW;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam bit [7:0] BARRIER_ID = 8'h48;
  localparam bit [7:0] DVM_MESSAGE_ID = 8'h58;
  localparam bit [7:0] FIRST_SYNC_ID = 8'h5A;
  localparam bit [7:0] SECOND_SYNC_ID = 8'h5B;

  // CR delay of the slow DVM target, far beyond any line request
  localparam int SLOW_CR_DELAY = 300;

  // Cycles for the error log to settle after the last stray signal
  localparam int LOG_SETTLE = 40;

  // Memory B delay of the posted writes, far beyond any request
  localparam int POSTED_B_DELAY = 1500;

  // Snoop stream to one slow cluster
  localparam int STREAM_LINES = 64;
  localparam int SLOW_SNOOP_DELAY = 200;
  localparam int STREAM_WARMUP = 500;

  // Cycles for a DVM record to move on after the event waited for
  localparam int SYNC_SETTLE = 20;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // RACK and WACK are ignored during the filter clear, so one read ends it
  task automatic open_block(sal_tb_env env);
    start(env);
    env.transact(env.cluster[3].make_request(OP_READ_SHARED, 34'h0_E300));
    clear_error_log(env);
  endtask

  task automatic expect_log(sal_tb_env env, int unsigned count, sal_error_kind_e kind, string what);
    error_log_t log;

    env.wait_edges(LOG_SETTLE);
    read_error_log(env, log);
    note_error_log(what, log);
    if (!log.valid || log.kind != kind)
      tb_fail($sformatf(
              "%s: log valid %0d kind %0d, expected 1 and %0d", what, log.valid, log.kind, kind));
    if (log.count != count || (count > 1 && !log.overflow))
      tb_fail($sformatf(
              "%s: ERROR_COUNT %0d overflow %0d, expected %0d errors counted and overflow set",
              what,
              log.count,
              log.overflow,
              count
              ));
  endtask

  // ==========================================================================
  // Stray acknowledges in one cycle
  // ==========================================================================

  // Three acknowledges with nothing to acknowledge arrive in one cycle: RACK
  // from C0 and C1 and WACK from C2. Each is an error, and the count goes up
  // once for each error, several in one cycle included.
  task automatic test_review3_stray_ack_same_cycle(sal_tb_env env);
    open_block(env);
    env.cluster[0].stray_rack = 1;
    env.cluster[1].stray_rack = 1;
    env.cluster[2].stray_wack = 1;
    expect_log(env, 3, ERR_UNEXPECTED_ACK, "three stray acknowledges in one cycle");
    clear_error_log(env);

    // RACK and WACK of one cluster in one cycle
    env.cluster[1].stray_rack = 1;
    env.cluster[1].stray_wack = 1;
    expect_log(env, 2, ERR_UNEXPECTED_ACK, "stray RACK and WACK of C1 in one cycle");
    clear_error_log(env);
    env.finish();
  endtask

  // ==========================================================================
  // Repeated stray CR while an earlier one waits to be logged
  // ==========================================================================

  // C0 and C1 send a CR with no snoop outstanding in one cycle, and C1 sends
  // a second one in the next cycle. That is three errors.
  task automatic test_review3_stray_cr_repeat(sal_tb_env env);
    open_block(env);
    env.cluster[0].stray_cr = 1;
    env.cluster[1].stray_cr = 2;
    expect_log(env, 3, ERR_UNEXPECTED_CR, "stray CR from C0 and two from C1");
    clear_error_log(env);

    // Four clusters at once, then C3 again
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) env.cluster[cluster].stray_cr = 1;
    env.cluster[3].stray_cr = 2;
    expect_log(env, 5, ERR_UNEXPECTED_CR, "stray CR from every cluster and a second from C3");
    clear_error_log(env);
    env.finish();
  endtask

  // ==========================================================================
  // Barrier behind a DVM message of its port
  // ==========================================================================

  // C0 sends a DVM message that C2 answers late, and then a memory barrier.
  // Both halves of the barrier must be answered after every earlier request
  // of the port, the DVM message included.
  task automatic test_review3_barrier_after_dvm(sal_tb_env env);
    sal_tb_request message;
    sal_tb_request read_half;
    sal_tb_request write_half;

    start(env);
    env.cluster[2].snoop_delay_min = SLOW_CR_DELAY;
    env.cluster[2].snoop_delay_max = SLOW_CR_DELAY;
    message = new_request(0, OP_DVM_MESSAGE, payload(0, 300), DVM_MESSAGE_ID, 0, 0);
    env.cluster[0].submit(message);
    wait_issued(env, message);

    read_half           = new_request(0, OP_BARRIER_MEMORY, '0, BARRIER_ID, 0, 0);
    write_half          = new_request(0, OP_BARRIER_MEMORY, '0, BARRIER_ID, 0, 0);
    write_half.is_write = 1'b1;
    env.port[0].submit(read_half);
    env.port[0].submit(write_half);
    env.wait_acked(message);
    env.wait_acked(read_half);
    env.wait_acked(write_half);
    tb_note($sformatf(
            "DVM message answered at %0d, barrier halves at %0d and %0d",
            message.done_edge,
            read_half.done_edge,
            write_half.done_edge
            ));
    if (read_half.done_edge <= message.done_edge || write_half.done_edge <= message.done_edge)
      tb_fail($sformatf(
              "barrier answered at %0d and %0d, before the earlier DVM message at %0d",
              read_half.done_edge,
              write_half.done_edge,
              message.done_edge
              ));
    env.cluster[2].snoop_delay_min = 1;
    env.cluster[2].snoop_delay_max = 24;
    env.finish();
  endtask

  // ==========================================================================
  // Second Sync on both sides of the window of the first
  // ==========================================================================

  task automatic wait_complete_snoop(sal_tb_env env, bit answered, output sal_tb_snoop complete);
    longint start_edge = current_edge;
    do begin
      env.wait_edges(1);
      complete = null;
      foreach (env.cluster[0].snoop_log[index])
      if (env.cluster[0].snoop_log[index].op == SNP_DVM_COMPLETE &&
          (env.cluster[0].snoop_log[index].cr_taken || !answered))
        complete = env.cluster[0].snoop_log[index];
      check_timeout(start_edge, 2000, "no DVM Complete snoop reached C0");
    end while (complete == null);
  endtask

  // A second Sync handshaken more than the window before the later of the
  // first Sync's DVM Complete CR and R handshake must be refused
  function automatic void expect_refused(sal_tb_request first, sal_tb_snoop complete,
                                         sal_tb_request second);
    longint later = first.done_edge > complete.cr_edge ? first.done_edge : complete.cr_edge;
    tb_note($sformatf(
            "DVM Complete CR at %0d, first Sync R at %0d, second Sync taken at %0d",
            complete.cr_edge,
            first.done_edge,
            second.issue_edge
            ));
    if (second.issue_edge + 64'(SYNC_WINDOW) >= later)
      tb_fail($sformatf(
              "the second Sync was taken inside the %0d-cycle window, so the case was not shown",
              SYNC_WINDOW
              ));
    if (second.read_resp.resp != RESP_SLVERR)
      tb_fail($sformatf("%s accepted while the first Sync still counted", second.describe()));
  endfunction

  // A Sync handshaken in or after the cycle of the later of the two events is accepted
  task automatic expect_accepted(sal_tb_env env, sal_tb_request first, sal_tb_snoop complete,
                                 bit [7:0] id, int round);
    sal_tb_request next = new_request(0, OP_DVM_SYNC, payload(0, round), id, 0, 0);
    longint later = first.done_edge > complete.cr_edge ? first.done_edge : complete.cr_edge;
    sal_tb_snoop   next_complete;

    env.cluster[0].submit(next);
    env.wait_acked(next);
    if (next.issue_edge < later)
      tb_fail("the next Sync was taken before the first had ended, so the case was not shown");
    wait_complete_snoop_after(env, next, next_complete);
    tb_note($sformatf(
            "next Sync taken at %0d, %0d cycles after the first ended, answered %s",
            next.issue_edge,
            next.issue_edge - later,
            next.read_resp.resp.name()
            ));
  endtask

  task automatic wait_complete_snoop_after(sal_tb_env env, sal_tb_request sync,
                                           output sal_tb_snoop complete);
    longint start_edge = current_edge;
    do begin
      env.wait_edges(1);
      complete = null;
      foreach (env.cluster[0].snoop_log[index])
      if (env.cluster[0].snoop_log[index].op == SNP_DVM_COMPLETE &&
          env.cluster[0].snoop_log[index].accept_edge > sync.issue_edge &&
          env.cluster[0].snoop_log[index].cr_taken)
        complete = env.cluster[0].snoop_log[index];
      check_timeout(start_edge, 2000, $sformatf("%s did not end", sync.describe()));
    end while (complete == null);
  endtask

  // First case: C0 holds RREADY low, so the R beat of its first Sync waits
  // at the port while the targets complete it and C0 answers the DVM
  // Complete snoop. The first Sync still counts against C0 until its R
  // handshake, so a second Sync handshaken before then is refused with
  // SLVERR. Second case: C0 answers the DVM Complete snoop late, after the R
  // of its Sync, and a second Sync taken before that CR is refused. In both
  // cases a Sync taken after the later of the two events is accepted.
  task automatic test_review3_sync_before_r(sal_tb_env env);
    sal_tb_request first;
    sal_tb_request second;
    sal_tb_snoop   complete;

    start(env);
    env.port[0].r_ready_percent = 0;
    first = new_request(0, OP_DVM_SYNC, payload(0, 310), FIRST_SYNC_ID, 0, 0);
    env.cluster[0].submit(first);
    wait_issued(env, first);
    wait_complete_snoop(env, 1'b1, complete);
    env.wait_edges(SYNC_SETTLE);
    if (first.done) tb_fail("the first Sync was answered with RREADY low");

    second                = new_request(0, OP_DVM_SYNC, payload(0, 311), SECOND_SYNC_ID, 0, 0);
    second.error_expected = 1'b1;
    second.rejected       = 1'b1;
    env.cluster[0].submit(second);
    wait_issued(env, second);
    if (first.done) tb_fail("the first Sync was answered before the second was taken");
    env.wait_edges(SYNC_SETTLE + SYNC_WINDOW);
    env.port[0].r_ready_percent = 100;
    env.wait_acked(first);
    env.wait_acked(second);
    expect_refused(first, complete, second);

    // The cluster model counts a DVM Complete for every Sync response
    env.cluster[0].dvm_complete_expected--;
    expect_accepted(env, first, complete, FIRST_SYNC_ID, 312);

    // DVM Complete CR later than the R
    env.wait_idle();
    env.cluster[0].snoop_delay_min = SLOW_CR_DELAY;
    env.cluster[0].snoop_delay_max = SLOW_CR_DELAY;
    first = new_request(0, OP_DVM_SYNC, payload(0, 313), FIRST_SYNC_ID, 0, 0);
    env.cluster[0].submit(first);
    env.wait_acked(first);
    wait_complete_snoop_after_accept(env, first, complete);
    second                = new_request(0, OP_DVM_SYNC, payload(0, 314), SECOND_SYNC_ID, 0, 0);
    second.error_expected = 1'b1;
    second.rejected       = 1'b1;
    env.cluster[0].submit(second);
    env.wait_acked(second);
    while (!complete.cr_taken) env.wait_edges(1);
    expect_refused(first, complete, second);
    env.cluster[0].dvm_complete_expected--;
    env.cluster[0].snoop_delay_min = 1;
    env.cluster[0].snoop_delay_max = 8;
    expect_accepted(env, first, complete, FIRST_SYNC_ID, 315);
    env.finish();
  endtask

  // The DVM Complete snoop of the Sync, accepted and not yet answered
  task automatic wait_complete_snoop_after_accept(sal_tb_env env, sal_tb_request sync,
                                                  output sal_tb_snoop complete);
    longint start_edge = current_edge;
    do begin
      env.wait_edges(1);
      complete = null;
      foreach (env.cluster[0].snoop_log[index])
      if (env.cluster[0].snoop_log[index].op == SNP_DVM_COMPLETE &&
          env.cluster[0].snoop_log[index].accept_edge > sync.issue_edge)
        complete = env.cluster[0].snoop_log[index];
      check_timeout(start_edge, 2000, $sformatf("%s got no DVM Complete snoop", sync.describe()));
    end while (complete == null);
    if (complete.cr_taken)
      tb_fail("C0 answered the DVM Complete snoop at once, so the case was not shown");
  endtask

  // ==========================================================================
  // Synchronization barrier and a posted write queued at the memory port
  // ==========================================================================

  task automatic wait_line_write(sal_tb_env env, line_t line, int from,
                                 output sal_tb_mem_write found);
    longint start_edge = current_edge;
    found = null;
    while (found == null) begin
      for (int index = from; index < env.memory.write_log.size(); index++)
      if (env.memory.write_log[index].line == line && found == null)
        found = env.memory.write_log[index];
      if (found == null) env.wait_edges(1);
      check_timeout(start_edge, 3 * POSTED_B_DELAY, $sformatf("line 0x%0h was not written", line));
    end
  endtask

  // Two posted writes of one line are owed at once. The first waits for its
  // slow B at memory port 0, and the second waits behind it in the port's
  // queue, where it has no write ID yet. A synchronization barrier of C0
  // that follows the read owing the second write must wait for both Bs.
  task automatic test_review3_sync_barrier_queued_write(sal_tb_env env);
    line_t           line = 34'h0_E400;
    sal_tb_request   first_reader;
    sal_tb_request   second_reader;
    sal_tb_request   read_half;
    sal_tb_request   write_half;
    sal_tb_mem_write first_write;
    sal_tb_mem_write second_write;
    int              log_start;
    longint          start_edge;

    start(env);
    make_unique(env, 2, line, 1'b1);
    env.cluster[2].policy        = SNOOP_POLICY_PASS;
    env.memory.write_latency_min = POSTED_B_DELAY;
    env.memory.write_latency_max = POSTED_B_DELAY;
    log_start                    = env.memory.write_log.size();
    first_reader                 = env.cluster[1].make_request(OP_READ_CLEAN, line);
    env.transact(first_reader);
    wait_line_write(env, line, log_start, first_write);

    // C1 hands its clean copy to C3, which dirties it
    env.cluster[1].policy             = SNOOP_POLICY_KEEP;
    env.cluster[1].clean_data_percent = 100;
    env.cluster[2].policy             = SNOOP_POLICY_KEEP;
    env.cluster[2].clean_data_percent = 100;
    make_unique(env, 3, line, 1'b1);
    if (first_write.b_edge >= 0)
      tb_fail("the first posted write ended before C3 took the line, so the case was not shown");

    env.cluster[3].policy = SNOOP_POLICY_PASS;
    second_reader         = env.cluster[0].make_request(OP_READ_CLEAN, line);
    env.transact(second_reader);
    read_half           = new_request(0, OP_BARRIER_SYNC, '0, BARRIER_ID, 0, 0);
    write_half          = new_request(0, OP_BARRIER_SYNC, '0, BARRIER_ID, 0, 0);
    write_half.is_write = 1'b1;
    env.port[0].submit(read_half);
    env.port[0].submit(write_half);
    env.wait_acked(read_half, 4 * POSTED_B_DELAY);
    env.wait_acked(write_half, 4 * POSTED_B_DELAY);

    wait_line_write(env, line, log_start + 1, second_write);
    start_edge = current_edge;
    while (second_write.b_edge < 0) begin
      env.wait_edges(1);
      check_timeout(start_edge, 3 * POSTED_B_DELAY, "the second posted write got no B");
    end
    tb_note($sformatf(
            "first B at %0d, second read done at %0d, second write taken at %0d",
            first_write.b_edge,
            second_reader.done_edge,
            second_write.accept_edge
            ));
    tb_note($sformatf(
            "second B at %0d, barrier halves at %0d and %0d",
            second_write.b_edge,
            read_half.done_edge,
            write_half.done_edge
            ));
    if (second_write.accept_edge <= second_reader.done_edge)
      tb_fail("the second write left before the read was answered, so the case was not shown");
    if (read_half.done_edge <= second_write.b_edge || write_half.done_edge <= second_write.b_edge)
      tb_fail($sformatf(
              "barrier answered at %0d and %0d, before the B at %0d of a write owed before it",
              read_half.done_edge,
              write_half.done_edge,
              second_write.b_edge
              ));
    env.memory.write_latency_min = 4;
    env.memory.write_latency_max = 24;
    foreach (env.cluster[cluster]) env.cluster[cluster].policy = SNOOP_POLICY_RANDOM;
    env.finish();
  endtask

  // ==========================================================================
  // DVM message behind a steady stream of line snoops
  // ==========================================================================

  // C1 holds 64 lines unique and answers each snoop after SLOW_SNOOP_DELAY
  // cycles, and the three I/O ports keep ReadOnce requests to those lines
  // outstanding, so the snoop queue of C1 stays nearly full. A DVM message
  // of C0 sent meanwhile must meet the DVM message bound with the snoop
  // answer time of C1, 64 lines in use and no other response of C0.
  task automatic test_review3_dvm_behind_snoop_stream(sal_tb_env env);
    line_t         lines       [$];
    sal_tb_request takes       [$];
    sal_tb_request message;
    terms_t        terms = hammer_terms(1'b1);
    int            bound;
    longint        wait_cycles;
    string         outcome;

    terms.lines         = STREAM_LINES;
    terms.snoop_latency = SLOW_SNOOP_DELAY + BEATS_PER_LINE;
    terms.outstanding   = 1;
    bound               = dvm_message_bound(terms, 0);
    start(env);
    for (int index = 0; index < STREAM_LINES; index++) begin
      sal_tb_request take;
      lines.push_back(34'h0_E800 + 34'(index));
      take = env.cluster[1].make_request(OP_READ_UNIQUE, lines[index]);
      env.cluster[1].submit(take);
      takes.push_back(take);
    end
    foreach (takes[index]) env.wait_done(takes[index]);
    env.cluster[1].snoop_delay_min    = SLOW_SNOOP_DELAY;
    env.cluster[1].snoop_delay_max    = SLOW_SNOOP_DELAY;
    env.cluster[1].policy             = SNOOP_POLICY_KEEP;
    env.cluster[1].clean_data_percent = 100;
    for (int io = 0; io < NUM_IO_PORTS; io++) begin
      env.io[io].line_set        = lines;
      env.io[io].issue_percent   = 100;
      env.io[io].max_outstanding = 16;
      env.io[io].traffic_enable  = 1'b1;
    end
    env.wait_edges(STREAM_WARMUP);

    message = new_request(0, OP_DVM_MESSAGE, payload(0, 320), DVM_MESSAGE_ID, 0, 0);
    env.cluster[0].submit(message);
    wait_issued(env, message);
    while (!message.done && current_edge - message.addr_valid_edge <= longint'(bound))
      env.wait_edges(1);
    wait_cycles = current_edge - message.addr_valid_edge;
    outcome = message.done ? "answered" : "still waiting";
    tb_note($sformatf(
            "DVM message %s after %0d cycles, C1 answered %0d snoops",
            outcome,
            wait_cycles,
            env.cluster[1].snoops_answered
            ));
    for (int io = 0; io < NUM_IO_PORTS; io++) env.io[io].traffic_enable = 1'b0;
    env.wait_acked(message);
    tb_note($sformatf(
            "DVM message answered %0d cycles after its first VALID, bound %0d",
            message.done_edge - message.addr_valid_edge,
            bound
            ));
    if (message.done_edge - message.addr_valid_edge > longint'(bound))
      tb_fail($sformatf(
              "DVM message of C0 took %0d cycles from its first VALID while snoops to C1 kept coming, bound %0d",
              message.done_edge - message.addr_valid_edge,
              bound
              ));
    env.cluster[1].snoop_delay_min = 1;
    env.cluster[1].snoop_delay_max = 8;
    env.cluster[1].policy          = SNOOP_POLICY_RANDOM;
    env.finish();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_review3_test(input string name, input sal_tb_env env, output bit found);
    found = 1'b1;
    case (name)
      "review3_stray_ack_same_cycle":      test_review3_stray_ack_same_cycle(env);
      "review3_stray_cr_repeat":           test_review3_stray_cr_repeat(env);
      "review3_barrier_after_dvm":         test_review3_barrier_after_dvm(env);
      "review3_dvm_behind_snoop_stream":   test_review3_dvm_behind_snoop_stream(env);
      "review3_sync_before_r":             test_review3_sync_before_r(env);
      "review3_sync_barrier_queued_write": test_review3_sync_barrier_queued_write(env);
      default:                             found = 1'b0;
    endcase
  endtask

endpackage
