// ============================================================================
// sal_tb_env.svh : environment, clocked loop, watchdog and test tasks
// ============================================================================

class sal_tb_env;
  bit              [63:0] seed;
  sal_tb_cluster          cluster                 [NUM_CLUSTERS];
  sal_tb_io_master        io                      [NUM_IO_PORTS];
  sal_tb_requester        port                    [   NUM_PORTS];
  sal_tb_memory           memory;
  sal_tb_ref_model        ref_model;
  sal_tb_apb              apb;

  // Watchdog
  longint                 watchdog_limit                          = 20000;
  longint                 edge_budget                             = 1_000_000;
  longint                 last_progress_edge;
  bit                     in_reset;
  longint                 reset_release_edge                      = -1;

  // Stress settings from the command line, -1 where not given
  int                     stall_percent                           = -1;
  int                     w_stall_percent                         = -1;
  int                     snoop_delay_max                         = -1;
  int                     ack_delay_max                           = -1;
  int                     w_early_percent                         = -1;
  int                     line_limit                              = -1;
  int                     clean_data_percent                      = -1;
  int                     memory_write_latency_max                = -1;
  bit                     memory_slow;
  bit                     memory_interleave;
  bit                     memory_b_reorder;
  bit                     memory_aw_waits_for_w;
  bit                     one_set;
  line_t                  one_set_moved           [      line_t];
  line_t                  one_set_base;

  function new(bit [63:0] seed);
    this.seed = seed;
    memory    = new(this, seed);
    ref_model = new(this);
    apb       = new();
    for (int index = 0; index < NUM_CLUSTERS; index++) begin
      cluster[index] = new(this, index, seed);
      port[index]    = cluster[index];
    end
    for (int index = 0; index < NUM_IO_PORTS; index++) begin
      io[index]                = new(this, NUM_CLUSTERS + index, seed);
      port[NUM_CLUSTERS+index] = io[index];
    end
    read_stress_settings();
  endfunction

  // ==========================================================================
  // Stress settings
  // ==========================================================================

  function void read_stress_settings();
    void'($value$plusargs("STALL=%d", stall_percent));
    void'($value$plusargs("W_STALL=%d", w_stall_percent));
    void'($value$plusargs("SNOOP_DELAY_MAX=%d", snoop_delay_max));
    void'($value$plusargs("ACK_DELAY_MAX=%d", ack_delay_max));
    void'($value$plusargs("W_EARLY=%d", w_early_percent));
    void'($value$plusargs("LINES=%d", line_limit));
    void'($value$plusargs("CLEAN_DATA=%d", clean_data_percent));
    void'($value$plusargs("MEM_WRITE_LATENCY=%d", memory_write_latency_max));
    memory_slow           = $test$plusargs("MEM_SLOW");
    memory_interleave     = $test$plusargs("MEM_INTERLEAVE");
    memory_b_reorder      = $test$plusargs("MEM_B_REORDER");
    memory_aw_waits_for_w = $test$plusargs("MEM_AW_WAITS_FOR_W");
    one_set               = $test$plusargs("ONE_SET");
  endfunction

  static function int cap(int percent, int limit);
    return (limit >= 0 && percent > limit) ? limit : percent;
  endfunction

  // Settings only tighten what the test chose, so a test keeps its own
  // stalls where they are harder than the command line asks.
  function void apply_stress();
    for (int index = 0; index < NUM_PORTS; index++) begin
      sal_tb_requester requester = port[index];
      requester.ar_valid_percent = cap(requester.ar_valid_percent, stall_percent);
      requester.aw_valid_percent = cap(requester.aw_valid_percent, stall_percent);
      requester.w_valid_percent  = cap(requester.w_valid_percent, stall_percent);
      requester.w_valid_percent  = cap(requester.w_valid_percent, w_stall_percent);
      requester.r_ready_percent  = cap(requester.r_ready_percent, stall_percent);
      requester.b_ready_percent  = cap(requester.b_ready_percent, stall_percent);
      if (w_early_percent >= 0) requester.w_early_percent = w_early_percent;
    end
    for (int index = 0; index < NUM_CLUSTERS; index++) begin
      cluster[index].ac_ready_percent = cap(cluster[index].ac_ready_percent, stall_percent);
      cluster[index].cd_valid_percent = cap(cluster[index].cd_valid_percent, stall_percent);
      if (snoop_delay_max > cluster[index].snoop_delay_max)
        cluster[index].snoop_delay_max = snoop_delay_max;
      if (ack_delay_max > cluster[index].ack_delay_max)
        cluster[index].ack_delay_max = ack_delay_max;
      if (clean_data_percent >= 0) cluster[index].clean_data_percent = clean_data_percent;
    end
    memory.ar_ready_percent = cap(memory.ar_ready_percent, stall_percent);
    memory.aw_ready_percent = cap(memory.aw_ready_percent, stall_percent);
    memory.w_ready_percent  = cap(memory.w_ready_percent, stall_percent);
    memory.w_ready_percent  = cap(memory.w_ready_percent, w_stall_percent);
    memory.r_valid_percent  = cap(memory.r_valid_percent, stall_percent);
    memory.b_valid_percent  = cap(memory.b_valid_percent, stall_percent);
    if (memory_write_latency_max > memory.write_latency_max)
      memory.write_latency_max = memory_write_latency_max;
    if (memory_slow) memory.fast = 1'b0;
    if (memory_interleave) memory.interleave = 1'b1;
    if (memory_b_reorder) memory.b_reorder = 1'b1;
    if (memory_aw_waits_for_w) memory.aw_waits_for_w = 1'b1;
    reshape_lines();
  endfunction

  // LINES keeps the first lines of every random line set. ONE_SET moves every
  // line of those sets into one filter set, keeping its memory port, so that
  // allocations make victims. The moved lines sit above every line a test
  // names, so none of them meets a non-snooping line, and a line moved once
  // is not moved again.
  function void reshape_lines();
    for (int index = 0; index < NUM_PORTS; index++) begin
      line_t lines[$];
      if (index < NUM_CLUSTERS) lines = cluster[index].line_set;
      else lines = io[index-NUM_CLUSTERS].line_set;
      if (line_limit > 0 && lines.size() > line_limit) lines = lines[0:line_limit-1];
      if (one_set)
        foreach (lines[position])
        if ((lines[position] & ONE_SET_REGION) == '0)
          lines[position] = one_set_line(lines[position]);
      if (index < NUM_CLUSTERS) cluster[index].line_set = lines;
      else io[index-NUM_CLUSTERS].line_set = lines;
    end
  endfunction

  function line_t one_set_line(line_t line);
    if (!one_set_moved.exists(line)) begin
      if (one_set_moved.num() == 0) one_set_base = line | ONE_SET_REGION;
      one_set_moved[line] = one_set_base + line_t'(one_set_moved.num()) * line_t'(FILTER_SETS);
    end
    return one_set_moved[line];
  endfunction

  // ==========================================================================
  // Clocked loop
  // ==========================================================================

  task run();
    sys_vif.rst_n = 1'b0;
    drive_idle();
    forever begin
      @(negedge sys_vif.i_clk);
      step();
    end
  endtask

  function void step();
    current_edge++;

    if (!sys_vif.rst_n_q) begin
      if (!in_reset) begin
        in_reset = 1'b1;
        for (int index = 0; index < NUM_PORTS; index++) port[index].reset();
        memory.reset();
        ref_model.reset_to_memory();
      end
      check_reset_outputs();
      drive_idle();
      last_progress_edge = current_edge;
      return;
    end
    if (in_reset) begin
      in_reset           = 1'b0;
      reset_release_edge = current_edge;
      apply_stress();
    end

    for (int index = 0; index < NUM_MEM_PORTS; index++) memory.sample(index);
    for (int index = 0; index < NUM_PORTS; index++) port[index].sample();
    check_watchdog();
    for (int index = 0; index < NUM_MEM_PORTS; index++) memory.drive(index);
    for (int index = 0; index < NUM_PORTS; index++) port[index].drive();
  endfunction

  function void drive_idle();
    for (int index = 0; index < NUM_PORTS; index++) port[index].drive_idle();
    for (int index = 0; index < NUM_MEM_PORTS; index++) memory.drive_idle(index);
  endfunction

  // No port may offer or accept a transfer while the block is in reset
  function void check_reset_outputs();
    string offending = "";

    for (int index = 0; index < NUM_PORTS; index++) begin
      virtual sal_tb_port_if port_if = port_vif[index];
      string                 name = port_name(index);
      if (port_if.ar_ready !== 1'b0) offending = {offending, " ", name, ".ar_ready"};
      if (port_if.aw_ready !== 1'b0) offending = {offending, " ", name, ".aw_ready"};
      if (port_if.w_ready !== 1'b0) offending = {offending, " ", name, ".w_ready"};
      if (port_if.r_valid !== 1'b0) offending = {offending, " ", name, ".r_valid"};
      if (port_if.b_valid !== 1'b0) offending = {offending, " ", name, ".b_valid"};
      if (index >= NUM_CLUSTERS) continue;
      if (port_if.ac_valid !== 1'b0) offending = {offending, " ", name, ".ac_valid"};
      if (port_if.cr_ready !== 1'b0) offending = {offending, " ", name, ".cr_ready"};
      if (port_if.cd_ready !== 1'b0) offending = {offending, " ", name, ".cd_ready"};
    end
    for (int index = 0; index < NUM_MEM_PORTS; index++) begin
      virtual sal_tb_mem_if mem_if = mem_vif[index];
      string                name = $sformatf("mem%0d", index);
      if (mem_if.ar_valid !== 1'b0) offending = {offending, " ", name, ".ar_valid"};
      if (mem_if.aw_valid !== 1'b0) offending = {offending, " ", name, ".aw_valid"};
      if (mem_if.w_valid !== 1'b0) offending = {offending, " ", name, ".w_valid"};
      if (mem_if.r_ready !== 1'b0) offending = {offending, " ", name, ".r_ready"};
      if (mem_if.b_ready !== 1'b0) offending = {offending, " ", name, ".b_ready"};
    end
    if (apb_vif.pready !== 1'b0) offending = {offending, " pready"};
    if (offending != "") report_reset_violation({"not low in reset:", offending});
  endfunction

  virtual function void report_reset_violation(string text);
    tb_fail(text);
  endfunction

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  function void progress();
    last_progress_edge = current_edge;
  endfunction

  function bit busy();
    for (int index = 0; index < NUM_PORTS; index++) if (port[index].busy()) return 1'b1;
    return !memory.idle();
  endfunction

  function void check_watchdog();
    if (current_edge > edge_budget) begin
      report_outstanding();
      tb_fail($sformatf("test ran past its budget of %0d cycles", edge_budget));
    end
    if (busy() && current_edge - last_progress_edge > watchdog_limit) begin
      report_outstanding();
      tb_fail($sformatf("watchdog: no transaction completed for %0d cycles", watchdog_limit));
    end
  endfunction

  function void report_outstanding();
    for (int index = 0; index < NUM_PORTS; index++) port[index].report_outstanding();
    for (int index = 0; index < NUM_MEM_PORTS; index++)
    tb_note($sformatf(
            "  memory port %0d: %0d reads, %0d writes, %0d B pending",
            index,
            memory.reads[index].size(),
            memory.writes[index].size(),
            memory.responses[index].size()
            ));
  endfunction

  // ==========================================================================
  // Snoop causes
  // ==========================================================================

  // A request of another port, accepted before the snoop, that may ask for it
  function bit snoop_cause_exists(int snooped_port, line_t line, int beat, sal_snoop_op_e op,
                                  longint valid_edge);
    for (int index = 0; index < NUM_PORTS; index++) begin
      if (index == snooped_port) continue;
      foreach (port[index].reads[request])
      if (snoop_caused_by(port[index].reads[request], line, beat, op, valid_edge)) return 1'b1;
      foreach (port[index].writes[request])
      if (snoop_caused_by(port[index].writes[request], line, beat, op, valid_edge)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit snoop_caused_by(sal_tb_request request, line_t line, int beat, sal_snoop_op_e op,
                               longint valid_edge);
    if (request.line != line || request.issue_edge >= valid_edge) return 1'b0;
    if (!snoop_matches(op, request.opcode)) return 1'b0;
    return !snoop_names_beat(op) || beat == request.first_beat;
  endfunction

  function bit dvm_snoop_expected(int snooped_port, sal_snoop_op_e op);
    if (op == SNP_DVM_COMPLETE) begin
      if (cluster[snooped_port].dvm_complete_expected > 0) return 1'b1;
      foreach (port[snooped_port].reads[request])
      if (port[snooped_port].reads[request].opcode == OP_DVM_SYNC) return 1'b1;
      return 1'b0;
    end
    for (int index = 0; index < NUM_CLUSTERS; index++) begin
      if (index == snooped_port) continue;
      foreach (port[index].reads[request])
      if (port[index].reads[request].opcode inside {OP_DVM_MESSAGE, OP_DVM_SYNC}) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Configuration
  // ==========================================================================

  function void set_backpressure(int ready_percent);
    memory.set_backpressure(ready_percent);
    for (int index = 0; index < NUM_PORTS; index++) port[index].set_backpressure(ready_percent);
    for (int index = 0; index < NUM_CLUSTERS; index++) begin
      cluster[index].ac_ready_percent = ready_percent;
      cluster[index].cd_valid_percent = ready_percent;
    end
    apply_stress();
  endfunction

  function void set_snoop_delay(int delay_min, int delay_max);
    for (int index = 0; index < NUM_CLUSTERS; index++) begin
      cluster[index].snoop_delay_min = delay_min;
      cluster[index].snoop_delay_max = delay_max;
    end
    apply_stress();
  endfunction

  function void set_traffic(bit enable);
    for (int index = 0; index < NUM_CLUSTERS; index++) cluster[index].traffic_enable = enable;
    for (int index = 0; index < NUM_IO_PORTS; index++) io[index].traffic_enable = enable;
  endfunction

  function int unsigned completed();
    int unsigned total = 0;
    for (int index = 0; index < NUM_PORTS; index++) total += port[index].completed_count;
    return total;
  endfunction

  // ==========================================================================
  // Test tasks
  // ==========================================================================

  task wait_edges(int count);
    repeat (count) @(posedge sys_vif.i_clk);
  endtask

  task reset_dut(int edges = 16);
    reset_assert(edges);
    reset_release();
  endtask

  // Requests submitted between these two calls are valid from the first
  // cycle after reset.
  task reset_assert(int edges = 16);
    @(negedge sys_vif.i_clk);
    sys_vif.rst_n = 1'b0;
    repeat (edges) @(negedge sys_vif.i_clk);
  endtask

  task reset_release();
    sys_vif.rst_n = 1'b1;
    @(posedge sys_vif.i_clk);
  endtask

  task wait_done(sal_tb_request request, int timeout = 20000);
    longint start = current_edge;
    while (!request.done) begin
      @(posedge sys_vif.i_clk);
      if (current_edge - start > longint'(timeout)) begin
        report_outstanding();
        tb_fail($sformatf("no response within %0d cycles to %s", timeout, request.describe()));
      end
    end
  endtask

  task wait_acked(sal_tb_request request, int timeout = 20000);
    wait_done(request, timeout);
    while (!request.acked && request.port < NUM_CLUSTERS) @(posedge sys_vif.i_clk);
    @(posedge sys_vif.i_clk);
  endtask

  // Issue one request and wait for its acknowledge
  task transact(sal_tb_request request, int timeout = 20000);
    port[request.port].submit(request);
    wait_acked(request, timeout);
  endtask

  task wait_idle(int timeout = 200000);
    longint start = current_edge;
    while (busy()) begin
      @(posedge sys_vif.i_clk);
      if (current_edge - start > longint'(timeout)) begin
        report_outstanding();
        tb_fail($sformatf("traffic did not drain within %0d cycles", timeout));
      end
    end
    wait_edges(4);
  endtask

  // Stop traffic, drain, compare memory and caches with the reference
  task finish();
    set_traffic(1'b0);
    wait_idle();
    ref_model.final_check();
    tb_note($sformatf(
            "%0d transactions completed, %0d memory reads, %0d memory writes",
            completed(),
            memory.reads_accepted,
            memory.writes_accepted
            ));
    if (memory.b_reorder) tb_note($sformatf("%0d memory B out of order", memory.b_reordered));
    tb_pass();
  endtask
endclass
