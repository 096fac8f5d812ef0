// ============================================================================
// sal_mutant_select.sv : mutant row from the SAL_MUTANT plusarg
// ============================================================================

module sal_mutant_select;

  initial begin
    if (!$value$plusargs("SAL_MUTANT=%d", sal_mutant_pkg::active)) begin
      sal_mutant_pkg::active = 0;
    end
    if (sal_mutant_pkg::active != 0) begin
      $display("mutant row %0d is active", sal_mutant_pkg::active);
    end
  end

endmodule

bind sal_tb sal_mutant_select u_mutant_select ();
