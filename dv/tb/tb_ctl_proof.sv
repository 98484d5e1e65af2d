// Register block testbench at the proof size.
module tb_ctl_proof;

  tb_ctl u_bench ();

endmodule
