// ============================================================================
// sal_tb_requester.svh : AR, R, AW, W and B side of a requester
// ============================================================================

class sal_tb_requester;
  sal_tb_env     env;
  sal_tb_rng     rng;
  int            port;
  string         name;

  // Backpressure and pacing
  int            r_ready_percent             = 100;
  int            b_ready_percent             = 100;
  int            ar_valid_percent            = 100;
  int            aw_valid_percent            = 100;
  int            w_valid_percent             = 100;
  int            w_early_percent             = 0;

  // Requests waiting for their address handshake, and W beats in AW order
  sal_tb_request ar_queue               [$];
  sal_tb_request aw_queue               [$];
  sal_tb_request w_queue                [$];
  int            w_beat;

  // Accepted and not yet answered
  sal_tb_request reads                  [$];
  sal_tb_request writes                 [$];
  sal_tb_request current_read;
  longint        r_valid_since               = -1;

  int unsigned   issued_count;
  int unsigned   completed_count;
  int unsigned   error_responses;

  // Completion from the handshake and from the first VALID
  longint        max_completion;
  string         max_completion_request;
  longint        max_from_valid;
  string         max_from_valid_request;
  bit            keep_done;
  sal_tb_request done_log               [$];

  // Requests handshaken at the latest address handshake of the port
  sal_tb_request last_taken             [$];

  // Streams of whole-line reads to lines used once
  bit            stream_enable;
  line_t         stream_next;
  int            stream_outstanding          = 8;

  function new(sal_tb_env env, int port, bit [63:0] seed);
    this.env  = env;
    this.port = port;
    this.name = port_name(port);
    this.rng  = new(seed, port);
  endfunction

  virtual function void reset();
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    reads.delete();
    writes.delete();
    last_taken.delete();
    w_beat        = 0;
    current_read  = null;
    r_valid_since = -1;
  endfunction

  function void set_backpressure(int ready_percent);
    r_ready_percent = ready_percent;
    b_ready_percent = ready_percent;
  endfunction

  // ==========================================================================
  // Submission
  // ==========================================================================

  virtual function void submit(sal_tb_request request);
    request.submit_edge = current_edge;
    if (request.is_write) begin
      aw_queue.push_back(request);
      request.w_early = rng.chance(w_early_percent);
      if (request.has_w_data()) w_queue.push_back(request);
    end else begin
      ar_queue.push_back(request);
    end
  endfunction

  // An ID that no outstanding request of the port uses, or -1
  function int free_id(int id_count);
    int start = int'(rng.below(id_count));
    for (int offset = 0; offset < id_count; offset++) begin
      int id = (start + offset) % id_count;
      bit used = 1'b0;
      foreach (ar_queue[index]) if (ar_queue[index].id == 8'(id)) used = 1'b1;
      foreach (aw_queue[index]) if (aw_queue[index].id == 8'(id)) used = 1'b1;
      foreach (reads[index]) if (reads[index].id == 8'(id)) used = 1'b1;
      foreach (writes[index]) if (writes[index].id == 8'(id)) used = 1'b1;
      if (!used) return id;
    end
    return -1;
  endfunction

  // A queued or outstanding line read of the port that uses the ID
  function bit line_read_uses(bit [7:0] id);
    foreach (ar_queue[index])
    if (ar_queue[index].id == id && !is_mbd_op(ar_queue[index].opcode)) return 1'b1;
    foreach (reads[index])
    if (reads[index].id == id && !is_mbd_op(reads[index].opcode)) return 1'b1;
    return 1'b0;
  endfunction

  function bit line_write_uses(bit [7:0] id);
    foreach (aw_queue[index])
    if (aw_queue[index].id == id && !is_mbd_op(aw_queue[index].opcode)) return 1'b1;
    foreach (writes[index])
    if (writes[index].id == id && !is_mbd_op(writes[index].opcode)) return 1'b1;
    return 1'b0;
  endfunction

  function int outstanding();
    return ar_queue.size() + aw_queue.size() + reads.size() + writes.size();
  endfunction

  virtual function bit busy();
    return outstanding() != 0;
  endfunction

  // ==========================================================================
  // Hooks for the cluster and I/O models
  // ==========================================================================

  virtual function void on_issue(sal_tb_request request);
  endfunction

  virtual function void on_read_done(sal_tb_request request);
  endfunction

  virtual function void on_write_done(sal_tb_request request);
  endfunction

  virtual function int expected_read_beats(sal_tb_request request, sal_r_t first);
    return request.read_beats();
  endfunction

  // ==========================================================================
  // Edge sampling
  // ==========================================================================

  virtual function void sample ();
    virtual sal_tb_port_if port_if = port_vif[port];

    if (port_if.ar_valid_q && port_if.ar_ready_q) address_taken(ar_queue.pop_front());
    if (port_if.aw_valid_q && port_if.aw_ready_q) address_taken(aw_queue.pop_front());
    if (port_if.w_valid_q && port_if.w_ready_q) w_beat_taken();

    if (port_if.r_valid_q && r_valid_since < 0) r_valid_since = current_edge;
    if (port_if.r_valid_q && port_if.r_ready_q) read_beat(port_if.r_q);
    if (port_if.b_valid_q) b_offered(port_if.b_q);
    if (port_if.b_valid_q && port_if.b_ready_q) write_response(port_if.b_q);
  endfunction

  // First B VALID of the oldest write with the ID
  function void b_offered(sal_b_t b);
    foreach (writes[index])
    if (writes[index].id == b.id) begin
      if (writes[index].first_b_valid_edge < 0) writes[index].first_b_valid_edge = current_edge;
      return;
    end
  endfunction

  function void address_taken(sal_tb_request request);
    if (last_taken.size() != 0 && last_taken[0].issue_edge != current_edge) last_taken.delete();
    last_taken.push_back(request);
    request.issued     = 1'b1;
    request.issue_edge = current_edge;
    issued_count++;
    tb_trace($sformatf("issue %s", request.describe()));
    check_dvm_id(request);
    if (request.is_write) writes.push_back(request);
    else reads.push_back(request);
    if (request.is_write) passed_by(request, ar_queue);
    else passed_by(request, aw_queue);
    on_issue(request);
  endfunction

  // Requester rule 9: barrier and DVM responses are not ordered with line
  // requests, so the two never share an ID on one channel while outstanding.
  function void check_dvm_id(sal_tb_request request);
    sal_tb_request open[$] = request.is_write ? writes : reads;
    foreach (open[index])
    if (open[index].id == request.id && is_mbd_op(open[index].opcode) != is_mbd_op(request.opcode))
      tb_fail($sformatf(
              "%s: %s shares its ID with outstanding %s",
              name,
              request.describe(),
              open[index].describe()
              ));
  endfunction

  function void w_beat_taken();
    sal_tb_request request = w_queue[0];
    w_beat++;
    if (w_beat == request.write_beats()) begin
      request.w_sent      = 1'b1;
      request.w_done_edge = current_edge;
      void'(w_queue.pop_front());
      w_beat = 0;
    end
  endfunction

  function void read_beat(sal_r_t r);
    sal_tb_request request = current_read;
    int            beat;

    if (request == null) begin
      foreach (reads[index])
      if (reads[index].id == r.id) begin
        request = reads[index];
        break;
      end
      if (request == null)
        tb_fail($sformatf("%s: R beat with ID 0x%0h matches no outstanding read", name, r.id));
      request.first_response_edge = current_edge;
      request.first_r_valid_edge  = r_valid_since;
      request.read_resp           = r.resp;
    end else if (r.id != request.id) begin
      tb_fail($sformatf(
              "%s: R beat with ID 0x%0h inside the burst of %s", name, r.id, request.describe()));
    end
    r_valid_since = -1;

    // IsShared and PassDirty hold for the burst, an error may first show late
    if (r.resp.is_shared != request.read_resp.is_shared ||
        r.resp.pass_dirty != request.read_resp.pass_dirty)
      tb_fail($sformatf(
              "%s: IsShared or PassDirty changed within the burst of %s", name, request.describe()
              ));
    if (!(r.resp.resp inside {RESP_OKAY, RESP_SLVERR}))
      tb_fail($sformatf("%s: %s on R", name, r.resp.resp.name()));
    if (r.resp.resp != RESP_OKAY) request.read_resp.resp = r.resp.resp;
    if (request.rejected && r.resp.resp != RESP_SLVERR)
      tb_fail($sformatf("%s: R beat %0d of refused %s without SLVERR", name,
                        request.beats_received + 1, request.describe()));

    beat = request.first_beat + request.beats_received;
    if (beat < BEATS_PER_LINE) request.read_data[beat*DATA_WIDTH+:DATA_WIDTH] = r.data;
    request.beats_received++;
    if (r.last != (request.beats_received == expected_read_beats(request, r)))
      tb_fail($sformatf(
              "%s: RLAST on beat %0d of %s", name, request.beats_received, request.describe()));
    if (!r.last) begin
      current_read = request;
      return;
    end
    request.last_beat_resp = r.resp.resp;

    current_read = null;
    foreach (reads[index])
    if (reads[index] == request) begin
      reads.delete(index);
      break;
    end
    finish(request);
    check_resp(request, request.read_resp.resp);
    on_read_done(request);
  endfunction

  function void write_response(sal_b_t b);
    sal_tb_request request;

    foreach (writes[index])
    if (writes[index].id == b.id) begin
      request = writes[index];
      writes.delete(index);
      break;
    end
    if (request == null)
      tb_fail($sformatf("%s: B with ID 0x%0h matches no outstanding write", name, b.id));
    if (!(b.resp inside {RESP_OKAY, RESP_SLVERR}))
      tb_fail($sformatf("%s: %s on B", name, b.resp.name()));
    if (request.has_w_data() && !request.w_sent)
      tb_fail($sformatf("%s: B before the last W beat of %s", name, request.describe()));
    request.first_response_edge = current_edge;
    request.write_resp          = b.resp;
    finish(request);
    check_resp(request, b.resp);
    on_write_done(request);
  endfunction

  function void finish(sal_tb_request request);
    tb_trace($sformatf(
             "done %s resp 0x%0h",
             request.describe(),
             request.is_write ? 4'(request.write_resp) : 4'(request.read_resp)
             ));
    request.done      = 1'b1;
    request.done_edge = current_edge;
    if (request.done_edge - request.issue_edge > max_completion) begin
      max_completion         = request.done_edge - request.issue_edge;
      max_completion_request = request.describe();
    end
    if (request.done_edge - request.addr_valid_edge > max_from_valid) begin
      max_from_valid         = request.done_edge - request.addr_valid_edge;
      max_from_valid_request = request.describe();
    end
    if (keep_done) done_log.push_back(request);
    completed_count++;
    env.progress();
  endfunction

  // A request with response_free may get either response, and its test judges it
  function void check_resp(sal_tb_request request, sal_resp_e resp);
    if (resp != RESP_OKAY) error_responses++;
    if (request.response_free) return;
    if (resp != RESP_OKAY && !request.error_expected)
      tb_fail($sformatf("%s: %s response to %s", name, resp.name(), request.describe()));
    if (resp == RESP_OKAY && request.error_expected)
      tb_fail($sformatf("%s: OKAY response to %s, an error was expected", name, request.describe()
              ));
  endfunction

  // ==========================================================================
  // First VALID
  // ==========================================================================

  // VALID driven now is sampled at the next edge. Only I/O requests can be
  // held by rule R6, so a cluster request always ranks 0. The rank adds the
  // earlier requests of the port to the line, or the rank of the request in
  // the address register ahead of this one, whichever chain is longer.
  function void first_valid(sal_tb_request request);
    bit has_line = !is_mbd_op(request.opcode);

    request.addr_valid_edge = current_edge + 1;
    request.line_ahead      = 0;
    request.hold_rank       = 0;
    if (port < NUM_CLUSTERS) return;

    // Earlier requests to the line
    if (has_line) begin
      foreach (reads[index])
      if (reads[index].line == request.line && !is_mbd_op(reads[index].opcode))
        request.line_ahead++;
      foreach (writes[index])
      if (writes[index].line == request.line && !is_mbd_op(writes[index].opcode))
        request.line_ahead++;
    end

    // The address register and the hold register
    request.hold_rank = request.line_ahead;
    foreach (last_taken[index]) if (!last_taken[index].done) rank_behind(request, last_taken[index]);
  endfunction

  function void rank_behind(sal_tb_request request, sal_tb_request ahead);
    bit same_line = !is_mbd_op(request.opcode) && !is_mbd_op(ahead.opcode) &&
        ahead.line == request.line;
    int rank = ahead.hold_rank + (same_line ? 1 : request.line_ahead);
    if (rank > request.hold_rank) request.hold_rank = rank;
  endfunction

  // A request of the other channel handshaken while this one waits goes
  // ahead of it, which is how the AW of a pair waits behind its AR
  function void passed_by(sal_tb_request taken, ref sal_tb_request other_queue[$]);
    sal_tb_request waiting;
    if (port < NUM_CLUSTERS || other_queue.size() == 0) return;
    waiting = other_queue[0];
    if (waiting == null || waiting.addr_valid_edge < 0 || waiting.addr_valid_edge > current_edge)
      return;
    if (!is_mbd_op(waiting.opcode) && !is_mbd_op(taken.opcode) && waiting.line == taken.line) begin
      waiting.line_ahead++;
      if (waiting.line_ahead > waiting.hold_rank) waiting.hold_rank = waiting.line_ahead;
    end
    rank_behind(waiting, taken);
  endfunction

  // ==========================================================================
  // Drive
  // ==========================================================================

  // The response is seen in the sample of this cycle, so a request behind
  // it is first presented in the cycle after that handshake
  function bit waits_for_response(sal_tb_request request);
    return request.follows != null && !request.follows.done;
  endfunction

  function sal_addr_chan_t address_of(sal_tb_request request);
    sal_addr_chan_t chan;
    chan        = '0;
    chan.id     = request.id;
    chan.addr   = addr_of(request.line, request.first_beat);
    chan.len    = 8'(request.address_beats() - 1);
    chan.size   = request.size;
    chan.burst  = request.burst;
    chan.opcode = request.opcode;
    chan.domain = request.domain;
    return chan;
  endfunction

  virtual function void drive();
    virtual sal_tb_port_if port_if = port_vif[port];
    sal_w_t                w;
    bit                    ar_presented;
    bit                    ar_held_back;
    bit                    aw_presented;
    bit                    aw_held_back;
    bit                    w_held;
    bit                    w_open;

    // AR and AW hold their request until the handshake
    port_if.ar_valid = 1'b0;
    port_if.ar       = '0;
    ar_presented     = ar_queue.size() != 0 && ar_queue[0].addr_valid_edge >= 0;
    ar_held_back     = ar_queue.size() != 0 && !ar_presented && waits_for_response(ar_queue[0]);
    if (ar_queue.size() != 0 && !ar_held_back && (ar_presented || rng.chance(ar_valid_percent)))
    begin
      if (ar_queue[0].addr_valid_edge < 0) first_valid(ar_queue[0]);
      port_if.ar_valid = 1'b1;
      port_if.ar       = address_of(ar_queue[0]);
    end

    port_if.aw_valid = 1'b0;
    port_if.aw       = '0;
    aw_presented     = aw_queue.size() != 0 && aw_queue[0].addr_valid_edge >= 0;
    aw_held_back     = aw_queue.size() != 0 && !aw_presented && aw_queue[0].aw_after_w &&
                       !aw_queue[0].w_sent && current_edge < aw_queue[0].submit_edge + 64;
    if (aw_queue.size() != 0 && !aw_presented && waits_for_response(aw_queue[0]))
      aw_held_back = 1'b1;
    if (aw_queue.size() != 0 && !aw_held_back && (aw_presented || rng.chance(aw_valid_percent)))
    begin
      if (aw_queue[0].addr_valid_edge < 0) first_valid(aw_queue[0]);
      port_if.aw_valid = 1'b1;
      port_if.aw       = address_of(aw_queue[0]);
    end

    // W beats follow their AW from the cycle it is first presented, or go first
    port_if.w_valid = 1'b0;
    w = '0;
    w_held = port_if.w_valid_q && !port_if.w_ready_q;
    w_open = w_queue.size() != 0 && (w_queue[0].addr_valid_edge >= 0 || w_queue[0].w_early ||
                                     w_queue[0].aw_after_w);
    if (w_open && w_queue[0].w_delay > 0)
      w_open = w_queue[0].issued && current_edge >= w_queue[0].issue_edge + longint'(w_queue[0].w_delay);
    if (w_open && (w_held || rng.chance(w_valid_percent))) begin
      sal_tb_request request = w_queue[0];
      int            beat = (request.first_beat + w_beat) % BEATS_PER_LINE;
      port_if.w_valid = 1'b1;
      w.data          = beat_of(request.write_data, beat);
      w.strb          = request.write_strobe[beat*STRB_WIDTH+:STRB_WIDTH];
      w.last          = w_beat == request.write_beats() - 1;
    end
    port_if.w       = w;

    port_if.r_ready = rng.chance(r_ready_percent);
    port_if.b_ready = rng.chance(b_ready_percent);
  endfunction

  virtual function void drive_idle();
    virtual sal_tb_port_if port_if = port_vif[port];
    port_if.ar_valid = 1'b0;
    port_if.ar       = '0;
    port_if.aw_valid = 1'b0;
    port_if.aw       = '0;
    port_if.w_valid  = 1'b0;
    port_if.w        = '0;
    port_if.r_ready  = 1'b0;
    port_if.b_ready  = 1'b0;
    port_if.ac_ready = 1'b0;
    port_if.cr_valid = 1'b0;
    port_if.cr       = '0;
    port_if.cd_valid = 1'b0;
    port_if.cd       = '0;
    port_if.rack     = 1'b0;
    port_if.wack     = 1'b0;
  endfunction

  // ==========================================================================
  // Reporting
  // ==========================================================================

  virtual function void report_outstanding();
    foreach (ar_queue[index]) tb_note({"  waiting on AR: ", ar_queue[index].describe()});
    foreach (aw_queue[index]) tb_note({"  waiting on AW: ", aw_queue[index].describe()});
    foreach (reads[index]) tb_note({"  read outstanding: ", reads[index].describe()});
    foreach (writes[index]) tb_note({"  write outstanding: ", writes[index].describe()});
  endfunction
endclass
