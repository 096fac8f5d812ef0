// ============================================================================
// sal_progress_dvm_test_pkg.sv : barrier and DVM progress tests
// ============================================================================

package sal_progress_dvm_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_test_pkg::start;
  import sal_test_pkg::make_unique;
  import sal_review_test_pkg::new_request;
  import sal_review_test_pkg::wait_issued;
  import sal_review_test_pkg::check_timeout;
  import sal_bound_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================

  // Rate of C0 and C1 with a slow C3 against a fast one, in percent
  localparam int RATE_TOLERANCE = 5;

  localparam bit [7:0] BARRIER_ID = 8'h48;

  // The first request after reset waits for the filter clear
  localparam line_t OPEN_LINE = 34'h0_EF00;
  localparam bit [7:0] SYNC_ID = 8'h5A;
  localparam bit [7:0] MESSAGE_ID = 8'h60;

  // CR at 28 cycles puts the last CD beat at the 32-cycle limit
  localparam int SLOW_ANSWER = HAMMER_SNOOP_LATENCY - BEATS_PER_LINE;

  // Slow cluster
  localparam line_t SLOW_BASE = 34'h0_F000;
  localparam int IO_OUTSTANDING = 20;
  localparam int SLOW_LINES = 2 * IO_OUTSTANDING;
  localparam line_t SHARED_BASE = 34'h0_F100;
  localparam int SHARED_LINES = 8;
  localparam int RATE_WARMUP = 1000;
  localparam int RATE_WINDOW = 8000;
  localparam int SLOW_FULL_PERCENT = 75;

  // Port independence
  localparam int INDEPENDENCE_ROUNDS = 12;
  // DVM Complete sent 28 cycles after the CR of SNP_DVM_SYNC, so its first
  // VALID lands within L_D
  localparam int COMPLETE_DELAY = HAMMER_COMPLETE_DELAY - BEATS_PER_LINE;
  localparam int MESSAGE_IDS = 16;

  // Posted write stream
  localparam line_t POOL_BASE = 34'h0_F200;
  localparam int POOL_LINES = 16;
  localparam line_t OWN_BASE = 34'h0_F300;
  localparam int OWN_WRITES = 4;
  localparam int STREAM_ROUNDS = 4;
  localparam int STREAM_ATTEMPTS = 16;
  localparam int POSTED_LATENCY = 250;
  localparam int STREAM_WARMUP = 600;

  // DVM Complete during a barrier
  localparam line_t HELD_BASE = 34'h0_F400;
  localparam int HELD_LINES = 8;
  localparam int HELD_WRITE_LATENCY = 1200;
  localparam int HELD_R_READY = 25;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic longint latency(sal_tb_request request);
    return request.done_edge - request.addr_valid_edge;
  endfunction

  function automatic void check_bound(sal_tb_request request, int bound, string what);
    if (!request.done) tb_fail($sformatf("%s: %s got no response", what, request.describe()));
    if (latency(request) > longint'(bound))
      tb_fail($sformatf(
              "%s: %s took %0d cycles from its first VALID, bound %0d",
              what,
              request.describe(),
              latency(request),
              bound
              ));
  endfunction

  function automatic void barrier_pair(int port, sal_opcode_e opcode, bit [7:0] id,
                                       output sal_tb_request read_half,
                                       output sal_tb_request write_half);
    read_half           = new_request(port, opcode, '0, id, 0, 0);
    write_half          = new_request(port, opcode, '0, id, 0, 0);
    write_half.is_write = 1'b1;
  endfunction

  // The DVM Complete snoop that ends a Sync, accepted after the Sync's handshake
  function automatic sal_tb_snoop complete_snoop(sal_tb_env env, sal_tb_request sync);
    sal_tb_cluster origin = env.cluster[sync.port];
    foreach (origin.snoop_log[index])
    if (origin.snoop_log[index].op == SNP_DVM_COMPLETE &&
        origin.snoop_log[index].accept_edge > sync.issue_edge)
      return origin.snoop_log[index];
    return null;
  endfunction

  // Both the R of the Sync and the CR of its DVM Complete snoop
  task automatic wait_sync_end(sal_tb_env env, sal_tb_request sync, int limit,
                               output sal_tb_snoop complete);
    longint start_edge = current_edge;
    complete = null;
    while (!sync.done || complete == null || !complete.cr_taken) begin
      env.wait_edges(1);
      if (complete == null && sync.issued) complete = complete_snoop(env, sync);
      check_timeout(start_edge, limit, $sformatf("%s did not end", sync.describe()));
    end
  endtask

  function automatic longint sync_end_latency(sal_tb_request sync, sal_tb_snoop complete);
    longint end_edge = complete.cr_edge > sync.done_edge ? complete.cr_edge : sync.done_edge;
    return end_edge - sync.addr_valid_edge;
  endfunction

  function automatic bit reads_line(sal_tb_requester requester, line_t line);
    foreach (requester.ar_queue[index]) if (requester.ar_queue[index].line == line) return 1'b1;
    foreach (requester.reads[index]) if (requester.reads[index].line == line) return 1'b1;
    return 1'b0;
  endfunction

  // A request the cluster may issue from its state of the line, or none
  function automatic bit cluster_choice(sal_tb_cluster cluster, line_t line, sal_tb_rng rng,
                                        output sal_opcode_e opcode);
    if (!cluster.line_free(line)) return 1'b0;
    case (cluster.state_of(line))
      STATE_I:  opcode = rng.chance(60) ? OP_READ_SHARED : OP_READ_UNIQUE;
      STATE_SC: opcode = rng.chance(50) ? OP_CLEAN_UNIQUE : OP_EVICT;
      STATE_SD: opcode = rng.chance(50) ? OP_CLEAN_UNIQUE : OP_WRITE_BACK;
      STATE_UC: opcode = OP_EVICT;
      default:  opcode = OP_WRITE_BACK;
    endcase
    return 1'b1;
  endfunction

  // ==========================================================================
  // Slow cluster and the snoops of the others
  // ==========================================================================

  // The I/O ReadOnce stream of the first run, replayed in the second so that
  // both runs carry the same I/O load
  class sal_io_script;
    longint      offset[$];
    int          io    [$];
    line_t       line  [$];
    bit    [7:0] id    [$];
  endclass

  class sal_rate_run;
    sal_tb_env     env;
    sal_tb_rng     rng;
    sal_io_script  script;
    bit            replay;
    int            position;
    bit            enable;
    longint        start_edge = -1;
    sal_tb_request requests[$];
    int unsigned   slow_full;

    function new(sal_tb_env env, sal_io_script script, bit replay);
      this.env    = env;
      this.rng    = new(env.seed, 40);
      this.script = script;
      this.replay = replay;
    endfunction

    function void io_submit(int io, line_t line, bit [7:0] id);
      sal_tb_request request = new(env.io[io].port, OP_READ_ONCE, line);
      request.id = id;
      env.io[io].submit(request);
      requests.push_back(request);
    endfunction

    // Each I/O port keeps IO_OUTSTANDING ReadOnce requests on its own half
    // of C3's lines, one per line, so rule R6 never holds one
    function void io_step(int io);
      sal_tb_io_master master = env.io[io];
      int              half = SLOW_LINES / 2;
      for (int index = 0; index < half; index++) begin
        line_t line = SLOW_BASE + LINE_ADDR_WIDTH'(io * half + index);
        int    id;
        if (master.outstanding() >= IO_OUTSTANDING) return;
        if (reads_line(master, line)) continue;
        id = master.free_id(IO_OUTSTANDING);
        if (id < 0) return;
        io_submit(io, line, 8'(id));
        script.offset.push_back(current_edge - start_edge);
        script.io.push_back(io);
        script.line.push_back(line);
        script.id.push_back(8'(id));
      end
    endfunction

    function void io_replay();
      while (position < script.offset.size() &&
             script.offset[position] <= current_edge - start_edge) begin
        io_submit(script.io[position], script.line[position], script.id[position]);
        position++;
      end
    endfunction

    function void cluster_step(int index);
      sal_tb_cluster cluster = env.cluster[index];
      line_t         line = SHARED_BASE + line_t'(rng.below(SHARED_LINES));
      sal_opcode_e   opcode;
      sal_tb_request request;

      if (cluster.outstanding() >= HAMMER_OUTSTANDING) return;
      if (!cluster_choice(cluster, line, rng, opcode)) return;
      if (is_unique_state(cluster.state_of(line)) && rng.chance(50)) begin
        cluster.store(line, rng.line_data(), '1);
        return;
      end
      request = cluster.make_request(opcode, line);
      cluster.submit(request);
      requests.push_back(request);
    endfunction

    task run();
      forever begin
        env.wait_edges(1);
        if (!enable) continue;
        if (start_edge < 0) start_edge = current_edge;
        if (env.cluster[3].snoops_in_flight() == SNOOPS_IN_FLIGHT) slow_full++;
        if (replay) io_replay();
        else for (int io = 0; io < 2; io++) io_step(io);
        for (int index = 0; index < 2; index++) cluster_step(index);
      end
    endtask
  endclass

  typedef struct {
    int     completed;
    int     slow_full;
    int     answered;
    longint worst;
    int     bound;
  } rate_result_t;

  // One run from reset with C3 answering after the given delay. Bound
  // failures are collected, not raised, so that both runs finish and every
  // figure is printed before the test fails.
  task automatic rate_run(sal_tb_env env, int slow_delay, sal_io_script script, bit replay,
                         output rate_result_t result, ref string failures[$]);
    sal_rate_run   traffic = new(env, script, replay);
    sal_tb_request takes   [$];
    terms_t        terms = hammer_terms();
    longint        window_start;
    longint        window_end;
    int            snoops_before;

    terms.lines        = SLOW_LINES + SHARED_LINES;
    terms.memory_lines = SLOW_LINES + SHARED_LINES;
    terms.outstanding  = IO_OUTSTANDING;
    terms.dvm_traffic  = 1'b0;
    result.bound       = line_bound(terms, 0);
    start(env);
    env.memory.fast             = 1'b1;
    env.memory.fast_latency_max = HAMMER_MEMORY_LATENCY;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].ack_delay_max   = HAMMER_ACK_DELAY;
      env.cluster[cluster].snoop_delay_min = 1;
      env.cluster[cluster].snoop_delay_max = 8;
    end
    for (int index = 0; index < SLOW_LINES; index++) begin
      sal_tb_request take = env.cluster[3].make_request(OP_READ_UNIQUE, SLOW_BASE + line_t'(index));
      env.cluster[3].submit(take);
      takes.push_back(take);
    end
    foreach (takes[index]) env.wait_acked(takes[index]);

    // C3 keeps its lines and answers without data. Answers with data leave
    // CD at most one per four cycles, and each release is followed by the
    // block's refill gap, which would empty a slot most of the time.
    env.cluster[3].policy          = SNOOP_POLICY_QUIET;
    env.cluster[3].snoop_delay_min = slow_delay;
    env.cluster[3].snoop_delay_max = slow_delay;
    snoops_before                  = env.cluster[3].snoops_answered;

    fork
      traffic.run();
    join_none
    traffic.enable = 1'b1;
    env.wait_edges(RATE_WARMUP);
    window_start      = current_edge;
    traffic.slow_full = 0;
    env.wait_edges(RATE_WINDOW);
    window_end     = current_edge;
    traffic.enable = 1'b0;
    env.wait_idle();

    result.completed = 0;
    result.worst     = 0;
    foreach (traffic.requests[index]) begin
      sal_tb_request request = traffic.requests[index];
      if (!request.done) begin
        failures.push_back($sformatf("C3 after %0d: %s got no response", slow_delay,
                                     request.describe()));
        continue;
      end
      if (latency(request) > result.worst) result.worst = latency(request);
      if (latency(request) > longint'(result.bound))
        failures.push_back($sformatf(
                           "C3 after %0d: %s took %0d cycles from its first VALID, bound %0d",
                           slow_delay,
                           request.describe(),
                                  latency(request),
                                  result.bound
                                  ));
      if (request.port < 2 && request.done_edge >= window_start && request.done_edge < window_end)
        result.completed++;
    end
    result.slow_full = traffic.slow_full;
    result.answered  = env.cluster[3].snoops_answered - snoops_before;
    tb_note($sformatf(
            "C3 answering after %0d cycles: C0 and C1 completed %0d in %0d cycles, C3 answered %0d snoops with %0d in flight for %0d cycles, slowest request %0d cycles, bound %0d",
            slow_delay,
            result.completed,
            RATE_WINDOW,
            result.answered,
            SNOOPS_IN_FLIGHT,
            result.slow_full,
            result.worst,
            result.bound
            ));
  endtask

  // C3 answers every snoop at the 32-cycle limit while the I/O ports read
  // its lines and C0 and C1 work on lines of their own. C0 and C1 must
  // complete as many requests in the window, within RATE_TOLERANCE, as in a
  // second run in which C3 answers at once. The second run replays the I/O
  // requests of the first at the same cycles, because an I/O stream that
  // follows its responses runs about twice as fast against a fast C3 and
  // loads the block more.
  task automatic test_snoop_slow_cluster(sal_tb_env env);
    sal_io_script script = new();
    rate_result_t slow;
    rate_result_t fast;
    string        failures      [$];
    string        bound_failures[$];
    int           difference;
    int           share;
    int           difference_tenths;

    rate_run(env, HAMMER_SNOOP_LATENCY, script, 1'b0, slow, bound_failures);
    rate_run(env, 1, script, 1'b1, fast, bound_failures);

    // Figures of both runs
    difference = fast.completed - slow.completed;
    if (difference < 0) difference = -difference;
    share = 1000 * slow.slow_full / RATE_WINDOW;
    difference_tenths = fast.completed == 0 ? 1000 : 1000 * difference / fast.completed;
    $display(
        "SNOOP_SLOW_CLUSTER full_share=%0d.%0d%% (%0d of %0d cycles, needs %0d%%) slow_completed=%0d fast_completed=%0d difference=%0d.%0d%% (limit %0d%%) slowest_slow=%0d slowest_fast=%0d bound=%0d",
        share / 10, share % 10, slow.slow_full, RATE_WINDOW, SLOW_FULL_PERCENT, slow.completed,
        fast.completed, difference_tenths / 10, difference_tenths % 10, RATE_TOLERANCE,
        slow.worst, fast.worst, slow.bound);

    // Checks, in order of the case they depend on
    if (100 * slow.slow_full < SLOW_FULL_PERCENT * RATE_WINDOW)
      failures.push_back($sformatf(
                         "C3 had %0d snoops in flight for only %0d of %0d cycles, so the case was not shown",
                         SNOOPS_IN_FLIGHT,
                         slow.slow_full,
                         RATE_WINDOW
                         ));
    if (fast.completed == 0)
      failures.push_back("C0 and C1 completed nothing in the run with a fast C3");
    else if (100 * difference > RATE_TOLERANCE * fast.completed)
      failures.push_back($sformatf(
                         "C0 and C1 completed %0d requests with C3 slow and %0d with C3 fast, over %0d%%",
                         slow.completed,
                         fast.completed,
                         RATE_TOLERANCE
                         ));
    foreach (bound_failures[index]) failures.push_back(bound_failures[index]);
    foreach (failures[index]) tb_note(failures[index]);
    if (failures.size() != 0)
      tb_fail($sformatf("%0d checks failed, the first: %s", failures.size(), failures[0]));
    env.finish();
  endtask

  // ==========================================================================
  // Port independence in the barrier and DVM unit
  // ==========================================================================

  class sal_message_stream;
    sal_tb_env     env;
    bit            enable;
    sal_tb_request messages[$];

    function new(sal_tb_env env);
      this.env = env;
    endfunction

    // The next message is queued once the previous one is handshaken and the
    // one before it is answered, so one waits in sal_mbd for its record
    task run();
      forever begin
        int count;
        env.wait_edges(1);
        count = messages.size();
        if (!enable || (count > 0 && !messages[count-1].issued) ||
            (count > 1 && !messages[count-2].done))
          continue;
        messages.push_back(new_request(0, OP_DVM_MESSAGE, line_t'(34'h2_0000 + 34'(count)),
                                       MESSAGE_ID + 8'(count % MESSAGE_IDS), 0, 0));
        env.cluster[0].submit(messages[count]);
      end
    endtask

    // Each message against T_DM with the messages of C0 still outstanding
    // at its first VALID
    function void check(terms_t terms);
      foreach (messages[index]) begin
        int ahead = 0;
        if (!messages[index].done) continue;
        for (int earlier = 0; earlier < index; earlier++)
        if (!messages[earlier].done || messages[earlier].done_edge > messages[index].addr_valid_edge)
          ahead++;
        check_bound(messages[index], dvm_message_bound(terms, ahead), "mbd_port_independence");
      end
    endfunction
  endclass

  typedef struct {
    longint barrier_worst;
    longint sync_r_worst;
    longint sync_end_worst;
  } independence_t;

  task automatic barrier_round(sal_tb_env env, int port, sal_opcode_e opcode, terms_t terms,
                               output longint slowest);
    sal_tb_request read_half;
    sal_tb_request write_half;
    int            bound = opcode == OP_BARRIER_SYNC ? sync_barrier_bound(terms, 0) :
        memory_barrier_bound(0);

    barrier_pair(port, opcode, BARRIER_ID, read_half, write_half);
    env.port[port].submit(read_half);
    env.port[port].submit(write_half);
    env.wait_acked(read_half);
    env.wait_acked(write_half);
    check_bound(read_half, bound, "mbd_port_independence");
    check_bound(write_half, bound, "mbd_port_independence");
    slowest = latency(read_half) > latency(write_half) ? latency(read_half) : latency(write_half);
  endtask

  task automatic independence_phase(sal_tb_env env, bit messages, output independence_t result);
    sal_message_stream stream = new(env);
    terms_t            terms = hammer_terms(1'b1);
    int                sync_r_bound;
    int                sync_end_bound;
    longint            io_worst = 0;
    longint            cluster_worst = 0;
    longint            sync_r_worst = 0;
    longint            sync_end_worst = 0;

    sync_r_bound   = dvm_message_bound(terms, 0);
    sync_end_bound = sync_bound(terms);

    start(env);
    env.transact(env.cluster[3].make_request(OP_READ_SHARED, OPEN_LINE));
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].snoop_delay_min    = SLOW_ANSWER;
      env.cluster[cluster].snoop_delay_max    = SLOW_ANSWER;
      env.cluster[cluster].dvm_complete_delay = COMPLETE_DELAY;
      env.cluster[cluster].complete_first     = 1'b1;
    end
    fork
      stream.run();
    join_none
    stream.enable = messages;
    if (messages) env.wait_edges(4 * dvm_round(terms));

    fork
      for (int round = 0; round < INDEPENDENCE_ROUNDS; round++) begin
        longint slowest;
        barrier_round(env, NUM_CLUSTERS, round % 2 == 0 ? OP_BARRIER_SYNC : OP_BARRIER_MEMORY,
                      terms, slowest);
        if (slowest > io_worst) io_worst = slowest;
      end
      for (int round = 0; round < INDEPENDENCE_ROUNDS; round++) begin
        sal_tb_request sync = new_request(2, OP_DVM_SYNC, line_t'(34'h2_1000 + 34'(round)),
                                          SYNC_ID, 0, 0);
        sal_tb_snoop   complete;
        longint        slowest;
        env.cluster[2].submit(sync);
        wait_sync_end(env, sync, 4 * sync_end_bound, complete);
        check_bound(sync, sync_r_bound, "mbd_port_independence");
        if (sync_end_latency(sync, complete) > longint'(sync_end_bound))
          tb_fail($sformatf(
                  "%s ended %0d cycles after its first VALID, bound %0d",
                  sync.describe(),
                  sync_end_latency(sync, complete),
                  sync_end_bound
                  ));
        if (latency(sync) > sync_r_worst) sync_r_worst = latency(sync);
        if (sync_end_latency(sync, complete) > sync_end_worst)
          sync_end_worst = sync_end_latency(sync, complete);
        env.wait_edges(2);
        barrier_round(env, 2, round % 2 == 0 ? OP_BARRIER_MEMORY : OP_BARRIER_SYNC, terms,
                      slowest);
        if (slowest > cluster_worst) cluster_worst = slowest;
      end
    join
    stream.enable = 1'b0;
    env.wait_idle();
    stream.check(terms);
    result.barrier_worst  = io_worst > cluster_worst ? io_worst : cluster_worst;
    result.sync_r_worst   = sync_r_worst;
    result.sync_end_worst = sync_end_worst;
    tb_note($sformatf(
            "C0 DVM messages %0d: slowest barrier half %0d, Sync R %0d, Sync end %0d (bounds %0d, %0d, %0d)",
            stream.messages.size(),
            result.barrier_worst,
            result.sync_r_worst,
            result.sync_end_worst,
            memory_barrier_bound(0),
            sync_r_bound,
            sync_end_bound
            ));
    if (messages && stream.messages.size() < INDEPENDENCE_ROUNDS)
      tb_fail($sformatf(
              "C0 sent only %0d DVM messages, so the case was not shown", stream.messages.size()));
  endtask

  task automatic test_mbd_port_independence(sal_tb_env env);
    independence_t quiet;
    independence_t loaded;

    independence_phase(env, 1'b0, quiet);
    independence_phase(env, 1'b1, loaded);
    if (loaded.barrier_worst > quiet.barrier_worst + 64'(NUM_PORTS - 1))
      tb_fail($sformatf(
              "a barrier took %0d cycles beside C0's DVM messages and at most %0d without them",
              loaded.barrier_worst,
              quiet.barrier_worst
              ));
    env.finish();
  endtask

  // ==========================================================================
  // Synchronization barrier beside a stream of posted writes
  // ==========================================================================

  // C1 takes pool lines and dirties them. IO1 and C2 read them with ReadOnce
  // and ReadClean, which cannot take the dirty data, so each such read leaves
  // a posted write.
  class sal_posted_stream;
    sal_tb_env     env;
    sal_tb_rng     rng;
    bit            enable;
    int unsigned   reads;

    function new(sal_tb_env env);
      this.env = env;
      this.rng = new(env.seed, 41);
    endfunction

    function void owner_step();
      sal_tb_cluster owner = env.cluster[1];
      for (int index = 0; index < POOL_LINES; index++) begin
        line_t line = POOL_BASE + line_t'(index);
        if (!owner.line_free(line) || owner.outstanding() >= HAMMER_OUTSTANDING) continue;
        case (owner.state_of(line))
          STATE_I:  owner.submit(owner.make_request(OP_READ_UNIQUE, line));
          STATE_SC, STATE_SD: owner.submit(owner.make_request(OP_CLEAN_UNIQUE, line));
          STATE_UC: owner.store(line, rng.line_data(), '1);
          default: ;
        endcase
      end
    endfunction

    function void reader_step();
      line_t         line = POOL_BASE + line_t'(rng.below(POOL_LINES));
      sal_tb_cluster reader = env.cluster[2];
      sal_tb_io_master master = env.io[1];
      bit            dirty = env.cluster[1].state_of(line) == STATE_UD &&
                             env.cluster[1].line_free(line);

      if (master.outstanding() < HAMMER_OUTSTANDING && dirty && !reads_line(master, line)) begin
        sal_tb_request request = new(master.port, OP_READ_ONCE, line);
        int            id = master.free_id(HAMMER_OUTSTANDING);
        if (id >= 0) begin
          request.id = 8'(id);
          master.submit(request);
          reads++;
        end
        return;
      end
      if (reader.outstanding() >= HAMMER_OUTSTANDING || !reader.line_free(line)) return;
      if (reader.state_of(line) == STATE_I && dirty) begin
        reader.submit(reader.make_request(OP_READ_CLEAN, line));
        reads++;
      end else if (reader.state_of(line) inside {STATE_SC, STATE_UC}) begin
        reader.submit(reader.make_request(OP_EVICT, line));
      end
    endfunction

    task run();
      forever begin
        env.wait_edges(1);
        if (!enable) continue;
        owner_step();
        reader_step();
      end
    endtask
  endclass

  // Memory writes of pool lines taken and not yet ended at the given edge
  function automatic int posted_open(sal_tb_env env, longint at_edge);
    int count = 0;
    foreach (env.memory.write_log[index]) begin
      sal_tb_mem_write write = env.memory.write_log[index];
      if (write.line >= POOL_BASE && write.line < POOL_BASE + LINE_ADDR_WIDTH'(POOL_LINES) &&
          write.accept_edge <= at_edge && (write.b_edge < 0 || write.b_edge > at_edge))
        count++;
    end
    return count;
  endfunction

  task automatic wait_posted(sal_tb_env env);
    longint start_edge = current_edge;
    while (posted_open(env, current_edge) == 0) begin
      env.wait_edges(1);
      check_timeout(start_edge, STREAM_WARMUP, "the stream left no posted write open");
    end
  endtask

  task automatic test_sync_barrier_write_stream(sal_tb_env env);
    sal_posted_stream stream = new(env);
    terms_t           terms = hammer_terms();
    int               bound;
    longint           worst;
    int               shown;

    terms.lines          = POOL_LINES + OWN_WRITES;
    terms.memory_lines   = POOL_LINES + OWN_WRITES;
    terms.memory_latency = POSTED_LATENCY;
    terms.dvm_traffic    = 1'b0;
    bound                = sync_barrier_bound(terms, entered_line_bound(terms, 0));
    start(env);
    env.transact(env.cluster[3].make_request(OP_READ_SHARED, OPEN_LINE));
    env.memory.fast              = 1'b1;
    env.memory.write_latency_min = POSTED_LATENCY;
    env.memory.write_latency_max = POSTED_LATENCY;
    env.cluster[1].policy        = SNOOP_POLICY_PASS;
    fork
      stream.run();
    join_none
    stream.enable = 1'b1;
    env.wait_edges(STREAM_WARMUP);

    // Whether a pool write is still open at the barrier response depends on
    // the seed, so a round that misses it is run again on fresh lines.
    worst = 0;
    shown = 0;
    for (int round = 0; shown < STREAM_ROUNDS; round++) begin
      sal_tb_request writes    [OWN_WRITES];
      sal_tb_request read_half;
      sal_tb_request write_half;
      int            open_at_handshake;
      int            open_at_response;

      foreach (writes[index]) begin
        writes[index] = env.io[0].make_request(OP_WRITE_UNIQUE,
                                               OWN_BASE + LINE_ADDR_WIDTH'(round * OWN_WRITES + index));
        writes[index].id = 8'(index);
        env.io[0].submit(writes[index]);
      end
      foreach (writes[index]) wait_issued(env, writes[index]);
      wait_posted(env);
      barrier_pair(NUM_CLUSTERS, OP_BARRIER_SYNC, BARRIER_ID, read_half, write_half);
      env.io[0].submit(read_half);
      env.io[0].submit(write_half);
      wait_issued(env, read_half);
      wait_issued(env, write_half);
      open_at_handshake = posted_open(env, current_edge);
      env.wait_done(read_half, 4 * bound);
      env.wait_done(write_half, 4 * bound);
      open_at_response = posted_open(env, current_edge);

      check_bound(read_half, bound, "sync_barrier_write_stream");
      check_bound(write_half, bound, "sync_barrier_write_stream");
      foreach (writes[index]) begin
        if (!writes[index].done || writes[index].done_edge >= read_half.done_edge ||
            writes[index].done_edge >= write_half.done_edge)
          tb_fail($sformatf(
                  "synchronization barrier answered at %0d and %0d, not after %s (B at %0d)",
                  read_half.done_edge,
                  write_half.done_edge,
                  writes[index].describe(),
                  writes[index].done_edge
                  ));
      end
      if (latency(read_half) > worst) worst = latency(read_half);
      if (latency(write_half) > worst) worst = latency(write_half);
      tb_note($sformatf(
              "round %0d: barrier halves %0d and %0d cycles, posted writes open %0d and %0d",
              round,
              latency(read_half),
              latency(write_half),
              open_at_handshake,
              open_at_response
              ));
      if (open_at_handshake != 0 && open_at_response != 0) shown++;
      else if (round + 1 - shown > STREAM_ATTEMPTS - STREAM_ROUNDS)
        tb_fail($sformatf(
                "posted writes open at the barrier handshake and response in %0d of %0d rounds, so the case was not shown",
                shown,
                round + 1
                ));
    end
    stream.enable = 1'b0;
    tb_note($sformatf(
            "slowest synchronization barrier half %0d cycles, bound %0d, %0d stream reads",
            worst,
            bound,
            stream.reads
            ));
    env.wait_idle();
    env.finish();
  endtask

  // ==========================================================================
  // DVM Complete of a cluster whose barrier is outstanding
  // ==========================================================================

  // C0's ReadCleans take dirty lines from C2 and leave posted writes with a
  // slow B, so its synchronization barrier stays open long after C1's Sync
  // reaches it. C0 answers that Sync with DVM Complete at once.
  task automatic test_dvm_complete_during_barrier(sal_tb_env env);
    sal_tb_request reads    [$];
    sal_tb_request read_half;
    sal_tb_request write_half;
    sal_tb_request sync;
    sal_tb_snoop   complete;
    sal_tb_snoop   forwarded;
    sal_tb_request reply;
    terms_t        terms = hammer_terms(1'b1);
    int            sync_r_bound;
    int            sync_end_bound;
    longint        last_read;

    sync_r_bound   = dvm_message_bound(terms, 0);
    sync_end_bound = sync_bound(terms);
    start(env);
    env.memory.fast = 1'b1;
    for (int index = 0; index < HELD_LINES; index++)
    make_unique(env, 2, HELD_BASE + line_t'(index), 1'b1);
    env.memory.write_latency_min = HELD_WRITE_LATENCY;
    env.memory.write_latency_max = HELD_WRITE_LATENCY;
    env.cluster[2].policy        = SNOOP_POLICY_PASS;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].snoop_delay_min = SLOW_ANSWER;
      env.cluster[cluster].snoop_delay_max = SLOW_ANSWER;
    end

    env.cluster[0].r_ready_percent = HELD_R_READY;
    for (int index = 0; index < HELD_LINES; index++) begin
      sal_tb_request read = env.cluster[0].make_request(OP_READ_CLEAN, HELD_BASE + line_t'(index));
      env.cluster[0].submit(read);
      reads.push_back(read);
    end
    foreach (reads[index]) wait_issued(env, reads[index]);
    barrier_pair(0, OP_BARRIER_SYNC, BARRIER_ID, read_half, write_half);
    env.cluster[0].submit(read_half);
    env.cluster[0].submit(write_half);
    wait_issued(env, read_half);
    wait_issued(env, write_half);

    sync = new_request(1, OP_DVM_SYNC, line_t'(34'h2_2000), SYNC_ID, 0, 0);
    env.cluster[1].submit(sync);
    wait_sync_end(env, sync, 4 * HELD_WRITE_LATENCY, complete);

    forwarded = null;
    foreach (env.cluster[0].snoop_log[index])
    if (env.cluster[0].snoop_log[index].op == SNP_DVM_SYNC) forwarded = env.cluster[0].snoop_log[index];
    if (forwarded == null || forwarded.reply == null)
      tb_fail("C1's Sync did not reach C0, or C0 sent no DVM Complete");
    reply = forwarded.reply;
    wait_issued(env, reply);
    env.wait_acked(read_half, 4 * HELD_WRITE_LATENCY);
    env.wait_acked(write_half, 4 * HELD_WRITE_LATENCY);
    last_read = 0;
    foreach (reads[index]) begin
      env.wait_acked(reads[index]);
      if (reads[index].done_edge > last_read) last_read = reads[index].done_edge;
    end

    tb_note($sformatf(
            "C0 barrier answered at %0d and %0d, last read at %0d, Sync reached C0 at %0d, DVM Complete taken at %0d",
            read_half.done_edge,
            write_half.done_edge,
            last_read,
            forwarded.accept_edge,
            reply.issue_edge
            ));
    tb_note($sformatf(
            "C1 Sync R after %0d cycles, ended after %0d (bounds %0d and %0d)",
            latency(sync),
            sync_end_latency(sync, complete),
            sync_r_bound,
            sync_end_bound
            ));
    if (forwarded.accept_edge >= last_read)
      tb_fail("C0's reads had all been answered when the Sync reached it, so the case was not shown");
    if (reply.issue_edge >= read_half.done_edge || reply.issue_edge >= write_half.done_edge)
      tb_fail("C0's DVM Complete was taken after its barrier was answered");
    if (read_half.done_edge <= last_read || write_half.done_edge <= last_read)
      tb_fail("C0's barrier was answered before its earlier reads");
    check_bound(sync, sync_r_bound, "dvm_complete_during_barrier");
    if (sync_end_latency(sync, complete) > longint'(sync_end_bound))
      tb_fail($sformatf(
              "C1's Sync ended %0d cycles after its first VALID, bound %0d",
              sync_end_latency(sync, complete),
              sync_end_bound
              ));
    env.memory.write_latency_min   = 4;
    env.memory.write_latency_max   = 24;
    env.cluster[0].r_ready_percent = 100;
    env.finish();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_progress_dvm_test(input string name, input sal_tb_env env,
                                       output bit found);
    found = 1'b1;
    case (name)
      "snoop_slow_cluster":          test_snoop_slow_cluster(env);
      "mbd_port_independence":       test_mbd_port_independence(env);
      "sync_barrier_write_stream":   test_sync_barrier_write_stream(env);
      "dvm_complete_during_barrier": test_dvm_complete_during_barrier(env);
      default:                       found = 1'b0;
    endcase
  endtask

endpackage
