// ============================================================================
// sal_error_path_test_pkg.sv : erring snoop data and second barriers and Syncs
// ============================================================================

package sal_error_path_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_test_pkg::start;
  import sal_test_pkg::make_unique;
  import sal_test_pkg::find_snoop;
  import sal_review_test_pkg::new_request;
  import sal_review_test_pkg::io_port;
  import sal_review_test_pkg::give_back;
  import sal_review_test_pkg::check_timeout;
  import sal_review_test_pkg::wait_issued;
  import sal_review_test_pkg::expect_data;
  import sal_review_test_pkg::find_memory_read;
  import sal_error_test_pkg::clear_error_log;
  import sal_error_test_pkg::check_error_log;
  import sal_error_test_pkg::line_address;
  import sal_error_test_pkg::request_address;
  import sal_error_test_pkg::ADDR_ALL;
  import sal_error_test_pkg::ADDR_LINE;
  import sal_error_test_pkg::ADDR_NONE;
  import sal_progress_dvm_test_pkg::wait_sync_end;

  // ==========================================================================
  // Constants
  // ==========================================================================

  // Proof size of the testbench build (PROOF_SIZE=1)
  localparam int PROOF_CLUSTERS = 2;
  localparam int PROOF_MEMORY_IDS = 2;

  // Erring holder
  localparam line_t ERROR_BASE = 34'h0_E500;
  localparam bit [7:0] READ_ID = 8'h01;
  localparam sal_snoop_resp_t CLEAN_ERROR_ANSWER = 5'h13;
  localparam int CD_LIMIT = 500;
  localparam int WRITE_LIMIT = 2000;

  // Second barrier
  localparam line_t BARRIER_LINE = 34'h0_E600;
  localparam int BARRIER_READY_PERCENT = 40;
  localparam int BARRIER_MEMORY_LATENCY = 300;
  localparam bit [7:0] FIRST_BARRIER_ID = 8'h40;
  localparam bit [7:0] SECOND_BARRIER_ID = 8'h41;
  localparam int BARRIER_ROUNDS = 32;

  // Second Sync
  localparam line_t SYNC_PAYLOAD = 34'h0_E700;
  localparam bit [7:0] FIRST_SYNC_ID = 8'h50;
  localparam bit [7:0] SECOND_SYNC_ID = 8'h51;
  localparam int COMPLETE_ANSWER_DELAY = 400;
  localparam int SYNC_LIMIT = 4000;

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_error_path_test(input string name, input sal_tb_env env, input bit proof_size,
                                     output bit found);
    found = 1'b1;
    case (name)
      "snoop_error_data_from_memory":   test_snoop_error_data_from_memory(env, proof_size);
      "barrier_second_half_order":      test_barrier_second_half_order(env, proof_size);
      "barrier_second_sync_proof_size": test_barrier_second_sync_proof_size(env, proof_size);
      "second_outstanding_proof_size":  test_second_outstanding_proof_size(env, proof_size);
      default:                          found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic void expect_size(bit proof_size, bit wanted, string test);
    if (proof_size != wanted)
      tb_fail($sformatf("%s needs the testbench built with PROOF_SIZE=%0d", test, wanted));
  endfunction

  // Port number in the error log. At proof size IO0 is block port 2.
  function automatic int block_port(int port, bit proof_size);
    if (!proof_size || port < NUM_CLUSTERS) return port;
    return PROOF_CLUSTERS + port - NUM_CLUSTERS;
  endfunction

  task automatic proof_setup(sal_tb_env env);
    env.memory.read_ids  = PROOF_MEMORY_IDS;
    env.memory.write_ids = PROOF_MEMORY_IDS;
  endtask

  task automatic wait_cd_taken(sal_tb_env env, sal_tb_snoop snoop);
    longint start_edge = current_edge;
    while (snoop.cd_beats_taken != BEATS_PER_LINE) begin
      env.wait_edges(1);
      check_timeout(start_edge, CD_LIMIT, $sformatf(
                    "the CD burst of %s was not taken", snoop.describe()));
    end
  endtask

  task automatic wait_memory_holds(sal_tb_env env, line_t line, line_data_t data, string what);
    longint start_edge = current_edge;
    bit     written = env.memory.peek(line) == data;
    while (!written) begin
      env.wait_edges(1);
      check_timeout(start_edge, WRITE_LIMIT, what);
      written = env.memory.peek(line) == data;
    end
  endtask

  // ==========================================================================
  // Erring holder
  // ==========================================================================

  // C1 holds the line unique, clean or dirty, and answers the snoop of the
  // request with Error, data and no copy kept. Clean erring data is sent
  // inverted. C1 was the only holder, so the request must read memory once
  // the CR is in and return that read's data with SLVERR. Dirty data that
  // came with the Error must still reach memory, and a later reader must
  // see it. Whether the read of the request comes before or after that
  // write is not specified, so either value is taken from the read.
  task automatic erring_holder_case(sal_tb_env env, int port, sal_opcode_e opcode, line_t line,
                                    bit dirty);
    sal_tb_cluster  holder = env.cluster[1];
    sal_tb_request  request;
    sal_tb_request  later;
    sal_tb_snoop    snoop;
    sal_tb_mem_read fill;
    line_data_t     holder_data;
    int             snoop_start;
    int             read_start;
    string          what;

    make_unique(env, 1, line, dirty);
    holder_data                    = holder.data_of(line);
    holder.policy                  = SNOOP_POLICY_PASS;
    holder.spoil_error_data        = 1'b1;
    holder.snoop_error_lines[line] = 1'b1;
    snoop_start                    = holder.snoop_log.size();
    read_start                     = env.memory.read_log.size();

    if (port < NUM_CLUSTERS) request = env.cluster[port].make_request(opcode, line);
    else request = new_request(port, opcode, line, READ_ID);
    request.id = READ_ID;
    request.error_expected = 1'b1;
    what = $sformatf("%s over a %s erring holder", request.describe(), dirty ? "dirty" : "clean");
    clear_error_log(env);
    env.transact(request);

    // The case: C1 answered with Error and data
    snoop = find_snoop(env, 1, line, snoop_start);
    if (snoop == null) tb_fail($sformatf("%s: C1 was not snooped", what));
    if (!dirty && snoop.resp != CLEAN_ERROR_ANSWER)
      tb_fail($sformatf("%s: C1 answered 0x%0h, not 0x%0h", what, snoop.resp, CLEAN_ERROR_ANSWER));
    if (dirty && !(snoop.resp.error && snoop.resp.data_transfer && snoop.resp.pass_dirty))
      tb_fail($sformatf("%s: C1 answered 0x%0h without Error and dirty data", what, snoop.resp));
    wait_cd_taken(env, snoop);

    // SLVERR with the data of a memory read made after the CR
    if (request.last_beat_resp != RESP_SLVERR)
      tb_fail($sformatf("%s: the last R beat does not carry SLVERR", what));
    fill = find_memory_read(env, line, read_start);
    if (fill == null) tb_fail($sformatf("%s: no memory read of the line was issued", what));
    if (fill.accept_edge <= snoop.cr_edge)
      tb_fail(
          $sformatf(
          "%s: memory read at %0d, not after the CR at %0d", what, fill.accept_edge, snoop.cr_edge
          ));
    if (!dirty && fill.data != env.ref_model.value(line))
      tb_fail($sformatf("%s: memory differs from the reference before the read", what));
    expect_data(request, fill.data, what);
    if (request.read_resp.pass_dirty)
      tb_fail($sformatf("%s: PassDirty with data from memory", what));
    check_error_log(env, what, ERR_SNOOP_RESPONSE, 1, int'(opcode), line_address(line), ADDR_LINE);
    tb_note($sformatf(
            "%s: CR at %0d, memory read at %0d, R done at %0d",
            what,
            snoop.cr_edge,
            fill.accept_edge,
            request.done_edge
            ));
    holder.spoil_error_data = 1'b0;
    holder.policy           = SNOOP_POLICY_RANDOM;
    if (!dirty) return;

    // The dirty data reaches memory and a later reader of another port
    wait_memory_holds(env, line, holder_data, {what, ": C1's dirty data reached memory"});
    give_back(env, 1, line);
    later    = env.cluster[2].make_request(OP_READ_SHARED, line);
    later.id = READ_ID;
    env.transact(later);
    expect_data(later, holder_data, $sformatf("read after %s", what));
  endtask

  task automatic test_snoop_error_data_from_memory(sal_tb_env env, bit proof_size);
    sal_opcode_e opcodes           [3] = '{OP_READ_CLEAN, OP_READ_SHARED, OP_READ_ONCE};
    line_t       line = ERROR_BASE;

    expect_size(proof_size, 1'b0, "snoop_error_data_from_memory");
    env.memory.fast = 1'b1;
    start(env);
    for (int dirty = 0; dirty < 2; dirty++)
      foreach (opcodes[index]) begin
        int port = opcodes[index] == OP_READ_ONCE ? io_port(0) : 0;
        erring_holder_case(env, port, opcodes[index], line, dirty[0]);
        line += 3;
      end
    env.finish();
  endtask

  // ==========================================================================
  // Second barrier
  // ==========================================================================

  function automatic sal_tb_request barrier_half(int port, sal_opcode_e opcode, bit is_write,
                                                 bit [7:0] id);
    sal_tb_request request = new_request(port, opcode, '0, id, 0, 0);
    request.is_write = is_write;
    return request;
  endfunction

  function automatic longint offered_edge(sal_tb_request request);
    return request.is_write ? request.first_b_valid_edge : request.first_r_valid_edge;
  endfunction

  // A barrier half is offered only after every earlier request of its port
  // has had its response handshake
  function automatic void expect_offered_after(sal_tb_request half, sal_tb_request earlier[$]);
    longint offered = offered_edge(half);
    if (offered < 0) tb_fail($sformatf("%s has no recorded VALID", half.describe()));
    foreach (earlier[index])
    if (offered <= earlier[index].done_edge)
      tb_fail($sformatf(
              "%s offered at %0d, before the response handshake of %s at %0d",
              half.describe(),
              offered,
              earlier[index].describe(),
              earlier[index].done_edge
              ));
  endfunction

  // The port reads a line from slow memory and sends a memory barrier on
  // both channels. Once both halves are taken it sends a second barrier,
  // which breaks requester rule 8. The second AR half is refused. The second
  // AW half may be refused too, or accepted and then answered only after the
  // read and both halves of the first barrier.
  task automatic second_barrier_case(sal_tb_env env, int port, sal_opcode_e read_opcode,
                                     sal_opcode_e second_opcode, line_t line, bit proof_size);
    sal_tb_requester requester = env.port[port];
    sal_tb_request   earlier;
    sal_tb_request   first                      [2];
    sal_tb_request   second                     [2];
    sal_tb_request   ahead                      [$];
    longint          start_edge;
    bit              write_refused;
    int              log_port;
    string           where = port_name(port);

    clear_error_log(env);
    if (port < NUM_CLUSTERS) earlier = env.cluster[port].make_request(read_opcode, line);
    else earlier = new_request(port, read_opcode, line, READ_ID);
    earlier.id = READ_ID;
    requester.submit(earlier);
    wait_issued(env, earlier);

    foreach (first[half]) begin
      first[half] = barrier_half(port, OP_BARRIER_MEMORY, half == 1, FIRST_BARRIER_ID);
      requester.submit(first[half]);
    end
    start_edge = current_edge;
    while (!first[0].issued || !first[1].issued) begin
      env.wait_edges(1);
      check_timeout(start_edge, 2000, $sformatf("%s: the first barrier was not taken", where));
    end

    foreach (second[half]) begin
      second[half] = barrier_half(port, second_opcode, half == 1, SECOND_BARRIER_ID);
      requester.submit(second[half]);
    end
    second[0].error_expected = 1'b1;
    second[0].rejected       = 1'b1;
    second[1].response_free  = 1'b1;
    foreach (second[half]) env.wait_done(second[half]);
    foreach (first[half]) env.wait_done(first[half]);
    env.wait_done(earlier);
    env.wait_idle();

    tb_note($sformatf(
            "%s: read R at %0d, first barrier taken at %0d and %0d, answered at %0d and %0d",
            where,
            earlier.done_edge,
            first[0].issue_edge,
            first[1].issue_edge,
            first[0].done_edge,
            first[1].done_edge
            ));
    tb_note($sformatf(
            "%s: second barrier taken at %0d and %0d, B offered at %0d with %s",
            where,
            second[0].issue_edge,
            second[1].issue_edge,
            second[1].first_b_valid_edge,
            second[1].write_resp.name()
            ));

    // The second barrier must meet an outstanding first one on each channel
    foreach (second[half])
      if (first[half].done_edge <= second[half].issue_edge)
        tb_fail($sformatf(
                "%s: %s was answered before %s was taken, so the case was not shown",
                where,
                first[half].describe(),
                second[half].describe()
                ));

    ahead.push_back(earlier);
    foreach (first[half]) expect_offered_after(first[half], ahead);
    if (second[0].beats_received != 1)
      tb_fail($sformatf("%s got %0d R beats", second[0].describe(), second[0].beats_received));
    write_refused = second[1].write_resp == RESP_SLVERR;
    if (!write_refused) begin
      foreach (first[half]) ahead.push_back(first[half]);
      expect_offered_after(second[1], ahead);
    end
    log_port = block_port(port, proof_size);
    check_error_log(env, {where, " second barrier"}, ERR_SECOND_OUTSTANDING, log_port,
                    int'(second_opcode), '0, ADDR_NONE, write_refused ? 2 : 1, write_refused);
  endtask

  // READY at random decides whether the first AR half is still waiting when
  // the second AW half could be answered, so the case runs a number of rounds,
  // each on its own line.
  task automatic second_barrier_rounds(sal_tb_env env, int port, sal_opcode_e read_opcode,
                                       sal_opcode_e second_opcode, int rounds, bit proof_size);
    for (int round = 0; round < rounds; round++)
      second_barrier_case(env, port, read_opcode, second_opcode, BARRIER_LINE + line_t'(round),
                          proof_size);
  endtask

  function automatic void slow_port(sal_tb_env env, int port);
    env.memory.fast                = 1'b0;
    env.memory.slow_latency        = BARRIER_MEMORY_LATENCY;
    env.port[port].r_ready_percent = BARRIER_READY_PERCENT;
    env.port[port].b_ready_percent = BARRIER_READY_PERCENT;
  endfunction

  task automatic test_barrier_second_half_order(sal_tb_env env, bit proof_size);
    expect_size(proof_size, 1'b0, "barrier_second_half_order");
    slow_port(env, 2);
    start(env);
    second_barrier_rounds(env, 2, OP_READ_SHARED, OP_BARRIER_MEMORY, BARRIER_ROUNDS, proof_size);
    env.finish();
  endtask

  task automatic test_barrier_second_sync_proof_size(sal_tb_env env, bit proof_size);
    expect_size(proof_size, 1'b1, "barrier_second_sync_proof_size");
    proof_setup(env);
    slow_port(env, io_port(0));
    start(env);
    second_barrier_rounds(env, io_port(0), OP_READ_ONCE, OP_BARRIER_SYNC, BARRIER_ROUNDS,
                          proof_size);
    env.finish();
  endtask

  // ==========================================================================
  // Second Sync and second barrier at proof size
  // ==========================================================================

  // C0 sends a Sync and, in the cycle after its R handshake and long before it
  // answers the SNP_DVM_COMPLETE snoop, a second Sync. The second gets one
  // SLVERR beat and is logged, and the first still ends.
  task automatic second_sync_case(sal_tb_env env);
    sal_tb_cluster origin = env.cluster[0];
    sal_tb_request first;
    sal_tb_request second;
    sal_tb_snoop   complete;

    clear_error_log(env);
    origin.dvm_snoop_delay = COMPLETE_ANSWER_DELAY;
    first                  = new_request(0, OP_DVM_SYNC, SYNC_PAYLOAD, FIRST_SYNC_ID, 0, 0);
    origin.submit(first);
    wait_issued(env, first);

    second                = new_request(0, OP_DVM_SYNC, SYNC_PAYLOAD + 1, SECOND_SYNC_ID, 0, 0);
    second.error_expected = 1'b1;
    second.rejected       = 1'b1;
    second.follows        = first;
    origin.submit(second);
    env.wait_done(second);
    wait_sync_end(env, first, SYNC_LIMIT, complete);
    tb_note($sformatf(
            "first Sync R at %0d, second Sync valid at %0d and taken at %0d, SNP_DVM_COMPLETE CR at %0d",
            first.done_edge,
            second.addr_valid_edge,
            second.issue_edge,
            complete.cr_edge
            ));

    if (second.addr_valid_edge != first.done_edge + 1)
      tb_fail($sformatf(
              "the second Sync was first valid at %0d, not in the cycle after %0d",
              second.addr_valid_edge,
              first.done_edge
              ));
    if (complete.cr_edge <= second.issue_edge)
      tb_fail("C0 answered SNP_DVM_COMPLETE before the second Sync, so the case was not shown");
    if (second.beats_received != 1)
      tb_fail($sformatf("%s got %0d R beats", second.describe(), second.beats_received));
    check_error_log(env, "second Sync", ERR_SECOND_OUTSTANDING, 0, int'(OP_DVM_SYNC),
                    request_address(second), ADDR_ALL);

    // The cluster model counts a DVM Complete for every Sync response
    origin.dvm_complete_expected--;
    origin.dvm_snoop_delay = -1;
    env.wait_idle();
  endtask

  task automatic test_second_outstanding_proof_size(sal_tb_env env, bit proof_size);
    expect_size(proof_size, 1'b1, "second_outstanding_proof_size");
    proof_setup(env);
    start(env);
    second_sync_case(env);
    slow_port(env, 0);
    second_barrier_rounds(env, 0, OP_READ_SHARED, OP_BARRIER_MEMORY, 1, proof_size);
    env.finish();
  endtask

endpackage
