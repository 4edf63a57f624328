// Writes the coverage counts of a testbench build when its model is finalized.
module pys_lpm_cov_save;

  import "DPI-C" function void pys_lpm_coverage_write();

  final begin
    pys_lpm_coverage_write();
  end

endmodule

bind `PYS_LPM_COVERAGE_TOP pys_lpm_cov_save u_cov_save ();
