// Lane array testbench with one lane, the layout size of hk_cfma.
module tb_cfma_one;

  tb_cfma u_bench ();

endmodule
