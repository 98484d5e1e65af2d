// Cholesky and substitution testbench with an 8-element subarray, the layout size of hk_chol_factor.
module tb_chol_sub8;

  tb_chol u_bench ();

endmodule
