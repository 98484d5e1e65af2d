module tb_top;
  hk_tb_env env ();

  initial env.directed_test();
endmodule
