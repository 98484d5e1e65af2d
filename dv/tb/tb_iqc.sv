// Corrector unit test: latency, passthrough, backpressure, windows, solver hand-over and swaps.
module tb_iqc;
  import hk_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int Channels = HK_CHANNELS;
  localparam int ChannelCodes = 2 ** HK_CHAN_W;  // channel field values, built or not
  localparam longint WatchdogCycles = 8_000_000;
  localparam int MaxReported = 20;

  typedef struct {
    bit                 valid;
    bit [HK_CHAN_W-1:0] channel;
    shortint            x_i;
    shortint            x_q;
    bit                 chirp;
  } sample_t;

  typedef struct {
    bit        valid;
    bit [31:0] data;
    bit [4:0]  user;
  } beat_t;

  typedef enum {
    SOLVER_IDLE,
    SOLVER_WAIT,
    SOLVER_READ,
    SOLVER_REPLY,
    SOLVER_DONE
  } solver_state_e;

  // ---------------------------------------------------------------------------
  // DEVICE UNDER TEST
  // ---------------------------------------------------------------------------
  logic                               clk_i = 1'b0;
  logic                               rst_ni = 1'b1;
  logic                               adc_valid_i = 1'b0;
  logic          [     HK_CHAN_W-1:0] adc_channel_i = '0;
  logic          [   HK_SAMPLE_W-1:0] adc_i_i = '0;
  logic          [   HK_SAMPLE_W-1:0] adc_q_i = '0;
  logic                               adc_chirp_i = 1'b0;
  logic                               m_axis_tvalid_o;
  logic                               m_axis_tready_i = 1'b0;
  logic          [ 2*HK_SAMPLE_W-1:0] m_axis_tdata_o;
  logic          [HK_AXIS_USER_W-1:0] m_axis_tuser_o;
  iqc_cfg_t                           cfg_i = '{correct_en: 1'b0, estimate_en: 1'b0, wlog: 5'd14};
  iqc_evt_t                           evt_o;
  iqc_reject_e   [   HK_CHANNELS-1:0] reject_o;
  logic                               pending_o;
  logic          [     HK_CHAN_W-1:0] coef_sel_i = '0;
  iqc_coef_t                          coef_o;
  logic                               solve_start_o;
  logic          [     HK_WLOG_W-1:0] solve_wlog_o;
  logic          [     HK_CHAN_W-1:0] solve_chan_i = '0;
  iqc_sums_t                          solve_sums_o;
  logic                               solve_valid_i = 1'b0;
  iqc_solution_t                      solve_i = '0;
  logic                               solve_done_i = 1'b0;
  logic                               solve_busy_i = 1'b0;

  hk_iqc dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .adc_valid_i    (adc_valid_i),
      .adc_channel_i  (adc_channel_i),
      .adc_i_i        (adc_i_i),
      .adc_q_i        (adc_q_i),
      .adc_chirp_i    (adc_chirp_i),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .cfg_i          (cfg_i),
      .evt_o          (evt_o),
      .reject_o       (reject_o),
      .pending_o      (pending_o),
      .coef_sel_i     (coef_sel_i),
      .coef_o         (coef_o),
      .solve_start_o  (solve_start_o),
      .solve_wlog_o   (solve_wlog_o),
      .solve_chan_i   (solve_chan_i),
      .solve_sums_o   (solve_sums_o),
      .solve_valid_i  (solve_valid_i),
      .solve_i        (solve_i),
      .solve_done_i   (solve_done_i),
      .solve_busy_i   (solve_busy_i)
  );

  always #5 clk_i = ~clk_i;

  // a falling edge ahead of the first clock edge resets every flop
  initial #1 rst_ni = 1'b0;

  // ---------------------------------------------------------------------------
  // KNOBS AND BOOKKEEPING
  // ---------------------------------------------------------------------------
  int gap_pct = 0;
  int ready_pct = 100;
  int disorder_pct = 0;
  int chirp_pct = 0;
  int extreme_pct = 6;
  bit align_done = 1'b0;  // finish a solve only with a chirp sample in the input register
  bit hold_reset = 1'b1;
  bit [HK_CHAN_W-1:0] next_channel = '0;
  iqc_cfg_t settings = '{correct_en: 1'b0, estimate_en: 1'b0, wlog: 5'd14};

  longint cycle = 0;
  longint checks = 0;
  int errors = 0;

  int beats_checked = 0;
  int beats_accepted = 0;
  int discards = 0;
  int replaces = 0;
  int seq_errors = 0;
  int swaps = 0;
  int overruns = 0;
  int solves = 0;
  int solve_at_swap = 0;
  int windows_checked = 0;
  int ignored_chirps = 0;
  int saturated_i = 0;
  int saturated_q = 0;
  int passthrough_beats = 0;
  int passthrough_altered = 0;  // disabled correction with a non-identity set
  int window_resets = 0;  // resets with a moment window open
  int late_wlog_windows = 0;  // windows followed by a WLOG write near the solve start
  int solve_wlog_checked = 0;  // solve cycles with solve_wlog_o compared
  int solve_wlog_moved = 0;  // of them, cycles with the register at another W
  int mid_solve_windows = 0;  // solves with the register moved in every cycle
  int swaps_at_window_reset = 0;  // swap count at the last of them

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxReported) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE ARITHMETIC
  // ---------------------------------------------------------------------------
  function automatic longint floor_div(longint numerator, longint denominator);
    longint quotient;
    quotient = numerator / denominator;
    if (numerator % denominator != 0 && numerator < 0) begin
      quotient = quotient - 1;
    end
    return quotient;
  endfunction

  function automatic longint clamp16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic iqc_coef_t identity();
    iqc_coef_t coef;
    coef.c_iq = '0;
    coef.c_qq = 18'sd16384;
    coef.dc_i = '0;
    coef.dc_q = '0;
    return coef;
  endfunction

  // the channel expected after a given one, 0 after the last or past it
  function automatic bit [HK_CHAN_W-1:0] following(int channel);
    if (channel >= Channels - 1) return '0;
    return HK_CHAN_W'(channel + 1);
  endfunction

  // y_I = sat16(x_I - dc_I), y_Q = sat16(floor((c_iq*dI + c_qq*dQ + 2^13) / 2^14))
  function automatic bit [31:0] corrected(iqc_coef_t coef, shortint x_i, shortint x_q, bit enabled);
    longint d_i;
    longint d_q;
    longint y_i;
    longint y_q;
    bit [15:0] out_i;
    bit [15:0] out_q;
    if (!enabled) begin
      passthrough_beats++;
      if (coef != identity()) passthrough_altered++;
      return {x_q, x_i};
    end
    d_i = longint'(x_i) - longint'(coef.dc_i);
    d_q = longint'(x_q) - longint'(coef.dc_q);
    y_i = clamp16(d_i);
    y_q = floor_div(longint'(coef.c_iq) * d_i + longint'(coef.c_qq) * d_q + 8192, 16384);
    if (y_i != d_i) saturated_i++;
    if (clamp16(y_q) != y_q) saturated_q++;
    y_q   = clamp16(y_q);
    out_i = 16'(y_i);
    out_q = 16'(y_q);
    return {out_q, out_i};
  endfunction

  // Fixed solutions of the stand-in solver, four kinds of set in turn.
  function automatic iqc_solution_t fixed_solution(int set, int channel);
    iqc_solution_t solution;
    solution.chan   = HK_CHAN_W'(channel);
    solution.reason = REJ_NONE;
    case (set % 4)
      0: begin
        solution.coef.c_iq = 18'(1000 * channel - 7000);
        solution.coef.c_qq = 18'(16384 + 700 * channel);
        solution.coef.dc_i = 16'(37 * channel - 300);
        solution.coef.dc_q = 16'(200 - 55 * channel);
        if (channel == 3) solution.reason = REJ_GAIN;
        if (channel == 11) solution.reason = REJ_PHASE;
      end
      1: begin
        solution.coef.c_iq = (channel % 2 == 1) ? 18'sh20000 : 18'sh1ffff;
        solution.coef.c_qq = (channel % 3 == 0) ? 18'sh1ffff : 18'sh20000 + 18'(channel);
        solution.coef.dc_i = (channel % 2 == 1) ? 16'sh8000 : 16'sh7fff;
        solution.coef.dc_q = (channel % 4 < 2) ? 16'sh7fff : 16'sh8001;
        if (channel == 5) solution.reason = REJ_ZERO_VAR;
      end
      2: begin
        solution.coef.c_iq = 18'(-3 * channel);
        solution.coef.c_qq = 18'(15000 + channel);
        solution.coef.dc_i = 16'(channel);
        solution.coef.dc_q = 16'(-channel);
      end
      default: begin
        solution.coef.c_iq = 18'(9459 - channel);
        solution.coef.c_qq = 18'(12381 + channel);
        solution.coef.dc_i = 16'(-1000 + channel);
        solution.coef.dc_q = 16'(1500 - channel);
        if (channel != 0 && channel != 9) solution.reason = REJ_DET;
      end
    endcase
    // a rejected channel carries values that must never reach the active set
    if (solution.reason != REJ_NONE) begin
      solution.coef = '{c_iq: 18'h15555, c_qq: 18'h2aaaa, dc_i: 16'h5a5a, dc_q: 16'ha5a5};
    end
    return solution;
  endfunction

  // ---------------------------------------------------------------------------
  // MODEL STATE
  // ---------------------------------------------------------------------------
  sample_t model_ingest;
  beat_t model_offset;
  beat_t model_product;
  beat_t model_out;
  bit model_synced;
  bit [HK_CHAN_W-1:0] model_expect;
  iqc_coef_t model_active[Channels];
  iqc_coef_t model_pend[Channels];
  bit model_pend_mask[Channels];
  bit model_pending;
  iqc_reject_e model_reject[Channels];
  bit model_window;
  int model_window_wlog;
  longint model_frames;
  longint model_sums[Channels][5];
  longint expect_buffer[Channels][5];
  int expect_wlog;
  int solve_wlog_latched;  // W of the window the solve works on
  longint expect_start_cycle;
  iqc_evt_t expect_evt;

  // stand-in solver
  solver_state_e solver_state;
  int solver_timer;
  int solver_index;
  bit solver_reading;  // channel select driven in this cycle
  int solver_sets;
  iqc_solution_t solver_reply[Channels];
  int solver_order[Channels];

  function automatic void model_reset();
    model_ingest       = '{default: 0};
    model_offset       = '{default: 0};
    model_product      = '{default: 0};
    model_out          = '{default: 0};
    model_synced       = 1'b0;
    model_expect       = '0;
    model_pending      = 1'b0;
    model_window       = 1'b0;
    expect_start_cycle = -1;
    expect_evt         = '0;
    for (int channel = 0; channel < Channels; channel++) begin
      model_active[channel]    = identity();
      model_pend_mask[channel] = 1'b0;
      model_reject[channel]    = REJ_NONE;
    end
    solver_state = SOLVER_IDLE;
  endfunction

  // a channel past the built ones always has the identity set
  function automatic iqc_coef_t model_coef(int channel);
    if (channel >= Channels) return identity();
    return model_active[channel];
  endfunction

  // ---------------------------------------------------------------------------
  // CHECKS OF ONE CYCLE
  // ---------------------------------------------------------------------------
  function automatic void check_registered();
    checks++;
    if (m_axis_tvalid_o !== model_out.valid) begin
      fail($sformatf("tvalid %b, expected %b", m_axis_tvalid_o, model_out.valid));
    end else if (model_out.valid) begin
      beats_checked++;
      if (m_axis_tdata_o !== model_out.data || m_axis_tuser_o !== model_out.user) begin
        fail($sformatf(
             "beat %h/%h, expected %h/%h",
             m_axis_tdata_o,
             m_axis_tuser_o,
             model_out.data,
             model_out.user
             ));
      end
    end
    checks++;
    if (evt_o.seq_error !== expect_evt.seq_error || evt_o.discard !== expect_evt.discard) begin
      fail($sformatf("registered events %b, expected %b", evt_o, expect_evt));
    end
    checks++;
    if (pending_o !== model_pending) begin
      fail($sformatf("pending %b, expected %b", pending_o, model_pending));
    end
    for (int channel = 0; channel < Channels; channel++) begin
      checks++;
      if (reject_o[channel] !== model_reject[channel]) begin
        fail($sformatf(
             "reject of channel %0d is %0d, expected %0d",
             channel,
             reject_o[channel],
             model_reject[channel]
             ));
      end
    end
    checks++;
    if (solve_start_o !== (cycle == expect_start_cycle)) begin
      fail($sformatf("solve_start %b, expected in cycle %0d", solve_start_o, expect_start_cycle));
    end
  endfunction

  function automatic void check_sums(int channel);
    longint observed[5];
    observed[0] = longint'(solve_sums_o.s_i);
    observed[1] = longint'(solve_sums_o.s_q);
    observed[2] = longint'(solve_sums_o.s_ii);
    observed[3] = longint'(solve_sums_o.s_qq);
    observed[4] = longint'(solve_sums_o.s_iq);
    for (int moment = 0; moment < 5; moment++) begin
      checks++;
      if (observed[moment] != expect_buffer[channel][moment]) begin
        fail($sformatf(
             "channel %0d sum %0d is %0d, expected %0d",
             channel,
             moment,
             observed[moment],
             expect_buffer[channel][moment]
             ));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // STAND-IN SOLVER
  // ---------------------------------------------------------------------------
  function automatic void solver_drive();
    solver_reading = 1'b0;
    solve_valid_i  = 1'b0;
    solve_done_i   = 1'b0;
    solve_i        = iqc_solution_t'($bits(iqc_solution_t)'({$urandom(), $urandom(), $urandom()}));
    solve_chan_i   = HK_CHAN_W'($urandom_range(0, Channels - 1));
    case (solver_state)
      SOLVER_IDLE: begin
        solve_busy_i = 1'b0;
        if (solve_start_o) begin
          checks++;
          if (solve_wlog_o !== 5'(expect_wlog)) begin
            fail($sformatf("solve_wlog %0d, expected %0d", solve_wlog_o, expect_wlog));
          end
          solve_wlog_latched = expect_wlog;
          solver_state = SOLVER_WAIT;
          solver_timer = $urandom_range(1, 4);
        end
      end
      SOLVER_WAIT: begin
        solve_busy_i = 1'b1;
        solver_timer--;
        if (solver_timer == 0) begin
          solver_state = SOLVER_READ;
          solver_index = 0;
        end
      end
      SOLVER_READ: begin
        solve_busy_i   = 1'b1;
        solve_chan_i   = HK_CHAN_W'(solver_index);
        solver_reading = 1'b1;
      end
      SOLVER_REPLY: begin
        solve_busy_i = 1'b1;
        if ($urandom_range(0, 3) != 0) begin
          solve_valid_i = 1'b1;
          solve_i = fixed_solution(solver_sets, solver_order[solver_index]);
          solver_reply[solver_order[solver_index]] = solve_i;
          solver_index++;
          if (solver_index == Channels) begin
            solver_state = SOLVER_DONE;
          end
        end
      end
      default: begin
        solve_busy_i = 1'b1;
        if (!align_done || (model_ingest.valid && model_ingest.chirp &&
                            model_ingest.channel == 0)) begin
          solve_done_i = 1'b1;
          solver_sets++;
          solver_state = SOLVER_IDLE;
        end
      end
    endcase
  endfunction

  function automatic void solver_read();
    if (solver_reading) begin
      check_sums(solver_index);
      solver_index++;
      if (solver_index == Channels) begin
        windows_checked++;
        solver_state = SOLVER_REPLY;
        solver_index = 0;
        for (int channel = 0; channel < Channels; channel++) begin
          solver_order[channel] = channel;
        end
        solver_order.shuffle();
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // MODEL OF ONE CYCLE
  // ---------------------------------------------------------------------------
  function automatic void model_cycle(sample_t driven);
    beat_t    out_next;
    beat_t    offset_next;
    bit       seq_error;
    bit       marker;
    bit       swap;
    bit       any_rejected;
    int       channel;
    iqc_evt_t evt_next;

    if (!rst_ni) begin
      model_reset();
      return;
    end
    evt_next = '0;

    // output register
    out_next = model_out;
    if (model_product.valid) begin
      if (!model_out.valid || m_axis_tready_i) begin
        if (model_out.valid) replaces++;
        out_next = model_product;
      end else begin
        evt_next.discard = 1'b1;
        discards++;
      end
    end else if (m_axis_tready_i) begin
      out_next.valid = 1'b0;
    end
    if (model_out.valid && m_axis_tready_i) beats_accepted++;

    // input register: sequence, swap, correction, window
    offset_next = '{default: 0};
    swap = 1'b0;
    if (model_ingest.valid) begin
      channel = int'(model_ingest.channel);
      seq_error = model_synced && model_ingest.channel != model_expect;
      model_synced = 1'b1;
      model_expect = following(channel);
      evt_next.seq_error = seq_error;
      if (seq_error) seq_errors++;
      marker = model_ingest.chirp && channel == 0;
      if (model_ingest.chirp && channel != 0) ignored_chirps++;
      if (marker && model_pending) begin
        swap = 1'b1;
        swaps++;
        evt_next.swapped = 1'b1;
        model_pending = 1'b0;
        for (int index = 0; index < Channels; index++) begin
          if (model_pend_mask[index]) model_active[index] = model_pend[index];
        end
      end
      offset_next.valid = 1'b1;
      offset_next.data =
          corrected(model_coef(channel), model_ingest.x_i, model_ingest.x_q, cfg_i.correct_en);
      offset_next.user = {marker, model_ingest.channel};

      if (cfg_i.estimate_en) begin
        if (seq_error) model_window = 1'b0;
        if (!model_window && channel == 0) begin
          model_window = 1'b1;
          model_window_wlog = int'(cfg_i.wlog);
          model_frames = 0;
          for (int index = 0; index < Channels; index++) begin
            for (int moment = 0; moment < 5; moment++) model_sums[index][moment] = 0;
          end
        end
        if (model_window) begin
          model_sums[channel][0] += longint'(model_ingest.x_i);
          model_sums[channel][1] += longint'(model_ingest.x_q);
          model_sums[channel][2] += longint'(model_ingest.x_i) * longint'(model_ingest.x_i);
          model_sums[channel][3] += longint'(model_ingest.x_q) * longint'(model_ingest.x_q);
          model_sums[channel][4] += longint'(model_ingest.x_i) * longint'(model_ingest.x_q);
          if (channel == Channels - 1) begin
            model_frames++;
            if (model_frames == (longint'(1) << model_window_wlog)) begin
              expect_buffer = model_sums;
              expect_wlog = model_window_wlog;
              expect_start_cycle = cycle + 3;
              model_window = 1'b0;
            end
          end
        end
      end
    end
    if (!cfg_i.estimate_en) model_window = 1'b0;

    // solver hand-over, after the swap of the same cycle
    if (solve_done_i) begin
      solves++;
      any_rejected = 1'b0;
      evt_next.solved = 1'b1;
      if (model_pending) begin
        evt_next.overrun = 1'b1;
        overruns++;
      end
      if (swap) solve_at_swap++;
      for (int index = 0; index < Channels; index++) begin
        model_pend[index] = solver_reply[index].coef;
        model_pend_mask[index] = solver_reply[index].reason == REJ_NONE;
        model_reject[index] = solver_reply[index].reason;
        if (solver_reply[index].reason != REJ_NONE) any_rejected = 1'b1;
      end
      evt_next.rejected = any_rejected;
      model_pending = 1'b1;
    end

    // a solve and a swap show in their own cycle, the other events one later
    checks++;
    if (evt_o.solved !== evt_next.solved || evt_o.rejected !== evt_next.rejected ||
        evt_o.overrun !== evt_next.overrun || evt_o.swapped !== evt_next.swapped) begin
      fail($sformatf("events %b, expected %b in the cycle of the solve or swap", evt_o, evt_next));
    end
    expect_evt = '0;
    expect_evt.seq_error = evt_next.seq_error;
    expect_evt.discard = evt_next.discard;
    model_out = out_next;
    model_product = model_offset;
    model_offset = offset_next;
    model_ingest = driven;
  endfunction

  // ---------------------------------------------------------------------------
  // ONE CLOCK CYCLE
  // ---------------------------------------------------------------------------
  task automatic step(sample_t sample);
    iqc_coef_t expected_coef;

    @(negedge clk_i);
    check_registered();

    // the reset is asynchronous, so the model follows it at once
    rst_ni = !hold_reset;
    if (!rst_ni) model_reset();
    cfg_i = settings;
    adc_valid_i = sample.valid;
    adc_channel_i = sample.channel;
    adc_i_i = sample.x_i;
    adc_q_i = sample.x_q;
    adc_chirp_i = sample.chirp;
    m_axis_tready_i = ($urandom_range(0, 99) < ready_pct);
    coef_sel_i = HK_CHAN_W'($urandom_range(0, ChannelCodes - 1));
    if (rst_ni) begin
      solver_drive();
    end else begin
      solver_reading = 1'b0;
      solve_valid_i  = 1'b0;
      solve_done_i   = 1'b0;
      solve_busy_i   = 1'b0;
    end

    #1;
    checks++;
    expected_coef = model_coef(int'(coef_sel_i));

    // The solver may read W in any cycle of its run, so solve_wlog_o must
    // hold the W of the solved window from the start to the done cycle,
    // whatever the register holds meanwhile.
    if (rst_ni && (solver_state != SOLVER_IDLE || solve_done_i)) begin
      checks++;
      solve_wlog_checked++;
      if (int'(cfg_i.wlog) != solve_wlog_latched) solve_wlog_moved++;
      if (solve_wlog_o !== 5'(solve_wlog_latched)) begin
        fail($sformatf(
             "solve_wlog %0d in the solve of a W %0d window, register at %0d",
             solve_wlog_o,
             solve_wlog_latched,
             cfg_i.wlog
             ));
      end
    end
    if (coef_o !== expected_coef) begin
      fail($sformatf("coef_o of channel %0d is %h, not %h", coef_sel_i, coef_o, expected_coef));
    end
    if (rst_ni) solver_read();

    model_cycle(rst_ni ? sample : '{default: 0});
    cycle++;
    if (cycle > WatchdogCycles) begin
      fail("watchdog expired");
      finish_test();
    end
    if (errors > 200) finish_test();
  endtask

  function automatic shortint random_value();
    int pick;
    if ($urandom_range(0, 99) < extreme_pct) begin
      pick = $urandom_range(0, 3);
      case (pick)
        0: return -16'sd32768;
        1: return 16'sd32767;
        2: return -16'sd32767;
        default: return 16'sd0;
      endcase
    end
    return shortint'($urandom());
  endfunction

  function automatic sample_t make_sample(int channel, bit chirp);
    sample_t sample;
    sample.valid = 1'b1;
    sample.channel = HK_CHAN_W'(channel);
    sample.x_i = random_value();
    sample.x_q = random_value();
    sample.chirp = chirp;
    next_channel = following(channel);
    return sample;
  endfunction

  // one cycle of random traffic under the knobs
  task automatic random_cycle();
    sample_t sample;
    int channel;
    sample = '{default: 0};
    if ($urandom_range(0, 99) >= gap_pct) begin
      channel = int'(next_channel);
      if ($urandom_range(0, 99) < disorder_pct) channel = $urandom_range(0, ChannelCodes - 1);
      sample = make_sample(channel, $urandom_range(0, 99) < chirp_pct);
      if (align_done && solver_state == SOLVER_DONE && channel == 0) sample.chirp = 1'b1;
    end
    step(sample);
  endtask

  task automatic run_cycles(int count);
    repeat (count) random_cycle();
  endtask

  task automatic idle_cycles(int count);
    repeat (count) step('{default: 0});
  endtask

  task automatic drive(int channel, bit chirp);
    step(make_sample(channel, chirp));
  endtask

  // Scenario channels are those of the 16-channel build, taken modulo the
  // channel count, so a smaller build runs some of the broken windows in order.
  function automatic int wrapped(int channel);
    return channel % Channels;
  endfunction

  // in-order samples until the next channel is the one asked for
  task automatic run_to_channel(int channel);
    while (int'(next_channel) != channel) drive(int'(next_channel), 1'b0);
  endtask

  task automatic run_until_solved(int target);
    while (solves < target) random_cycle();
  endtask

  task automatic apply_reset(int length);
    if (model_window) begin
      window_resets++;
      swaps_at_window_reset = swaps;
    end
    hold_reset = 1'b1;
    repeat (length) random_cycle();
    hold_reset = 1'b0;
  endtask

  function automatic void require(bit ok, string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  // Whole windows in order, W alternating between 14 and 15. The WLOG write
  // lands k cycles after the last sample of a window, before the next
  // channel 0 sample, so the solve must carry the old W and the next window
  // must run to the new one. The input stays idle until the next window.
  task automatic late_wlog_writes();
    int window_wlog;
    int new_wlog;
    longint last_cycle;
    gap_pct = 0;
    disorder_pct = 0;
    chirp_pct = 0;
    settings.estimate_en = 1'b0;
    idle_cycles(4);
    run_to_channel(0);
    settings.wlog = 5'd14;
    settings.estimate_en = 1'b1;
    for (int k = 0; k <= 7; k++) begin
      window_wlog = int'(settings.wlog);
      new_wlog = (window_wlog == 14) ? 15 : 14;
      for (longint frame = 0; frame < (longint'(1) << window_wlog); frame++) begin
        for (int channel = 0; channel < Channels; channel++) begin
          if (channel == Channels - 1 && frame == (longint'(1) << window_wlog) - 1) begin
            last_cycle = cycle;
            if (k == 0) settings.wlog = 5'(new_wlog);
          end
          drive(channel, 1'b0);
        end
      end
      for (int after = 1; after <= 8; after++) begin
        if (after == k && k < 7) settings.wlog = 5'(new_wlog);
        idle_cycles(1);
      end
      require(expect_wlog == window_wlog && expect_start_cycle == last_cycle + 4, $sformatf(
              "bench model: window %0d of W %0d ended at cycle %0d, solve at %0d",
              k,
              expect_wlog,
              last_cycle,
              expect_start_cycle
              ));
      // the eighth window checks the W written after the seventh
      if (k == 7) break;
      late_wlog_windows++;
    end
    idle_cycles(100);
  endtask

  // Whole windows of W 14 in order, the input idle after each one while it
  // is solved, and the register moved to another W in every cycle of the
  // solve. The solve must keep W 14, and W 14 is restored before the next
  // window starts.
  task automatic mid_solve_wlog_writes(int windows);
    int solves_before;
    gap_pct = 0;
    disorder_pct = 0;
    chirp_pct = 0;
    settings.estimate_en = 1'b0;
    idle_cycles(4);
    run_to_channel(0);
    settings.wlog = 5'd14;
    settings.estimate_en = 1'b1;
    for (int k = 0; k < windows; k++) begin
      solves_before = solves;
      for (longint frame = 0; frame < (longint'(1) << 14); frame++) begin
        for (int channel = 0; channel < Channels; channel++) drive(channel, 1'b0);
      end
      while (solves == solves_before) begin
        if (solver_state != SOLVER_IDLE) settings.wlog = 5'($urandom_range(15, 18));
        idle_cycles(1);
      end
      settings.wlog = 5'd14;
      idle_cycles(2);
      mid_solve_windows++;
    end
    idle_cycles(100);
  endtask

  task automatic finish_test();
    $display("MEASURED iqc cycles %0d, checks %0d, beats %0d checked, %0d accepted", cycle, checks,
             beats_checked, beats_accepted);
    $display("MEASURED iqc discards %0d, replaced beats %0d, sequence errors %0d", discards,
             replaces, seq_errors);
    $display("MEASURED iqc windows %0d checked, solves %0d, swaps %0d, overruns %0d",
             windows_checked, solves, swaps, overruns);
    $display("MEASURED iqc resets in mid-window %0d, swaps after the last of them %0d",
             window_resets, swaps - swaps_at_window_reset);
    $display("MEASURED iqc windows with a WLOG write 0 to 6 cycles after their last sample %0d",
             late_wlog_windows);
    $display("MEASURED iqc solve cycles with solve_wlog_o checked %0d, with the register moved %0d",
             solve_wlog_checked, solve_wlog_moved);
    $display("MEASURED iqc solves with the register moved in every cycle %0d", mid_solve_windows);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1, "tb_iqc failed");
    end
  endtask

  // ---------------------------------------------------------------------------
  // SCENARIO
  // ---------------------------------------------------------------------------
  initial begin
    int errors_before;
    int errors_expected;
    int windows_before;
    int swaps_before;

    model_reset();
    solver_sets = 0;

    // samples during reset are ignored, the first one after sets the reference
    gap_pct = 20;
    ready_pct = 70;
    apply_reset(4);
    drive(7, 1'b0);

    // passthrough with gaps, backpressure, disorder and stray chirp markers
    settings = '{correct_en: 1'b0, estimate_en: 1'b0, wlog: 5'd14};
    gap_pct = 30;
    ready_pct = 60;
    disorder_pct = 3;
    chirp_pct = 5;
    run_cycles(3000);

    // identity correction
    settings.correct_en = 1'b1;
    run_cycles(1000);

    // a window broken by a skip, a repeat, an early channel 0 and the enable
    disorder_pct = 0;
    chirp_pct = 0;
    gap_pct = 2;
    ready_pct = 85;
    settings.estimate_en = 1'b1;
    run_cycles(1600);
    run_to_channel(wrapped(5));
    drive(wrapped(7), 1'b0);
    run_cycles(800);
    run_to_channel(wrapped(9));
    drive(wrapped(9), 1'b0);
    drive(wrapped(9), 1'b0);
    run_cycles(800);
    run_to_channel(wrapped(6));
    drive(0, 1'b0);
    run_cycles(500);
    run_to_channel(wrapped(3));
    settings.estimate_en = 1'b0;
    idle_cycles(5);
    settings.estimate_en = 1'b1;
    run_cycles(16000);
    settings.wlog = 5'd15;
    run_until_solved(1);

    // stray markers on other channels, then a marked channel 0 swaps set 0
    idle_cycles(40);
    run_to_channel(wrapped(4));
    drive(wrapped(4), 1'b1);
    drive(wrapped(5), 1'b1);
    run_to_channel(Channels - 1);
    drive(Channels - 1, 1'b1);
    drive(0, 1'b1);
    run_cycles(3000);

    // a window of 2^15 frames leaves set 1 pending
    settings.wlog = 5'd14;
    run_until_solved(2);

    // set 2 is solved in the cycle of a swap, so set 1 moves without overrun
    align_done = 1'b1;
    run_until_solved(3);
    align_done = 1'b0;
    run_cycles(2000);

    // set 3 replaces the pending set 2, then a marker swaps it in
    run_until_solved(4);
    idle_cycles(40);
    run_to_channel(0);
    drive(0, 1'b1);
    run_cycles(2000);

    // correction off with non-identity coefficients active passes x through
    settings.correct_en = 1'b0;
    run_cycles(2000);
    settings.correct_en = 1'b1;

    // reset in mid-traffic with a set pending and the stream held
    run_until_solved(5);
    run_cycles(5000);
    ready_pct = 30;
    apply_reset(3);
    drive(9, 1'b0);
    ready_pct = 85;
    run_cycles(4000);

    // a full window after the reset, then a reset while the solver replies
    run_until_solved(6);
    idle_cycles(10);
    run_cycles(200000);
    while (solver_state != SOLVER_REPLY) random_cycle();
    apply_reset(2);
    drive(0, 1'b1);
    run_cycles(3000);

    // in-order frames raise no sequence error and complete windows and swaps
    gap_pct = 5;
    chirp_pct = 1;
    errors_before = seq_errors;
    windows_before = windows_checked;
    swaps_before = swaps;
    while (windows_checked < windows_before + 2 || swaps < swaps_before + 2) random_cycle();
    require(seq_errors == errors_before, "sequence error in an in-order stream");

    // a skipped last channel, a skipped channel 0 and a channel past the built ones
    errors_expected = seq_errors + 2;
    run_to_channel(Channels - 1);
    drive(0, 1'b0);
    run_to_channel(0);
    drive(1, 1'b0);
    if (Channels < ChannelCodes) begin
      run_to_channel(1);
      drive(ChannelCodes - 1, 1'b0);
      errors_expected++;
    end
    run_cycles(100);
    require(seq_errors == errors_expected, "skipped channels not flagged once each");

    // the next window after the errors is complete
    windows_before = windows_checked;
    while (windows_checked == windows_before) random_cycle();
    require(seq_errors == errors_expected, "sequence error after resynchronizing");
    require(windows_checked >= 7, "fewer than seven windows checked");
    require(swaps >= 3, "fewer than three swaps");
    require(overruns >= 1, "no overrun");
    require(solve_at_swap >= 1, "no solve in the cycle of a swap");
    require(window_resets >= 1 && swaps > swaps_at_window_reset,
            "no swap after a reset in mid-window");
    require(discards >= 1 && replaces >= 1, "backpressure cases not reached");
    require(seq_errors >= 4, "fewer than four sequence errors");
    require(ignored_chirps >= 3, "markers on other channels not reached");
    require(saturated_i >= 1 && saturated_q >= 1, "saturation not reached");
    require(passthrough_beats >= 1000, "passthrough not reached");
    require(passthrough_altered >= 500, "passthrough with a non-identity set not reached");

    // WLOG written 0 to 6 cycles after the last sample of a window
    windows_before = windows_checked;
    late_wlog_writes();
    require(late_wlog_windows == 7 && windows_checked == windows_before + 8, $sformatf(
            "%0d windows with a late WLOG write, %0d windows checked",
            late_wlog_windows,
            windows_checked - windows_before
            ));

    // WLOG moved in every cycle while a window is solved
    windows_before = windows_checked;
    mid_solve_wlog_writes(2);
    require(mid_solve_windows == 2 && windows_checked == windows_before + 2, $sformatf(
            "%0d windows solved with the register moving, %0d windows checked",
            mid_solve_windows,
            windows_checked - windows_before
            ));
    require(solve_wlog_moved >= 40, $sformatf(
            "%0d solve cycles with the register at another W", solve_wlog_moved));
    finish_test();
  end

endmodule
