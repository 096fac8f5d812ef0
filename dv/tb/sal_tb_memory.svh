// ============================================================================
// sal_tb_memory.svh : two-port AXI4 memory with latency and backpressure
// ============================================================================

class sal_tb_mem_read;
  bit         [MEM_ID_WIDTH-1:0] id;
  line_t                         line;
  int                            first_beat;
  int                            beats;
  int                            beats_sent;
  line_data_t                    data;
  sal_resp_e                     resp;
  longint                        valid_edge;
  longint                        accept_edge;
  longint                        due_edge;
  longint                        beat_due_edge   [BEATS_PER_LINE];
  longint                        last_beat_edge  = -1;
endclass

class sal_tb_mem_write;
  bit         [MEM_ID_WIDTH-1:0] id;
  line_t                         line;
  int                            first_beat;
  int                            beats;
  int                            beats_received;
  line_data_t                    data;
  line_mask_t                    strobe;
  sal_resp_e                     resp;
  longint                        accept_edge;
  longint                        due_edge;
  longint                        b_edge          = -1;
endclass

class sal_tb_memory;
  sal_tb_env       env;
  sal_tb_rng       rng;

  line_data_t      image               [       line_t];

  // Latency and backpressure
  bit              fast;
  int              slow_latency                                       = 120;
  int              fast_latency_min                                   = 8;
  int              fast_latency_max                                   = 32;
  int              write_latency_min                                  = 4;
  int              write_latency_max                                  = 24;
  int              ar_ready_percent                                   = 100;
  int              aw_ready_percent                                   = 100;
  int              w_ready_percent                                    = 100;
  int              r_valid_percent                                    = 100;
  int              b_valid_percent                                    = 100;
  bit              aw_waits_for_w;
  bit              interleave;
  bit              b_reorder;
  int              beat_spread_latency;
  int              beat_spread_percent                                = 100;
  int              read_ids                                           = 32;
  int              write_ids                                          = 16;

  // Error injection
  int              read_error_percent;
  int              write_error_percent;
  bit              read_error_lines    [       line_t];
  bit              write_error_lines   [       line_t];

  // Per port state
  sal_tb_mem_read  reads               [NUM_MEM_PORTS]      [     $];
  sal_tb_mem_write writes              [NUM_MEM_PORTS]      [     $];
  sal_tb_mem_write responses           [NUM_MEM_PORTS]      [     $];
  sal_mem_w_t      beats               [NUM_MEM_PORTS]      [     $];
  int              write_lines         [NUM_MEM_PORTS]      [line_t];
  int              current_read        [NUM_MEM_PORTS];
  int              current_b           [NUM_MEM_PORTS];
  bit              read_id_busy        [NUM_MEM_PORTS][int];
  bit              write_id_busy       [NUM_MEM_PORTS][int];
  longint          ar_valid_since      [NUM_MEM_PORTS];

  // Observations for the tests
  sal_tb_mem_read  read_log            [            $];
  sal_tb_mem_write write_log           [            $];
  int unsigned     reads_accepted;
  int unsigned     writes_accepted;
  int unsigned     read_beats;
  int unsigned     b_reordered;
  int unsigned     line_writes         [       line_t];

  function new(sal_tb_env env, bit [63:0] seed);
    this.env = env;
    this.rng = new(seed, 100);
    reset();
  endfunction

  function void reset();
    for (int port = 0; port < NUM_MEM_PORTS; port++) begin
      reads[port].delete();
      writes[port].delete();
      responses[port].delete();
      beats[port].delete();
      write_lines[port].delete();
      read_id_busy[port].delete();
      write_id_busy[port].delete();
      current_read[port]   = -1;
      current_b[port]      = -1;
      ar_valid_since[port] = -1;
    end
  endfunction

  function line_data_t peek(line_t line);
    if (image.exists(line)) return image[line];
    return initial_line(line);
  endfunction

  function void set_backpressure(int ready_percent);
    ar_ready_percent = ready_percent;
    aw_ready_percent = ready_percent;
    w_ready_percent  = ready_percent;
    r_valid_percent  = ready_percent;
    b_valid_percent  = ready_percent;
  endfunction

  function bit idle();
    for (int port = 0; port < NUM_MEM_PORTS; port++)
    if (reads[port].size() != 0 || writes[port].size() != 0 || responses[port].size() != 0 ||
          beats[port].size() != 0)
      return 1'b0;
    return 1'b1;
  endfunction

  function int read_latency();
    if (fast) return rng.range(fast_latency_min, fast_latency_max);
    return slow_latency;
  endfunction

  // ==========================================================================
  // Edge sampling
  // ==========================================================================

  function void sample (int port);
    virtual sal_tb_mem_if vif = mem_vif[port];

    if (vif.ar_valid_q && ar_valid_since[port] < 0) ar_valid_since[port] = current_edge;
    if (vif.ar_valid_q && vif.ar_ready_q) accept_read(port, vif.ar_q);
    if (vif.aw_valid_q && vif.aw_ready_q) accept_write(port, vif.aw_q);
    if (vif.w_valid_q && vif.w_ready_q) beats[port].push_back(vif.w_q);
    while (writes[port].size() != 0 && beats[port].size() != 0)
    accept_beat(port, beats[port].pop_front());
    if (vif.r_valid_q && vif.r_ready_q) read_beat_taken(port);
    if (vif.b_valid_q && vif.b_ready_q) write_response_taken(port);
  endfunction

  function void check_address(int port, string channel, sal_mem_addr_t addr, bit full_line);
    line_t line = line_of(addr.addr);
    if (int'(line[0]) != port)
      tb_fail($sformatf("memory %s for line 0x%0h arrived on port %0d", channel, line, port));
    if (addr.burst != BURST_INCR || addr.size != SIZE_16B)
      tb_fail($sformatf("memory %s burst %0d size %0d", channel, addr.burst, addr.size));
    if (addr.addr[3:0] != 0 || int'(addr.addr[5:4]) + int'(addr.len) >= BEATS_PER_LINE)
      tb_fail($sformatf(
              "memory %s address 0x%0h len %0d leaves the line", channel, addr.addr, addr.len));
    if (full_line && (addr.addr[5:0] != 0 || int'(addr.len) != BEATS_PER_LINE - 1))
      tb_fail($sformatf(
              "memory %s address 0x%0h len %0d is not a full line", channel, addr.addr, addr.len));
  endfunction

  function void accept_read(int port, sal_mem_ar_t ar);
    sal_tb_mem_read read = new();
    longint         previous_due = 0;

    check_address(port, "read", ar, 1'b1);
    read.id              = ar.id;
    read.line            = line_of(ar.addr);
    read.first_beat      = int'(ar.addr[5:4]);
    read.beats           = int'(ar.len) + 1;
    read.valid_edge      = ar_valid_since[port];
    read.accept_edge     = current_edge;
    ar_valid_since[port] = -1;
    if (write_lines[port].exists(read.line))
      tb_fail($sformatf("memory read of line 0x%0h issued while a write to it awaits B", read.line
              ));

    if (int'(ar.id) >= read_ids || read_id_busy[port].exists(int'(ar.id)))
      tb_fail($sformatf("memory port %0d read ID %0d out of range or still in use", port, ar.id));
    read_id_busy[port][int'(ar.id)] = 1'b1;

    read.data = peek(read.line);
    read.resp = RESP_OKAY;
    if (read_error_lines.exists(read.line) || rng.chance(read_error_percent)) begin
      read.resp = RESP_SLVERR;
      read_error_lines.delete(read.line);
    end

    // Same-ID reads keep their order
    foreach (reads[port][index])
    if (reads[port][index].id == read.id) previous_due = reads[port][index].due_edge;
    read.due_edge = current_edge + longint'(read_latency());
    if (read.due_edge <= previous_due) read.due_edge = previous_due + 1;
    spread_beats(read);

    tb_trace($sformatf("memory %0d read line 0x%0h id %0d", port, read.line, read.id));
    reads[port].push_back(read);
    read_log.push_back(read);
    reads_accepted++;
  endfunction

  // With beat_spread_latency set, the first beat of beat_spread_percent of
  // the reads is due after the read latency and the last one that many
  // cycles after AR, with the beats between at random edges. Otherwise every
  // beat is due with the first.
  function void spread_beats(sal_tb_mem_read read);
    longint last_due = read.accept_edge + longint'(beat_spread_latency);
    bit     spread = beat_spread_latency != 0 && rng.chance(beat_spread_percent);
    read.beat_due_edge[0] = read.due_edge;
    for (int beat = 1; beat < read.beats; beat++) begin
      longint earliest = read.beat_due_edge[beat-1];
      longint latest = last_due - longint'(read.beats) + longint'(beat) + 1;
      if (!spread || latest <= earliest) read.beat_due_edge[beat] = earliest;
      else if (beat == read.beats - 1) read.beat_due_edge[beat] = latest;
      else read.beat_due_edge[beat] = earliest + longint'(rng.below(int'(latest - earliest) + 1));
    end
  endfunction

  function void accept_write(int port, sal_mem_aw_t aw);
    sal_tb_mem_write write = new();

    check_address(port, "write", aw, 1'b0);
    write.id          = aw.id;
    write.line        = line_of(aw.addr);
    write.first_beat  = int'(aw.addr[5:4]);
    write.beats       = int'(aw.len) + 1;
    write.accept_edge = current_edge;
    write.resp        = RESP_OKAY;
    if (write_lines[port].exists(write.line))
      tb_fail($sformatf(
              "memory write to line 0x%0h issued while an earlier write awaits B", write.line));
    if (int'(aw.id) >= write_ids || write_id_busy[port].exists(int'(aw.id)))
      tb_fail($sformatf("memory port %0d write ID %0d out of range or still in use", port, aw.id));
    write_id_busy[port][int'(aw.id)] = 1'b1;
    write_lines[port][write.line] = 1;
    writes[port].push_back(write);
    write_log.push_back(write);
    writes_accepted++;
  endfunction

  function void accept_beat(int port, sal_mem_w_t w);
    sal_tb_mem_write write = writes[port][0];
    int              beat;

    beat = write.first_beat + write.beats_received;
    write.data[beat*DATA_WIDTH+:DATA_WIDTH] = w.data;
    write.strobe[beat*STRB_WIDTH+:STRB_WIDTH] = w.strb;
    write.beats_received++;
    if (w.last != (write.beats_received == write.beats))
      tb_fail($sformatf("memory port %0d WLAST wrong on beat %0d", port, write.beats_received));
    if (!w.last) return;

    void'(writes[port].pop_front());
    if (write_error_lines.exists(write.line) || rng.chance(write_error_percent)) begin
      write.resp = RESP_SLVERR;
      write_error_lines.delete(write.line);
    end
    tb_trace($sformatf("memory %0d write line 0x%0h strobe 0x%0h", port, write.line, write.strobe));
    env.ref_model.memory_write(port, write.line, write.data, write.strobe);
    image[write.line] = merge_bytes(peek(write.line), write.data, write.strobe);
    line_writes[write.line]++;
    write.due_edge = current_edge + longint'(rng.range(write_latency_min, write_latency_max));
    responses[port].push_back(write);
  endfunction

  function void read_beat_taken(int port);
    sal_tb_mem_read read = reads[port][current_read[port]];
    read.beats_sent++;
    read_beats++;
    if (read.beats_sent == read.beats) begin
      read.last_beat_edge = current_edge;
      read_id_busy[port].delete(int'(read.id));
      reads[port].delete(current_read[port]);
    end
    current_read[port] = -1;
  endfunction

  function void write_response_taken(int port);
    sal_tb_mem_write write = responses[port][current_b[port]];
    if (current_b[port] != 0) b_reordered++;
    responses[port].delete(current_b[port]);
    current_b[port] = -1;
    write.b_edge = current_edge;
    write_lines[port].delete(write.line);
    write_id_busy[port].delete(int'(write.id));
  endfunction

  // ==========================================================================
  // Drive
  // ==========================================================================

  function void drive(int port);
    virtual sal_tb_mem_if vif = mem_vif[port];
    sal_mem_r_t           r;
    sal_mem_b_t           b;
    bit                   b_held;
    bit                   b_due;

    vif.ar_ready = rng.chance(ar_ready_percent);
    // AXI4 lets a slave hold AWREADY until it has seen write data, so this
    // mode takes an AW only once a W beat has arrived ahead of it.
    vif.aw_ready = rng.chance(aw_ready_percent) && (!aw_waits_for_w || beats[port].size() != 0);
    vif.w_ready = rng.chance(w_ready_percent);

    // R: a presented beat stays until taken. Otherwise the oldest due read
    // continues, or with interleaving any due read whose ID is first in line.
    r = '0;
    vif.r_valid = 1'b0;
    if (!(vif.r_valid_q && !vif.r_ready_q) || current_read[port] < 0) begin
      int candidates[$];
      foreach (reads[port][index]) begin
        bit older_same_id = 1'b0;
        for (int older = 0; older < index; older++)
        if (reads[port][older].id == reads[port][index].id) older_same_id = 1'b1;
        if (!older_same_id &&
            reads[port][index].beat_due_edge[reads[port][index].beats_sent] <= current_edge)
          candidates.push_back(index);
      end
      current_read[port] = -1;
      foreach (candidates[index])
      if (reads[port][candidates[index]].beats_sent != 0 && !interleave)
        current_read[port] = candidates[index];
      if (current_read[port] < 0 && candidates.size() != 0)
        current_read[port] = interleave ? candidates[rng.below(candidates.size())] : candidates[0];
    end
    if (current_read[port] >= 0) begin
      sal_tb_mem_read read = reads[port][current_read[port]];
      int             beat = read.first_beat + read.beats_sent;
      if (vif.r_valid_q && !vif.r_ready_q || rng.chance(r_valid_percent)) begin
        vif.r_valid = 1'b1;
        r.id        = read.id;
        r.data      = beat_of(read.data, beat);
        r.resp      = read.resp;
        r.last      = read.beats_sent + 1 == read.beats;
      end
    end
    vif.r = r;

    // B: the oldest due write, or with reordering any due write
    b = '0;
    vif.b_valid = 1'b0;
    b_held = vif.b_valid_q && !vif.b_ready_q;
    if (!b_held) begin
      int candidates[$];
      foreach (responses[port][index])
      if (responses[port][index].due_edge <= current_edge) candidates.push_back(index);
      current_b[port] = -1;
      if (candidates.size() != 0)
        current_b[port] = b_reorder ? candidates[rng.below(candidates.size())] : candidates[0];
      if (!b_reorder && current_b[port] != 0) current_b[port] = -1;
    end
    b_due = current_b[port] >= 0;
    if (b_due && (b_held || rng.chance(b_valid_percent))) begin
      vif.b_valid = 1'b1;
      b.id        = responses[port][current_b[port]].id;
      b.resp      = responses[port][current_b[port]].resp;
    end
    vif.b = b;
  endfunction

  function void drive_idle(int port);
    virtual sal_tb_mem_if vif = mem_vif[port];
    vif.ar_ready = 1'b0;
    vif.aw_ready = 1'b0;
    vif.w_ready  = 1'b0;
    vif.r_valid  = 1'b0;
    vif.r        = '0;
    vif.b_valid  = 1'b0;
    vif.b        = '0;
  endfunction
endclass
