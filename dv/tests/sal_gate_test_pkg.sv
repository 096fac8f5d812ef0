// ============================================================================
// sal_gate_test_pkg.sv : short mixed run for the block netlist
// ============================================================================

package sal_gate_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;

  localparam int LINES_PER_SET = 20;
  localparam int TRANSACTIONS = 800;

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_gate_test(string name, sal_tb_env env, output bit found);
    found = 1'b1;
    case (name)
      "gate_mixed": test_gate_mixed(env);
      default:      found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Mixed run
  // ==========================================================================

  // Two filter sets, one in each bank and so on each memory port, hold more
  // lines than a set has ways at either size, so that allocations make
  // victims. Stores make dirty lines that later snoops forward.
  task automatic test_gate_mixed(sal_tb_env env);
    line_t                      lines          [            $];
    logic  [APB_DATA_WIDTH-1:0] value;
    bit                         error;
    int                         port_reads     [NUM_MEM_PORTS];
    int                         snoops;
    int                         dirty_forwards;
    int                         victim_snoops;

    for (int index = 0; index < LINES_PER_SET; index++) begin
      lines.push_back(34'h0_c000 + 34'(index) * 34'd2048);
      lines.push_back(34'h0_c001 + 34'(index) * 34'd2048);
    end
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      env.cluster[cluster].line_set      = lines;
      env.cluster[cluster].issue_percent = 30;
      env.cluster[cluster].store_percent = 30;
    end
    for (int index = 0; index < NUM_IO_PORTS; index++) begin
      env.io[index].line_set      = lines;
      env.io[index].issue_percent = 10;
    end
    env.set_backpressure(80);
    env.set_snoop_delay(1, 8);
    env.memory.interleave = 1'b1;
    env.reset_dut();

    // Register access
    env.apb.transfer(1'b0, REG_ID, '0, value, error);
    if (error || value !== SAL_ID_VALUE)
      tb_fail($sformatf(
              "ID reads 0x%08h with PSLVERR %0b, expected 0x%08h", value, error, SAL_ID_VALUE));
    env.apb.transfer(1'b1, REG_IRQ_ENABLE, 32'h1, value, error);
    env.apb.transfer(1'b0, REG_IRQ_ENABLE, '0, value, error);
    if (error || value !== 32'h1)
      tb_fail($sformatf("IRQ_ENABLE reads 0x%08h with PSLVERR %0b after a write of 1", value, error
              ));
    env.apb.transfer(1'b1, REG_IRQ_ENABLE, '0, value, error);

    env.set_traffic(1'b1);
    while (env.completed() < TRANSACTIONS) env.wait_edges(100);
    env.set_traffic(1'b0);
    env.wait_idle();

    // Every feature of the run must have been reached
    port_reads = '{default: 0};
    foreach (env.memory.read_log[index]) port_reads[int'(env.memory.read_log[index].line[0])]++;
    snoops         = 0;
    dirty_forwards = 0;
    victim_snoops  = 0;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
      foreach (env.cluster[cluster].snoop_log[index]) begin
        sal_tb_snoop snoop = env.cluster[cluster].snoop_log[index];
        snoops++;
        if (snoop.resp.pass_dirty && snoop.resp.data_transfer) dirty_forwards++;
        if (snoop.op == SNP_CLEAN_INVALID) victim_snoops++;
      end
    tb_note($sformatf(
            "%0d and %0d memory reads by port, %0d snoops, %0d with dirty data, %0d victim snoops",
            port_reads[0],
            port_reads[1],
            snoops,
            dirty_forwards,
            victim_snoops
            ));
    if (port_reads[0] == 0 || port_reads[1] == 0) tb_fail("a memory port was never used");
    if (dirty_forwards == 0) tb_fail("no snoop forwarded dirty data");
    if (victim_snoops == 0) tb_fail("no filter victim was snooped");
    env.finish();
  endtask

endpackage
