// ============================================================================
// sal_system_test_pkg.sv : barrier, DVM, register, drain, mode and reset tests
// ============================================================================

package sal_system_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_test_pkg::start;
  import sal_test_pkg::expect_resp;
  import sal_test_pkg::expect_state;
  import sal_test_pkg::make_unique;
  import sal_test_pkg::mixed_weights;
  import sal_review_test_pkg::new_request;
  import sal_review_test_pkg::io_port;
  import sal_review_test_pkg::set_enables;
  import sal_review_test_pkg::read_drained;
  import sal_review_test_pkg::wait_drained;
  import sal_review_test_pkg::expect_not_drained;
  import sal_review_test_pkg::wait_issued;
  import sal_review_test_pkg::check_timeout;
  import sal_review_test_pkg::wait_dvm_complete_queued;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int SF_SETS = 2048;
  localparam logic [APB_DATA_WIDTH-1:0] CONFIG_FULL = 32'h100B_4034;
  localparam logic [APB_DATA_WIDTH-1:0] ALL_ENABLED = APB_DATA_WIDTH'((1 << NUM_CLUSTERS) - 1);
  localparam logic [APB_DATA_WIDTH-1:0] ERROR_ID_MASK = 32'h001F_07F1;
  localparam logic [APB_DATA_WIDTH-1:0] ERROR_PORT_MASK = 32'h0000_07F1;

  localparam bit [7:0] BARRIER_ID = 8'h40;
  localparam bit [7:0] SECOND_BARRIER_ID = 8'h41;
  localparam bit [7:0] DVM_SYNC_ID = 8'h31;
  localparam bit [7:0] DVM_MESSAGE_ID = 8'h50;

  // A line read by C3 stays locked for this long after its R, until the RACK
  localparam int HOLD_ACK_DELAY = 250;

  // Memory B delay of a posted write, longer than any earlier request takes
  localparam int POSTED_B_DELAY = 1500;

  // ==========================================================================
  // Common steps
  // ==========================================================================

  function automatic bit [NUM_CLUSTERS-1:0] others(int port);
    bit [NUM_CLUSTERS-1:0] targets = '1;
    if (port < NUM_CLUSTERS) targets[port] = 1'b0;
    return targets;
  endfunction

  function automatic line_t payload(int source, int round);
    return line_t'(34'h1_0000 + 34'(source) * 34'h400 + 34'(round));
  endfunction

  function automatic logic [APB_DATA_WIDTH-1:0] error_info(sal_error_kind_e kind, int port,
                                                           sal_opcode_e opcode, bit overflow);
    return {11'h0, 5'(opcode), 5'h0, 3'(port), 4'(kind), 2'b00, overflow, 1'b1};
  endfunction

  function automatic line_t port_line(line_t base, int port);
    return base + 16 + line_t'(port);
  endfunction

  task automatic expect_read(sal_tb_env env, logic [APB_ADDR_WIDTH-1:0] addr,
                             logic [APB_DATA_WIDTH-1:0] expected, string name,
                             logic [APB_DATA_WIDTH-1:0] mask = '1);
    logic [APB_DATA_WIDTH-1:0] value;
    bit                        error;
    env.apb.transfer(1'b0, addr, '0, value, error);
    if (error) tb_fail($sformatf("%s: read of 0x%03h returned PSLVERR", name, addr));
    if ((value & mask) !== expected)
      tb_fail($sformatf(
              "%s reads 0x%08h, expected 0x%08h under mask 0x%08h", name, value, expected, mask));
  endtask

  task automatic expect_refused(sal_tb_env env, bit write, logic [APB_ADDR_WIDTH-1:0] addr);
    logic  [APB_DATA_WIDTH-1:0] value;
    bit                         error;
    string                      access = write ? "write to" : "read of";
    env.apb.transfer(write, addr, '1, value, error);
    if (!error) tb_fail($sformatf("APB %s 0x%03h did not return PSLVERR", access, addr));
    if (value !== '0)
      tb_fail($sformatf("APB %s 0x%03h returned PRDATA 0x%08h with PSLVERR", access, addr, value));
  endtask

  task automatic expect_reset_values(sal_tb_env env, string when);
    expect_read(env, REG_ID, SAL_ID_VALUE, {"ID ", when});
    expect_read(env, REG_CONFIG, CONFIG_FULL, {"CONFIG ", when});
    expect_read(env, REG_MODE, '0, {"MODE ", when});
    expect_read(env, REG_CLUSTER_EN, ALL_ENABLED, {"CLUSTER_EN ", when});
    expect_read(env, REG_DRAINED, '0, {"DRAINED ", when});
    expect_read(env, REG_ERROR_INFO, '0, {"ERROR_INFO ", when});
    expect_read(env, REG_ERROR_ADDR_LO, '0, {"ERROR_ADDR_LO ", when});
    expect_read(env, REG_ERROR_ADDR_HI, '0, {"ERROR_ADDR_HI ", when});
    expect_read(env, REG_ERROR_COUNT, '0, {"ERROR_COUNT ", when});
    expect_read(env, REG_IRQ_ENABLE, '0, {"IRQ_ENABLE ", when});
    expect_read(env, REG_IRQ_STATUS, '0, {"IRQ_STATUS ", when});
  endtask

  task automatic expect_error_address(sal_tb_env env, logic [ADDR_WIDTH-1:0] addr, string when);
    expect_read(env, REG_ERROR_ADDR_LO, addr[31:0], {"ERROR_ADDR_LO ", when});
    expect_read(env, REG_ERROR_ADDR_HI, {24'h0, addr[39:32]}, {"ERROR_ADDR_HI ", when});
  endtask

  task automatic expect_interrupt(sal_tb_env env, bit level, string when);
    env.wait_edges(2);
    if (apb_vif.irq !== level)
      tb_fail($sformatf("o_interrupt is %0b %s, expected %0b", apb_vif.irq, when, level));
  endtask

  // A request that fails its checks gets one SLVERR response
  task automatic refused(sal_tb_env env, sal_tb_request request);
    request.error_expected = 1'b1;
    request.rejected       = 1'b1;
    env.transact(request);
  endtask

  task automatic clear_error_log(sal_tb_env env);
    env.apb.write(REG_ERROR_INFO, 32'h1);
    env.apb.write(REG_IRQ_STATUS, 32'h1);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_system_test(input string name, input sal_tb_env env, output bit found);
    found = 1'b1;
    case (name)
      "register_access":       test_register_access(env);
      "barrier_order":         test_barrier_order(env);
      "dvm_message_all":       test_dvm_message_all(env);
      "dvm_sync_all":          test_dvm_sync_all(env);
      "dvm_sync_target_drain": test_dvm_sync_target_drain(env);
      "drain_reenable_stale":  test_drain_reenable_stale(env);
      "mode_switch_traffic":   test_mode_switch_traffic(env);
      "reset_clear_access":    test_reset_clear_access(env);
      default:                 found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================

  task automatic test_register_access(sal_tb_env env);
    logic          [APB_ADDR_WIDTH-1:0] read_only              [$];
    logic          [APB_ADDR_WIDTH-1:0] unmapped               [$];
    line_t                              line = 34'h2_5A5A_5C01;
    logic          [    ADDR_WIDTH-1:0] first_addr;
    logic          [    ADDR_WIDTH-1:0] domain_addr;
    logic          [APB_DATA_WIDTH-1:0] drained;
    logic          [APB_DATA_WIDTH-1:0] first_info;
    logic          [APB_DATA_WIDTH-1:0] logged_info;
    int                                 logged_port;
    longint                             start_edge;
    sal_tb_request                      request;
    sal_tb_request                      burst                  [$];

    read_only = '{
        REG_ID,
        REG_CONFIG,
        REG_DRAINED,
        REG_ERROR_ADDR_LO,
        REG_ERROR_ADDR_HI,
        REG_ERROR_COUNT
    };
    unmapped = '{
        12'h014,
        12'h018,
        12'h01C,
        12'h038,
        12'h03C,
        12'h040,
        12'h100,
        12'h800,
        12'hFFC,
        12'h002,
        12'h026
    };
    env.set_backpressure(80);
    start(env);

    // Reset values
    expect_reset_values(env, "after reset");
    if (apb_vif.irq !== 1'b0) tb_fail("o_interrupt is not low after reset");

    // Read-write fields, reserved bits read 0
    env.apb.write(REG_MODE, '1);
    expect_read(env, REG_MODE, 32'h1, "MODE after writing all ones");
    env.apb.write(REG_MODE, '0);
    expect_read(env, REG_MODE, 32'h0, "MODE after writing 0");
    env.apb.write(REG_IRQ_ENABLE, '1);
    expect_read(env, REG_IRQ_ENABLE, 32'h1, "IRQ_ENABLE after writing all ones");
    env.apb.write(REG_IRQ_ENABLE, '0);
    expect_read(env, REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after writing 0");
    env.apb.write(REG_CLUSTER_EN, '1);
    expect_read(env, REG_CLUSTER_EN, ALL_ENABLED, "CLUSTER_EN after writing all ones");

    // Idle clusters drain as soon as their enables clear
    env.apb.write(REG_CLUSTER_EN, 32'hA);
    expect_read(env, REG_CLUSTER_EN, 32'hA, "CLUSTER_EN after writing 0xA");
    start_edge = current_edge;
    do begin
      env.apb.read(REG_DRAINED, drained);
      check_timeout(start_edge, 200, "idle C0 and C2 did not drain");
    end while (drained != 32'h5);
    env.apb.write(REG_CLUSTER_EN, ALL_ENABLED);
    expect_read(env, REG_DRAINED, 32'h0, "DRAINED after the enables are set again");

    // Read-only registers and unmapped offsets
    foreach (read_only[index]) expect_refused(env, 1'b1, read_only[index]);
    foreach (unmapped[index]) begin
      expect_refused(env, 1'b0, unmapped[index]);
      expect_refused(env, 1'b1, unmapped[index]);
    end
    expect_reset_values(env, "after refused accesses");

    // First error with its port, opcode and address
    request       = new_request(io_port(1), OP_READ_ONCE, line, 8'h3, 1, 2);
    request.burst = BURST_FIXED;
    refused(env, request);
    first_addr = addr_of(line, 1);
    first_info = error_info(ERR_BURST, io_port(1), OP_READ_ONCE, 1'b0);
    expect_read(env, REG_ERROR_INFO, first_info, "ERROR_INFO after a burst error");
    expect_error_address(env, first_addr, "after a burst error");
    expect_read(env, REG_ERROR_COUNT, 32'h1, "ERROR_COUNT after one error");
    expect_read(env, REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after one error");
    expect_interrupt(env, 1'b0, "with the interrupt disabled");

    // Later errors only set overflow and count
    refused(env, new_request(io_port(2), OP_READ_SHARED, line + 7, 8'h1));
    refused(env, new_request(2, sal_opcode_e'(5'h0B), line + 9, 8'h2, 0, 0));
    expect_read(env, REG_ERROR_INFO, first_info | 32'h2, "ERROR_INFO after three errors");
    expect_error_address(env, first_addr, "after three errors");
    expect_read(env, REG_ERROR_COUNT, 32'h3, "ERROR_COUNT after three errors");

    // Read-only registers keep their values under writes
    foreach (read_only[index]) expect_refused(env, 1'b1, read_only[index]);
    expect_error_address(env, first_addr, "after refused writes");
    expect_read(env, REG_ERROR_COUNT, 32'h3, "ERROR_COUNT after refused writes");

    // Interrupt from status and enable
    env.apb.write(REG_IRQ_ENABLE, 32'h1);
    expect_interrupt(env, 1'b1, "with status and enable set");
    env.apb.write(REG_IRQ_STATUS, 32'h0);
    expect_read(env, REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after writing 0");
    env.apb.write(REG_ERROR_INFO, 32'h0);
    expect_read(env, REG_ERROR_INFO, first_info | 32'h2, "ERROR_INFO after writing 0");
    env.apb.write(REG_IRQ_STATUS, 32'h1);
    expect_read(env, REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after writing 1");
    expect_interrupt(env, 1'b0, "after its status was cleared");
    expect_read(env, REG_ERROR_INFO, first_info | 32'h2, "ERROR_INFO after IRQ_STATUS cleared");

    // Clearing the log clears every field
    env.apb.write(REG_ERROR_INFO, 32'h1);
    expect_read(env, REG_ERROR_INFO, '0, "ERROR_INFO after the log was cleared");
    expect_read(env, REG_ERROR_COUNT, '0, "ERROR_COUNT after the log was cleared");
    expect_error_address(env, '0, "after the log was cleared");

    // The next error is logged as the first one
    request        = new_request(1, OP_READ_SHARED, line + 3, 8'h1);
    request.domain = DOMAIN_NON_SHAREABLE;
    refused(env, request);
    domain_addr = addr_of(line + 3, 0);
    expect_read(env, REG_ERROR_INFO, error_info(ERR_DOMAIN, 1, OP_READ_SHARED, 1'b0),
                "ERROR_INFO after a domain error");
    expect_error_address(env, domain_addr, "after a domain error");
    expect_read(env, REG_ERROR_COUNT, 32'h1, "ERROR_COUNT after a domain error");
    expect_interrupt(env, 1'b1, "after an error with the interrupt enabled");
    env.apb.write(REG_IRQ_ENABLE, 32'h0);
    expect_interrupt(env, 1'b0, "after the interrupt was disabled");
    expect_read(env, REG_IRQ_STATUS, 32'h1, "IRQ_STATUS with the interrupt disabled");

    // Errors on every port in one cycle are all counted, one is logged
    clear_error_log(env);
    for (int port = 0; port < NUM_PORTS; port++) begin
      request                = new_request(port, OP_READ_ONCE, port_line(line, port), 8'h2, 0, 0);
      request.burst          = BURST_FIXED;
      request.error_expected = 1'b1;
      request.rejected       = 1'b1;
      burst.push_back(request);
    end
    present_at(env, current_edge + 4, burst);
    foreach (burst[index]) env.wait_acked(burst[index]);
    foreach (burst[index])
      if (burst[index].issue_edge != burst[0].issue_edge)
        tb_fail("the refused requests were not taken in one cycle, so the case was not shown");
    expect_read(env, REG_ERROR_COUNT, NUM_PORTS, "ERROR_COUNT after errors on every port at once");
    env.apb.read(REG_ERROR_INFO, logged_info);
    if ((logged_info & ~32'h0000_0700) != error_info(ERR_BURST, 0, OP_READ_ONCE, 1'b1))
      tb_fail($sformatf("ERROR_INFO reads 0x%08h after errors on every port at once", logged_info));
    logged_port = int'(logged_info[10:8]);
    if (logged_port >= NUM_PORTS) tb_fail($sformatf("ERROR_INFO names port %0d", logged_port));
    expect_error_address(env, addr_of(port_line(line, logged_port), 0),
                         "after errors on every port at once");
    clear_error_log(env);
    env.finish();
  endtask

  // ==========================================================================
  // Barriers
  // ==========================================================================

  function automatic sal_tb_request line_read(sal_tb_env env, int port, line_t line);
    if (port < NUM_CLUSTERS) return env.cluster[port].make_request(OP_READ_SHARED, line);
    return env.io[port-NUM_CLUSTERS].make_request(OP_READ_ONCE, line);
  endfunction

  function automatic sal_tb_request line_write(sal_tb_env env, int port, line_t line);
    if (port < NUM_CLUSTERS) return env.cluster[port].make_request(OP_WRITE_UNIQUE, line);
    return env.io[port-NUM_CLUSTERS].make_request(OP_WRITE_UNIQUE, line);
  endfunction

  task automatic submit_barrier(sal_tb_env env, int port, sal_opcode_e opcode, bit [7:0] id,
                                output sal_tb_request read_half, output sal_tb_request write_half);
    read_half           = new_request(port, opcode, '0, id, 0, 0);
    write_half          = new_request(port, opcode, '0, id, 0, 0);
    write_half.is_write = 1'b1;
    env.port[port].submit(read_half);
    env.port[port].submit(write_half);
  endtask

  // C3 reads the lines unique and holds back its RACKs, so each line stays
  // locked for HOLD_ACK_DELAY cycles after the response
  task automatic lock_lines(sal_tb_env env, line_t lines[$], output sal_tb_request holds[$]);
    env.cluster[3].ack_delay_min = HOLD_ACK_DELAY;
    env.cluster[3].ack_delay_max = HOLD_ACK_DELAY;
    foreach (lines[index]) begin
      sal_tb_request request = env.cluster[3].make_request(OP_READ_UNIQUE, lines[index]);
      env.cluster[3].submit(request);
      holds.push_back(request);
    end
    foreach (holds[index]) env.wait_done(holds[index]);
  endtask

  task automatic unlock_lines(sal_tb_env env, sal_tb_request holds[$]);
    foreach (holds[index]) env.wait_acked(holds[index]);
    env.cluster[3].ack_delay_min = 0;
    env.cluster[3].ack_delay_max = 2;
  endtask

  function automatic void expect_after(sal_tb_request barrier, sal_tb_request earlier[$]);
    foreach (earlier[index])
    if (barrier.done_edge <= earlier[index].done_edge)
      tb_fail($sformatf(
              "%s answered at %0d, not after %s answered at %0d",
              barrier.describe(),
              barrier.done_edge,
              earlier[index].describe(),
              earlier[index].done_edge
              ));
  endfunction

  // The port's earlier read and write wait in line queues behind C3
  task automatic barrier_behind_queue(sal_tb_env env, int port, sal_opcode_e opcode, line_t base);
    string         where = port_name(port);
    line_t         locked                  [$];
    sal_tb_request holds                   [$];
    sal_tb_request earlier                 [$];
    sal_tb_request read_half;
    sal_tb_request write_half;

    locked = '{base, base + 1};
    lock_lines(env, locked, holds);
    earlier.push_back(line_read(env, port, base));
    earlier.push_back(line_write(env, port, base + 1));
    foreach (earlier[index]) env.port[port].submit(earlier[index]);
    foreach (earlier[index]) wait_issued(env, earlier[index]);

    submit_barrier(env, port, opcode, BARRIER_ID, read_half, write_half);
    wait_issued(env, read_half);
    wait_issued(env, write_half);
    foreach (earlier[index])
      if (earlier[index].done)
        tb_fail($sformatf("%s did not wait in its line queue", earlier[index].describe()));

    env.wait_acked(read_half);
    env.wait_acked(write_half);
    foreach (earlier[index]) env.wait_acked(earlier[index]);
    expect_after(read_half, earlier);
    expect_after(write_half, earlier);
    tb_note($sformatf(
            "%s %s behind line queues: earlier answered at %0d and %0d, barrier at %0d and %0d",
            where,
            opcode.name(),
            earlier[0].done_edge,
            earlier[1].done_edge,
            read_half.done_edge,
            write_half.done_edge
            ));
    unlock_lines(env, holds);
  endtask

  // A posted write of dirty data awaits its memory B while the port's earlier
  // read is answered. A synchronization barrier must also wait for that B.
  task automatic barrier_after_posted_write(sal_tb_env env, int port, sal_opcode_e opcode,
                                            line_t base);
    string           where = port_name(port);
    line_t           dirty_line = base;
    line_t           locked                  [$];
    sal_tb_request   holds                   [$];
    sal_tb_request   earlier                 [$];
    sal_tb_request   reader;
    sal_tb_request   read_half;
    sal_tb_request   write_half;
    sal_tb_mem_write posted;
    int              log_start;
    longint          start_edge;

    // Cleared on entry because the simulator kept the handle from the last call
    posted = null;
    make_unique(env, 2, dirty_line, 1'b1);
    env.cluster[2].policy        = SNOOP_POLICY_PASS;
    env.memory.write_latency_min = POSTED_B_DELAY;
    env.memory.write_latency_max = POSTED_B_DELAY;
    log_start                    = env.memory.write_log.size();
    reader                       = env.cluster[1].make_request(OP_READ_CLEAN, dirty_line);
    env.transact(reader);
    start_edge = current_edge;
    while (posted == null) begin
      for (int index = log_start; index < env.memory.write_log.size(); index++)
      if (env.memory.write_log[index].line == dirty_line && env.memory.write_log[index].due_edge > 0)
        posted = env.memory.write_log[index];
      if (posted == null) env.wait_edges(1);
      check_timeout(start_edge, 2000, "the dirty data of the ReadClean was not written");
    end
    env.memory.write_latency_min = 4;
    env.memory.write_latency_max = 24;
    env.cluster[2].policy        = SNOOP_POLICY_RANDOM;

    locked                       = '{base + 2};
    lock_lines(env, locked, holds);
    earlier.push_back(line_read(env, port, base + 2));
    env.port[port].submit(earlier[0]);
    wait_issued(env, earlier[0]);
    submit_barrier(env, port, opcode, BARRIER_ID, read_half, write_half);
    env.wait_acked(read_half);
    env.wait_acked(write_half);
    env.wait_acked(earlier[0]);
    expect_after(read_half, earlier);
    expect_after(write_half, earlier);

    tb_note($sformatf(
            "posted write of line 0x%0h taken at %0d, B due at %0d, B at %0d",
            posted.line,
            posted.accept_edge,
            posted.due_edge,
            posted.b_edge
            ));
    if (posted.b_edge >= 0 && posted.b_edge <= earlier[0].done_edge)
      tb_fail("the posted write ended before the earlier read, so the case was not shown");
    if (opcode == OP_BARRIER_SYNC &&
        (posted.b_edge < 0 || read_half.done_edge <= posted.b_edge ||
         write_half.done_edge <= posted.b_edge))
      tb_fail($sformatf(
              "%s synchronization barrier answered at %0d and %0d before the posted write B at %0d",
              where,
              read_half.done_edge,
              write_half.done_edge,
              posted.b_edge
              ));
    tb_note($sformatf(
            "%s %s after a posted write: earlier read at %0d, barrier at %0d and %0d, B at %0d",
            where,
            opcode.name(),
            earlier[0].done_edge,
            read_half.done_edge,
            write_half.done_edge,
            posted.b_edge
            ));
    unlock_lines(env, holds);
    env.wait_idle();
  endtask

  // A second barrier on a channel while the first waits gets SLVERR
  task automatic second_barrier_refused(sal_tb_env env, int port, sal_opcode_e opcode, line_t base);
    line_t         locked       [$];
    sal_tb_request holds        [$];
    sal_tb_request earlier      [$];
    sal_tb_request read_half;
    sal_tb_request write_half;
    sal_tb_request second_read;
    sal_tb_request second_write;

    clear_error_log(env);
    locked = '{base};
    lock_lines(env, locked, holds);
    earlier.push_back(line_read(env, port, base));
    env.port[port].submit(earlier[0]);
    wait_issued(env, earlier[0]);
    submit_barrier(env, port, opcode, BARRIER_ID, read_half, write_half);
    wait_issued(env, read_half);
    wait_issued(env, write_half);

    submit_barrier(env, port, opcode, SECOND_BARRIER_ID, second_read, second_write);
    second_read.error_expected  = 1'b1;
    second_read.rejected        = 1'b1;
    second_write.error_expected = 1'b1;
    second_write.rejected       = 1'b1;
    wait_issued(env, second_read);
    wait_issued(env, second_write);
    if (read_half.done || write_half.done)
      tb_fail(
          "the first barrier was answered before the second arrived, so the case was not shown");
    env.wait_acked(second_read);
    env.wait_acked(second_write);

    env.wait_acked(read_half);
    env.wait_acked(write_half);
    env.wait_acked(earlier[0]);
    expect_after(read_half, earlier);
    expect_after(write_half, earlier);
    expect_read(env, REG_ERROR_INFO, error_info(ERR_SECOND_OUTSTANDING, port, opcode, 1'b1),
                "ERROR_INFO after two refused barrier halves", ERROR_ID_MASK | 32'h2);
    expect_read(env, REG_ERROR_COUNT, 32'h2, "ERROR_COUNT after two refused barrier halves");
    clear_error_log(env);
    unlock_lines(env, holds);
  endtask

  task automatic test_barrier_order(sal_tb_env env);
    int    ports[2];
    line_t base;

    ports = '{0, io_port(1)};
    env.set_backpressure(70);
    env.set_snoop_delay(1, 16);
    start(env);
    foreach (ports[index]) begin
      base = 34'h0_B000 + 34'(index) * 34'h100;
      barrier_behind_queue(env, ports[index], OP_BARRIER_MEMORY, base);
      barrier_behind_queue(env, ports[index], OP_BARRIER_SYNC, base + 34'h10);
      barrier_after_posted_write(env, ports[index], OP_BARRIER_SYNC, base + 34'h20);
      barrier_after_posted_write(env, ports[index], OP_BARRIER_MEMORY, base + 34'h30);
      second_barrier_refused(env, ports[index], index == 0 ? OP_BARRIER_MEMORY : OP_BARRIER_SYNC,
                             base + 34'h40);
    end
    env.finish();
  endtask

  // ==========================================================================
  // DVM forwarding
  // ==========================================================================

  function automatic bit is_dvm_for(sal_tb_snoop snoop, sal_snoop_op_e op, line_t line);
    return snoop.op == op && snoop.line == line && snoop.first_beat == 0;
  endfunction

  // Each cluster of the target set got the DVM snoop exactly once, and the R
  // beat followed every CR. No other cluster got it.
  function automatic void check_dvm_forward(sal_tb_env env, sal_tb_request request,
                                            sal_snoop_op_e op, bit [NUM_CLUSTERS-1:0] targets);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      sal_tb_snoop found;
      int          count = 0;
      foreach (env.cluster[cluster].snoop_log[index])
      if (is_dvm_for(env.cluster[cluster].snoop_log[index], op, request.line)) begin
        found = env.cluster[cluster].snoop_log[index];
        count++;
      end
      if (!targets[cluster]) begin
        if (count != 0)
          tb_fail($sformatf("C%0d got %s for %s", cluster, op.name(), request.describe()));
        continue;
      end
      if (count != 1)
        tb_fail($sformatf(
                "C%0d got %s %0d times for %s", cluster, op.name(), count, request.describe()));
      if (found.valid_edge <= request.issue_edge)
        tb_fail($sformatf(
                "C%0d got %s before %s was accepted", cluster, op.name(), request.describe()));
      if (!found.cr_taken || request.done_edge <= found.cr_edge)
        tb_fail($sformatf(
                "%s answered at %0d before the CR of C%0d at %0d",
                request.describe(),
                request.done_edge,
                cluster,
                found.cr_edge
                ));
    end
  endfunction

  function automatic sal_tb_snoop dvm_snoop_at(sal_tb_env env, int cluster, sal_snoop_op_e op,
                                               line_t line);
    foreach (env.cluster[cluster].snoop_log[index])
    if (is_dvm_for(env.cluster[cluster].snoop_log[index], op, line))
      return env.cluster[cluster].snoop_log[index];
    return null;
  endfunction

  task automatic test_dvm_message_all(sal_tb_env env);
    int                                 rounds = 24;
    sal_tb_request                      messages    [           $];
    sal_tb_request                      current     [NUM_CLUSTERS];
    int                                 issued      [NUM_CLUSTERS];
    longint                             next_edge   [NUM_CLUSTERS];
    sal_tb_request                      request;
    sal_opcode_e                        io_ops      [NUM_IO_PORTS];
    bit            [  NUM_CLUSTERS-1:0] drained;
    longint                             read_edge;
    bit                                 running;
    logic          [APB_DATA_WIDTH-1:0] expected;

    env.set_backpressure(70);
    env.set_snoop_delay(1, 24);
    start(env);

    // All four clusters at once, each sending its next message after a gap
    do begin
      env.wait_edges(1);
      running = 1'b0;
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
        if (current[cluster] != null && !current[cluster].done) running = 1'b1;
        if (issued[cluster] == rounds) continue;
        running = 1'b1;
        if (current[cluster] != null && !current[cluster].done) continue;
        if (current_edge < next_edge[cluster]) continue;
        request = new_request(cluster, OP_DVM_MESSAGE, payload(cluster, issued[cluster]),
                              DVM_MESSAGE_ID, 0, 0);
        env.cluster[cluster].submit(request);
        messages.push_back(request);
        current[cluster]   = request;
        next_edge[cluster] = current_edge + longint'(env.cluster[cluster].rng.range(0, 12));
        issued[cluster]++;
      end
    end while (running);
    foreach (messages[index]) env.wait_acked(messages[index]);
    foreach (messages[index])
      check_dvm_forward(env, messages[index], SNP_DVM_MESSAGE, others(messages[index].port));
    tb_note($sformatf("%0d DVM messages forwarded to every other cluster", messages.size()));

    // A slow target holds the R beat until its CR
    env.cluster[2].snoop_delay_min = 200;
    env.cluster[2].snoop_delay_max = 200;
    request = new_request(0, OP_DVM_MESSAGE, payload(0, 100), DVM_MESSAGE_ID, 0, 0);
    env.transact(request);
    env.cluster[2].snoop_delay_min = 1;
    env.cluster[2].snoop_delay_max = 24;
    check_dvm_forward(env, request, SNP_DVM_MESSAGE, others(0));

    // I/O ports may not send DVM requests
    clear_error_log(env);
    io_ops = '{OP_DVM_MESSAGE, OP_DVM_SYNC, OP_DVM_COMPLETE};
    for (int io = 0; io < NUM_IO_PORTS; io++) begin
      request = new_request(io_port(io), io_ops[io], payload(NUM_CLUSTERS + io, 0), 8'h3, 0, 0);
      refused(env, request);
      check_dvm_forward(env, request, SNP_DVM_MESSAGE, '0);
      check_dvm_forward(env, request, SNP_DVM_SYNC, '0);
    end
    expect_read(env, REG_ERROR_INFO, error_info(ERR_OPCODE_PORT, io_port(0), OP_DVM_MESSAGE, 1'b1),
                "ERROR_INFO after DVM requests from I/O ports", ERROR_ID_MASK | 32'h2);
    expect_read(env, REG_ERROR_COUNT, 32'h3, "ERROR_COUNT after DVM requests from I/O ports");
    clear_error_log(env);

    // DVM Complete with no Sync waiting
    request = new_request(2, OP_DVM_COMPLETE, payload(2, 200), 8'h3, 0, 0);
    refused(env, request);
    expected = error_info(ERR_UNEXPECTED_ACK, 2, OP_DVM_COMPLETE, 1'b0) & ERROR_PORT_MASK;
    expect_read(env, REG_ERROR_INFO, expected,
                "ERROR_INFO after a DVM Complete with no Sync waiting", ERROR_PORT_MASK);
    clear_error_log(env);

    // A cluster out of the domain gets no DVM and may send none
    set_enables(env, 4'h7);
    wait_drained(env, 3, read_edge);
    request = new_request(0, OP_DVM_MESSAGE, payload(0, 101), DVM_MESSAGE_ID, 0, 0);
    env.transact(request);
    check_dvm_forward(env, request, SNP_DVM_MESSAGE, 4'b0110);
    request = new_request(3, OP_DVM_MESSAGE, payload(3, 101), DVM_MESSAGE_ID, 0, 0);
    refused(env, request);
    check_dvm_forward(env, request, SNP_DVM_MESSAGE, '0);
    expect_read(env, REG_ERROR_INFO, error_info(ERR_CLUSTER_DISABLED, 3, OP_DVM_MESSAGE, 1'b0),
                "ERROR_INFO after a DVM message from a disabled cluster", ERROR_ID_MASK);
    read_drained(env, drained, read_edge);
    if (!drained[3]) tb_fail("DRAINED fell for C3 after DVM traffic that did not include it");
    clear_error_log(env);

    // Back in the domain
    set_enables(env, '1);
    request = new_request(1, OP_DVM_MESSAGE, payload(1, 102), DVM_MESSAGE_ID, 0, 0);
    env.transact(request);
    check_dvm_forward(env, request, SNP_DVM_MESSAGE, others(1));
    env.finish();
  endtask

  // ==========================================================================
  // DVM Syncs
  // ==========================================================================

  function automatic bit sync_ended(sal_tb_env env, int cluster, sal_tb_request sync);
    if (sync == null) return 1'b1;
    if (!sync.acked || env.cluster[cluster].dvm_complete_expected != 0) return 1'b0;
    foreach (env.cluster[cluster].snoops[index])
    if (env.cluster[cluster].snoops[index].op == SNP_DVM_COMPLETE) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_sync_ended(sal_tb_env env, int cluster, sal_tb_request sync);
    longint start_edge = current_edge;
    bit     ended = sync_ended(env, cluster, sync);
    while (!ended) begin
      env.wait_edges(1);
      check_timeout(start_edge, 5000, $sformatf("%s did not end", sync.describe()));
      ended = sync_ended(env, cluster, sync);
    end
  endtask

  // The DVM Complete snoop for a Sync reaches its originator only after
  // every target sent its own DVM Complete for it
  function automatic void check_sync_complete(
      sal_tb_env env, sal_tb_request sync, sal_tb_snoop complete, bit [NUM_CLUSTERS-1:0] targets);
    if (complete == null || !complete.cr_taken)
      tb_fail($sformatf("%s got no DVM Complete snoop", sync.describe()));
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      sal_tb_snoop forwarded;
      if (!targets[cluster]) continue;
      forwarded = dvm_snoop_at(env, cluster, SNP_DVM_SYNC, sync.line);
      if (forwarded == null || forwarded.reply == null || !forwarded.reply.issued)
        tb_fail($sformatf("C%0d sent no DVM Complete for %s", cluster, sync.describe()));
      if (complete.valid_edge <= forwarded.reply.issue_edge)
        tb_fail($sformatf(
                "%s completed at %0d before the DVM Complete of C%0d at %0d",
                sync.describe(),
                complete.valid_edge,
                cluster,
                forwarded.reply.issue_edge
                ));
    end
  endfunction

  task automatic test_dvm_sync_all(sal_tb_env env);
    int            rounds = 12;
    sal_tb_request syncs       [NUM_CLUSTERS] [$];
    sal_tb_request messages    [           $];
    sal_tb_snoop   completes   [NUM_CLUSTERS] [$];
    sal_tb_request sync;
    sal_tb_request message;

    env.set_backpressure(70);
    env.set_snoop_delay(1, 24);
    start(env);

    // Every cluster sends a Sync and a message together
    for (int round = 0; round < rounds; round++) begin
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
        sync = new_request(cluster, OP_DVM_SYNC, payload(cluster, round), DVM_SYNC_ID, 0, 0);
        message = new_request(cluster, OP_DVM_MESSAGE, payload(cluster, 64 + round), DVM_MESSAGE_ID,
                              0, 0);
        env.cluster[cluster].submit(sync);
        env.cluster[cluster].submit(message);
        syncs[cluster].push_back(sync);
        messages.push_back(message);
      end
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      wait_sync_ended(env, cluster, syncs[cluster][round]);
    end
    env.wait_idle();

    // Forwarding, R after the CRs, DVM Complete after every target's
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      foreach (env.cluster[cluster].snoop_log[index])
      if (env.cluster[cluster].snoop_log[index].op == SNP_DVM_COMPLETE)
        completes[cluster].push_back(env.cluster[cluster].snoop_log[index]);
      if (completes[cluster].size() != rounds)
        tb_fail($sformatf(
                "C%0d got %0d DVM Complete snoops for %0d Syncs",
                cluster,
                completes[cluster].size(),
                rounds
                ));
      foreach (syncs[cluster][round]) begin
        check_dvm_forward(env, syncs[cluster][round], SNP_DVM_SYNC, others(cluster));
        check_sync_complete(env, syncs[cluster][round], completes[cluster][round], others(cluster));
      end
    end
    foreach (messages[index])
      check_dvm_forward(env, messages[index], SNP_DVM_MESSAGE, others(messages[index].port));
    env.finish();
  endtask

  // A target drains while a Sync waits for it (DR5). The Sync reaches C1 just
  // before its enable is cleared, just after it while C1 is still in phase
  // one, and after C1 has left the domain.
  task automatic test_dvm_sync_target_drain(sal_tb_env env);
    sal_tb_request                    sync;
    sal_tb_request                    message;
    sal_tb_request                    complete;
    sal_tb_request                    hold;
    sal_tb_request                    second;
    sal_tb_snoop                      forwarded;
    bit            [NUM_CLUSTERS-1:0] drained;
    longint                           drained_edge;
    longint                           start_edge;
    int                               origin_log;

    env.set_snoop_delay(1, 8);
    start(env);

    // Sync waiting at the AC of C1 when its enable is cleared
    env.cluster[1].ac_ready_percent = 0;
    origin_log = env.cluster[0].snoop_log.size();
    sync = new_request(0, OP_DVM_SYNC, payload(0, 1), DVM_SYNC_ID, 0, 0);
    env.cluster[0].submit(sync);
    start_edge = current_edge;
    do begin
      env.wait_edges(1);
      check_timeout(start_edge, 2000, "the Sync did not reach C2 and C3");
      forwarded = dvm_snoop_at(env, 2, SNP_DVM_SYNC, sync.line);
      if (forwarded != null) forwarded = dvm_snoop_at(env, 3, SNP_DVM_SYNC, sync.line);
    end while (forwarded == null);
    set_enables(env, 4'hD);
    expect_not_drained(env, 1, 100, "a Sync waits at its AC");
    env.cluster[1].ar_valid_percent = 0;
    env.cluster[1].ac_ready_percent = 100;
    wait_dvm_complete_queued(env, 1, complete);

    // A second Sync from C0 while its first waits is refused
    clear_error_log(env);
    second = new_request(0, OP_DVM_SYNC, payload(0, 11), DVM_SYNC_ID, 0, 0);
    refused(env, second);
    expect_read(env, REG_ERROR_INFO, error_info(ERR_SECOND_OUTSTANDING, 0, OP_DVM_SYNC, 1'b0),
                "ERROR_INFO after a second Sync", ERROR_ID_MASK);
    clear_error_log(env);

    // The cluster model expects a DVM Complete after every Sync response,
    // the refused one included, so that count is taken back.
    env.cluster[0].dvm_complete_expected--;
    check_dvm_forward(env, second, SNP_DVM_SYNC, '0);
    expect_not_drained(env, 1, 150, "a Sync waits for its DVM Complete");
    env.cluster[1].ar_valid_percent = 100;
    wait_drained(env, 1, drained_edge);
    wait_sync_ended(env, 0, sync);
    if (!complete.issued || complete.issue_edge > drained_edge)
      tb_fail("DRAINED rose for C1 before it sent its DVM Complete");
    check_dvm_forward(env, sync, SNP_DVM_SYNC, others(0));
    check_sync_complete(env, sync, find_complete(env, 0, origin_log), others(0));
    set_enables(env, '1);
    env.wait_idle();

    // Sync and message sent just after the clear, C1 held in phase one by a read
    env.cluster[1].ack_delay_min = 300;
    env.cluster[1].ack_delay_max = 300;
    hold = env.cluster[1].make_request(OP_READ_SHARED, 34'h0_F100);
    env.cluster[1].submit(hold);
    env.wait_done(hold);
    set_enables(env, 4'hD);
    origin_log = env.cluster[0].snoop_log.size();
    sync = new_request(0, OP_DVM_SYNC, payload(0, 2), DVM_SYNC_ID, 0, 0);
    message = new_request(2, OP_DVM_MESSAGE, payload(2, 2), DVM_MESSAGE_ID, 0, 0);
    env.cluster[0].submit(sync);
    env.cluster[2].submit(message);
    expect_not_drained(env, 1, 100, "its read waits for the RACK");
    wait_sync_ended(env, 0, sync);
    env.wait_acked(message);
    check_dvm_forward(env, sync, SNP_DVM_SYNC, others(0));
    check_dvm_forward(env, message, SNP_DVM_MESSAGE, others(2));
    check_sync_complete(env, sync, find_complete(env, 0, origin_log), others(0));
    wait_drained(env, 1, drained_edge);
    if (!hold.acked || hold.ack_edge > drained_edge)
      tb_fail("DRAINED rose for C1 before the RACK of its read");
    env.cluster[1].ack_delay_min = 0;
    env.cluster[1].ack_delay_max = 2;
    env.wait_idle();

    // C1 out of the domain is no target
    origin_log = env.cluster[0].snoop_log.size();
    sync = new_request(0, OP_DVM_SYNC, payload(0, 3), DVM_SYNC_ID, 0, 0);
    message = new_request(2, OP_DVM_MESSAGE, payload(2, 3), DVM_MESSAGE_ID, 0, 0);
    env.cluster[0].submit(sync);
    env.cluster[2].submit(message);
    wait_sync_ended(env, 0, sync);
    env.wait_acked(message);
    check_dvm_forward(env, sync, SNP_DVM_SYNC, 4'b1100);
    check_dvm_forward(env, message, SNP_DVM_MESSAGE, 4'b1001);
    check_sync_complete(env, sync, find_complete(env, 0, origin_log), 4'b1100);
    read_drained(env, drained, drained_edge);
    if (!drained[1]) tb_fail("DRAINED fell for C1 while it was out of the domain");

    // Enabled again, C1 is a target at once
    set_enables(env, '1);
    read_drained(env, drained, drained_edge);
    if (drained[1]) tb_fail("DRAINED stays 1 for C1 after its enable is set");
    origin_log = env.cluster[0].snoop_log.size();
    sync = new_request(0, OP_DVM_SYNC, payload(0, 4), DVM_SYNC_ID, 0, 0);
    env.cluster[0].submit(sync);
    wait_sync_ended(env, 0, sync);
    check_dvm_forward(env, sync, SNP_DVM_SYNC, others(0));
    check_sync_complete(env, sync, find_complete(env, 0, origin_log), others(0));

    // Alone in the domain, C0 gets its R and DVM Complete without targets
    set_enables(env, 4'h1);
    for (int cluster = 1; cluster < NUM_CLUSTERS; cluster++)
      wait_drained(env, cluster, drained_edge);
    origin_log = env.cluster[0].snoop_log.size();
    sync = new_request(0, OP_DVM_SYNC, payload(0, 5), DVM_SYNC_ID, 0, 0);
    message = new_request(0, OP_DVM_MESSAGE, payload(0, 6), DVM_MESSAGE_ID, 0, 0);
    env.cluster[0].submit(sync);
    env.cluster[0].submit(message);
    wait_sync_ended(env, 0, sync);
    env.wait_acked(message);
    check_dvm_forward(env, sync, SNP_DVM_SYNC, '0);
    check_dvm_forward(env, message, SNP_DVM_MESSAGE, '0);
    check_sync_complete(env, sync, find_complete(env, 0, origin_log), '0);
    set_enables(env, '1);
    env.finish();
  endtask

  function automatic sal_tb_snoop find_complete(sal_tb_env env, int cluster, int from);
    for (int index = from; index < env.cluster[cluster].snoop_log.size(); index++)
    if (env.cluster[cluster].snoop_log[index].op == SNP_DVM_COMPLETE)
      return env.cluster[cluster].snoop_log[index];
    return null;
  endfunction

  // ==========================================================================
  // Drain and re-enable with stale presence bits
  // ==========================================================================

  task automatic test_drain_reenable_stale(sal_tb_env env);
    line_t                            lines                      [$];
    line_t                            no_snoop_line = 34'h0_C1F0;
    sal_tb_request                    request;
    sal_tb_request                    read_half;
    sal_tb_request                    write_half;
    bit            [NUM_CLUSTERS-1:0] drained;
    longint                           drained_edge;
    int                               log_start;
    int                               stale_snoops;

    for (int index = 0; index < 8; index++) lines.push_back(34'h0_C100 + 34'(index));
    env.set_backpressure(80);
    env.set_snoop_delay(1, 16);
    start(env);

    // C0 holds every line, C1 shares the first four
    foreach (lines[index]) env.transact(env.cluster[0].make_request(OP_READ_SHARED, lines[index]));
    for (int index = 0; index < 4; index++)
      env.transact(env.cluster[1].make_request(OP_READ_SHARED, lines[index]));

    // C0 cleans and invalidates its own copies, by CleanInvalid or silently,
    // which leaves its presence bits set
    foreach (lines[index]) begin
      if (index % 4 < 2) env.transact(new_request(0, OP_CLEAN_INVALID, lines[index], 8'h1, 0, 0));
      env.cluster[0].lines[lines[index]].state = STATE_I;
    end
    expect_state(env, 1, lines[0], STATE_I);
    expect_state(env, 1, lines[2], STATE_SC);

    // Drain C0
    set_enables(env, 4'hE);
    wait_drained(env, 0, drained_edge);
    log_start = env.cluster[0].snoop_log.size();

    // Coherent requests are refused, non-snooping requests and barriers served
    clear_error_log(env);
    refused(env, new_request(0, OP_READ_SHARED, lines[4], 8'h1));
    expect_read(env, REG_ERROR_INFO, error_info(ERR_CLUSTER_DISABLED, 0, OP_READ_SHARED, 1'b0),
                "ERROR_INFO after a ReadShared from a disabled cluster", ERROR_ID_MASK);
    clear_error_log(env);
    request              = new_request(0, OP_WRITE_NO_SNOOP, no_snoop_line, 8'h2);
    request.domain       = DOMAIN_NON_SHAREABLE;
    request.write_data   = env.cluster[0].rng.line_data();
    request.write_strobe = '1;
    env.transact(request);
    request        = new_request(0, OP_READ_NO_SNOOP, no_snoop_line, 8'h2);
    request.domain = DOMAIN_NON_SHAREABLE;
    env.transact(request);
    if (request.read_data != env.ref_model.value(no_snoop_line))
      tb_fail("ReadNoSnoop from a disabled cluster returned the wrong data");
    submit_barrier(env, 0, OP_BARRIER_SYNC, BARRIER_ID, read_half, write_half);
    env.wait_acked(read_half);
    env.wait_acked(write_half);

    // Other clusters see C0 as absent
    for (int index = 4; index < 8; index++) begin
      request = env.cluster[1].make_request(OP_READ_SHARED, lines[index]);
      env.transact(request);
      expect_resp(request, 1'b0, 1'b0);
    end
    for (int index = 2; index < 4; index++)
      env.transact(env.cluster[2].make_request(OP_READ_UNIQUE, lines[index]));
    for (int index = 0; index < 2; index++)
      env.transact(env.io[0].make_request(OP_WRITE_UNIQUE, lines[index]));
    if (env.cluster[0].snoop_log.size() != log_start)
      tb_fail($sformatf(
              "C0 got %s while out of the domain", env.cluster[0].snoop_log[log_start].describe()));
    read_drained(env, drained, drained_edge);
    if (!drained[0]) tb_fail("DRAINED fell for C0 while it was out of the domain");

    // Enabled again, the stale bits cost snoops that return no data
    set_enables(env, '1);
    read_drained(env, drained, drained_edge);
    if (drained[0]) tb_fail("DRAINED stays 1 for C0 after its enable is set");
    foreach (lines[index]) env.transact(env.cluster[3].make_request(OP_READ_SHARED, lines[index]));
    for (int index = 4; index < 8; index++) begin
      request = env.cluster[0].make_request(OP_READ_SHARED, lines[index]);
      env.transact(request);
      expect_resp(request, 1'b1, 1'b0);
    end
    for (int index = log_start; index < env.cluster[0].snoop_log.size(); index++)
      if (env.cluster[0].snoop_log[index].state_before == STATE_I) stale_snoops++;
    tb_note($sformatf("C0 answered %0d snoops on stale presence bits", stale_snoops));
    env.finish();
  endtask

  // ==========================================================================
  // Mode switches under traffic
  // ==========================================================================

  class sal_mode_window;
    bit     broadcast;
    longint start_edge;
    longint end_edge;
  endclass

  // Every request seen at a port, and the snoops of each cluster by line
  class sal_mode_record;
    sal_tb_request seen   [int unsigned];
    sal_tb_snoop   by_line[NUM_CLUSTERS][line_t][$];

    function void collect(sal_tb_env env);
      for (int port = 0; port < NUM_PORTS; port++) begin
        foreach (env.port[port].reads[index])
        seen[env.port[port].reads[index].serial] = env.port[port].reads[index];
        foreach (env.port[port].writes[index])
        seen[env.port[port].writes[index].serial] = env.port[port].writes[index];
      end
    endfunction

    function void index_snoops(sal_tb_env env);
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      foreach (env.cluster[cluster].snoop_log[index])
      by_line[cluster][env.cluster[cluster].snoop_log[index].line].push_back(
          env.cluster[cluster].snoop_log[index]);
    endfunction

    // The snoop that the request causes, between its handshake and its response
    function bit snooped(sal_tb_request request, int cluster);
      if (!by_line[cluster].exists(request.line)) return 1'b0;
      foreach (by_line[cluster][request.line][index]) begin
        sal_tb_snoop snoop = by_line[cluster][request.line][index];
        if (!snoop_matches(snoop.op, request.opcode)) continue;
        if (snoop.valid_edge <= request.issue_edge || snoop.valid_edge > request.done_edge)
          continue;
        if (snoop_names_beat(snoop.op) && snoop.first_beat != request.first_beat) continue;
        return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  function automatic bit snoops_in_broadcast(sal_opcode_e opcode);
    return !(is_writeback_op(opcode) || is_non_snooping_op(opcode) || is_mbd_op(opcode));
  endfunction

  // A request that was accepted and answered inside one broadcast window
  // snoops every other cluster. The cluster models check every snoop in both
  // modes, and the reference model checks all data.
  task automatic test_mode_switch_traffic(sal_tb_env env);
    line_t          lines                    [$];
    line_t          no_snoop_lines           [$];
    sal_mode_window windows                  [$];
    sal_mode_window window;
    sal_mode_record record = new();
    sal_tb_rng      rng = new(env.seed, 200);
    bit             broadcast;
    longint         switch_edge;
    int             checked;
    int             switches;

    for (int index = 0; index < 16; index++) lines.push_back(34'h0_D000 + 34'(index));
    for (int index = 0; index < 4; index++) no_snoop_lines.push_back(34'h0_D800 + 34'(index));
    mixed_weights(env);
    for (int index = 0; index < NUM_IO_PORTS; index++) begin
      env.io[index].line_set        = lines;
      env.io[index].no_snoop_set    = no_snoop_lines;
      env.io[index].issue_percent   = 15;
      env.io[index].w_early_percent = 30;
    end
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].line_set        = lines;
      env.cluster[cluster].issue_percent   = 30;
      env.cluster[cluster].store_percent   = 20;
      env.cluster[cluster].w_early_percent = 30;
    end
    env.set_backpressure(70);
    env.set_snoop_delay(1, 16);
    start(env);
    env.set_traffic(1'b1);

    // MODE flips every 200 to 800 cycles
    window            = new();
    window.start_edge = current_edge;
    while (env.completed() < 5000) begin
      switch_edge = current_edge + longint'(rng.range(200, 800));
      while (current_edge < switch_edge) begin
        env.wait_edges(1);
        record.collect(env);
      end
      window.broadcast = broadcast;
      window.end_edge  = current_edge;
      windows.push_back(window);
      broadcast = !broadcast;
      env.apb.write(REG_MODE, APB_DATA_WIDTH'(broadcast));
      record.collect(env);
      switches++;
      window            = new();
      window.start_edge = current_edge;
    end
    env.set_traffic(1'b0);
    env.wait_idle();
    env.apb.write(REG_MODE, '0);

    // Broadcast targets
    record.index_snoops(env);
    foreach (record.seen[serial]) begin
      sal_tb_request request = record.seen[serial];
      if (!request.done || request.rejected || !snoops_in_broadcast(request.opcode)) continue;
      foreach (windows[index]) begin
        if (!windows[index].broadcast) continue;
        if (request.issue_edge <= windows[index].start_edge) continue;
        if (request.done_edge >= windows[index].end_edge) continue;
        for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
        if (cluster != request.port && !record.snooped(request, cluster))
          tb_fail($sformatf(
                  "C%0d was not snooped in broadcast mode for %s", cluster, request.describe()));
        checked++;
      end
    end
    tb_note($sformatf(
            "%0d mode switches, %0d requests checked for broadcast targets", switches, checked));
    if (checked < 200) tb_fail("too few requests ran inside one broadcast window");
    env.finish();
  endtask

  // ==========================================================================
  // Reset and the first cycles after it
  // ==========================================================================

  // Requests submitted now are presented from the given edge on
  task automatic present_at(sal_tb_env env, longint first_edge, sal_tb_request requests[$]);
    if (current_edge > first_edge - 2)
      tb_fail($sformatf("edge %0d is already too close", first_edge));
    while (current_edge < first_edge - 2) env.wait_edges(1);
    foreach (requests[index]) env.port[requests[index].port].submit(requests[index]);
  endtask

  function automatic void expect_taken(sal_tb_request request, longint valid_edge,
                                       longint taken_edge, string when);
    if (request.addr_valid_edge != valid_edge)
      tb_fail($sformatf(
              "%s was presented at %0d, not at %0d (%s)",
              request.describe(),
              request.addr_valid_edge,
              valid_edge,
              when
              ));
    if (request.issue_edge != taken_edge)
      tb_fail($sformatf(
              "%s was taken at %0d, expected %0d (%s)",
              request.describe(),
              request.issue_edge,
              taken_edge,
              when
              ));
  endfunction

  task automatic test_reset_clear_access(sal_tb_env env);
    longint        limit = longint'(SF_SETS) / 2 + 4;
    longint        clear_cycles;
    longint        ready_edge;
    line_t         lines                             [$];
    sal_tb_request early                             [$];
    sal_tb_request late                              [$];
    sal_tb_request request;
    int unsigned   mark;

    for (int index = 0; index < 16; index++) lines.push_back(34'h0_A400 + 34'(index));
    env.set_snoop_delay(1, 16);

    // Reset alone, a request valid from the first cycle after it
    env.reset_assert();
    early.push_back(env.io[0].make_request(OP_READ_ONCE, 34'h0_A500));
    early.push_back(env.cluster[1].make_request(OP_READ_SHARED, 34'h0_A501));
    foreach (early[index]) env.port[early[index].port].submit(early[index]);
    env.reset_release();
    env.wait_edges(1);
    expect_read(env, REG_ID, SAL_ID_VALUE, "ID during the filter clear");
    if (early[0].issued) tb_fail("a request was taken during the filter clear");
    foreach (early[index]) env.wait_acked(early[index]);
    clear_cycles = early[0].issue_edge - env.reset_release_edge;
    tb_note($sformatf("requests taken %0d cycles after reset", clear_cycles));
    if (clear_cycles < longint'(SF_SETS) / 2 || clear_cycles > limit)
      tb_fail(
          $sformatf(
          "READY rose %0d cycles after reset, expected %0d to %0d", clear_cycles, SF_SETS / 2, limit
          ));
    foreach (early[index])
      expect_taken(early[index], env.reset_release_edge + 1, env.reset_release_edge + clear_cycles,
                   "valid from the first cycle after reset");

    // The same reset, requests valid from the first cycle after the clear
    early.delete();
    env.reset_assert();
    early.push_back(env.io[1].make_request(OP_READ_ONCE, 34'h0_A502));
    foreach (early[index]) env.port[early[index].port].submit(early[index]);
    env.reset_release();
    env.wait_edges(1);
    ready_edge = env.reset_release_edge + clear_cycles;
    late.push_back(env.io[2].make_request(OP_READ_ONCE, 34'h0_A503));
    late.push_back(env.cluster[2].make_request(OP_READ_UNIQUE, 34'h0_A504));
    late.push_back(env.cluster[3].make_request(OP_WRITE_UNIQUE, 34'h0_A505));
    present_at(env, ready_edge, late);
    foreach (early[index]) env.wait_acked(early[index]);
    foreach (late[index]) env.wait_acked(late[index]);
    expect_taken(early[0], env.reset_release_edge + 1, ready_edge, "valid through the clear");
    foreach (late[index])
      expect_taken(late[index], ready_edge, ready_edge,
                   "valid from the first cycle after the clear");

    // Registers away from their reset values, then traffic on C0 to C2, IO0 and IO1
    for (int cluster = 0; cluster < 3; cluster++) begin
      env.cluster[cluster].line_set       = lines;
      env.cluster[cluster].issue_percent  = 30;
      env.cluster[cluster].store_percent  = 20;
      env.cluster[cluster].keep_snoop_log = 1'b0;
    end
    for (int io = 0; io < 2; io++) begin
      env.io[io].line_set      = lines;
      env.io[io].issue_percent = 10;
    end
    env.set_backpressure(80);
    env.apb.write(REG_MODE, 32'h1);
    env.apb.write(REG_IRQ_ENABLE, 32'h1);
    env.apb.write(REG_CLUSTER_EN, 32'h7);
    request       = new_request(io_port(2), OP_READ_ONCE, 34'h0_A506, 8'h1);
    request.burst = BURST_FIXED;
    refused(env, request);
    expect_interrupt(env, 1'b1, "before the reset");
    for (int cluster = 0; cluster < 3; cluster++) env.cluster[cluster].traffic_enable = 1'b1;
    for (int io = 0; io < 2; io++) env.io[io].traffic_enable = 1'b1;
    mark = env.completed();
    while (env.completed() < mark + 300) env.wait_edges(10);

    // Reset in mid-traffic with requests waiting on both sides of the clear
    early.delete();
    late.delete();
    env.reset_assert(12);
    early.push_back(env.cluster[3].make_request(OP_READ_SHARED, 34'h0_A507));
    foreach (early[index]) env.port[early[index].port].submit(early[index]);
    env.reset_release();
    env.wait_edges(1);
    ready_edge = env.reset_release_edge + clear_cycles;
    expect_reset_values(env, "during the clear after a reset in mid-traffic");
    if (apb_vif.irq !== 1'b0) tb_fail("o_interrupt is not low after a reset in mid-traffic");
    // Rule R7 holds a port's AW while its AR waits for admission, so the
    // request valid from the first cycle after the clear has a port of its own
    late.push_back(env.io[2].make_request(OP_WRITE_UNIQUE, 34'h0_A509));
    present_at(env, ready_edge, late);
    foreach (early[index]) env.wait_acked(early[index]);
    env.wait_acked(late[0]);
    foreach (early[index])
      expect_taken(early[index], env.reset_release_edge + 1, ready_edge,
                   "valid from the first cycle after a reset in mid-traffic");
    expect_taken(late[0], ready_edge, ready_edge, "valid from the first cycle after the clear");

    mark = env.completed();
    while (env.completed() < mark + 500) env.wait_edges(10);
    env.finish();
  endtask

endpackage
