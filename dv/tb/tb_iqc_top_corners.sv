module tb_iqc_top_corners;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  logic [31:0] random_state = 32'h51ed_270b;

  function automatic logic [31:0] draw();
    random_state = xorshift32(random_state);
    return random_state;
  endfunction

  // Samples from a channel on, in order, with random values and chirp
  // markers on any channel. Correction is off after reset, so every beat
  // must carry its sample unchanged (Ingest and correction).
  task automatic queue_samples(input int unsigned count, input int unsigned first_channel);
    for (int unsigned k = 0; k < count; k++) begin
      logic [31:0] value;
      logic [ 3:0] channel;
      value   = draw();
      channel = 4'((first_channel + k) % HK_CHANNELS);
      env.u_adc.push_sample(channel, value[15:0], value[31:16], draw() % 7 == 0, value);
    end
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value,
                            input logic [31:0] mask, input string what);
    env.reg_expect(addr, value, mask, what);
  endtask

  // Random TREADY, a reset while samples keep arriving, a sample in the
  // first cycle after the reset, and the discard count against the sink's
  // own prediction.
  task automatic reset_under_backpressure();
    longint unsigned discards_before;
    logic first_cycle_sample;
    logic [31:0] count;
    env.reset_block(4);
    env.u_sink.set_seed(7);
    env.u_sink.ready_pct = 70;
    env.u_adc.set_seed(3);
    env.u_adc.gap_pct = 10;
    queue_samples(6000, 5);
    while (env.u_adc.pending() > 3000) @(posedge env.clk);

    env.reset_assert();
    env.cycles(6);
    env.u_adc.gap_pct = 0;
    @(negedge env.clk);
    env.rst_n = 1'b1;
    repeat (2) @(posedge env.clk);
    discards_before = env.u_sink.predicted_discards;
    @(posedge env.clk);
    first_cycle_sample = env.adc_valid;
    env.check(first_cycle_sample, "a sample on the ADC ports in the first cycle after reset");
    env.u_adc.gap_pct = 10;
    while (env.u_adc.pending() != 0) @(posedge env.clk);
    env.cycles(16);
    env.u_sink.ready_pct = 100;
    env.cycles(16);
    env.reg_read(REG_IQC_DISCARDS, count);
    env.check(longint'(count) == env.u_sink.predicted_discards - discards_before, $sformatf(
              "IQC_DISCARDS %0d after the reset, %0d discards predicted from TREADY",
              count,
              env.u_sink.predicted_discards - discards_before
              ));
    env.check(count != 0, "the random TREADY caused discards");
    env.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_IQC_DISCARD));
    env.check_irq(10'(1 << IRQ_IQC_DISCARD), 10'(1 << IRQ_IQC_DISCARD), 10'h3ff,
                  "IQC_DISCARD status bit and line");
    env.reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_IQC_DISCARD));
    env.check_irq('0, 10'(1 << IRQ_IQC_DISCARD), 10'h3ff, "IQC_DISCARD cleared");
    env.reg_write(REG_IRQ_ENABLE, 32'h0);
    expect_reg(REG_IQC_SEQ_ERRORS, 32'h0, 32'hffff_ffff,
               "no sequence error, the first sample after reset sets the channel");
    expect_reg(REG_IRQ_STATUS, 32'h0, 32'(1 << IRQ_IQC_SEQ), "IQC_SEQ status bit clear");
  endtask

  // One channel skipped is one sequence error.
  task automatic channel_out_of_order();
    env.reset_block(4);
    queue_samples(16 + 7, 0);
    queue_samples(40, 8);
    while (env.u_adc.pending() != 0) @(posedge env.clk);
    env.cycles(16);
    expect_reg(REG_IQC_SEQ_ERRORS, 32'h1, 32'hffff_ffff,
               "one sequence error for a skipped channel");
    expect_reg(REG_IRQ_STATUS, 32'(1 << IRQ_IQC_SEQ), 32'(1 << IRQ_IQC_SEQ), "IQC_SEQ status bit");
    expect_reg(REG_IQC_DISCARDS, 32'h0, 32'hffff_ffff, "no discard with TREADY high");
  endtask

  task automatic main();
    env.reset_block(4);
    env.run_stream("iqc_main", 0, 1'b0);
    reset_under_backpressure();
    channel_out_of_order();

    // estimation on after a reset in mid-window, a dropped channel, a window solved and swapped
    env.reset_block(4);
    env.run_stream("iqc_seq", 0, 1'b0);
    env.finish();
  endtask
endmodule
