// ============================================================================
// sal_tb_cluster.svh : behavioural cluster cache with snoop channels
// ============================================================================

class sal_tb_snoop;
  static int unsigned next_serial;

  int unsigned        serial;
  sal_snoop_op_e      op;
  line_t              line;
  int                 first_beat;
  longint             valid_edge;
  longint             accept_edge;
  longint             due_edge;
  bit                 answered;
  bit                 cr_taken;
  sal_snoop_resp_t    resp;
  line_data_t         data;
  cache_state_e       state_before;
  cache_state_e       state_after;
  longint             cr_edge         = -1;
  longint             first_cd_edge   = -1;
  int                 cd_beats_taken;
  sal_tb_request      reply;

  function new();
    serial = next_serial++;
  endfunction

  function string describe();
    return $sformatf("snoop #%0d %s line 0x%0h beat %0d", serial, op.name(), line, first_beat);
  endfunction
endclass

class sal_tb_cache_line;
  cache_state_e  state = STATE_I;
  line_data_t    data;
  sal_tb_request pending;
  sal_tb_request last;
endclass

class sal_tb_cluster extends sal_tb_requester;
  sal_tb_cache_line lines                 [      line_t];

  // Random traffic
  bit               traffic_enable;
  line_t            line_set              [           $];
  int               issue_percent                         = 20;
  int               store_percent                         = 10;
  int               max_outstanding                       = 8;
  int               id_count                              = 4;
  int               op_weight             [sal_opcode_e];
  int unsigned      traffic_issued;

  // Snoop answers
  snoop_policy_e    policy                                = SNOOP_POLICY_RANDOM;
  int               clean_data_percent                    = 70;
  int               snoop_delay_min                       = 1;
  int               snoop_delay_max                       = 8;
  int               dvm_snoop_delay                       = -1;
  int               ac_ready_percent                      = 100;
  int               cd_valid_percent                      = 100;

  // Acknowledges
  int               ack_delay_min                         = 0;
  int               ack_delay_max                         = 2;
  sal_tb_request    rack_queue            [           $];
  sal_tb_request    wack_queue            [           $];

  // Snoops accepted and not yet answered on CR, then CD in CR order
  sal_tb_snoop      snoops                [           $];
  sal_tb_snoop      cd_queue              [           $];
  sal_tb_snoop      snoop_log             [           $];
  bit               keep_snoop_log                        = 1'b1;
  longint           ac_valid_since                        = -1;
  int unsigned      snoops_answered;
  int unsigned      stores;
  int               dvm_complete_expected;
  int               dvm_complete_delay;
  bit               complete_first;
  sal_tb_request    complete_waiting      [           $];
  longint           complete_due          [           $];
  bit               stream_evict;
  int               stream_keep                           = 32;
  line_t            stream_held           [           $];

  // Streams in which one line per period is read unique, stored, written
  // back and then read by the next cluster
  int               stream_writeback_period;
  int unsigned      stream_position;
  line_t            stream_dirty          [           $];
  line_t            stream_handoff        [           $];
  sal_tb_cluster    stream_reader;

  // Error injection: Error on the next snoop to a line or the next DVM
  // snoops, and unmatched CR, CD, RACK and WACK
  bit               snoop_error_lines     [      line_t];
  bit               spoil_error_data;
  int               dvm_error_answers;
  int               stray_cr;
  int               stray_cd;
  int               stray_rack;
  int               stray_wack;
  bit               stray_cr_driven;
  bit               stray_cd_driven;

  // Requester rule 9: the Sync that counts, its SNP_DVM_COMPLETE and the
  // Syncs submitted while it counts
  sal_tb_request    sync_open;
  sal_tb_snoop      sync_finish;
  sal_tb_request    sync_held             [           $];

  function new(sal_tb_env env, int port, bit [63:0] seed);
    super.new(env, port, seed);
    op_weight[OP_READ_SHARED] = 4;
    op_weight[OP_READ_UNIQUE] = 2;
    op_weight[OP_WRITE_BACK]  = 2;
    op_weight[OP_EVICT]       = 2;
  endfunction

  virtual function void reset();
    super.reset();
    lines.delete();
    rack_queue.delete();
    wack_queue.delete();
    snoops.delete();
    cd_queue.delete();
    complete_waiting.delete();
    complete_due.delete();
    sync_held.delete();
    sync_open      = null;
    sync_finish    = null;
    ac_valid_since = -1;
  endfunction

  virtual function bit busy();
    return outstanding() != 0 || rack_queue.size() != 0 || wack_queue.size() != 0 ||
           snoops.size() != 0 || cd_queue.size() != 0 || stray_cr != 0 || stray_cd != 0 ||
           stray_wack != 0 || complete_waiting.size() != 0 || sync_held.size() != 0;
  endfunction

  // ==========================================================================
  // DVM Sync rule
  // ==========================================================================

  // A Sync counts until the later of its R handshake and the CR handshake of
  // its SNP_DVM_COMPLETE. A Sync refused with an error gets no
  // SNP_DVM_COMPLETE, so it stops counting at its R.
  function bit sync_counts();
    if (sync_open == null) return 1'b0;
    if (!sync_open.done) return 1'b1;
    if (sync_open.read_resp.resp != RESP_OKAY) return 1'b0;
    return sync_finish == null || !sync_finish.cr_taken;
  endfunction

  function longint sync_end_edge();
    if (sync_open == null || sync_counts()) return -1;
    if (sync_finish == null || sync_finish.cr_edge < sync_open.done_edge)
      return sync_open.done_edge;
    return sync_finish.cr_edge;
  endfunction

  // A Sync submitted while another counts waits here. One marked as
  // rejected is a deliberate second Sync and goes out at once.
  function bit sync_queued();
    foreach (ar_queue[index])
    if (ar_queue[index].opcode == OP_DVM_SYNC && !ar_queue[index].rejected) return 1'b1;
    return 1'b0;
  endfunction

  virtual function void submit(sal_tb_request request);
    if (request.opcode == OP_DVM_SYNC && !request.rejected &&
        (sync_counts() || sync_queued() || sync_held.size() != 0)) begin
      request.submit_edge = current_edge;
      sync_held.push_back(request);
      return;
    end
    super.submit(request);
  endfunction

  // ==========================================================================
  // Cache contents
  // ==========================================================================

  function sal_tb_cache_line line_record(line_t line);
    if (!lines.exists(line)) lines[line] = new();
    return lines[line];
  endfunction

  function cache_state_e state_of(line_t line);
    if (!lines.exists(line)) return STATE_I;
    return lines[line].state;
  endfunction

  function line_data_t data_of(line_t line);
    if (!lines.exists(line)) return '0;
    return lines[line].data;
  endfunction

  function bit line_free(line_t line);
    return !lines.exists(line) || lines[line].pending == null;
  endfunction

  // A unique holder writes some bytes of its line
  function void store(line_t line, line_data_t data, line_mask_t mask);
    sal_tb_cache_line record = line_record(line);
    if (!is_unique_state(record.state) || record.pending != null)
      tb_fail($sformatf("%s: store to line 0x%0h in %s", name, line, state_name(record.state)));
    record.data  = merge_bytes(record.data, data, mask);
    record.state = STATE_UD;
    stores++;
    env.ref_model.store(port, line, record.data);
  endfunction

  // ==========================================================================
  // Requests
  // ==========================================================================

  function bit may_issue(cache_state_e state, sal_opcode_e opcode);
    case (state)
      STATE_I:
      return opcode inside {OP_READ_SHARED, OP_READ_CLEAN, OP_READ_NOT_SHARED_DIRTY, OP_READ_UNIQUE,
                            OP_MAKE_UNIQUE, OP_READ_ONCE, OP_WRITE_UNIQUE, OP_WRITE_LINE_UNIQUE,
                            OP_CLEAN_SHARED, OP_CLEAN_INVALID, OP_MAKE_INVALID};
      STATE_SC:
      return opcode inside {OP_CLEAN_UNIQUE, OP_MAKE_UNIQUE, OP_EVICT, OP_WRITE_UNIQUE,
                            OP_WRITE_LINE_UNIQUE};
      STATE_SD: return opcode inside {OP_CLEAN_UNIQUE, OP_WRITE_BACK, OP_WRITE_CLEAN};
      STATE_UC: return opcode inside {OP_WRITE_EVICT, OP_EVICT};
      STATE_UD: return opcode inside {OP_WRITE_BACK, OP_WRITE_CLEAN};
      default: return 1'b0;
    endcase
  endfunction

  function sal_tb_request make_request(sal_opcode_e opcode, line_t line);
    sal_tb_cache_line record = line_record(line);
    sal_tb_request    request = new(port, opcode, line);

    if (record.pending != null) tb_fail($sformatf("%s: second request to line 0x%0h", name, line));
    if (!may_issue(record.state, opcode))
      tb_fail($sformatf("%s: %s from %s", name, opcode.name(), state_name(record.state)));

    request.id             = 8'(rng.below(id_count));
    request.state_at_issue = record.state;
    case (opcode)
      OP_WRITE_BACK, OP_WRITE_CLEAN, OP_WRITE_EVICT: begin
        request.write_data   = record.data;
        request.write_strobe = '1;
      end
      OP_WRITE_LINE_UNIQUE: begin
        request.write_data   = rng.line_data();
        request.write_strobe = '1;
      end
      OP_WRITE_UNIQUE: begin
        request.first_beat   = rng.range(0, BEATS_PER_LINE - 1);
        request.last_beat    = rng.range(request.first_beat, BEATS_PER_LINE - 1);
        request.write_data   = rng.line_data();
        request.write_strobe = random_strobe(request.first_beat, request.last_beat);
      end
      default: ;
    endcase
    // A clean copy is dropped silently rather than kept stale behind the write
    if (opcode inside {OP_WRITE_UNIQUE, OP_WRITE_LINE_UNIQUE}) record.state = STATE_I;
    record.pending = request;
    record.last    = request;
    return request;
  endfunction

  // Requester rule 8: nothing submitted after a barrier is issued until both
  // halves are answered, except a DVM Complete, which another cluster's Sync
  // may be waiting for
  function void check_barrier_rule(sal_tb_request request);
    if (request.is_barrier() || request.opcode == OP_DVM_COMPLETE) return;
    foreach (reads[index]) check_behind_barrier(request, reads[index]);
    foreach (writes[index]) check_behind_barrier(request, writes[index]);
  endfunction

  function void check_behind_barrier(sal_tb_request request, sal_tb_request open);
    if (open.is_barrier() && !open.rejected && open.submit_edge < request.submit_edge)
      tb_fail($sformatf(
              "%s: %s issued while %s is outstanding", name, request.describe(), open.describe()
              ));
  endfunction

  function line_mask_t random_strobe(int first_beat, int last_beat);
    line_mask_t window = beat_mask(first_beat, last_beat);
    line_mask_t strobe = '0;
    int         count = 0;
    while (count < 4) begin
      strobe = line_mask_t'({rng.next(), rng.next()}) & window;
      count  = $countones(strobe);
    end
    return strobe;
  endfunction

  virtual function void on_issue(sal_tb_request request);
    if (request.rejected) return;
    check_barrier_rule(request);
    if (request.opcode == OP_DVM_SYNC) begin
      if (sync_counts())
        tb_fail($sformatf(
                "%s: %s issued while %s still counts", name, request.describe(),
                sync_open.describe()));
      sync_open   = request;
      sync_finish = null;
    end
    if (request.opcode inside {OP_READ_ONCE, OP_READ_NO_SNOOP})
      request.window = env.ref_model.open_window(request.line);
    if (request.opcode inside {OP_WRITE_UNIQUE, OP_WRITE_LINE_UNIQUE, OP_WRITE_NO_SNOOP})
      request.record = env.ref_model.write_issued(request);
  endfunction

  // CleanUnique that lost its copy is performed as ReadUnique and returns the line
  virtual function int expected_read_beats(sal_tb_request request, sal_r_t first);
    if (request.opcode == OP_CLEAN_UNIQUE && state_of(request.line) == STATE_I)
      return BEATS_PER_LINE;
    return request.read_beats();
  endfunction

  virtual function void on_read_done(sal_tb_request request);
    sal_tb_cache_line record = line_record(request.line);
    sal_read_resp_t   resp = request.read_resp;
    cache_state_e     granted;

    check_read_resp(request);
    if (is_mbd_op(request.opcode)) begin
      if (request.opcode == OP_DVM_SYNC) dvm_complete_expected++;
      schedule_ack(request, rack_queue);
      return;
    end
    if (resp.resp == RESP_OKAY) begin
      if (resp.pass_dirty) env.ref_model.dirty_taken(request.line);
      case (request.opcode)
        OP_READ_SHARED, OP_READ_CLEAN, OP_READ_NOT_SHARED_DIRTY, OP_READ_UNIQUE: begin
          env.ref_model.check_read(request, 1'b1);
          granted = resp.is_shared ? (resp.pass_dirty ? STATE_SD : STATE_SC) :
                                     (resp.pass_dirty ? STATE_UD : STATE_UC);
          record.state = granted;
          record.data = request.read_data;
        end
        OP_CLEAN_UNIQUE: begin
          if (request.beats_received == BEATS_PER_LINE) begin
            env.ref_model.check_read(request, 1'b1);
            record.data  = request.read_data;
            record.state = resp.pass_dirty ? STATE_UD : STATE_UC;
          end else begin
            record.state = record.state == STATE_SD ? STATE_UD : STATE_UC;
          end
        end
        OP_MAKE_UNIQUE: begin
          record.state   = STATE_UC;
          record.pending = null;
          store(request.line, rng.line_data(), '1);
          record.pending = request;
        end
        OP_READ_ONCE: env.ref_model.check_read(request, 1'b0);
        default: ;
      endcase
      request.granted_state = record.state;
      env.ref_model.check_grant(request);
      if (stream_enable && record.state != STATE_I) stream_held.push_back(request.line);
    end
    schedule_ack(request, rack_queue);
  endfunction

  virtual function void on_write_done(sal_tb_request request);
    sal_tb_cache_line record;

    if (request.is_barrier()) begin
      schedule_ack(request, wack_queue);
      return;
    end
    record = line_record(request.line);

    if (request.write_resp == RESP_OKAY) begin
      case (request.opcode)
        OP_WRITE_BACK, OP_WRITE_EVICT, OP_EVICT: record.state = STATE_I;
        OP_WRITE_CLEAN: begin
          if (record.state == STATE_UD) record.state = STATE_UC;
          if (record.state == STATE_SD) record.state = STATE_SC;
        end
        default: ;
      endcase
      env.ref_model.check_owners(request.line, $sformatf("B of %s", request.describe()));
    end
    env.ref_model.write_response(request);
    schedule_ack(request, wack_queue);
  endfunction

  function void check_read_resp(sal_tb_request request);
    sal_read_resp_t resp = request.read_resp;
    bit             legal = 1'b1;

    // IsShared only on the shared-capable reads, PassDirty only where it may be taken
    case (request.opcode)
      OP_READ_SHARED: ;
      OP_READ_CLEAN, OP_READ_NOT_SHARED_DIRTY: legal = !resp.pass_dirty;
      OP_READ_UNIQUE: legal = !resp.is_shared;
      OP_CLEAN_UNIQUE:
      legal = !resp.is_shared && (!resp.pass_dirty || request.beats_received == BEATS_PER_LINE);
      default: legal = !resp.is_shared && !resp.pass_dirty;
    endcase
    if (!legal)
      tb_fail($sformatf(
              "%s: IsShared=%0d PassDirty=%0d is not legal for %s",
              name,
              resp.is_shared,
              resp.pass_dirty,
              request.describe()
              ));
  endfunction

  function void schedule_ack(sal_tb_request request, ref sal_tb_request ack_queue[$]);
    longint previous = ack_queue.size() != 0 ? ack_queue[$].ack_due_edge : 0;
    request.ack_due_edge = current_edge + longint'(rng.range(ack_delay_min, ack_delay_max));
    if (request.ack_due_edge < previous) request.ack_due_edge = previous;
    ack_queue.push_back(request);
  endfunction

  function void acknowledge(sal_tb_request request);
    request.acked    = 1'b1;
    request.ack_edge = current_edge + 1;
    if (is_mbd_op(request.opcode)) return;
    if (lines[request.line].pending == request) lines[request.line].pending = null;
  endfunction

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  function void stream_traffic();
    bit          room = outstanding() < stream_outstanding;
    sal_opcode_e opcode = OP_READ_SHARED;

    if (room && stream_evict && stream_held.size() > stream_keep && line_free(stream_held[0])) begin
      line_t line = stream_held.pop_front();
      submit(make_request(is_dirty_state(state_of(line)) ? OP_WRITE_BACK : OP_EVICT, line));
    end

    // Written-back lines and lines handed over by the previous cluster
    if (stream_dirty.size() != 0 && line_free(stream_dirty[0]) &&
        outstanding() < stream_outstanding) begin
      line_t line = stream_dirty.pop_front();
      if (is_unique_state(state_of(line))) begin
        store(line, rng.line_data(), '1);
        submit(make_request(OP_WRITE_BACK, line));
        if (stream_reader != null) stream_reader.stream_handoff.push_back(line);
      end
    end
    if (stream_handoff.size() != 0 && line_free(stream_handoff[0]) &&
        state_of(stream_handoff[0]) == STATE_I && outstanding() < stream_outstanding)
      submit(make_request(OP_READ_SHARED, stream_handoff.pop_front()));

    if (outstanding() < stream_outstanding) begin
      sal_tb_request request;
      if (stream_writeback_period > 0 &&
          stream_position++ % stream_writeback_period == stream_writeback_period - 1) begin
        opcode = OP_READ_UNIQUE;
        stream_dirty.push_back(stream_next);
      end
      request = make_request(opcode, stream_next++);
      if (id_count == 1) request.id = '0;
      submit(request);
    end
  endfunction

  function void generate_traffic();
    line_t        line;
    cache_state_e state;
    int           total;
    int           pick;
    sal_opcode_e  choice;

    if (stream_enable) begin
      stream_traffic();
      return;
    end

    // Stores to unique lines
    if (rng.chance(store_percent) && line_set.size() != 0) begin
      line = line_set[rng.below(line_set.size())];
      if (line_free(line) && is_unique_state(state_of(line)))
        store(line, rng.line_data(), line_mask_t'({rng.next(), rng.next()}));
    end

    if (outstanding() >= max_outstanding || !rng.chance(issue_percent) || line_set.size() == 0)
      return;
    line = line_set[rng.below(line_set.size())];
    if (!line_free(line)) return;
    state = state_of(line);

    total = 0;
    foreach (op_weight[opcode]) if (may_issue(state, opcode)) total += op_weight[opcode];
    if (total == 0) return;
    pick = rng.below(total);
    foreach (op_weight[opcode]) begin
      if (!may_issue(state, opcode)) continue;
      if (pick < op_weight[opcode]) begin
        choice = opcode;
        break;
      end
      pick -= op_weight[opcode];
    end
    submit(make_request(choice, line));
    traffic_issued++;
  endfunction

  // ==========================================================================
  // Snoops
  // ==========================================================================

  function void accept_snoop(sal_ac_t ac);
    sal_tb_snoop snoop = new();

    snoop.op          = ac.snoop;
    snoop.line        = line_of(ac.addr);
    snoop.first_beat  = int'(ac.addr[5:4]);
    snoop.valid_edge  = ac_valid_since;
    snoop.accept_edge = current_edge;
    snoop.due_edge    = current_edge + longint'(rng.range(snoop_delay_min, snoop_delay_max));
    ac_valid_since    = -1;

    tb_trace($sformatf("%s: %s accepted", name, snoop.describe()));
    if (snoop.op inside {SNP_DVM_MESSAGE, SNP_DVM_SYNC, SNP_DVM_COMPLETE} && dvm_snoop_delay >= 0)
      snoop.due_edge = current_edge + longint'(dvm_snoop_delay);
    if (snoop.op == SNP_DVM_COMPLETE && sync_open != null && sync_finish == null)
      sync_finish = snoop;
    check_snoop(snoop, ac);
    snoops.push_back(snoop);
    if (keep_snoop_log) snoop_log.push_back(snoop);
    if (snoops_in_flight() > SNOOPS_IN_FLIGHT)
      tb_fail($sformatf("%s: more than %0d snoops in flight", name, SNOOPS_IN_FLIGHT));
  endfunction

  // A snoop counts until its CR and, with data, its last CD beat
  function int snoops_in_flight();
    int count = snoops.size();
    foreach (cd_queue[index]) if (cd_queue[index].cr_taken) count++;
    return count;
  endfunction

  function void check_snoop(sal_tb_snoop snoop, sal_ac_t ac);
    sal_tb_request last;
    bit            victim;
    bit            caused;

    if (snoop.op inside {SNP_DVM_MESSAGE, SNP_DVM_SYNC, SNP_DVM_COMPLETE}) begin
      if (!env.dvm_snoop_expected(port, snoop.op))
        tb_fail($sformatf("%s: %s with no DVM request outstanding", name, snoop.op.name()));
      return;
    end
    if (!(snoop.op inside {[SNP_READ_ONCE : SNP_MAKE_INVALID]}))
      tb_fail($sformatf("%s: unknown snoop opcode 0x%0h", name, ac.snoop));
    if (ac.addr[3:0] != 0)
      tb_fail($sformatf("%s: snoop address 0x%0h is not beat aligned", name, ac.addr));
    if (!snoop_names_beat(snoop.op) && snoop.first_beat != 0)
      tb_fail($sformatf(
              "%s: %s names beat %0d, expected 0", name, snoop.describe(), snoop.first_beat));

    // The home holds a line until the acknowledge of the response it sent
    if (lines.exists(snoop.line)) begin
      last = lines[snoop.line].last;
      if (last != null && last.first_response_edge >= 0 &&
          last.first_response_edge <= snoop.valid_edge &&
          (last.ack_edge < 0 || last.ack_edge >= snoop.valid_edge))
        tb_fail($sformatf(
                "%s: %s before the acknowledge of %s", name, snoop.describe(), last.describe()));
    end

    // CleanInvalid may come from a filter victim, every other snoop has a cause
    victim = snoop.op == SNP_CLEAN_INVALID && snoop.first_beat == 0;
    caused = env.snoop_cause_exists(port, snoop.line, snoop.first_beat, snoop.op, snoop.valid_edge);
    if (!victim && !caused)
      tb_fail($sformatf("%s: %s has no cause at another port", name, snoop.describe()));
  endfunction

  // Choose a legal answer from the current state, under the policy
  function void answer(sal_tb_snoop snoop);
    sal_tb_cache_line record = line_record(snoop.line);
    cache_state_e     state = record.state;
    cache_state_e     next;
    bit               dirty = is_dirty_state(state);
    bit               data = 1'b0;
    bit               pass = 1'b0;
    bit               keep_copy;
    bit               keep;

    if (snoop.op inside {SNP_DVM_MESSAGE, SNP_DVM_SYNC, SNP_DVM_COMPLETE}) begin
      answer_dvm(snoop);
      return;
    end

    keep_copy = record.pending != null && record.pending.opcode == OP_CLEAN_UNIQUE;
    keep = policy inside {SNOOP_POLICY_KEEP, SNOOP_POLICY_QUIET} ||
           (policy == SNOOP_POLICY_RANDOM && rng.chance(50));
    next = state;

    if (state != STATE_I) begin
      case (snoop.op)
        SNP_MAKE_INVALID: next = STATE_I;
        SNP_READ_UNIQUE, SNP_CLEAN_INVALID: begin
          next = STATE_I;
          pass = dirty;
          data = dirty || clean_data();
        end
        SNP_CLEAN_SHARED: begin
          if (dirty) begin
            data = 1'b1;
            pass = 1'b1;
            if (state == STATE_UD && keep) next = STATE_UC;
            else if (!keep_copy && rng.chance(25)) next = STATE_I;
            else next = STATE_SC;
          end
        end
        SNP_READ_SHARED, SNP_READ_CLEAN, SNP_READ_NOT_SHARED_DIRTY, SNP_READ_ONCE: begin
          if (dirty) begin
            data = 1'b1;
            if (keep) begin
              next = (snoop.op == SNP_READ_ONCE) ? state : STATE_SD;
            end else begin
              pass = 1'b1;
              next = (keep_copy || rng.chance(50)) ? STATE_SC : STATE_I;
            end
          end else begin
            data = clean_data();
            if (snoop.op == SNP_READ_ONCE && keep) next = state;
            else if (keep || keep_copy) next = STATE_SC;
            else next = STATE_I;
          end
        end
        default: ;
      endcase
    end

    snoop.state_before       = state;
    snoop.state_after        = next;
    snoop.data               = record.data;
    snoop.resp               = '0;
    snoop.resp.was_unique    = is_unique_state(state);
    snoop.resp.is_shared     = next != STATE_I;
    snoop.resp.pass_dirty    = pass;
    snoop.resp.data_transfer = data;
    snoop.answered           = 1'b1;

    // Clean data of an erring answer goes out inverted when asked, so that
    // beats the block may not use differ from memory. Dirty data stays true,
    // because memory still has to get it.
    if (snoop_error_lines.exists(snoop.line)) begin
      snoop.resp.error = 1'b1;
      if (spoil_error_data && !pass) snoop.data = ~record.data;
      snoop_error_lines.delete(snoop.line);
    end
    snoops_answered++;

    if (pass) env.ref_model.allow_stale(snoop.line, record.data);
    if (dirty && snoop.op == SNP_MAKE_INVALID) env.ref_model.discard_dirty(snoop.line);
    tb_trace($sformatf(
             "%s: %s answered %s to %s data %0d pass %0d",
             name,
             snoop.describe(),
             state.name(),
             next.name(),
             data,
             pass
             ));
    record.state = next;
    env.ref_model.check_owners(snoop.line, $sformatf("%s answer to %s", name, snoop.describe()));
    if (data) cd_queue.push_back(snoop);
  endfunction

  // A DVM Sync target completes it later with DVM Complete on AR
  function void answer_dvm(sal_tb_snoop snoop);
    snoop.resp     = '0;
    snoop.answered = 1'b1;
    if (dvm_error_answers > 0 && snoop.op != SNP_DVM_COMPLETE) begin
      snoop.resp.error = 1'b1;
      dvm_error_answers--;
    end
    snoops_answered++;
    if (snoop.op == SNP_DVM_COMPLETE) dvm_complete_expected--;
    if (snoop.op == SNP_DVM_SYNC) begin
      sal_tb_request request = new(port, OP_DVM_COMPLETE, '0, 0, 0);
      snoop.reply = request;
      if (dvm_complete_delay == 0) begin
        send_complete(request);
      end else begin
        complete_waiting.push_back(request);
        complete_due.push_back(current_edge + longint'(dvm_complete_delay));
      end
    end
  endfunction

  // The ID is drawn when the DVM Complete is sent, against the reads open
  // then. With complete_first it passes every AR request not yet presented
  // but stays behind earlier DVM Completes, which go in AC order of their
  // SNP_DVM_SYNC (requester rule 9).
  function void send_complete(sal_tb_request request);
    int place;

    request.id = dvm_complete_id();
    submit(request);
    if (!complete_first) return;
    void'(ar_queue.pop_back());
    place = (ar_queue.size() != 0 && ar_queue[0].addr_valid_edge >= 0) ? 1 : 0;
    while (place < ar_queue.size() && ar_queue[place].opcode == OP_DVM_COMPLETE) place++;
    ar_queue.insert(place, request);
  endfunction

  // First ID from a random start that no line read of the port holds, and
  // outside the range random line traffic draws from while it runs
  function bit [7:0] dvm_complete_id();
    int start = int'(rng.below(id_count));
    for (int offset = 0; offset < 256; offset++) begin
      bit [7:0] id = 8'(start + offset);
      if ((traffic_enable || stream_enable) && int'(id) < id_count) continue;
      if (!line_read_uses(id)) return id;
    end
    tb_fail($sformatf("%s: no ID left for a DVM Complete", name));
    return '0;
  endfunction

  // QUIET keeps clean copies and returns no clean data, so a clean holder
  // never ends a one-holder round
  function bit clean_data();
    if (policy == SNOOP_POLICY_QUIET) return 1'b0;
    if (policy == SNOOP_POLICY_KEEP || policy == SNOOP_POLICY_PASS) return 1'b1;
    return rng.chance(clean_data_percent);
  endfunction

  // ==========================================================================
  // Edge sampling and drive
  // ==========================================================================

  virtual function void sample ();
    virtual sal_tb_port_if port_if = port_vif[port];

    super.sample();
    if (port_if.ac_valid_q && ac_valid_since < 0) ac_valid_since = current_edge;
    if (port_if.ac_valid_q && port_if.ac_ready_q) accept_snoop(port_if.ac_q);
    if (port_if.cr_valid_q && port_if.cr_ready_q && stray_cr_driven) begin
      stray_cr--;
    end else if (port_if.cr_valid_q && port_if.cr_ready_q) begin
      snoops[0].cr_taken = 1'b1;
      snoops[0].cr_edge  = current_edge;
      void'(snoops.pop_front());
    end
    if (port_if.cd_valid_q && port_if.cd_ready_q && stray_cd_driven) begin
      stray_cd--;
    end else if (port_if.cd_valid_q && port_if.cd_ready_q) begin
      sal_tb_snoop snoop = cd_queue[0];
      if (snoop.cd_beats_taken == 0) snoop.first_cd_edge = current_edge;
      snoop.cd_beats_taken++;
      if (snoop.cd_beats_taken == BEATS_PER_LINE) void'(cd_queue.pop_front());
    end
  endfunction

  virtual function void drive();
    virtual sal_tb_port_if port_if = port_vif[port];
    sal_cd_t               cd;
    bit                    cd_held;
    bit                    cd_open;

    if (traffic_enable || stream_enable) generate_traffic();
    if (sync_held.size() != 0 && !sync_counts() && !sync_queued()) begin
      sal_tb_request request = sync_held.pop_front();
      super.submit(request);
    end
    while (complete_waiting.size() != 0 && complete_due[0] <= current_edge) begin
      void'(complete_due.pop_front());
      send_complete(complete_waiting.pop_front());
    end
    super.drive();

    port_if.ac_ready = rng.chance(ac_ready_percent);

    // CR in AC order, each answered once its delay has run out
    port_if.cr_valid = 1'b0;
    port_if.cr       = '0;
    if (snoops.size() != 0) begin
      if (!snoops[0].answered && snoops[0].due_edge <= current_edge) answer(snoops[0]);
      if (snoops[0].answered) begin
        port_if.cr_valid = 1'b1;
        port_if.cr.resp  = snoops[0].resp;
      end
    end
    stray_cr_driven = snoops.size() == 0 && stray_cr > 0;
    if (stray_cr_driven) port_if.cr_valid = 1'b1;

    // CD in CR order, wrapping from the beat AC named, never ahead of its CR
    port_if.cd_valid = 1'b0;
    cd               = '0;
    cd_held          = port_if.cd_valid_q && !port_if.cd_ready_q;
    cd_open          = cd_queue.size() != 0 && cd_queue[0].cr_taken;
    if (cd_open && (cd_held || rng.chance(cd_valid_percent))) begin
      sal_tb_snoop snoop = cd_queue[0];
      int          beat = (snoop.first_beat + snoop.cd_beats_taken) % BEATS_PER_LINE;
      port_if.cd_valid = 1'b1;
      cd.data          = beat_of(snoop.data, beat);
      cd.last          = snoop.cd_beats_taken == BEATS_PER_LINE - 1;
    end
    stray_cd_driven = cd_queue.size() == 0 && stray_cd > 0;
    if (stray_cd_driven) begin
      port_if.cd_valid = 1'b1;
      cd.last          = 1'b1;
    end
    port_if.cd   = cd;

    // One RACK and one WACK pulse per cycle, in handshake order
    port_if.rack = 1'b0;
    if (rack_queue.size() != 0 && rack_queue[0].ack_due_edge <= current_edge) begin
      port_if.rack = 1'b1;
      acknowledge(rack_queue.pop_front());
    end else if (rack_queue.size() == 0 && reads.size() == 0 && stray_rack > 0) begin
      port_if.rack = 1'b1;
      stray_rack--;
    end
    port_if.wack = 1'b0;
    if (wack_queue.size() != 0 && wack_queue[0].ack_due_edge <= current_edge) begin
      port_if.wack = 1'b1;
      acknowledge(wack_queue.pop_front());
    end else if (wack_queue.size() == 0 && outstanding() == 0 && stray_wack > 0) begin
      port_if.wack = 1'b1;
      stray_wack--;
    end
  endfunction

  virtual function void report_outstanding();
    super.report_outstanding();
    foreach (snoops[index])
    tb_note($sformatf("  %s: %s unanswered on CR", name, snoops[index].describe()));
    foreach (rack_queue[index])
    tb_note($sformatf("  %s: RACK due for %s", name, rack_queue[index].describe()));
    foreach (wack_queue[index])
    tb_note($sformatf("  %s: WACK due for %s", name, wack_queue[index].describe()));
    foreach (complete_waiting[index])
    tb_note($sformatf("  %s: DVM Complete due at %0d", name, complete_due[index]));
  endfunction
endclass
