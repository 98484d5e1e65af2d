// Cholesky and substitution testbench at the proof size.
module tb_chol_proof;

  tb_chol u_bench ();

endmodule
