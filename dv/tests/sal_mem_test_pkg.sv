// ============================================================================
// sal_mem_test_pkg.sv : directed memory port tests
// ============================================================================

package sal_mem_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_test_pkg::*;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  localparam int IO_PASSING = NUM_CLUSTERS + 2;
  localparam int PASSING_READS = 8;
  localparam int PASS_WINDOW = 600;

  function automatic sal_tb_request io_read(int io, line_t line, bit [7:0] id);
    sal_tb_request request = new(NUM_CLUSTERS + io, OP_READ_ONCE, line, 0, BEATS_PER_LINE - 1);
    request.id = id;
    return request;
  endfunction

  task automatic wait_written(sal_tb_env env, line_t line, int writes_before);
    longint start_edge = current_edge;
    while (memory_writes_of(
        env, line
    ) <= writes_before) begin
      env.wait_edges(1);
      if (current_edge - start_edge > 2000)
        tb_fail($sformatf("line 0x%0h was not written to memory", line));
    end
  endtask

  // C0 holds the line dirty and passes it to a ReadOnce from IO0, so the home
  // writes the dirty data to memory as a posted write.
  task automatic post_dirty_line(sal_tb_env env, line_t line, output line_data_t dirty);
    sal_tb_request request;
    int            writes_before;

    env.cluster[0].policy             = SNOOP_POLICY_PASS;
    env.cluster[0].clean_data_percent = 70;
    make_unique(env, 0, line, 1'b1);
    dirty         = env.cluster[0].data_of(line);
    writes_before = memory_writes_of(env, line);

    request       = io_read(0, line, 8'h1);
    env.transact(request);
    wait_written(env, line, writes_before);

    // From here no cache returns data for the line
    env.cluster[0].policy             = SNOOP_POLICY_RANDOM;
    env.cluster[0].clean_data_percent = 0;
  endtask

  // ==========================================================================
  // Reads of other lines pass a read held for a B
  // ==========================================================================

  // The B of a posted write is held, so a later read of its line waits at the
  // memory port. Reads of other lines on the same port must still complete,
  // and the held read must not reach memory before the B.
  task automatic pass_held_read(sal_tb_env env, line_t line);
    sal_tb_request held;
    sal_tb_request passing      [$];
    line_data_t    dirty;
    int            reads_before;
    longint        start_edge;

    env.memory.b_valid_percent = 0;
    post_dirty_line(env, line, dirty);
    reads_before = memory_reads_of(env, line);

    held         = io_read(1, line, 8'h2);
    env.io[1].submit(held);
    env.wait_edges(100);
    if (held.done)
      tb_fail($sformatf("%s answered before the B of the posted write", held.describe()));

    for (int index = 0; index < PASSING_READS; index++) begin
      line_t         other = line + 34'(2 * index + 2);
      sal_tb_request request = new(IO_PASSING, OP_READ_NO_SNOOP, other, 0, BEATS_PER_LINE - 1);
      request.id = 8'(index);
      env.io[2].submit(request);
      passing.push_back(request);
    end

    start_edge = current_edge;
    foreach (passing[index]) begin
      while (!passing[index].done) begin
        env.wait_edges(1);
        if (current_edge - start_edge > longint'(PASS_WINDOW))
          tb_fail($sformatf(
                  "%s waited behind the read held for a B of line 0x%0h",
                  passing[index].describe(),
                  line
                  ));
      end
    end
    tb_note(
        $sformatf(
        "%0d reads of other lines passed in %0d cycles", PASSING_READS, current_edge - start_edge));

    if (held.done)
      tb_fail($sformatf("%s answered before the B of the posted write", held.describe()));
    if (memory_reads_of(env, line) != reads_before)
      tb_fail($sformatf("line 0x%0h was read from memory before the B of its write", line));

    env.memory.b_valid_percent = 100;
    env.wait_done(held);
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      if (beat_of(held.read_data, beat) != beat_of(dirty, beat))
        tb_fail($sformatf("%s did not return the posted data", held.describe()));
    end
    env.wait_idle();
  endtask

  task automatic test_memport_pass_held_read(sal_tb_env env);
    start(env);
    pass_held_read(env, 34'h0_B000);
    pass_held_read(env, 34'h0_B101);
    env.finish();
  endtask

  // ==========================================================================
  // Posted write error log
  // ==========================================================================

  task automatic posted_error_case(sal_tb_env env, line_t line);
    line_data_t                      dirty;
    logic       [    ADDR_WIDTH-1:0] addr;
    logic       [APB_DATA_WIDTH-1:0] info;

    env.memory.write_error_lines[line] = 1'b1;
    post_dirty_line(env, line, dirty);
    env.wait_idle();

    addr = {line, 6'h0};
    info = {21'h0, 3'(line[0]), ERR_POSTED_WRITE, 4'h1};
    expect_register(env, REG_ERROR_INFO, 32'h0000_07f3, info,
                    "ERROR_INFO after a posted write error");
    expect_register(env, REG_ERROR_ADDR_LO, '1, addr[31:0], "ERROR_ADDR_LO");
    expect_register(env, REG_ERROR_ADDR_HI, 32'hff, {24'h0, addr[39:32]}, "ERROR_ADDR_HI");
    expect_register(env, REG_ERROR_COUNT, '1, 32'h1, "ERROR_COUNT");

    env.apb.write(REG_ERROR_INFO, 32'h1);
    env.apb.write(REG_IRQ_STATUS, 32'h1);
  endtask

  task automatic test_posted_write_error(sal_tb_env env);
    start(env);
    posted_error_case(env, 34'h2_C000);
    posted_error_case(env, 34'h2_C301);
    env.finish();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_mem_test(input string name, input sal_tb_env env, output bit found);
    found = 1'b1;
    case (name)
      "memport_pass_held_read": test_memport_pass_held_read(env);
      "posted_write_error":     test_posted_write_error(env);
      default:                  found = 1'b0;
    endcase
  endtask

endpackage
