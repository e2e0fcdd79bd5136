// Coverage data writer

/* verilator coverage_off */
module bzd_cov_writer;

  import "DPI-C" context function void bzd_coverage_write();

  // Save this model's counts when the harness finishes it. Every test environment owns a simulation context of
  // its own, and a context keeps its counts only until it is destroyed.
  final begin
    bzd_coverage_write();
  end

endmodule
/* verilator coverage_on */

bind bzd_top bzd_cov_writer u_cov_writer ();
