// Substitution testbench with 4 lanes and 64 angles, the layout size of hk_chol_subst.
module tb_chol_subst;

  tb_chol u_bench ();

endmodule
