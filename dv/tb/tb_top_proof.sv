module tb_top_proof;
  hk_tb_env env ();

  initial env.directed_test();
endmodule
