// Coverage file writer, run from the final() call of every bench.
module hbc_cov_dump;

  import "DPI-C" function void hbc_coverage_write();

  final hbc_coverage_write();

endmodule

// The benches own their main loops, so the dump rides on the final() call that each already makes.
// A Verilator library gets its own dump, bound to its top module.
bind `HBC_COV_TOP hbc_cov_dump u_cov_dump ();
