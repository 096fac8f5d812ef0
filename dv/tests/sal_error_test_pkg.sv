// ============================================================================
// sal_error_test_pkg.sv : error response, DVM and progress tests
// ============================================================================

package sal_error_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_test_pkg::*;

  // ==========================================================================
  // Configuration and encodings
  // ==========================================================================

  localparam int SF_SETS = 2048;
  localparam int SF_WAYS = 16;
  localparam int BANDWIDTH_TARGET_PERCENT = 90;

  localparam logic [4:0] OP_UNKNOWN_READ = 5'h0B;
  localparam logic [4:0] OP_UNKNOWN_WRITE = 5'h17;
  localparam logic [2:0] SIZE_8B = 3'd3;

  typedef enum int {
    CHECK_UNKNOWN_OPCODE,
    CHECK_WRONG_CHANNEL,
    CHECK_OPCODE_PORT,
    CHECK_DOMAIN,
    CHECK_BURST_FIXED,
    CHECK_BURST_WRAP,
    CHECK_SIZE,
    CHECK_LINE_CROSS,
    CHECK_CLUSTER_DISABLED,
    CHECK_SECOND_OUTSTANDING
  } check_e;

  typedef enum int {
    W_BEFORE_AW,
    W_WITH_AW,
    W_AFTER_AW
  } w_timing_e;

  // ERROR_INFO fields
  typedef struct {
    bit              valid;
    bit              overflow;
    sal_error_kind_e kind;
    int              port;
    int              opcode;
    logic [39:0]     addr;
    int unsigned     count;
    bit              irq_status;
  } error_log_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic int io_port(int io);
    return NUM_CLUSTERS + io;
  endfunction

  function automatic line_t set_line(int set, int tag);
    return line_t'(longint'(tag) * SF_SETS + longint'(set));
  endfunction

  function automatic sal_tb_request new_request(int port, sal_opcode_e opcode, line_t line,
                                                bit [7:0] id, int first_beat = 0,
                                                int last_beat = BEATS_PER_LINE - 1);
    sal_tb_request request = new(port, opcode, line, first_beat, last_beat);
    request.id = id;
    return request;
  endfunction

  function automatic void check_timeout(longint start_edge, int limit, string what);
    if (current_edge - start_edge > longint'(limit))
      tb_fail($sformatf("%s within %0d cycles", what, limit));
  endfunction

  task automatic wait_issued(sal_tb_env env, sal_tb_request request, int limit = 5000);
    longint start_edge = current_edge;
    while (!request.issued) begin
      env.wait_edges(1);
      check_timeout(start_edge, limit, $sformatf("%s not accepted", request.describe()));
    end
  endtask

  // A full line of fresh data with every strobe set over the given beats
  function automatic void fill_write(sal_tb_env env, sal_tb_request request);
    request.write_data   = env.io[0].rng.line_data();
    request.write_strobe = beat_mask(request.first_beat, request.last_beat);
  endfunction

  task automatic set_enables(sal_tb_env env, bit [NUM_CLUSTERS-1:0] enables);
    env.apb.write(REG_CLUSTER_EN, APB_DATA_WIDTH'(enables));
  endtask

  // The answer follows the holder's state, so a plain holder is set here
  function automatic void holder_answers(sal_tb_env env, int cluster, bit with_data);
    env.cluster[cluster].policy             = with_data ? SNOOP_POLICY_KEEP : SNOOP_POLICY_RANDOM;
    env.cluster[cluster].clean_data_percent = with_data ? 100 : 0;
  endfunction

  // ==========================================================================
  // Error log access
  // ==========================================================================

  task automatic read_error_log(sal_tb_env env, output error_log_t log);
    logic [APB_DATA_WIDTH-1:0] info;
    logic [APB_DATA_WIDTH-1:0] addr_lo;
    logic [APB_DATA_WIDTH-1:0] addr_hi;
    logic [APB_DATA_WIDTH-1:0] count;
    logic [APB_DATA_WIDTH-1:0] status;

    env.apb.read(REG_ERROR_INFO, info);
    env.apb.read(REG_ERROR_ADDR_LO, addr_lo);
    env.apb.read(REG_ERROR_ADDR_HI, addr_hi);
    env.apb.read(REG_ERROR_COUNT, count);
    env.apb.read(REG_IRQ_STATUS, status);
    log.valid      = info[0];
    log.overflow   = info[1];
    log.kind       = sal_error_kind_e'(info[7:4]);
    log.port       = int'(info[10:8]);
    log.opcode     = int'(info[20:16]);
    log.addr       = {addr_hi[7:0], addr_lo};
    log.count      = count;
    log.irq_status = status[0];
  endtask

  function automatic void note_error_log(string what, error_log_t log);
    tb_note($sformatf(
            "%s: valid %0d kind %0d port %0d opcode 0x%0h addr 0x%010h count %0d overflow %0d",
            what,
            log.valid,
            log.kind,
            log.port,
            log.opcode,
            log.addr,
            log.count,
            log.overflow
            ));
  endfunction

  task automatic clear_error_log(sal_tb_env env);
    env.apb.write(REG_ERROR_INFO, 32'h1);
    env.apb.write(REG_IRQ_STATUS, 32'h1);
  endtask

  // Poll until the log holds an error, since some are logged after the response
  task automatic wait_error_logged(sal_tb_env env, int count, string what);
    logic [APB_DATA_WIDTH-1:0] value;
    longint                    start_edge = current_edge;
    do begin
      env.apb.read(REG_ERROR_COUNT, value);
      check_timeout(start_edge, 2000, $sformatf("%s was not logged", what));
    end while (value < count);
  endtask

  // port, opcode and addr_mask select which fields are defined for the kind
  task automatic check_error_log(sal_tb_env env, string what, sal_error_kind_e kind, int port,
                                 int opcode, logic [39:0] addr, logic [39:0] addr_mask,
                                 int unsigned count = 1, bit overflow = 1'b0);
    error_log_t log;
    string      wrong = "";

    wait_error_logged(env, count, what);
    read_error_log(env, log);
    note_error_log(what, log);
    if (!log.valid) wrong = {wrong, " valid"};
    if (log.kind != kind) wrong = {wrong, $sformatf(" kind %0d (expected %0d)", log.kind, kind)};
    if (port >= 0 && log.port != port)
      wrong = {wrong, $sformatf(" port %0d (expected %0d)", log.port, port)};
    if (opcode >= 0 && log.opcode != opcode)
      wrong = {wrong, $sformatf(" opcode 0x%0h (expected 0x%0h)", log.opcode, opcode)};
    if (((log.addr ^ addr) & addr_mask) != '0)
      wrong = {wrong, $sformatf(" address 0x%010h (expected 0x%010h)", log.addr, addr)};
    if (log.count != count)
      wrong = {wrong, $sformatf(" count %0d (expected %0d)", log.count, count)};
    if (log.overflow != overflow)
      wrong = {wrong, $sformatf(" overflow %0d (expected %0d)", log.overflow, overflow)};
    if (!log.irq_status) wrong = {wrong, " interrupt status"};
    if (wrong != "") tb_fail($sformatf("%s: error log wrong in%s", what, wrong));
  endtask

  function automatic logic [39:0] line_address(line_t line);
    return {line, 6'h0};
  endfunction

  localparam logic [39:0] ADDR_ALL = '1;
  localparam logic [39:0] ADDR_LINE = {34'h3_FFFF_FFFF, 6'h0};
  localparam logic [39:0] ADDR_NONE = '0;

  // ==========================================================================
  // Refused requests
  // ==========================================================================

  function automatic bit check_applies(check_e check, int port, int length, bit is_write);
    case (check)
      CHECK_OPCODE_PORT:       return port >= NUM_CLUSTERS;
      CHECK_CLUSTER_DISABLED:  return port < NUM_CLUSTERS;
      CHECK_SECOND_OUTSTANDING: return is_write ? port >= NUM_CLUSTERS : port < NUM_CLUSTERS;
      CHECK_LINE_CROSS:        return length > 1;
      default:                 return 1'b1;
    endcase
  endfunction

  // A read or write that fails the named check, with length beats on AxLEN.
  // A burst past the line also fails the line check, which is logged later.
  function automatic sal_tb_request refused_request(check_e check, int port, line_t line,
                                                    bit [7:0] id, int length, bit is_write,
                                                    int first_beat = -1);
    sal_tb_request request;
    sal_opcode_e   opcode = is_write ? OP_WRITE_UNIQUE : OP_READ_ONCE;
    int            last_beat;

    case (check)
      CHECK_UNKNOWN_OPCODE: opcode = sal_opcode_e'(is_write ? OP_UNKNOWN_WRITE : OP_UNKNOWN_READ);
      CHECK_WRONG_CHANNEL: opcode = is_write ? OP_READ_ONCE : OP_WRITE_NO_SNOOP;
      CHECK_OPCODE_PORT: opcode = is_write ? OP_WRITE_BACK : OP_READ_SHARED;
      CHECK_SECOND_OUTSTANDING: opcode = is_write ? OP_BARRIER_MEMORY : OP_DVM_SYNC;
      default: ;
    endcase
    if (first_beat < 0)
      first_beat = (check == CHECK_LINE_CROSS && length <= BEATS_PER_LINE) ?
          BEATS_PER_LINE - length + 1 : 0;
    last_beat = first_beat + length - 1;
    if (last_beat >= BEATS_PER_LINE) last_beat = BEATS_PER_LINE - 1;

    request          = new_request(port, opcode, line, id, first_beat, last_beat);
    request.is_write = is_write;
    request.length   = length;
    case (check)
      CHECK_UNKNOWN_OPCODE, CHECK_WRONG_CHANNEL: request.domain = DOMAIN_INNER;
      CHECK_DOMAIN: request.domain = DOMAIN_NON_SHAREABLE;
      CHECK_BURST_FIXED: request.burst = BURST_FIXED;
      CHECK_BURST_WRAP: request.burst = BURST_WRAP;
      CHECK_SIZE: request.size = SIZE_8B;
      default: ;
    endcase
    request.write_data     = {8{64'hDEAD_0000_0000_0000 | 64'(request.serial)}};
    request.write_strobe   = '1;
    request.rejected       = 1'b1;
    request.error_expected = 1'b1;
    return request;
  endfunction

  function automatic void check_refused_read(sal_tb_request request);
    if (request.beats_received != request.address_beats())
      tb_fail($sformatf(
              "%s: %0d R beats, expected ARLEN + 1 = %0d",
              request.describe(),
              request.beats_received,
              request.address_beats()
              ));
    if (request.last_beat_resp != RESP_SLVERR)
      tb_fail($sformatf("%s: last R beat is not SLVERR", request.describe()));
  endfunction

  // ==========================================================================
  // Refused reads at every length
  // ==========================================================================

  task automatic refused_read_case(sal_tb_env env, check_e check, int port, int length,
                                   ref line_t next_line);
    sal_tb_request refused;
    sal_tb_request follower;
    bit     [7:0]  id = 8'h10 + 8'(length % 16);
    bit     [7:0]  follower_id = id;
    line_t         follower_line = next_line + 1;

    refused = refused_request(check, port, next_line, id, length, 1'b0);
    next_line += 2;

    // DVM responses are not ordered with reads of the same ID
    if (check == CHECK_SECOND_OUTSTANDING) follower_id = 8'h30;
    if (check == CHECK_CLUSTER_DISABLED) follower = new_request(port, OP_READ_NO_SNOOP,
                                                                follower_line | 34'h1_0000,
                                                                follower_id, 1, 3);
    else follower = new_request(port, OP_READ_ONCE, follower_line, follower_id, 0, 3);

    env.port[port].submit(refused);
    env.port[port].submit(follower);
    env.wait_acked(refused);
    env.wait_acked(follower);
    check_refused_read(refused);
    if (follower_id == id && follower.first_response_edge <= refused.done_edge)
      tb_fail($sformatf(
              "%s answered before the last error beat of %s",
              follower.describe(),
              refused.describe()
              ));
    tb_trace($sformatf("%s: %0d beats, follower done at %0d", refused.describe(),
                       refused.beats_received, follower.done_edge));
  endtask

  // C0 holds one Sync open by keeping C1's DVM Complete back
  task automatic open_sync(sal_tb_env env, output sal_tb_request sync);
    env.cluster[1].ar_valid_percent = 0;
    sync = new_request(0, OP_DVM_SYNC, 34'h0_0DD0, 8'h20, 0, 0);
    env.cluster[0].submit(sync);
    env.wait_done(sync);
  endtask

  task automatic close_sync(sal_tb_env env, int refused_syncs);
    env.cluster[1].ar_valid_percent = 100;

    // The cluster model counts a DVM Complete for every Sync response
    env.cluster[0].dvm_complete_expected -= refused_syncs;
    env.wait_edges(200);
    env.wait_idle();
  endtask

  task automatic test_error_read_lengths(sal_tb_env env);
    int            lengths [3] = '{1, 4, 16};
    int            ports   [3] = '{0, io_port(1), 2};
    line_t         next_line = 34'h0_D000;
    sal_tb_request sync;
    int            cases = 0;

    for (int index = 0; index < NUM_PORTS; index++) env.port[index].r_ready_percent = 40;
    env.memory.fast = 1'b1;
    env.set_snoop_delay(1, 8);
    start(env);

    for (int check = CHECK_UNKNOWN_OPCODE; check <= CHECK_SECOND_OUTSTANDING; check++) begin
      check_e kind = check_e'(check);
      if (kind == CHECK_CLUSTER_DISABLED) set_enables(env, 4'b1011);
      if (kind == CHECK_SECOND_OUTSTANDING) open_sync(env, sync);
      foreach (ports[entry])
      foreach (lengths[index]) begin
        if (!check_applies(kind, ports[entry], lengths[index], 1'b0)) continue;
        if (kind == CHECK_CLUSTER_DISABLED && ports[entry] != 2) continue;
        if (kind == CHECK_SECOND_OUTSTANDING && ports[entry] != 0) continue;
        refused_read_case(env, kind, ports[entry], lengths[index], next_line);
        cases++;
      end
      if (kind == CHECK_CLUSTER_DISABLED) set_enables(env, '1);
      if (kind == CHECK_SECOND_OUTSTANDING) close_sync(env, $size(lengths));
    end

    // The longest burst AXI allows
    refused_read_case(env, CHECK_UNKNOWN_OPCODE, io_port(2), 256, next_line);
    refused_read_case(env, CHECK_BURST_FIXED, 3, 256, next_line);
    cases += 2;
    tb_note($sformatf("%0d refused reads checked", cases));
    env.finish();
  endtask

  // ==========================================================================
  // Refused writes and their W beats
  // ==========================================================================

  function automatic void set_w_timing(sal_tb_request request, w_timing_e timing);
    case (timing)
      W_BEFORE_AW: request.aw_after_w = 1'b1;
      W_AFTER_AW:  request.w_delay = 40;
      default: ;
    endcase
  endfunction

  task automatic refused_write_case(sal_tb_env env, check_e check, int port, w_timing_e timing,
                                    ref line_t next_line, ref int w_first);
    sal_tb_request refused;
    sal_tb_request follower;
    sal_tb_request reader;
    bit     [7:0]  id = 8'h40 + 8'(timing);
    line_t         follower_line = next_line + 1;
    sal_opcode_e   follower_opcode = OP_WRITE_UNIQUE;
    line_data_t    written;

    refused = refused_request(check, port, next_line, id, BEATS_PER_LINE, 1'b1);
    next_line += 2;
    if (check == CHECK_CLUSTER_DISABLED) begin
      follower_opcode = OP_WRITE_NO_SNOOP;
      follower_line   = follower_line | 34'h1_0000;
    end
    follower = new_request(port, follower_opcode, follower_line, id, 0, 3);
    fill_write(env, follower);
    set_w_timing(refused, timing);
    set_w_timing(follower, timing);

    env.port[port].submit(refused);
    env.port[port].submit(follower);
    if (timing == W_BEFORE_AW) begin
      refused.w_early  = 1'b1;
      follower.w_early = 1'b1;
    end
    env.wait_acked(refused);
    env.wait_acked(follower);
    if (timing == W_BEFORE_AW && refused.w_done_edge < refused.issue_edge) w_first++;
    if (follower.first_response_edge <= refused.first_response_edge)
      tb_fail($sformatf("%s answered before %s", follower.describe(), refused.describe()));

    // The dropped beats must not show up in the follower's line
    written = env.ref_model.value(follower_line);
    reader = new_request(io_port(2), follower_opcode == OP_WRITE_NO_SNOOP ? OP_READ_NO_SNOOP :
                                     OP_READ_ONCE, follower_line, 8'h7F, 0, 3);
    env.transact(reader);
    if (reader.read_data != follower.write_data || written != follower.write_data)
      tb_fail($sformatf(
              "line 0x%0h does not hold the data of %s after %s",
              follower_line,
              follower.describe(),
              refused.describe()
              ));
  endtask

  // A barrier stays open while an earlier write of its port waits for W
  task automatic second_barrier_case(sal_tb_env env, int io, ref line_t next_line);
    int            port = io_port(io);
    sal_tb_request blocker = new_request(port, OP_WRITE_NO_SNOOP, next_line | 34'h1_0000, 8'h50);
    sal_tb_request first_read = new_request(port, OP_BARRIER_MEMORY, '0, 8'h51, 0, 0);
    sal_tb_request first_write = new_request(port, OP_BARRIER_MEMORY, '0, 8'h51, 0, 0);
    sal_tb_request second_read;
    sal_tb_request second_write;

    next_line += 2;
    fill_write(env, blocker);
    blocker.w_delay      = 300;
    first_write.is_write = 1'b1;
    second_read          = refused_request(CHECK_SECOND_OUTSTANDING, port, '0, 8'h52, 1, 1'b0);
    second_read.opcode   = OP_BARRIER_MEMORY;
    second_write         = refused_request(CHECK_SECOND_OUTSTANDING, port, '0, 8'h52, 1, 1'b1);

    // Both halves wait for the blocker only if it is taken before them
    env.port[port].submit(blocker);
    wait_issued(env, blocker);
    env.port[port].submit(first_read);
    env.port[port].submit(first_write);
    wait_issued(env, first_read);
    wait_issued(env, first_write);
    env.port[port].submit(second_read);
    env.port[port].submit(second_write);
    env.wait_done(second_read);
    env.wait_done(second_write);
    if (first_read.done || first_write.done)
      tb_fail("the first barrier was answered before the write ahead of it");
    check_refused_read(second_read);
    env.wait_done(blocker, 2000);
    env.wait_done(first_read);
    env.wait_done(first_write);
  endtask

  // A refused WriteBack, WriteClean or CleanUnique has no effect, so C1
  // keeps its line as it was and the filter still marks it. C2's request to
  // the line then snoops C1, which answers from the state it kept. For the
  // CleanUnique, C3 shares the line and must be snooped too.
  task automatic refused_line_kept_case(sal_tb_env env, sal_opcode_e opcode, check_e check,
                                        ref line_t next_line);
    line_t         line = next_line;
    sal_tb_request refused;
    sal_tb_request reader;
    sal_tb_snoop   snoop;
    cache_state_e  kept;
    int            holder_start;
    int            sharer_start;

    next_line += 2;
    env.cluster[1].policy = SNOOP_POLICY_KEEP;
    env.cluster[3].policy = SNOOP_POLICY_KEEP;
    if (opcode == OP_CLEAN_UNIQUE) begin
      env.transact(env.cluster[1].make_request(OP_READ_SHARED, line));
      env.transact(env.cluster[3].make_request(OP_READ_SHARED, line));
    end else begin
      make_unique(env, 1, line, 1'b1);
    end
    kept = env.cluster[1].state_of(line);

    refused                = env.cluster[1].make_request(opcode, line);
    refused.rejected       = 1'b1;
    refused.error_expected = 1'b1;
    refused.write_data     = {8{64'hDEAD_0000_0000_0000 | 64'(refused.serial)}};
    case (check)
      CHECK_BURST_FIXED: refused.burst = BURST_FIXED;
      CHECK_BURST_WRAP:  refused.burst = BURST_WRAP;
      default:           refused.size = SIZE_8B;
    endcase
    env.transact(refused);
    if (env.cluster[1].state_of(line) != kept)
      tb_fail($sformatf(
              "C1 holds line 0x%0h in %s after refused %s, expected %s",
              line,
              state_name(env.cluster[1].state_of(line)),
              refused.describe(),
              state_name(kept)
              ));

    holder_start = env.cluster[1].snoop_log.size();
    sharer_start = env.cluster[3].snoop_log.size();
    reader       = env.cluster[2].make_request(
        opcode == OP_WRITE_BACK ? OP_READ_SHARED : OP_READ_UNIQUE, line);
    env.transact(reader);
    snoop = find_snoop(env, 1, line, holder_start);
    if (snoop == null || snoop.state_before != kept)
      tb_fail($sformatf(
              "%s after refused %s: C1 was not snooped in the state it kept (%s)",
              reader.describe(),
              refused.describe(),
              state_name(kept)
              ));
    if (opcode == OP_CLEAN_UNIQUE && find_snoop(env, 3, line, sharer_start) == null)
      tb_fail($sformatf(
              "%s after refused %s: the sharer C3 was not snooped", reader.describe(),
              refused.describe()));
    if (opcode == OP_WRITE_BACK && reader.read_resp.is_shared != 1'b1)
      tb_fail($sformatf("%s: IsShared clear while C1 kept its copy", reader.describe()));
    env.cluster[1].policy = SNOOP_POLICY_RANDOM;
    env.cluster[3].policy = SNOOP_POLICY_RANDOM;
    tb_trace($sformatf("%s refused, C1 kept %s and was snooped by %s", refused.describe(),
                       state_name(kept), reader.describe()));
  endtask

  task automatic test_error_write_drain(sal_tb_env env);
    int    ports[3] = '{1, io_port(0), 3};
    line_t next_line = 34'h0_E000;
    int    cases = 0;
    int    w_first = 0;

    for (int index = 0; index < NUM_PORTS; index++) env.port[index].b_ready_percent = 50;
    env.memory.fast = 1'b1;
    env.set_snoop_delay(1, 8);
    start(env);

    for (int check = CHECK_UNKNOWN_OPCODE; check < CHECK_SECOND_OUTSTANDING; check++) begin
      check_e kind = check_e'(check);
      if (kind == CHECK_CLUSTER_DISABLED) set_enables(env, 4'b0111);
      for (int timing = W_BEFORE_AW; timing <= W_AFTER_AW; timing++)
      foreach (ports[entry]) begin
        if (!check_applies(kind, ports[entry], BEATS_PER_LINE, 1'b1)) continue;
        if (kind == CHECK_CLUSTER_DISABLED && ports[entry] != 3) continue;
        refused_write_case(env, kind, ports[entry], w_timing_e'(timing), next_line, w_first);
        cases++;
      end
      if (kind == CHECK_CLUSTER_DISABLED) set_enables(env, '1);
    end
    second_barrier_case(env, 1, next_line);
    refused_line_kept_case(env, OP_WRITE_BACK, CHECK_BURST_FIXED, next_line);
    refused_line_kept_case(env, OP_WRITE_CLEAN, CHECK_SIZE, next_line);
    refused_line_kept_case(env, OP_CLEAN_UNIQUE, CHECK_BURST_WRAP, next_line);
    tb_note($sformatf("%0d refused writes checked, %0d with all W beats taken before AW", cases,
                      w_first));
    tb_note("refused WriteBack, WriteClean and CleanUnique left the line with its holder");
    env.finish();
  endtask

  // ==========================================================================
  // Snoop responses with Error
  // ==========================================================================

  typedef enum int {
    SNOOPED_READ_SHARED,
    SNOOPED_READ_UNIQUE,
    SNOOPED_CLEAN_UNIQUE,
    SNOOPED_CLEAN_INVALID,
    SNOOPED_WRITE_UNIQUE
  } snooped_request_e;

  // C1 holds the line and answers the request's snoop with Error
  task automatic snoop_error_case(sal_tb_env env, snooped_request_e kind, bit with_data,
                                  line_t line);
    sal_tb_request request;
    sal_tb_request setup;
    int            log_start;
    sal_tb_snoop   snoop;

    env.cluster[0].policy = SNOOP_POLICY_KEEP;
    env.cluster[1].policy = SNOOP_POLICY_KEEP;
    if (kind == SNOOPED_CLEAN_UNIQUE) begin
      setup = env.cluster[0].make_request(OP_READ_SHARED, line);
      env.transact(setup);
    end
    setup = env.cluster[1].make_request(OP_READ_SHARED, line);
    env.transact(setup);
    holder_answers(env, 1, with_data);

    case (kind)
      SNOOPED_READ_SHARED:   request = env.cluster[0].make_request(OP_READ_SHARED, line);
      SNOOPED_READ_UNIQUE:   request = env.cluster[0].make_request(OP_READ_UNIQUE, line);
      SNOOPED_CLEAN_UNIQUE:  request = env.cluster[0].make_request(OP_CLEAN_UNIQUE, line);
      SNOOPED_CLEAN_INVALID: request = env.io[0].make_request(OP_CLEAN_INVALID, line);
      default: begin
        request = env.io[0].make_request(OP_WRITE_UNIQUE, line);
        request.first_beat = 1;
        request.last_beat = 2;
        fill_write(env, request);
      end
    endcase
    request.error_expected = 1'b1;
    clear_error_log(env);
    log_start = env.cluster[1].snoop_log.size();
    env.cluster[1].snoop_error_lines[line] = 1'b1;
    env.transact(request);

    snoop = find_snoop(env, 1, line, log_start);
    if (snoop == null || !snoop.resp.error)
      tb_fail($sformatf("C1 was not snooped with an Error answer for %s", request.describe()));
    if (with_data != snoop.resp.data_transfer)
      tb_fail($sformatf("C1 answered %s with DataTransfer %0d", snoop.describe(),
                        snoop.resp.data_transfer));
    if (!request.is_write && request.last_beat_resp != RESP_SLVERR)
      tb_fail($sformatf("%s: the last R beat does not carry the snoop error", request.describe()));
    check_error_log(env, $sformatf("snoop error on %s", request.opcode.name()), ERR_SNOOP_RESPONSE,
                    1, int'(request.opcode), line_address(line), ADDR_LINE);
  endtask

  // C1 fills one filter set and C2 allocates one more line in it
  task automatic victim_error_case(sal_tb_env env, int set, bit with_data);
    sal_tb_request request;
    sal_tb_snoop   snoop;
    int            log_start;
    longint        start_edge;

    env.cluster[1].policy = SNOOP_POLICY_KEEP;
    for (int tag = 0; tag < SF_WAYS; tag++) begin
      request = env.cluster[1].make_request(OP_READ_SHARED, set_line(set, 16 + tag));
      env.transact(request);
      env.cluster[1].snoop_error_lines[set_line(set, 16 + tag)] = 1'b1;
    end
    holder_answers(env, 1, with_data);
    clear_error_log(env);
    log_start = env.cluster[1].snoop_log.size();

    request = env.cluster[2].make_request(OP_READ_SHARED, set_line(set, 16 + SF_WAYS));
    env.transact(request);
    start_edge = current_edge;
    do begin
      env.wait_edges(1);
      snoop = null;
      for (int index = log_start; index < env.cluster[1].snoop_log.size(); index++)
      if (env.cluster[1].snoop_log[index].op == SNP_CLEAN_INVALID)
        snoop = env.cluster[1].snoop_log[index];
      check_timeout(start_edge, 2000, "no victim snoop reached C1");
    end while (snoop == null || !snoop.cr_taken);
    if (!snoop.resp.error) tb_fail("the victim snoop was not answered with Error");
    env.cluster[1].snoop_error_lines.delete();

    check_error_log(env, $sformatf("victim snoop error, data %0d", with_data), ERR_SNOOP_RESPONSE,
                    1, int'(OP_CLEAN_INVALID), line_address(snoop.line), ADDR_LINE);
  endtask

  task automatic test_snoop_error_responses(sal_tb_env env);
    line_t line = 34'h0_F000;

    env.memory.fast = 1'b1;
    env.set_snoop_delay(1, 8);
    env.set_backpressure(70);
    start(env);
    for (int kind = SNOOPED_READ_SHARED; kind <= SNOOPED_WRITE_UNIQUE; kind++)
    for (int with_data = 0; with_data < 2; with_data++) begin
      snoop_error_case(env, snooped_request_e'(kind), with_data[0], line);
      line += 3;
    end
    victim_error_case(env, 101, 1'b1);
    victim_error_case(env, 203, 1'b0);
    env.finish();
  endtask

  // ==========================================================================
  // Error log: every kind, count, overflow and interrupt
  // ==========================================================================

  task automatic refuse(sal_tb_env env, check_e check, int port, line_t line, bit is_write,
                        int first_beat, int length, output sal_tb_request request);
    request = refused_request(check, port, line, 8'h60, length, is_write, first_beat);
    env.transact(request);
  endtask

  function automatic logic [39:0] request_address(sal_tb_request request);
    return addr_of(request.line, request.first_beat);
  endfunction

  task automatic test_error_log(sal_tb_env env);
    line_t         line = 34'h0_A000;
    sal_tb_request request;
    sal_tb_request sync;
    sal_tb_request second;
    sal_tb_request write;

    env.memory.fast = 1'b1;
    env.set_snoop_delay(1, 8);
    start(env);
    expect_register(env, REG_ERROR_INFO, '1, '0, "ERROR_INFO after reset");
    expect_register(env, REG_ERROR_COUNT, '1, '0, "ERROR_COUNT after reset");
    expect_register(env, REG_IRQ_STATUS, '1, '0, "IRQ_STATUS after reset");

    // Memory read error
    env.memory.read_error_lines[line] = 1'b1;
    request                           = env.cluster[0].make_request(OP_READ_SHARED, line);
    request.error_expected            = 1'b1;
    env.transact(request);
    check_error_log(env, "memory read error", ERR_MEM_READ, -1, -1, line_address(line), ADDR_LINE);
    if (apb_vif.irq !== 1'b0) tb_fail("interrupt raised while disabled");
    env.apb.write(REG_IRQ_ENABLE, 32'h1);
    env.wait_edges(3);
    if (apb_vif.irq !== 1'b1) tb_fail("interrupt not raised with status and enable set");

    // Request checks on AR and AW
    clear_error_log(env);
    env.wait_edges(3);
    if (apb_vif.irq !== 1'b0) tb_fail("interrupt still raised after its status was cleared");
    expect_register(env, REG_ERROR_COUNT, '1, 32'h0, "ERROR_COUNT after clear");

    refuse(env, CHECK_UNKNOWN_OPCODE, 0, line + 1, 1'b0, 0, 1, request);
    check_error_log(env, "unknown opcode", ERR_UNKNOWN_OPCODE, 0, int'(OP_UNKNOWN_READ),
                    request_address(request), ADDR_ALL);
    clear_error_log(env);
    refuse(env, CHECK_OPCODE_PORT, io_port(1), line + 2, 1'b0, 0, 1, request);
    check_error_log(env, "opcode on port", ERR_OPCODE_PORT, io_port(1), int'(OP_READ_SHARED),
                    request_address(request), ADDR_ALL);
    clear_error_log(env);
    refuse(env, CHECK_DOMAIN, 3, line + 3, 1'b0, 1, 1, request);
    check_error_log(env, "domain", ERR_DOMAIN, 3, int'(OP_READ_ONCE), request_address(request),
                    ADDR_ALL);
    clear_error_log(env);
    refuse(env, CHECK_BURST_FIXED, io_port(0), line + 4, 1'b0, 2, 1, request);
    check_error_log(env, "burst", ERR_BURST, io_port(0), int'(OP_READ_ONCE), request_address(request),
                    ADDR_ALL);
    clear_error_log(env);
    refuse(env, CHECK_SIZE, 1, line + 5, 1'b1, 3, 1, request);
    check_error_log(env, "size", ERR_SIZE, 1, int'(OP_WRITE_UNIQUE), request_address(request),
                    ADDR_ALL);
    clear_error_log(env);
    refuse(env, CHECK_LINE_CROSS, io_port(2), line + 6, 1'b0, 2, 3, request);
    check_error_log(env, "line crossing", ERR_LINE_CROSS, io_port(2), int'(OP_READ_ONCE),
                    request_address(request), ADDR_ALL);

    // Second Sync while C0 holds one open
    open_sync(env, sync);
    clear_error_log(env);
    request = refused_request(CHECK_SECOND_OUTSTANDING, 0, line + 7, 8'h61, 1, 1'b0);
    env.transact(request);
    check_error_log(env, "second Sync", ERR_SECOND_OUTSTANDING, 0, int'(OP_DVM_SYNC),
                    request_address(request), ADDR_ALL);
    close_sync(env, 1);

    // Coherent request from a cluster whose enable is clear
    set_enables(env, 4'b1011);
    clear_error_log(env);
    refuse(env, CHECK_CLUSTER_DISABLED, 2, line + 8, 1'b0, 0, 1, request);
    check_error_log(env, "cluster disabled", ERR_CLUSTER_DISABLED, 2, int'(OP_READ_ONCE),
                    request_address(request), ADDR_ALL);
    set_enables(env, '1);

    // Memory write error on a requester write
    clear_error_log(env);
    env.memory.write_error_lines[line+9] = 1'b1;
    write = new_request(io_port(0), OP_WRITE_NO_SNOOP, line + 9, 8'h62, 0, 3);
    fill_write(env, write);
    write.error_expected = 1'b1;
    env.transact(write);
    check_error_log(env, "memory write error", ERR_MEM_WRITE, -1, -1, line_address(line + 9),
                    ADDR_LINE);

    // Posted write of dirty data that ReadClean cannot take
    clear_error_log(env);
    env.cluster[1].policy = SNOOP_POLICY_PASS;
    make_unique(env, 1, line + 10, 1'b1);
    env.memory.write_error_lines[line+10] = 1'b1;
    request = env.cluster[0].make_request(OP_READ_CLEAN, line + 10);
    env.transact(request);
    check_error_log(env, "posted write error", ERR_POSTED_WRITE, -1, -1, line_address(line + 10),
                    ADDR_LINE);

    // Snoop response with Error
    clear_error_log(env);
    env.cluster[1].policy = SNOOP_POLICY_KEEP;
    make_unique(env, 1, line + 11, 1'b0);
    env.cluster[1].snoop_error_lines[line+11] = 1'b1;
    request = env.cluster[0].make_request(OP_READ_UNIQUE, line + 11);
    request.error_expected = 1'b1;
    env.transact(request);
    check_error_log(env, "snoop error", ERR_SNOOP_RESPONSE, 1, int'(OP_READ_UNIQUE),
                    line_address(line + 11), ADDR_LINE);

    // CR, CD and RACK with nothing outstanding
    clear_error_log(env);
    env.cluster[3].stray_cr = 1;
    env.wait_idle(2000);
    check_error_log(env, "unexpected CR", ERR_UNEXPECTED_CR, 3, -1, '0, ADDR_NONE);
    clear_error_log(env);
    env.cluster[3].stray_cd = 1;
    env.wait_idle(2000);
    check_error_log(env, "unexpected CD", ERR_UNEXPECTED_CD, 3, -1, '0, ADDR_NONE);
    clear_error_log(env);
    env.cluster[2].stray_rack = 1;
    env.wait_edges(8);
    check_error_log(env, "unexpected RACK", ERR_UNEXPECTED_ACK, 2, -1, '0, ADDR_NONE);

    // DVM Complete with no Sync waiting
    clear_error_log(env);
    request                = new_request(2, OP_DVM_COMPLETE, '0, 8'h63, 0, 0);
    request.error_expected = 1'b1;
    env.transact(request);
    check_error_log(env, "DVM Complete without a Sync", ERR_UNEXPECTED_ACK, 2, -1, '0, ADDR_NONE);

    // A second error keeps the first, sets overflow and counts
    clear_error_log(env);
    refuse(env, CHECK_UNKNOWN_OPCODE, 1, line + 12, 1'b1, 0, 1, request);
    refuse(env, CHECK_BURST_WRAP, io_port(1), line + 13, 1'b0, 0, 1, second);
    check_error_log(env, "two errors", ERR_UNKNOWN_OPCODE, 1, int'(OP_UNKNOWN_WRITE),
                    request_address(request), ADDR_ALL, 2, 1'b1);
    if (apb_vif.irq !== 1'b1) tb_fail("interrupt not raised after two errors");
    clear_error_log(env);
    env.wait_edges(3);
    expect_register(env, REG_ERROR_INFO, '1, '0, "ERROR_INFO after the last clear");
    if (apb_vif.irq !== 1'b0) tb_fail("interrupt still raised after the last clear");
    env.finish();
  endtask

  // ==========================================================================
  // DVM messages and Syncs from every cluster
  // ==========================================================================

  class sal_dvm_record;
    sal_tb_request request;
    int            origin;
    sal_tb_snoop   target_snoop  [NUM_CLUSTERS];
    longint        target_done   [NUM_CLUSTERS];
    int            completes;
    longint        complete_valid;
  endclass

  class sal_dvm_traffic;
    sal_tb_env     env;
    sal_tb_rng     rng;
    bit            enable       [NUM_CLUSTERS];
    int            issued       [NUM_CLUSTERS];
    int unsigned   serial;

    // Each DVM request carries a tag in its address, which its snoops repeat
    sal_dvm_record records      [      line_t];
    line_t         open_sync    [         int];
    sal_tb_snoop   closing      [         int];

    // Per target, Syncs in AC order awaiting its DVM Complete, and the DVM
    // Completes its model queued, in AR order
    line_t         waiting      [NUM_CLUSTERS][$];
    sal_tb_request completions  [NUM_CLUSTERS][$];
    bit            tracked      [ int unsigned];
    int            log_position [NUM_CLUSTERS];

    // Drain window of one cluster
    int            drain_cluster                = -1;
    longint        disable_edge                 = -1;
    longint        drained_edge                 = -1;
    longint        enabled_edge                 = -1;

    function new(sal_tb_env env);
      this.env = env;
      this.rng = new(env.seed, 300);
    endfunction

    function bit [7:0] free_dvm_id(int cluster);
      for (int id = 'h40; id < 'h60; id++) begin
        bit used = 1'b0;
        foreach (env.cluster[cluster].ar_queue[index])
        if (env.cluster[cluster].ar_queue[index].id == 8'(id)) used = 1'b1;
        foreach (env.cluster[cluster].reads[index])
        if (env.cluster[cluster].reads[index].id == 8'(id)) used = 1'b1;
        if (!used) return 8'(id);
      end
      return 8'h0;
    endfunction

    function int dvm_count(int cluster);
      int count = 0;
      foreach (env.cluster[cluster].ar_queue[index])
      if (env.cluster[cluster].ar_queue[index].opcode inside {OP_DVM_MESSAGE, OP_DVM_SYNC})
        count++;
      foreach (env.cluster[cluster].reads[index])
      if (env.cluster[cluster].reads[index].opcode inside {OP_DVM_MESSAGE, OP_DVM_SYNC}) count++;
      return count;
    endfunction

    // A new Sync goes out in the cycle after the CR to the previous DVM Complete
    function void generate_requests(int cluster);
      sal_tb_request request;
      sal_dvm_record record;
      sal_opcode_e   opcode;
      bit     [7:0]  id;
      line_t         tag;

      if (!enable[cluster] || dvm_count(cluster) >= 4) return;
      opcode = rng.chance(40) ? OP_DVM_SYNC : OP_DVM_MESSAGE;
      if (opcode == OP_DVM_SYNC && open_sync.exists(cluster)) opcode = OP_DVM_MESSAGE;
      if (opcode == OP_DVM_MESSAGE && !rng.chance(60)) return;
      id = free_dvm_id(cluster);
      if (id == 0) return;
      tag            = line_t'(cluster) << 24 | line_t'(++serial);
      request        = new_request(cluster, opcode, tag, id, 0, 0);
      record         = new();
      record.request = request;
      record.origin  = cluster;
      records[tag]   = record;
      env.cluster[cluster].submit(request);
      if (opcode == OP_DVM_SYNC) open_sync[cluster] = tag;
      issued[cluster]++;
    endfunction

    function void collect(int cluster);
      sal_tb_cluster model = env.cluster[cluster];

      // Snoops from their AC handshake on
      while (log_position[cluster] < model.snoop_log.size()) begin
        sal_tb_snoop snoop = model.snoop_log[log_position[cluster]++];
        if (snoop.op == SNP_DVM_COMPLETE) complete_sync(cluster, snoop);
        else if (snoop.op inside {SNP_DVM_MESSAGE, SNP_DVM_SYNC}) target_snoop(cluster, snoop);
      end
      if (closing.exists(cluster) && closing[cluster].cr_taken) begin
        closing.delete(cluster);
        open_sync.delete(cluster);
      end

      // Each DVM Complete finishes the oldest Sync this target was sent
      foreach (model.ar_queue[index]) begin
        sal_tb_request request = model.ar_queue[index];
        if (request.opcode != OP_DVM_COMPLETE || tracked.exists(request.serial)) continue;
        tracked[request.serial] = 1'b1;
        completions[cluster].push_back(request);
      end
      while (completions[cluster].size() != 0 && completions[cluster][0].issued) begin
        sal_tb_request request = completions[cluster].pop_front();
        line_t         tag;
        if (waiting[cluster].size() == 0)
          tb_fail($sformatf("C%0d sent DVM Complete with no Sync received", cluster));
        tag = waiting[cluster].pop_front();
        records[tag].target_done[cluster] = request.issue_edge;
      end
    endfunction

    function void target_snoop(int cluster, sal_tb_snoop snoop);
      line_t         tag = snoop.line;
      sal_dvm_record record;

      if (!records.exists(tag))
        tb_fail($sformatf("C%0d got %s with an unknown payload", cluster, snoop.describe()));
      record = records[tag];
      if (record.origin == cluster)
        tb_fail($sformatf("C%0d got its own DVM request back: %s", cluster, snoop.describe()));
      if (record.target_snoop[cluster] != null)
        tb_fail($sformatf("C%0d got %s twice", cluster, snoop.describe()));
      if ((snoop.op == SNP_DVM_SYNC) != (record.request.opcode == OP_DVM_SYNC))
        tb_fail($sformatf("%s forwarded as %s", record.request.describe(), snoop.op.name()));
      if (cluster == drain_cluster && drained_edge >= 0 && snoop.valid_edge > drained_edge &&
          (enabled_edge < 0 || snoop.valid_edge <= enabled_edge))
        tb_fail($sformatf("C%0d got %s after it drained", cluster, snoop.describe()));
      record.target_snoop[cluster] = snoop;
      if (snoop.op == SNP_DVM_SYNC) waiting[cluster].push_back(tag);
    endfunction

    function void complete_sync(int cluster, sal_tb_snoop snoop);
      sal_dvm_record record;
      if (!open_sync.exists(cluster) || closing.exists(cluster))
        tb_fail($sformatf("C%0d got DVM Complete with no Sync open", cluster));
      record = records[open_sync[cluster]];
      record.completes++;
      record.complete_valid = snoop.valid_edge;
      closing[cluster]      = snoop;
    endfunction

    task run();
      forever begin
        @(posedge sys_vif.i_clk);
        #2;
        for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
          collect(cluster);
          generate_requests(cluster);
        end
      end
    endtask

    function bit pending();
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
        if (open_sync.exists(cluster) || completions[cluster].size() != 0) return 1'b1;
        if (dvm_count(cluster) != 0) return 1'b1;
      end
      return 1'b0;
    endfunction

    // The drained cluster may or may not be a target of requests that ran
    // while it left or rejoined the domain
    function bit target_required(sal_dvm_record record, int cluster);
      if (cluster == record.origin) return 1'b0;
      if (cluster != drain_cluster) return 1'b1;
      return record.request.done_edge < disable_edge ||
             (enabled_edge >= 0 && record.request.issue_edge > enabled_edge + 4);
    endfunction

    function void final_check();
      int syncs = 0;
      int messages = 0;

      foreach (records[tag]) begin
        sal_dvm_record record = records[tag];
        sal_tb_request request = record.request;

        if (request.opcode == OP_DVM_SYNC) syncs++;
        else messages++;
        if (!request.done || request.read_resp.resp != RESP_OKAY)
          tb_fail($sformatf("%s did not complete with OKAY", request.describe()));
        for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
          sal_tb_snoop snoop = record.target_snoop[cluster];
          if (snoop == null) begin
            if (target_required(record, cluster))
              tb_fail($sformatf("%s never reached C%0d", request.describe(), cluster));
            continue;
          end
          if (request.first_response_edge <= snoop.cr_edge)
            tb_fail($sformatf("%s answered before the CR of C%0d", request.describe(), cluster));
          if (request.opcode == OP_DVM_SYNC &&
              (record.target_done[cluster] <= 0 ||
               record.target_done[cluster] >= record.complete_valid))
            tb_fail($sformatf(
                    "%s completed before the DVM Complete of C%0d", request.describe(), cluster));
        end
        if (request.opcode == OP_DVM_SYNC && record.completes != 1)
          tb_fail($sformatf(
                  "%s got %0d DVM Complete snoops", request.describe(), record.completes));
      end
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      if (waiting[cluster].size() != 0)
        tb_fail($sformatf("C%0d never completed %0d Syncs", cluster, waiting[cluster].size()));
      tb_note($sformatf("DVM: %0d Syncs and %0d messages checked", syncs, messages));
    endfunction
  endclass

  task automatic test_dvm_random(sal_tb_env env);
    sal_dvm_traffic            traffic = new(env);
    int                        drain = 2;
    logic [APB_DATA_WIDTH-1:0] value;
    longint                    start_edge;

    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].snoop_delay_min  = 1;
      env.cluster[cluster].snoop_delay_max  = 8 + 8 * cluster;
      env.cluster[cluster].ack_delay_min    = 0;
      env.cluster[cluster].ack_delay_max    = 2 + 2 * cluster;
      env.cluster[cluster].ar_valid_percent = 30 + 20 * cluster;
      env.cluster[cluster].ac_ready_percent = 60 + 10 * cluster;
      env.cluster[cluster].r_ready_percent  = 70;
    end
    start(env);
    fork
      traffic.run();
    join_none
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) traffic.enable[cluster] = 1'b1;
    while (traffic.issued[0] + traffic.issued[1] + traffic.issued[3] < 150) env.wait_edges(10);

    // One cluster drains out of the domain and comes back. Its requests must
    // be answered first, because one taken but not yet admitted when the
    // enable clears is refused. Its last Sync may still wait for DVM Complete.
    traffic.drain_cluster = drain;
    traffic.enable[drain] = 1'b0;
    while (traffic.dvm_count(drain) != 0) env.wait_edges(1);
    traffic.disable_edge = current_edge;
    set_enables(env, ~(4'b1 << drain));
    start_edge = current_edge;
    do begin
      env.apb.read(REG_DRAINED, value);
      check_timeout(start_edge, 5000, $sformatf("C%0d did not drain", drain));
    end while (!value[drain]);
    traffic.drained_edge = current_edge;
    tb_note($sformatf("C%0d drained after %0d cycles", drain, current_edge - start_edge));
    env.wait_edges(1500);
    set_enables(env, '1);
    traffic.enabled_edge  = current_edge;
    traffic.enable[drain] = 1'b1;

    while (traffic.issued[0] + traffic.issued[1] + traffic.issued[3] < 400) env.wait_edges(10);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) traffic.enable[cluster] = 1'b0;
    start_edge = current_edge;
    while (env.busy() || traffic.pending()) begin
      env.wait_edges(10);
      if (current_edge - start_edge > 20000) begin
        env.report_outstanding();
        tb_fail("DVM traffic did not drain");
      end
    end
    env.wait_edges(20);
    traffic.final_check();
    env.finish();
  endtask

  // ==========================================================================
  // Read bandwidth with writebacks on one line in eight
  // ==========================================================================

  task automatic test_bandwidth_with_writebacks(sal_tb_env env);
    real bandwidth;

    env.memory.fast             = 1'b1;
    env.memory.fast_latency_min = 16;
    env.memory.fast_latency_max = 32;
    env.set_snoop_delay(1, 8);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].keep_snoop_log          = 1'b0;
      env.cluster[cluster].ack_delay_max           = 2;
      env.cluster[cluster].stream_writeback_period = 8;
      env.cluster[cluster].stream_reader           = env.cluster[(cluster+1)%NUM_CLUSTERS];
    end
    start(env);
    stream_bandwidth(env, 5, 1'b0, 1'b0, bandwidth);
    $display("BANDWIDTH writebacks=%0d%% target=%0d%% (make test)", int'(bandwidth * 100.0),
             BANDWIDTH_TARGET_PERCENT);
    if (bandwidth * 100.0 < real'(BANDWIDTH_TARGET_PERCENT))
      tb_fail("read bandwidth with writebacks below 90% of both memory ports");
    env.finish();
  endtask

  // ==========================================================================
  // I/O requests held by the per-line limit
  // ==========================================================================

  // Each I/O port puts three ReadOnce requests on one line, past the per-line
  // limit, so its later ones are held at the ingress. Two clusters hold the
  // line clean with no data to give, so every ReadOnce takes two snoop rounds
  // and a memory read. All four clusters join the line while the I/O
  // requests are held.
  // ==========================================================================
  // Several errors of one source in one cycle
  // ==========================================================================

  // Cycles for the count to settle after it first reaches the expected value
  localparam int ERROR_SETTLE = 40;

  // Any one of the errors may be logged, and the count holds all of them
  task automatic expect_error_count(sal_tb_env env, int unsigned count, sal_error_kind_e kinds[$],
                                    string what);
    error_log_t log;
    bit         kind_allowed = 1'b0;

    wait_error_logged(env, count, what);
    env.wait_edges(ERROR_SETTLE);
    read_error_log(env, log);
    tb_note($sformatf(
            "%s: valid %0d overflow %0d kind %0d port %0d count %0d",
            what,
            log.valid,
            log.overflow,
            log.kind,
            log.port,
            log.count
            ));
    foreach (kinds[index]) if (log.kind == kinds[index]) kind_allowed = 1'b1;
    if (!log.valid || !kind_allowed)
      tb_fail($sformatf("%s: log valid %0d kind %0d", what, log.valid, log.kind));
    if (log.count != count || !log.overflow || !log.irq_status)
      tb_fail($sformatf(
              "%s: ERROR_COUNT %0d overflow %0d interrupt %0d, expected %0d, 1 and 1",
              what,
              log.count,
              log.overflow,
              log.irq_status,
              count
              ));
  endtask

  // Stray CR and CD repeat from every cluster, several holders answer the
  // snoops of one request with Error, three clusters answer DVM snoops with
  // Error, and every cluster sends a stray RACK and WACK at once
  task automatic test_error_count_every_event(sal_tb_env env);
    line_t         line = 34'h0_E500;
    sal_tb_request message;
    sal_tb_request request;

    env.memory.fast = 1'b1;
    start(env);
    env.transact(env.cluster[3].make_request(OP_READ_SHARED, 34'h0_E400));
    clear_error_log(env);

    // Two stray CRs and two stray CDs from every cluster
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].stray_cr = 2;
      env.cluster[cluster].stray_cd = 2;
    end
    expect_error_count(env, 4 * NUM_CLUSTERS, '{ERR_UNEXPECTED_CR, ERR_UNEXPECTED_CD},
                       "two stray CRs and two stray CDs from every cluster");
    clear_error_log(env);

    // ReadUnique snoops three holders, each of which answers with Error
    for (int cluster = 1; cluster < NUM_CLUSTERS; cluster++) begin
      env.transact(env.cluster[cluster].make_request(OP_READ_SHARED, line));
    end
    clear_error_log(env);
    for (int cluster = 1; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].snoop_error_lines[line] = 1'b1;
    end
    request = env.cluster[0].make_request(OP_READ_UNIQUE, line);
    request.error_expected = 1'b1;
    env.transact(request);
    check_error_log(env, "three holders answer ReadUnique with Error", ERR_SNOOP_RESPONSE, -1,
                    int'(OP_READ_UNIQUE), line_address(line), ADDR_LINE, NUM_CLUSTERS - 1, 1'b1);
    clear_error_log(env);

    // ReadShared snoops one of two holders, then the other, and both answer
    // without data and with Error
    for (int cluster = 1; cluster < 3; cluster++) begin
      env.transact(env.cluster[cluster].make_request(OP_READ_SHARED, line + 1));
      holder_answers(env, cluster, 1'b0);
    end
    clear_error_log(env);
    for (int cluster = 1; cluster < 3; cluster++) begin
      env.cluster[cluster].snoop_error_lines[line+1] = 1'b1;
    end
    request = env.cluster[0].make_request(OP_READ_SHARED, line + 1);
    request.error_expected = 1'b1;
    env.transact(request);
    check_error_log(env, "two holders answer ReadShared in turn with Error", ERR_SNOOP_RESPONSE,
                    -1, int'(OP_READ_SHARED), line_address(line + 1), ADDR_LINE, 2, 1'b1);
    clear_error_log(env);

    // DVM snoop errors from every other cluster
    env.set_snoop_delay(1, 1);
    for (int cluster = 1; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].dvm_error_answers = 1;
    end
    message = new_request(0, OP_DVM_MESSAGE, 34'h0_0DB0, 8'h64, 0, 0);
    message.error_expected = 1'b1;
    env.transact(message);
    expect_error_count(env, NUM_CLUSTERS - 1, '{ERR_SNOOP_RESPONSE},
                       "DVM snoop errors from every other cluster");
    clear_error_log(env);

    // Stray RACK and WACK from every cluster
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].stray_rack = 1;
      env.cluster[cluster].stray_wack = 1;
    end
    expect_error_count(env, 2 * NUM_CLUSTERS, '{ERR_UNEXPECTED_ACK},
                       "stray RACK and WACK from every cluster");
    clear_error_log(env);
    env.finish();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_error_test(input string name, input sal_tb_env env, output bit found);
    found = 1'b1;
    case (name)
      "error_read_lengths":        test_error_read_lengths(env);
      "error_write_drain":         test_error_write_drain(env);
      "snoop_error_responses":     test_snoop_error_responses(env);
      "error_log":                 test_error_log(env);
      "dvm_random":                test_dvm_random(env);
      "bandwidth_with_writebacks": test_bandwidth_with_writebacks(env);
      "error_count_every_event":   test_error_count_every_event(env);
      default:                     found = 1'b0;
    endcase
  endtask

endpackage
