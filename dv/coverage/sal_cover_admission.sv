// ============================================================================
// sal_cover_admission.sv : admission rule cover points at the ingress
// ============================================================================

module sal_cover_admission
  import sal_pkg::*;
#(
    parameter int WRITEBACK_LIMIT = 6
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_admit_valid,
    input logic                           i_admit_ready,
    input logic                           i_admit_line_full,
    input sal_request_t                   i_admit,
    input logic         [TRACKER_WIDTH:0] i_writeback_count
);

  covergroup admission_cg with function sample (logic [2:0] admission);
    admission_case: coverpoint admission {
      bins r4_ordinary_waits_at_writeback_limit = {3'b001};
      bins r6_io_request_over_line_limit = {3'b010};
      bins refused_request_takes_tracker = {3'b100};
    }
  endgroup

  admission_cg admission_cover = new();

  always @(posedge i_clk) begin
    if (i_rst_n && i_admit_valid) begin
      if (!i_admit_ready && !i_admit_line_full && !is_writeback_op(
              i_admit.opcode
          ) && int'(i_writeback_count) >= WRITEBACK_LIMIT) begin
        admission_cover.sample(3'b001);
      end
      if (i_admit_line_full) admission_cover.sample(3'b010);
      if (i_admit_ready && i_admit.error != ERR_NONE) admission_cover.sample(3'b100);
    end
  end
endmodule
