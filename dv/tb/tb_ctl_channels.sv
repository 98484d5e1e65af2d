// Register block testbench with two corrector channels, the layout size of hk_iqc.
module tb_ctl_channels;

  tb_ctl u_bench ();

endmodule
