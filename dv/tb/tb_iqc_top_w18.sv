module tb_iqc_top_w18;
  // A window of 2^18 frames with tones near full scale, channel 0 at
  // amplitude ratio 1.528 and 30 degrees, a WLOG write while the window is
  // solved, the swap and the corrected output, all against the model.
  // Channels 1 to 15 reach 2^128 in vI*vQ without the 2^-2W scaling of the
  // solver, and channel 0 stays below it.
  task automatic main();
    env.reset_block(4);
    env.run_stream("iqc_w18", 0, 1'b0);
    env.finish();
  endtask
endmodule
