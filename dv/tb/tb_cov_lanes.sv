module tb_cov_lanes;

  tb_cov u_tb ();

endmodule
