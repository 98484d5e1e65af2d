module tb_iqc_top_ctrl;
  // IQC_CTRL written while samples arrive, every write decided in the cycle
  // of one sample, with the stream, the solved sets and the registers
  // against the model. ESTIMATE_EN is set on the first sample of a window
  // and cleared on the sample after its last and on its last sample, WLOG
  // changes within a window and while it is solved, CORRECT_EN toggles
  // with a set active, and a WLOG of 19 is refused with nothing changed.
  localparam int unsigned TimedWrites = 12;

  task automatic main();
    env.reset_block(4);
    env.run_stream("iqc_ctrl", 0, 1'b0);
    env.check(env.timed_writes_done == TimedWrites, $sformatf(
              "%0d IQC_CTRL writes timed on a sample, %0d in the stream",
              env.timed_writes_done,
              TimedWrites
              ));
    env.finish();
  endtask
endmodule
