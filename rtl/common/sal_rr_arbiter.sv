// ============================================================================
// sal_rr_arbiter.sv : round-robin arbiter with one-hot grant
// ============================================================================

module sal_rr_arbiter #(
    parameter int N = 4,
    localparam int INDEX_WIDTH = N > 1 ? $clog2(N) : 1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [          N-1:0] i_request,
    input  logic                   i_advance,
    output logic [          N-1:0] o_grant,
    output logic [INDEX_WIDTH-1:0] o_grant_index,
    output logic                   o_grant_valid
);

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Bit i is set when any bit below i is set, built as a log-depth prefix OR
  function automatic logic [N-1:0] any_below(input logic [N-1:0] value);
    logic [N-1:0] prefix;
    prefix = value << 1;
    for (int shift = 1; shift < N; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    return prefix;
  endfunction

  function automatic logic [INDEX_WIDTH-1:0] encode(input logic [N-1:0] one_hot);
    logic [INDEX_WIDTH-1:0] index;
    index = '0;
    for (int i = 0; i < N; i++) begin
      if (one_hot[i]) begin
        index = index | INDEX_WIDTH'(i);
      end
    end
    return index;
  endfunction

  // ==========================================================================
  // Grant
  // ==========================================================================

  logic [N-1:0] eligible_r;
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_request = i_request & eligible_r;
  assign masked_grant   = masked_request & ~any_below(masked_request);
  assign plain_grant    = i_request & ~any_below(i_request);

  assign o_grant        = masked_request != '0 ? masked_grant : plain_grant;
  assign o_grant_index  = encode(o_grant);
  assign o_grant_valid  = i_request != '0;

  // ==========================================================================
  // Pointer
  // ==========================================================================

  // An empty mask after the last requester falls back to the plain grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eligible_r <= '1;
    end else if (i_advance && o_grant_valid) begin
      eligible_r <= any_below(o_grant);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("sal_rr_arbiter: grant not one-hot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0)
  else $error("sal_rr_arbiter: grant without request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant_valid == (o_grant != '0))
  else $error("sal_rr_arbiter: grant valid disagrees with grant");
`endif

endmodule
