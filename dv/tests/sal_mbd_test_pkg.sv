// ============================================================================
// sal_mbd_test_pkg.sv : barrier and DVM error tests
// ============================================================================

package sal_mbd_test_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_test_pkg::*;

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_mbd_test(input string name, input sal_tb_env env, output bit found);
    found = 1'b1;
    case (name)
      "barrier_second_outstanding": test_barrier_second_outstanding(env);
      default:                      found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Second barrier on a port
  // ==========================================================================

  function automatic sal_tb_request barrier_half(int port, bit is_write, bit [7:0] id,
                                                 bit rejected);
    sal_tb_request request = new(port, OP_BARRIER_MEMORY, '0, 0, 0);
    request.is_write       = is_write;
    request.id             = id;
    request.error_expected = rejected;
    request.rejected       = rejected;
    return request;
  endfunction

  // IO0 holds a barrier open behind a read from slow memory and sends a
  // second barrier on both channels. Each half of the second one gets SLVERR
  // on its own channel and port, and the first still completes with OKAY.
  task automatic test_barrier_second_outstanding(sal_tb_env env);
    int                                port = NUM_CLUSTERS;
    logic          [APB_DATA_WIDTH-1:0] info;
    sal_tb_request                      read;
    sal_tb_request                      first        [2];
    sal_tb_request                      second       [2];
    longint                             start_edge;

    start(env);
    read    = new(port, OP_READ_NO_SNOOP, 34'h0_b000);
    read.id = 8'h01;
    env.port[port].submit(read);
    foreach (first[half]) begin
      first[half] = barrier_half(port, half == 1, 8'h40, 1'b0);
      env.port[port].submit(first[half]);
    end

    start_edge = current_edge;
    while (!first[0].issued || !first[1].issued) begin
      env.wait_edges(1);
      if (current_edge - start_edge > 2000) tb_fail("first barrier was not issued");
    end
    env.wait_edges(4);
    if (read.done) tb_fail("the read ended before the second barrier could be sent");

    foreach (second[half]) begin
      second[half] = barrier_half(port, half == 1, 8'h41, 1'b1);
      env.port[port].submit(second[half]);
    end
    foreach (second[half]) env.wait_done(second[half]);
    foreach (first[half]) env.wait_done(first[half]);
    env.wait_done(read);

    info = {11'h0, OP_BARRIER_MEMORY, 5'h0, 3'(port), ERR_SECOND_OUTSTANDING, 4'h3};
    expect_register(env, REG_ERROR_INFO, 32'h001f_07f3, info, "ERROR_INFO after two rejected halves");
    expect_register(env, REG_ERROR_COUNT, '1, 32'h2, "ERROR_COUNT after two rejected halves");
    env.finish();
  endtask

endpackage
