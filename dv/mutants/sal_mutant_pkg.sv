// ============================================================================
// sal_mutant_pkg.sv : mutant row selected at run time
// ============================================================================

package sal_mutant_pkg;

  // Zero selects no row. The initializer keeps random initial values out.
  int active = 0;

endpackage
