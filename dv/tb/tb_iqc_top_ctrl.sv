module tb_iqc_top_ctrl;
  // IQC_CTRL written while samples arrive, every write decided in the cycle
  // of one sample, with the stream, the solved sets and the registers
  // against the model. ESTIMATE_EN is set on the first sample of a window
  // and cleared on the sample after its last and on its last sample, WLOG
  // changes within a window and while it is solved, CORRECT_EN toggles
  // with a set active and is set and then cleared in the cycle of a
  // chirp-marked swap sample, and a WLOG of 19 is refused with nothing
  // changed.
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam int unsigned TimedWrites = 16;

  // IQC_CTRL writes set up while a chirp-marked channel 0 sample is on the
  // ADC ports, by the CORRECT_EN value they write
  int unsigned marker_writes[2] = '{0, 0};

  always @(posedge env.clk) begin
    if (env.write_setup(REG_IQC_CTRL) && env.adc_valid && env.adc_chirp &&
        env.adc_channel == '0 && !env.in_reset) begin
      marker_writes[env.pwdata[IQC_CORRECT_EN]]++;
    end
  end

  task automatic main();
    env.reset_block(4);
    env.run_stream("iqc_ctrl", 0, 1'b0);
    env.check(env.timed_writes_done == TimedWrites, $sformatf(
              "%0d IQC_CTRL writes timed on a sample, %0d in the stream",
              env.timed_writes_done,
              TimedWrites
              ));
    env.check(marker_writes[1] == 1 && marker_writes[0] == 1, $sformatf(
              "IQC_CTRL writes set up on a chirp-marked channel 0 sample: %0d set CORRECT_EN and %0d clear it, one each in the stream",
              marker_writes[1],
              marker_writes[0]
              ));
    env.finish();
  endtask
endmodule
