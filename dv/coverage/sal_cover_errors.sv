// ============================================================================
// sal_cover_errors.sv : error kind cover points at the error log
// ============================================================================

module sal_cover_errors
  import sal_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic       [ERROR_SOURCES-1:0] i_error_valid,
    input sal_error_t [ERROR_SOURCES-1:0] i_error
);

  covergroup error_cg with function sample (sal_error_kind_e kind);
    error_kind: coverpoint kind {
      bins unknown_opcode = {ERR_UNKNOWN_OPCODE};
      bins opcode_port = {ERR_OPCODE_PORT};
      bins domain = {ERR_DOMAIN};
      bins burst = {ERR_BURST};
      bins size = {ERR_SIZE};
      bins line_cross = {ERR_LINE_CROSS};
      bins second_outstanding = {ERR_SECOND_OUTSTANDING};
      bins cluster_disabled = {ERR_CLUSTER_DISABLED};
      bins mem_read = {ERR_MEM_READ};
      bins mem_write = {ERR_MEM_WRITE};
      bins posted_write = {ERR_POSTED_WRITE};
      bins snoop_response = {ERR_SNOOP_RESPONSE};
      bins unexpected_cr = {ERR_UNEXPECTED_CR};
      bins unexpected_cd = {ERR_UNEXPECTED_CD};
      bins unexpected_ack = {ERR_UNEXPECTED_ACK};
    }
    several_in_one_cycle: coverpoint $countones(
        i_error_valid
    ) {
      bins two_or_more = {[2 : ERROR_SOURCES]};
    }
  endgroup

  error_cg error_cover = new();

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int source = 0; source < ERROR_SOURCES; source++) begin
        if (i_error_valid[source]) error_cover.sample(i_error[source].kind);
      end
    end
  end
endmodule
