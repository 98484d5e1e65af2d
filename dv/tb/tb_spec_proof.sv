module tb_spec_proof;

  tb_spec u_tb ();

endmodule
