module tb_cov_proof;

  tb_cov u_tb ();

endmodule
