// ============================================================================
// sal_tb_io_master.svh : I/O-coherent master without a cache
// ============================================================================

class sal_tb_io_master extends sal_tb_requester;

  // Random traffic
  bit          traffic_enable;
  line_t       line_set       [           $];
  line_t       no_snoop_set   [           $];
  int          issue_percent                  = 20;
  int          partial_percent                = 50;
  int          max_outstanding                = 8;
  int          id_count                       = 4;
  int          op_weight      [sal_opcode_e];
  int unsigned traffic_issued;
  bit          distinct_ids;

  function new(sal_tb_env env, int port, bit [63:0] seed);
    super.new(env, port, seed);
    op_weight[OP_READ_ONCE] = 1;
  endfunction

  // ==========================================================================
  // Requests
  // ==========================================================================

  function sal_tb_request make_request(sal_opcode_e opcode, line_t line);
    sal_tb_request request = new(port, opcode, line);
    bit            partial = rng.chance(partial_percent);

    request.id = 8'(rng.below(id_count));
    case (opcode)
      OP_READ_ONCE, OP_READ_NO_SNOOP: begin
        if (partial) begin
          request.first_beat = rng.range(0, BEATS_PER_LINE - 1);
          request.last_beat  = rng.range(request.first_beat, BEATS_PER_LINE - 1);
        end
      end
      OP_WRITE_UNIQUE, OP_WRITE_NO_SNOOP: begin
        if (partial) begin
          request.first_beat = rng.range(0, BEATS_PER_LINE - 1);
          request.last_beat  = rng.range(request.first_beat, BEATS_PER_LINE - 1);
        end
        request.write_data   = rng.line_data();
        request.write_strobe = beat_mask(request.first_beat, request.last_beat);
        if (partial) request.write_strobe &= random_strobe();
        if ($countones(request.write_strobe) < 4)
          request.write_strobe = beat_mask(request.first_beat, request.last_beat);
      end
      OP_WRITE_LINE_UNIQUE: begin
        request.write_data   = rng.line_data();
        request.write_strobe = '1;
      end
      OP_BARRIER_MEMORY, OP_BARRIER_SYNC: begin
        request.first_beat = 0;
        request.last_beat  = 0;
      end
      default: ;
    endcase
    return request;
  endfunction

  function line_mask_t random_strobe();
    return line_mask_t'({rng.next(), rng.next()});
  endfunction

  // A barrier is one request on AR and one on AW, answered on each channel
  function void submit_barrier(sal_opcode_e opcode, output sal_tb_request read_half,
                               output sal_tb_request write_half);
    read_half           = make_request(opcode, '0);
    write_half          = make_request(opcode, '0);
    write_half.is_write = 1'b1;
    read_half.id        = barrier_id(read_half.id);
    write_half.id       = read_half.id;
    submit(read_half);
    submit(write_half);
  endfunction

  // Requester rule 9: both halves take an ID that no line request of the
  // port holds on either channel, searched from the drawn one
  function bit [7:0] barrier_id(bit [7:0] first);
    for (int offset = 0; offset < 256; offset++) begin
      bit [7:0] id = first + 8'(offset);
      if (!line_read_uses(id) && !line_write_uses(id)) return id;
    end
    tb_fail($sformatf("%s: no ID left for a barrier", name));
    return first;
  endfunction

  function bit barrier_outstanding();
    foreach (ar_queue[index]) if (ar_queue[index].is_barrier()) return 1'b1;
    foreach (aw_queue[index]) if (aw_queue[index].is_barrier()) return 1'b1;
    foreach (reads[index]) if (reads[index].is_barrier()) return 1'b1;
    foreach (writes[index]) if (writes[index].is_barrier()) return 1'b1;
    return 1'b0;
  endfunction

  virtual function void on_issue(sal_tb_request request);
    if (request.rejected) return;
    if (request.opcode inside {OP_READ_ONCE, OP_READ_NO_SNOOP})
      request.window = env.ref_model.open_window(request.line);
    if (request.opcode inside {OP_WRITE_UNIQUE, OP_WRITE_LINE_UNIQUE, OP_WRITE_NO_SNOOP})
      request.record = env.ref_model.write_issued(request);
  endfunction

  virtual function void on_read_done(sal_tb_request request);
    sal_read_resp_t resp = request.read_resp;
    if (resp.pass_dirty || resp.is_shared)
      tb_fail($sformatf(
              "%s: IsShared=%0d PassDirty=%0d on %s",
              name,
              resp.is_shared,
              resp.pass_dirty,
              request.describe()
              ));
    if (resp.resp == RESP_OKAY && request.opcode inside {OP_READ_ONCE, OP_READ_NO_SNOOP})
      env.ref_model.check_read(request, 1'b0);
    else if (request.window != null) env.ref_model.close_window(request.window);
  endfunction

  virtual function void on_write_done(sal_tb_request request);
    env.ref_model.write_response(request);
  endfunction

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  function void generate_traffic();
    int            total;
    int            pick;
    sal_opcode_e   choice;
    line_t         line;
    sal_tb_request read_half;
    sal_tb_request write_half;

    // Nothing is issued behind a barrier until both halves are answered
    if (stream_enable) begin
      if (outstanding() < stream_outstanding) begin
        sal_tb_request request = make_request(OP_READ_ONCE, stream_next++);
        request.first_beat = 0;
        request.last_beat  = BEATS_PER_LINE - 1;
        if (id_count == 1) request.id = '0;
        submit(request);
      end
      return;
    end
    if (outstanding() >= max_outstanding || barrier_outstanding() || !rng.chance(issue_percent))
      return;
    total = 0;
    foreach (op_weight[opcode]) total += op_weight[opcode];
    if (total == 0) return;
    pick = rng.below(total);
    foreach (op_weight[opcode]) begin
      if (pick < op_weight[opcode]) begin
        choice = opcode;
        break;
      end
      pick -= op_weight[opcode];
    end

    if (choice inside {OP_BARRIER_MEMORY, OP_BARRIER_SYNC}) begin
      submit_barrier(choice, read_half, write_half);
      traffic_issued++;
      return;
    end
    if (is_non_snooping_op(choice)) begin
      if (no_snoop_set.size() == 0) return;
      line = no_snoop_set[rng.below(no_snoop_set.size())];
    end else begin
      if (line_set.size() == 0) return;
      line = line_set[rng.below(line_set.size())];
    end
    begin
      sal_tb_request request = make_request(choice, line);
      if (distinct_ids) begin
        int id = free_id(id_count);
        if (id < 0) return;
        request.id = 8'(id);
      end
      submit(request);
    end
    traffic_issued++;
  endfunction

  virtual function void drive();
    if (traffic_enable || stream_enable) generate_traffic();
    super.drive();
  endfunction
endclass
