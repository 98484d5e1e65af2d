// Covariance testbench with an 8-element subarray, the layout size of hk_cov.
module tb_cov_sub8;

  tb_cov u_tb ();

endmodule
