// ============================================================================
// sal_data_slot_arbiter.sv : line bank slot owner with round-robin fallback
// ============================================================================

module sal_data_slot_arbiter #(
    parameter int N          = 4,
    parameter bit REGISTERED = 1'b0
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic [N-1:0] i_request,
    input  logic [N-1:0] i_owner,
    input  logic [N-1:0] i_borrow,
    output logic [N-1:0] o_grant
);

  function automatic logic [N-1:0] any_below(input logic [N-1:0] value);
    logic [N-1:0] prefix;
    prefix = value << 1;
    for (int shift = 1; shift < N; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    return prefix;
  endfunction

  // ==========================================================================
  // Grant
  // ==========================================================================

  // The owner always takes its slot. A slot that its owner leaves idle goes
  // round-robin to the clients allowed to borrow, and the pointer moves only
  // on those cycles. With REGISTERED set, the inputs describe the next cycle
  // and the grant leaves a flop.
  logic         owner_hit;
  logic [N-1:0] other_request;
  logic [N-1:0] masked_request;
  logic [N-1:0] other_grant;
  logic [N-1:0] grant;
  logic [N-1:0] eligible;
  logic [N-1:0] eligible_r;
  logic         borrowed;

  assign owner_hit      = (i_request & i_owner) != '0;
  assign other_request  = i_request & ~i_owner & i_borrow;
  assign masked_request = other_request & eligible;
  assign other_grant    = masked_request != '0 ? masked_request & ~any_below(masked_request) :
                                                 other_request & ~any_below(other_request);
  assign grant          = owner_hit ? i_owner : other_grant;
  assign borrowed       = !owner_hit && other_request != '0;

  if (REGISTERED) begin : g_registered
    logic [N-1:0] grant_r;
    logic         borrowed_r;

    assign eligible = borrowed_r ? any_below(grant_r) : eligible_r;
    assign o_grant  = grant_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        grant_r    <= '0;
        borrowed_r <= 1'b0;
        eligible_r <= '1;
      end else begin
        grant_r    <= grant;
        borrowed_r <= borrowed;
        eligible_r <= eligible;
      end
    end
  end else begin : g_direct
    assign eligible = eligible_r;
    assign o_grant  = grant;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        eligible_r <= '1;
      end else if (borrowed) begin
        eligible_r <= any_below(other_grant);
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(i_owner))
  else $error("sal_data_slot_arbiter: owner not one-hot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) owner_hit |-> grant == i_owner)
  else $error("sal_data_slot_arbiter: owner lost its slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant))
  else $error("sal_data_slot_arbiter: grant not one-hot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~i_request) == '0)
  else $error("sal_data_slot_arbiter: grant without request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (grant & ~i_owner & ~i_borrow) == '0)
  else $error("sal_data_slot_arbiter: slot borrowed by a client kept to its own slots");
`endif

endmodule
