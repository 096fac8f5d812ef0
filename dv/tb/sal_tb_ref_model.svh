// ============================================================================
// sal_tb_ref_model.svh : golden memory and coherence checks
// ============================================================================

// The latest value of a line changes when a unique holder stores, when a
// requester write reaches a memory port, or when MakeInvalid drops dirty data.
// Reads that end in a cached state hold the line at the home until their
// acknowledge, so their data must equal the latest value exactly. ReadOnce
// and ReadNoSnoop only have to return a value the line held at some moment
// while they were outstanding.

class sal_tb_ref_model;
  sal_tb_env          env;

  line_data_t         latest         [line_t];
  line_data_t         stale_allowed  [line_t] [$];
  sal_tb_write_record pending        [     $];
  sal_tb_read_window  windows        [     $];

  int unsigned        reads_checked;
  int unsigned        writes_checked;
  int unsigned        grants_checked;

  function new(sal_tb_env env);
    this.env = env;
  endfunction

  function void reset_to_memory();
    latest.delete();
    stale_allowed.delete();
    pending.delete();
    windows.delete();
  endfunction

  // ==========================================================================
  // Latest values
  // ==========================================================================

  function line_data_t value(line_t line);
    if (!latest.exists(line)) latest[line] = env.memory.peek(line);
    return latest[line];
  endfunction

  function void commit(line_t line, line_data_t data);
    void'(value(line));
    latest[line] = data;
    foreach (windows[index])
    if (windows[index].line == line) windows[index].versions.push_back(data);
  endfunction

  function void store(int cluster, line_t line, line_data_t data);
    commit(line, data);
  endfunction

  // MakeInvalid drops dirty data, so the line falls back to memory
  function void discard_dirty(line_t line);
    commit(line, env.memory.peek(line));
  endfunction

  // Dirty data passed on CD may reach memory after a new unique holder has
  // stored, when the requester did not take it (ReadClean, a second dirty
  // response, CleanShared). A requester granted PassDirty took it, so nothing
  // it passed may be written any more.
  function void allow_stale(line_t line, line_data_t data);
    stale_allowed[line].push_back(data);
  endfunction

  function void dirty_taken(line_t line);
    stale_allowed.delete(line);
  endfunction

  // ==========================================================================
  // Reads
  // ==========================================================================

  function sal_tb_read_window open_window(line_t line);
    sal_tb_read_window window = new();
    window.line = line;
    window.versions.push_back(value(line));
    windows.push_back(window);
    return window;
  endfunction

  function void close_window(sal_tb_read_window window);
    foreach (windows[index])
    if (windows[index] == window) begin
      windows.delete(index);
      break;
    end
  endfunction

  function void check_read(sal_tb_request request, bit strict);
    int         last_beat = request.first_beat + request.beats_received - 1;
    line_mask_t mask = beat_mask(request.first_beat, last_beat);
    line_data_t expected = value(request.line);
    bit         found;

    reads_checked++;
    if (strict || request.window == null) begin
      found = ((request.read_data ^ expected) & expand_mask(mask)) == '0;
    end else begin
      foreach (request.window.versions[index])
      if (((request.read_data ^ request.window.versions[index]) & expand_mask(mask)) == '0)
        found = 1'b1;
    end
    if (request.window != null) close_window(request.window);
    if (!found) begin
      for (int beat = request.first_beat; beat <= last_beat; beat++) begin
        logic [DATA_WIDTH-1:0] seen = beat_of(request.read_data, beat);
        logic [DATA_WIDTH-1:0] wanted = beat_of(expected, beat);
        tb_note($sformatf("beat %0d got 0x%h expected 0x%h", beat, seen, wanted));
      end
      tb_fail($sformatf("read data mismatch: %s", request.describe()));
    end
  endfunction

  // ==========================================================================
  // Writes
  // ==========================================================================

  function sal_tb_write_record write_issued(sal_tb_request request);
    sal_tb_write_record record = new();
    record.port   = request.port;
    record.serial = request.serial;
    record.line   = request.line;
    record.data   = request.write_data;
    record.strobe = request.write_strobe;
    pending.push_back(record);
    return record;
  endfunction

  // Every byte written to memory must be the latest value, data of a write
  // still in flight to that line, or a copy passed on CleanShared.
  function void memory_write(int mem_port, line_t line, line_data_t data, line_mask_t strobe);
    line_data_t current = value(line);
    line_data_t strobe_bits = expand_mask(strobe);
    bit         byte_ok;

    writes_checked++;
    if (((data ^ current) & strobe_bits) == '0 && stale_allowed.exists(line))
      foreach (stale_allowed[line][index])
      if (((data ^ stale_allowed[line][index]) & strobe_bits) == '0) begin
        stale_allowed[line].delete(index);
        break;
      end
    if (((data ^ current) & strobe_bits) != '0) begin
      bit stale_match = 1'b0;
      if (stale_allowed.exists(line))
        foreach (stale_allowed[line][index])
        if (!stale_match && ((data ^ stale_allowed[line][index]) & strobe_bits) == '0) begin
          stale_match = 1'b1;
          stale_allowed[line].delete(index);
        end
      if (!stale_match) begin
        for (int index = 0; index < LINE_BYTES; index++) begin
          if (!strobe[index] || data[index*8+:8] == current[index*8+:8]) continue;
          byte_ok = 1'b0;
          foreach (pending[record])
          if (pending[record].line == line && pending[record].strobe[index] &&
                pending[record].data[index*8+:8] == data[index*8+:8])
            byte_ok = 1'b1;
          if (!byte_ok)
            tb_fail($sformatf(
                    "memory port %0d wrote stale or unknown data to line 0x%0h byte %0d: 0x%0h, latest 0x%0h",
                    mem_port,
                    line,
                    index,
                    data[index*8+:8],
                    current[index*8+:8]
                    ));
        end
      end
    end

    // Requester writes become visible here, in memory order
    for (int record = 0; record < pending.size(); record++) begin
      if (pending[record].line != line) continue;
      if ((pending[record].strobe & ~strobe) != '0) continue;
      if (((pending[record].data ^ data) & expand_mask(pending[record].strobe)) != '0) continue;
      pending[record].committed   = 1'b1;
      pending[record].commit_edge = current_edge;
      commit(line, merge_bytes(value(line), pending[record].data, pending[record].strobe));
      pending.delete(record);
      break;
    end
  endfunction

  function void write_response(sal_tb_request request);
    if (request.record == null) return;
    if (request.write_resp != RESP_OKAY) begin
      foreach (pending[index])
      if (pending[index] == request.record) begin
        pending.delete(index);
        break;
      end
      return;
    end
    if (!request.record.committed)
      tb_fail($sformatf("B returned before the write reached memory: %s", request.describe()));
  endfunction

  // ==========================================================================
  // Granted states
  // ==========================================================================

  function void check_owners(line_t line, string context_name);
    int dirty_owners;
    int unique_holder;
    int holders;

    unique_holder = -1;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      cache_state_e state = env.cluster[cluster].state_of(line);
      if (state == STATE_I) continue;
      holders++;
      if (is_dirty_state(state)) dirty_owners++;
      if (is_unique_state(state)) unique_holder = cluster;
    end
    if (dirty_owners > 1)
      tb_fail($sformatf("%s: %0d dirty owners of line 0x%0h", context_name, dirty_owners, line));
    if (unique_holder >= 0 && holders > 1)
      tb_fail($sformatf(
              "%s: C%0d holds line 0x%0h unique while %0d clusters hold it",
              context_name,
              unique_holder,
              line,
              holders
              ));
  endfunction

  function void check_grant(sal_tb_request request);
    grants_checked++;
    check_owners(request.line, $sformatf("grant to %s", request.describe()));
  endfunction

  // ==========================================================================
  // End of test
  // ==========================================================================

  function void final_check();
    line_t lines[$];

    foreach (latest[line]) lines.push_back(line);
    foreach (env.memory.image[line]) if (!latest.exists(line)) lines.push_back(line);

    if (pending.size() != 0)
      tb_fail($sformatf(
              "%0d requester writes never reached memory, first #%0d line 0x%0h",
              pending.size(),
              pending[0].serial,
              pending[0].line
              ));

    foreach (lines[index]) begin
      line_t      line = lines[index];
      line_data_t expected = value(line);
      bit         dirty_held = 1'b0;
      check_owners(line, "end of test");
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
        cache_state_e state = env.cluster[cluster].state_of(line);
        if (state == STATE_I) continue;
        if (is_dirty_state(state)) dirty_held = 1'b1;
        if (env.cluster[cluster].data_of(line) != expected)
          tb_fail($sformatf(
                  "end of test: C%0d copy of line 0x%0h (%s) is not the latest",
                  cluster,
                  line,
                  state.name()
                  ));
      end
      if (!dirty_held && env.memory.peek(line) != expected)
        tb_fail($sformatf("end of test: memory line 0x%0h differs from the reference", line));
    end
    tb_note($sformatf(
            "reference: %0d reads, %0d memory writes, %0d grants checked, %0d lines",
            reads_checked,
            writes_checked,
            grants_checked,
            lines.size()
            ));
  endfunction

  static function line_data_t expand_mask(line_mask_t mask);
    line_data_t bits;
    for (int index = 0; index < LINE_BYTES; index++) bits[index*8+:8] = {8{mask[index]}};
    return bits;
  endfunction
endclass
