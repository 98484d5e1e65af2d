module tb_top_rule_window_restart;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam int unsigned Frames = 1 << HK_WLOG_MIN;
  localparam int unsigned WindowSamples = Frames * HK_CHANNELS;
  localparam logic [31:0] CtrlWord = 32'h0000_0e03;  // correct, estimate, WLOG 14
  localparam int unsigned LeadFrames = 40;  // frames of the window that the error discards
  localparam int unsigned SolveWait = 8_192 + 64;  // the model's solver guard and margin
  localparam int unsigned MarkerChannel = 10;  // channel expected when the marked sample comes
  localparam logic [IRQ_BITS-1:0] IqcIrqs = 10'h3f0;

  logic [31:0] random_state = 32'h2f6b_91d3;

  // ---------------------------------------------------------------------------
  // SAMPLES
  // ---------------------------------------------------------------------------
  // Coefficients of a channel with set 0 swapped in, the identity where the
  // set rejected it.
  function automatic logic [31:0] active_ciq(input bit swapped, input int unsigned channel);
    return swapped ? env.race_set_ciq(0, channel) : 32'h0;
  endfunction

  function automatic logic [31:0] active_cqq(input bit swapped, input int unsigned channel);
    return swapped ? env.race_set_cqq(0, channel) : IQC_CQQ_RESET;
  endfunction

  function automatic logic [31:0] active_dc(input bit swapped, input int unsigned channel);
    return swapped ? env.race_set_dc(0, channel) : 32'h0;
  endfunction

  // One sample with the beat that the coefficients before or after the
  // swap give it.
  task automatic send(input logic [3:0] channel, input logic [15:0] value_i,
                      input logic [15:0] value_q, input logic chirp, input bit swapped);
    env.u_adc.push_sample(channel, value_i, value_q, chirp, env.corrected_beat(
                          active_ciq(
                              swapped, channel
                          ),
                          active_cqq(
                              swapped, channel
                          ),
                          active_dc(
                              swapped, channel
                          ),
                          value_i,
                          value_q
                          ));
  endtask

  task automatic send_race(input int unsigned k, input logic chirp, input bit swapped);
    send(env.race_channel[k], env.race_i[k], env.race_q[k], chirp, swapped);
    while (env.u_adc.pending() >= 64) @(posedge env.clk);
  endtask

  // ---------------------------------------------------------------------------
  // CHECKPOINTS
  // ---------------------------------------------------------------------------
  task automatic checkpoint(input bit swapped, input int unsigned errors, input string what);
    logic [31:0] reject0;
    logic [31:0] reject1;
    logic [IRQ_BITS-1:0] irqs;
    int unsigned wrong;
    string set_name;
    set_name = swapped ? "set 0 where it accepted the channel" : "the reset values";
    reject0 = env.race_reject_word(0, 0);
    reject1 = env.race_reject_word(0, 1);
    irqs = 10'((1 << IRQ_IQC_SEQ) | (1 << IRQ_IQC_SOLVED));
    if ((reject0 | reject1) != 0) irqs |= 10'(1 << IRQ_IQC_REJECT);
    if (swapped) irqs |= 10'(1 << IRQ_IQC_SWAP);
    env.reg_expect(REG_IQC_SEQ_ERRORS, 32'(errors), 32'hffff_ffff, {what, ", IQC_SEQ_ERRORS"});
    env.reg_expect(REG_IQC_WINDOWS, 32'h1, 32'hffff_ffff, {what, ", IQC_WINDOWS"});
    env.reg_expect(REG_IQC_SWAPS, 32'(swapped), 32'hffff_ffff, {what, ", IQC_SWAPS"});
    env.reg_expect(REG_IQC_STATUS, 32'(!swapped), 32'h0000_0001, {what, ", set pending bit"});
    env.reg_expect(REG_IQC_REJECT0, reject0, 32'hffff_ffff, {what, ", IQC_REJECT0 of set 0"});
    env.reg_expect(REG_IQC_REJECT1, reject1, 32'hffff_ffff, {what, ", IQC_REJECT1 of set 0"});
    env.reg_expect(REG_IQC_DISCARDS, 32'h0, 32'hffff_ffff, {what, ", IQC_DISCARDS"});
    env.reg_expect(REG_IRQ_STATUS, 32'(irqs), 32'(IqcIrqs), {what, ", corrector status bits"});
    wrong = 0;
    for (int unsigned channel = 0; channel < HK_CHANNELS; channel++) begin
      logic [31:0] ciq, cqq, dc;
      logic [31:0] want_ciq, want_cqq, want_dc;
      want_ciq = active_ciq(swapped, channel);
      want_cqq = active_cqq(swapped, channel);
      want_dc  = active_dc(swapped, channel);
      env.reg_write(REG_IQC_COEF_SEL, 32'(channel));
      env.reg_read(REG_IQC_CIQ, ciq);
      env.reg_read(REG_IQC_CQQ, cqq);
      env.reg_read(REG_IQC_DC, dc);
      if (ciq != want_ciq || cqq != want_cqq || dc != want_dc) begin
        wrong++;
        env.note($sformatf(
                 "channel %0d active %h %h %h, expected %h %h %h",
                 channel,
                 ciq,
                 cqq,
                 dc,
                 want_ciq,
                 want_cqq,
                 want_dc
                 ));
      end
    end
    env.check(wrong == 0, $sformatf(
              "%s: active coefficients against %s, %0d channels different", what, set_name, wrong));
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  // A sequence error raised by a channel 0 sample discards the window in
  // progress, and the next window starts at that very sample (Moment
  // windows). The window that the model solved as set 0 follows a lead of
  // 40 frames and channels 0 to 14 of one more, so its first sample is a
  // channel 0 sample out of order. The set must be set 0 exactly. A window
  // started one frame later would need a sample that never comes, and one
  // kept from the lead would end elsewhere. Later a chirp-marked channel 0
  // sample, again out of order, must swap the set in, because the marker is
  // taken on every channel 0 sample (Ingest and correction), and that
  // sample and every later one must use it (Coefficient swap).
  task automatic main();
    env.reset_block(4);
    if (!env.load_race_samples() || !env.load_race_sets()) env.finish();
    env.reg_write(REG_IRQ_STATUS, 32'h3ff);
    env.reg_write(REG_IQC_CTRL, CtrlWord);

    // lead frames, the window of the first one discarded
    for (int unsigned frame = 0; frame <= LeadFrames; frame++) begin
      for (int unsigned channel = 0; channel < HK_CHANNELS; channel++) begin
        if (frame == LeadFrames && channel == HK_CHANNELS - 1) continue;
        random_state = xorshift32(random_state);
        send(4'(channel), random_state[15:0], random_state[31:16], 1'b0, 1'b0);
      end
    end

    // the model's window, starting with channel 0 where channel 15 is expected
    for (int unsigned k = 0; k < WindowSamples; k++) send_race(k, 1'b0, 1'b0);
    env.wait_source_empty();
    env.cycles(SolveWait);
    checkpoint(1'b0, 1, "window from the channel 0 sample that raised the error");

    // a chirp-marked channel 0 sample where channel 10 is expected
    for (int unsigned k = WindowSamples; k < WindowSamples + MarkerChannel; k++) begin
      send_race(k, 1'b0, 1'b0);
    end
    for (
        int unsigned k = WindowSamples + HK_CHANNELS; k < WindowSamples + 5 * HK_CHANNELS; k++
    ) begin
      send_race(k, k == WindowSamples + HK_CHANNELS, 1'b1);
    end
    env.wait_source_empty();
    env.cycles(16);
    checkpoint(1'b1, 2, "chirp marker on a channel 0 sample out of order");
    env.finish();
  endtask
endmodule
