// ============================================================================
// sal_cover_victims.sv : filter victim placement cover points
// ============================================================================

module sal_cover_victims (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_placed,
    input logic i_placed_head,
    input logic i_demote,
    input logic i_relink,
    input logic i_lose_tail
);

  // Line idle, ahead of a head that has not started, behind a started head
  // with requests queued after it, and behind a started head that is the tail
  covergroup victim_cg with function sample (logic [3:0] placement);
    victim_placement: coverpoint placement {
      bins line_idle = {4'b0001};
      bins ahead_of_idle_head = {4'b0010};
      bins behind_started_head_queue = {4'b0100};
      bins behind_started_head_tail = {4'b1000};
    }
  endgroup

  victim_cg victim_cover = new();

  always @(posedge i_clk) begin
    if (i_rst_n && i_placed) begin
      victim_cover.sample({i_lose_tail, i_relink, i_demote, i_placed_head && !i_demote});
    end
  end
endmodule
