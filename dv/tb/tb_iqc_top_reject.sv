module tb_iqc_top_reject;
  // Three estimation windows at W = 14 with every reject reason, the gain
  // limits of exactly 2 and 0.5 with a zero determinant, a set with every
  // channel rejected that swaps in with an empty mask, and two sets that
  // change only the even and then only the odd channels. Every beat and
  // every register checkpoint against the model. The corrector does not
  // depend on the request-path size, so this runs at the proof size.
  task automatic main();
    env.reset_block(4);
    env.run_stream("iqc_reject", 0, 1'b0);
    env.finish();
  endtask
endmodule
