// ============================================================================
// sal_mbd_test_pkg.sv : barrier and DVM error tests
// ============================================================================

package sal_mbd_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_test_pkg::*;
  import sal_bound_pkg::*;
  import sal_review_test_pkg::new_request;
  import sal_review_test_pkg::check_timeout;
  import sal_error_test_pkg::clear_error_log;
  import sal_error_test_pkg::wait_error_logged;
  import sal_error_test_pkg::check_error_log;
  import sal_error_test_pkg::ADDR_NONE;
  import sal_progress_dvm_test_pkg::wait_sync_end;
  import sal_progress_dvm_test_pkg::check_bound;

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_mbd_test(input string name, input sal_tb_env env, output bit found);
    found = 1'b1;
    case (name)
      "barrier_second_outstanding": test_barrier_second_outstanding(env);
      "dvm_complete_queue_full":    test_dvm_complete_queue_full(env);
      default:                      found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Second barrier on a port
  // ==========================================================================

  function automatic sal_tb_request barrier_half(int port, bit is_write, bit [7:0] id,
                                                 bit rejected);
    sal_tb_request request = new(port, OP_BARRIER_MEMORY, '0, 0, 0);
    request.is_write       = is_write;
    request.id             = id;
    request.error_expected = rejected;
    request.rejected       = rejected;
    return request;
  endfunction

  // IO0 holds a barrier open behind a read from slow memory and sends a
  // second barrier on both channels. Each half of the second one gets SLVERR
  // on its own channel and port, and the first still completes with OKAY.
  task automatic test_barrier_second_outstanding(sal_tb_env env);
    int                                port = NUM_CLUSTERS;
    logic          [APB_DATA_WIDTH-1:0] info;
    sal_tb_request                      read;
    sal_tb_request                      first        [2];
    sal_tb_request                      second       [2];
    longint                             start_edge;

    start(env);
    read    = new(port, OP_READ_NO_SNOOP, 34'h0_b000);
    read.id = 8'h01;
    env.port[port].submit(read);
    foreach (first[half]) begin
      first[half] = barrier_half(port, half == 1, 8'h40, 1'b0);
      env.port[port].submit(first[half]);
    end

    start_edge = current_edge;
    while (!first[0].issued || !first[1].issued) begin
      env.wait_edges(1);
      if (current_edge - start_edge > 2000) tb_fail("first barrier was not issued");
    end
    env.wait_edges(4);
    if (read.done) tb_fail("the read ended before the second barrier could be sent");

    foreach (second[half]) begin
      second[half] = barrier_half(port, half == 1, 8'h41, 1'b1);
      env.port[port].submit(second[half]);
    end
    foreach (second[half]) env.wait_done(second[half]);
    foreach (first[half]) env.wait_done(first[half]);
    env.wait_done(read);

    info = {11'h0, OP_BARRIER_MEMORY, 5'h0, 3'(port), ERR_SECOND_OUTSTANDING, 4'h3};
    expect_register(env, REG_ERROR_INFO, 32'h001f_07f3, info, "ERROR_INFO after two rejected halves");
    expect_register(env, REG_ERROR_COUNT, '1, 32'h2, "ERROR_COUNT after two rejected halves");
    env.finish();
  endtask

  // ==========================================================================
  // DVM Completes of a cluster with its R channel stalled
  // ==========================================================================

  localparam bit [7:0] COMPLETE_ID      = 8'h70;
  localparam bit [7:0] COMPLETE_SYNC_ID = 8'h5A;
  localparam bit [7:0] OTHER_ID         = 8'h30;
  localparam line_t    OTHER_LINE       = 34'h0_B400;
  localparam int       STALL_SETTLE     = 64;
  localparam int       SYNC_LIMIT       = 4000;

  // C0 sends its DVM Completes by hand, so their IDs and order are known
  localparam int HOLD_COMPLETES = 1_000_000;

  function automatic sal_tb_request stray_complete(bit [7:0] id);
    sal_tb_request request = new_request(0, OP_DVM_COMPLETE, '0, id, 0, 0);
    request.error_expected = 1'b1;
    return request;
  endfunction

  // The DVM Completes that C0 owes for SNP_DVM_SYNC snoops, in AC order
  task automatic send_owed_completes(sal_tb_env env, int count, bit [7:0] first_id,
                                     ref sal_tb_request completes[$]);
    sal_tb_cluster origin = env.cluster[0];
    longint        start_edge = current_edge;

    while (origin.complete_waiting.size() < count) begin
      env.wait_edges(1);
      check_timeout(start_edge, 2000, "C0 did not answer every SNP_DVM_SYNC");
    end
    for (int index = 0; index < count; index++) begin
      sal_tb_request request = origin.complete_waiting.pop_front();
      void'(origin.complete_due.pop_front());
      request.id = first_id + 8'(index);
      origin.submit(request);
      completes.push_back(request);
    end
  endtask

  function automatic sal_tb_request other_sync(int cluster);
    return new_request(cluster, OP_DVM_SYNC, line_t'(34'h2_4000 + 34'(cluster)), COMPLETE_SYNC_ID,
                       0, 0);
  endfunction

  // Every DVM Complete gets one R beat, with SLVERR exactly when no Sync
  // waited for it, and the beats leave in the order of the AR handshakes
  function automatic void check_complete_beats(sal_tb_request completes[$]);
    foreach (completes[index]) begin
      sal_tb_request request = completes[index];
      sal_resp_e     expected = request.error_expected ? RESP_SLVERR : RESP_OKAY;
      if (!request.done) tb_fail($sformatf("%s got no R beat", request.describe()));
      if (request.beats_received != 1)
        tb_fail($sformatf("%s got %0d R beats", request.describe(), request.beats_received));
      if (request.read_resp.resp != expected)
        tb_fail($sformatf("%s answered %s, expected %s", request.describe(),
                          request.read_resp.resp.name(), expected.name()));
      if (index != 0 && (request.issue_edge <= completes[index-1].issue_edge ||
                         request.done_edge <= completes[index-1].done_edge))
        tb_fail($sformatf("%s, taken at %0d, answered at %0d after %s, taken at %0d, answered at %0d",
                          request.describe(), request.issue_edge, request.done_edge,
                          completes[index-1].describe(), completes[index-1].issue_edge,
                          completes[index-1].done_edge));
    end
  endfunction

  function automatic int handshaken(sal_tb_request completes[$]);
    int count = 0;
    foreach (completes[index]) if (completes[index].issued) count++;
    return count;
  endfunction

  function automatic void expect_stalled(sal_tb_request completes[$]);
    foreach (completes[index])
    if (completes[index].done)
      tb_fail($sformatf("%s was answered while RREADY of C0 was low", completes[index].describe()));
  endfunction

  // Requests of the other ports while C0 holds its R channel. Each must end
  // within its own bound, whatever C0 owes.
  task automatic other_ports_pass(sal_tb_env env, sal_tb_request completes[$]);
    terms_t        loaded = hammer_terms(1'b1);
    sal_tb_request message = new_request(1, OP_DVM_MESSAGE, line_t'(34'h2_4100), OTHER_ID, 0, 0);
    sal_tb_request barrier[2];
    sal_tb_request io_read = new_request(NUM_CLUSTERS, OP_READ_NO_SNOOP, OTHER_LINE, OTHER_ID);
    sal_tb_request cluster_read = env.cluster[3].make_request(OP_READ_SHARED, OTHER_LINE + 1);
    int            message_bound = dvm_message_bound(loaded, 0);
    int            barrier_bound = memory_barrier_bound(0);
    int            read_bound = line_bound(hammer_terms(), 0);

    foreach (barrier[half]) begin
      barrier[half]          = new_request(2, OP_BARRIER_MEMORY, '0, OTHER_ID, 0, 0);
      barrier[half].is_write = half == 1;
      env.cluster[2].submit(barrier[half]);
    end
    env.cluster[1].submit(message);
    env.io[0].submit(io_read);
    env.cluster[3].submit(cluster_read);

    env.wait_done(message, message_bound);
    foreach (barrier[half]) env.wait_done(barrier[half], barrier_bound);
    env.wait_done(io_read, read_bound);
    env.wait_done(cluster_read, read_bound);
    check_bound(message, message_bound, "dvm_complete_queue_full");
    foreach (barrier[half]) check_bound(barrier[half], barrier_bound, "dvm_complete_queue_full");
    check_bound(io_read, read_bound, "dvm_complete_queue_full");
    check_bound(cluster_read, read_bound, "dvm_complete_queue_full");
    tb_note($sformatf(
            "beside the stall: DVM message %0d, barrier %0d and %0d, reads %0d and %0d cycles",
            message.done_edge - message.addr_valid_edge,
            barrier[0].done_edge - barrier[0].addr_valid_edge,
            barrier[1].done_edge - barrier[1].addr_valid_edge,
            io_read.done_edge - io_read.addr_valid_edge,
            cluster_read.done_edge - cluster_read.addr_valid_edge
            ));
    expect_stalled(completes);
  endtask

  task automatic release_completes(sal_tb_env env, sal_tb_request completes[$]);
    env.cluster[0].r_ready_percent = 100;
    foreach (completes[index]) env.wait_done(completes[index], 2000);
    check_complete_beats(completes);
  endtask

  // C1 to C3 each send a Sync, C0 answers them with its R channel stalled
  // and then sends stray DVM Completes until more than NUM_CLUSTERS beats
  // are owed. The other ports must keep going, and once RREADY rises every
  // DVM Complete gets its own beat in order. A DVM Complete that arrives
  // while NUM_CLUSTERS beats are owed is expected to wait in its sal_mbd
  // register, with AR READY low behind it, and not to be refused.
  task automatic legitimate_then_stray(sal_tb_env env);
    sal_tb_request syncs     [$];
    sal_tb_request completes [$];
    int            strays = NUM_CLUSTERS + 1;
    int            taken;

    clear_error_log(env);
    env.cluster[0].r_ready_percent    = 0;
    env.cluster[0].dvm_complete_delay = HOLD_COMPLETES;
    for (int cluster = 1; cluster < NUM_CLUSTERS; cluster++) begin
      syncs.push_back(other_sync(cluster));
      env.cluster[cluster].submit(syncs[$]);
    end
    send_owed_completes(env, NUM_CLUSTERS - 1, COMPLETE_ID, completes);
    foreach (syncs[index]) begin
      sal_tb_snoop finish;
      wait_sync_end(env, syncs[index], SYNC_LIMIT, finish);
    end

    for (int index = 0; index < strays; index++) begin
      completes.push_back(stray_complete(COMPLETE_ID + 8'(NUM_CLUSTERS - 1 + index)));
      env.cluster[0].submit(completes[$]);
    end
    env.wait_edges(STALL_SETTLE);
    taken = handshaken(completes);
    tb_note($sformatf("%0d DVM Completes sent by C0, %0d handshaken with RREADY low",
                      completes.size(), taken));
    if (taken <= NUM_CLUSTERS)
      tb_fail($sformatf("only %0d DVM Completes were handshaken, so no more than %0d were owed",
                        taken, NUM_CLUSTERS));
    expect_stalled(completes);

    other_ports_pass(env, completes);
    release_completes(env, completes);
    check_error_log(env, "stray DVM Completes of C0", ERR_UNEXPECTED_ACK, 0, -1, '0, ADDR_NONE,
                    strays, strays > 1);
  endtask

  function automatic bit complete_snoop_seen(sal_tb_env env, sal_tb_request sync);
    foreach (env.cluster[sync.port].snoop_log[index])
    if (env.cluster[sync.port].snoop_log[index].op == SNP_DVM_COMPLETE &&
        env.cluster[sync.port].snoop_log[index].accept_edge > sync.issue_edge)
      return 1'b1;
    return 1'b0;
  endfunction

  // C0 sends two stray DVM Completes with its R channel stalled, which are
  // logged before the Syncs of C1 to C3 arrive. Its DVM Complete for the
  // Sync of C3 is then the fifth it owes.
  task automatic stray_then_legitimate(sal_tb_env env);
    sal_tb_request syncs     [$];
    sal_tb_request completes [$];
    sal_tb_snoop   finish;
    int            strays = 2;

    clear_error_log(env);
    env.cluster[0].r_ready_percent    = 0;
    env.cluster[0].dvm_complete_delay = HOLD_COMPLETES;
    for (int index = 0; index < strays; index++) begin
      completes.push_back(stray_complete(COMPLETE_ID + 8'(index)));
      env.cluster[0].submit(completes[$]);
    end
    wait_error_logged(env, strays, "two stray DVM Completes");

    for (int cluster = 1; cluster < NUM_CLUSTERS; cluster++) begin
      syncs.push_back(other_sync(cluster));
      env.cluster[cluster].submit(syncs[$]);
    end
    send_owed_completes(env, NUM_CLUSTERS - 1, COMPLETE_ID + 8'(strays), completes);
    for (int index = 0; index < NUM_CLUSTERS - 2; index++)
      wait_sync_end(env, syncs[index], SYNC_LIMIT, finish);
    env.wait_edges(STALL_SETTLE);
    expect_stalled(completes);
    if (complete_snoop_seen(env, syncs[NUM_CLUSTERS-2]))
      tb_note("C3 got the SNP_DVM_COMPLETE of its Sync while C0 owed four DVM Complete beats");

    release_completes(env, completes);
    wait_sync_end(env, syncs[NUM_CLUSTERS-2], SYNC_LIMIT, finish);
    check_error_log(env, "stray DVM Completes of C0", ERR_UNEXPECTED_ACK, 0, -1, '0, ADDR_NONE,
                    strays, 1'b1);
  endtask

  // A Sync after the stall is served as usual
  task automatic sync_after_stall(sal_tb_env env, int cluster);
    sal_tb_request sync = other_sync(cluster);
    sal_tb_snoop   finish;

    env.cluster[0].dvm_complete_delay = 0;
    env.cluster[cluster].submit(sync);
    wait_sync_end(env, sync, SYNC_LIMIT, finish);
    env.wait_idle();
  endtask

  task automatic test_dvm_complete_queue_full(sal_tb_env env);
    start(env);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      env.cluster[cluster].keep_snoop_log = 1'b1;

    legitimate_then_stray(env);
    sync_after_stall(env, 1);
    stray_then_legitimate(env);
    sync_after_stall(env, 2);
    env.finish();
  endtask

endpackage
