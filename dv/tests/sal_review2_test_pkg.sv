// ============================================================================
// sal_review2_test_pkg.sv : memory port and line buffer review tests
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
  // Dispatch
  // ==========================================================================

  task automatic run_review2_test(input string name, input sal_tb_env env, output bit found);
    found = 1'b1;
    case (name)
      "review2_mem_aw_after_w":       test_review2_mem_aw_after_w(env);
      "review2_mem_same_line_stress": test_review2_mem_same_line_stress(env);
      default:                        found = 1'b0;
    endcase
  endtask

endpackage
