// ============================================================================
// sal_review2_test_pkg.sv : memory port, line buffer and ingress review tests
// ============================================================================

package sal_review2_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_test_pkg::*;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  localparam int WRITE_WINDOW = 2000;
  localparam int STRESS_COMPLETIONS = 3000;
  localparam int HELD_WINDOW = 400;

  function automatic int io_port(int io);
    return NUM_CLUSTERS + io;
  endfunction

  // ==========================================================================
  // Memory that takes AW only after a W beat
  // ==========================================================================

  // The memory holds AWREADY low until it has a W beat that no AW has
  // claimed yet, which AXI4 allows a slave to do. A master that holds WVALID
  // until its AW handshake then never completes the write.
  task automatic aw_after_w_case(sal_tb_env env, sal_opcode_e opcode, line_t line, bit [7:0] id);
    sal_tb_request write;
    sal_tb_request read;
    longint        start_edge;

    write    = env.io[0].make_request(opcode, line);
    write.id = id;
    env.io[0].submit(write);

    start_edge = current_edge;
    while (!write.done) begin
      env.wait_edges(1);
      if (current_edge - start_edge > longint'(WRITE_WINDOW)) begin
        env.report_outstanding();
        tb_note($sformatf(
                "memory port %0d: AWVALID %0b, WVALID %0b",
                int'(line[0]),
                mem_vif[int'(line[0])].aw_valid_q,
                mem_vif[int'(line[0])].w_valid_q
                ));
        tb_fail($sformatf(
                "%s not answered in %0d cycles with a memory that waits for WVALID before AWREADY",
                write.describe(),
                WRITE_WINDOW
                ));
      end
    end

    read = env.io[1].make_request(OP_READ_NO_SNOOP, line);
    read.first_beat = 0;
    read.last_beat = BEATS_PER_LINE - 1;
    env.transact(read);
  endtask

  task automatic test_review2_mem_aw_after_w(sal_tb_env env);
    env.memory.fast           = 1'b1;
    env.memory.aw_waits_for_w = 1'b1;
    start(env);
    aw_after_w_case(env, OP_WRITE_NO_SNOOP, 34'h3_A000, 8'h1);
    aw_after_w_case(env, OP_WRITE_UNIQUE, 34'h3_A101, 8'h2);
    env.finish();
  endtask

  // ==========================================================================
  // Same-line order under held B responses
  // ==========================================================================

  // All lines sit on memory port 0, and B responses are held back, so many
  // reads and writes wait at the port behind writes of their own line while
  // others pass. The memory model fails a read or write issued while a write
  // of its line awaits B, and the reference model checks every read.
  task automatic test_review2_mem_same_line_stress(sal_tb_env env);
    line_t lines[$];
    line_t no_snoop_lines[$];

    for (int index = 0; index < 6; index++) lines.push_back(34'h0_D000 + 34'(2 * index));
    for (int index = 0; index < 6; index++) no_snoop_lines.push_back(34'h0_D800 + 34'(2 * index));
    mixed_weights(env);
    for (int index = 0; index < NUM_IO_PORTS; index++) begin
      env.io[index].op_weight[OP_READ_NO_SNOOP]  = 3;
      env.io[index].op_weight[OP_WRITE_NO_SNOOP] = 3;
      env.io[index].line_set                     = lines;
      env.io[index].no_snoop_set                 = no_snoop_lines;
      env.io[index].issue_percent                = 40;
      env.io[index].w_early_percent              = 30;
    end
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].line_set        = lines;
      env.cluster[cluster].issue_percent   = 30;
      env.cluster[cluster].store_percent   = 40;
      env.cluster[cluster].keep_snoop_log  = 1'b0;
      env.cluster[cluster].w_early_percent = 30;
    end
    env.set_snoop_delay(1, 8);
    env.memory.fast             = 1'b1;
    env.memory.interleave       = 1'b1;
    env.memory.aw_ready_percent = 60;
    env.memory.w_ready_percent  = 60;
    env.memory.b_valid_percent  = 8;
    start(env);
    env.set_traffic(1'b1);
    while (env.completed() < STRESS_COMPLETIONS) env.wait_edges(100);
    tb_note($sformatf(
            "%0d memory reads and %0d memory writes on port 0",
            env.memory.reads_accepted,
            env.memory.writes_accepted
            ));
    env.finish();
  endtask

  // ==========================================================================
  // AR and AW offered together on an idle port
  // ==========================================================================

  function automatic sal_tb_request port_request(sal_tb_env env, int port, sal_opcode_e opcode,
                                                 line_t line, bit [7:0] id);
    sal_tb_request request;
    if (port < NUM_CLUSTERS) request = env.cluster[port].make_request(opcode, line);
    else request = env.io[port-NUM_CLUSTERS].make_request(opcode, line);
    request.id = id;
    return request;
  endfunction

  function automatic sal_tb_request barrier_half(int port, bit is_write, bit [7:0] id);
    sal_tb_request request = new(port, OP_BARRIER_MEMORY, '0, 0, 0);
    request.id       = id;
    request.is_write = is_write;
    return request;
  endfunction

  function automatic void expect_pair_taken(sal_tb_request first, sal_tb_request second);
    if (first.addr_valid_edge != second.addr_valid_edge)
      tb_fail($sformatf(
              "%s and %s were not offered in one cycle", first.describe(), second.describe()));
    if (first.issue_edge != first.addr_valid_edge || second.issue_edge != second.addr_valid_edge)
      tb_fail($sformatf(
              "%s taken at %0d and %s at %0d, both offered at %0d on an idle port",
              first.describe(),
              first.issue_edge,
              second.describe(),
              second.issue_edge,
              first.addr_valid_edge
              ));
  endfunction

  task automatic wait_pair_issued(sal_tb_env env, sal_tb_request first, sal_tb_request second);
    longint start_edge = current_edge;
    while (!first.issued || !second.issued) begin
      env.wait_edges(1);
      if (current_edge - start_edge > longint'(WRITE_WINDOW))
        tb_fail($sformatf("%s and %s not taken", first.describe(), second.describe()));
    end
  endtask

  // Rule R7 opens both channels of a port that holds no request, so an AR and
  // an AW offered in one cycle are both taken at its edge, and the AW counts
  // as handshaken after the AR. A barrier AR half therefore does not wait for
  // a write taken with it, while a barrier AW half waits for a read taken
  // with it (Table 25). The response of that request is held back to tell.
  task automatic test_review2_ready_pair(sal_tb_env env);
    sal_tb_request read;
    sal_tb_request write;
    sal_tb_request barrier           [2];
    line_t         line = 34'h0_E100;

    env.memory.fast = 1'b1;
    start(env);
    env.transact(port_request(env, io_port(1), OP_READ_NO_SNOOP, line + 34'h80, 8'h3));

    // Plain pairs on every port
    for (int port = 0; port < NUM_PORTS; port++) begin
      read  = port_request(env, port, OP_READ_ONCE, line + 34'(2 * port), 8'h1);
      write = port_request(env, port, OP_WRITE_UNIQUE, line + 34'(2 * port + 1), 8'h2);
      env.port[port].submit(read);
      env.port[port].submit(write);
      env.wait_done(read);
      env.wait_done(write);
      expect_pair_taken(read, write);
    end
    env.wait_idle();

    // Barrier AR half with a write whose B memory holds back
    env.memory.b_valid_percent = 0;
    write = port_request(env, io_port(0), OP_WRITE_NO_SNOOP, line + 34'h40, 8'h11);
    barrier[0] = barrier_half(io_port(0), 1'b0, 8'h40);
    barrier[1] = barrier_half(io_port(0), 1'b1, 8'h40);
    env.io[0].submit(write);
    foreach (barrier[half]) env.io[0].submit(barrier[half]);
    env.wait_done(barrier[0], 2000);
    expect_pair_taken(barrier[0], write);
    if (write.done || barrier[1].done)
      tb_fail($sformatf("%s answered while memory held its B", write.describe()));
    env.memory.b_valid_percent = 100;
    env.wait_done(write);
    env.wait_done(barrier[1]);
    if (barrier[1].done_edge <= write.done_edge)
      tb_fail($sformatf("%s answered before %s", barrier[1].describe(), write.describe()));
    env.wait_idle();

    // Barrier AW half with a read that takes the address register first
    env.io[0].r_ready_percent = 0;
    read = port_request(env, io_port(0), OP_READ_NO_SNOOP, line + 34'h41, 8'h12);
    barrier[0] = barrier_half(io_port(0), 1'b0, 8'h41);
    barrier[1] = barrier_half(io_port(0), 1'b1, 8'h41);
    env.io[0].submit(read);
    foreach (barrier[half]) env.io[0].submit(barrier[half]);
    wait_pair_issued(env, read, barrier[1]);
    expect_pair_taken(read, barrier[1]);
    env.wait_edges(HELD_WINDOW);
    if (read.done || barrier[0].done || barrier[1].done)
      tb_fail($sformatf("%s or a barrier half answered while its R was held", read.describe()));
    env.io[0].r_ready_percent = 100;
    env.wait_done(read);
    foreach (barrier[half]) begin
      env.wait_done(barrier[half]);
      if (barrier[half].done_edge <= read.done_edge)
        tb_fail($sformatf("%s answered before %s", barrier[half].describe(), read.describe()));
    end
    env.wait_idle();
    env.finish();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_review2_test(input string name, input sal_tb_env env, output bit found);
    found = 1'b1;
    case (name)
      "review2_mem_aw_after_w":       test_review2_mem_aw_after_w(env);
      "review2_mem_same_line_stress": test_review2_mem_same_line_stress(env);
      "review2_ready_pair":           test_review2_ready_pair(env);
      default:                        found = 1'b0;
    endcase
  endtask

endpackage
