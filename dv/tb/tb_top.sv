module tb_top;
  task automatic main();
    env.directed_test();
  endtask
endmodule
