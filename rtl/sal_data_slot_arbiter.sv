// ============================================================================
// sal_data_slot_arbiter.sv : line bank slot owner with round-robin fallback
// ============================================================================

module sal_data_slot_arbiter #(
    parameter int N = 4
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic [N-1:0] i_request,
    input  logic [N-1:0] i_owner,
    input  logic [N-1:0] i_borrow,
    output logic [N-1:0] o_grant,
    output logic         o_grant_valid
);

  logic         owner_hit;
  logic [N-1:0] other_request;
  logic [N-1:0] other_grant;

  assign owner_hit     = (i_request & i_owner) != '0;
  assign other_request = i_request & ~i_owner & i_borrow;

  // A slot that its owner leaves idle goes round-robin to the clients allowed
  // to borrow. The pointer moves only on those cycles, and its index and
  // valid outputs are not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  sal_rr_arbiter #(
      .N(N)
  ) u_other (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (other_request),
      .i_advance    (!owner_hit),
      .o_grant      (other_grant),
      .o_grant_index(),
      .o_grant_valid()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_grant       = owner_hit ? i_owner : other_grant;
  assign o_grant_valid = i_request != '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(i_owner))
  else $error("sal_data_slot_arbiter: owner not one-hot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) owner_hit |-> o_grant == i_owner)
  else $error("sal_data_slot_arbiter: owner lost its slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("sal_data_slot_arbiter: grant not one-hot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0)
  else $error("sal_data_slot_arbiter: grant without request");
`endif

endmodule
