// Writes the coverage counts of a testbench when its model runs final.
module ldm_cov_dump;

  import "DPI-C" function void ldm_cov_write();

  final ldm_cov_write();

endmodule

bind `LDM_COV_TOP ldm_cov_dump u_cov_dump ();
