#!/usr/bin/env python3
"""Vector files of the top-level tests that the model's own generator does not write.

Expected values come from the model package in dv/model (the float64 Capon
reference and the cycle-by-cycle corrector), in the formats of the
verification document, section "Vector files".

* ``host_accept_reference.txt``: per precision trial, in push order, the two
  strongest peaks of the float64 reference as ``trial angle0 angle1 power0
  power1`` (angles decimal, powers as decimal floats).
* ``iqc_w18_in.txt``, ``iqc_w18_out.txt``, ``iqc_w18_regs.txt``: one
  estimation window at W = 18 with tones near full scale, a WLOG write while
  that window is being solved, the swap at the next chirp marker and
  corrected output, checked against the model. The generator fails unless at
  least eight channels would overflow binary32 in vI*vQ without the 2^-2W
  scaling of the solver.
* ``iqc_seq_in.txt``, ``iqc_seq_out.txt``, ``iqc_seq_regs.txt``: a reset with
  a window in progress, then estimation at W = 14 from a first sample on
  channel 5, a dropped channel that discards the window, and the next window
  solved and swapped in at a chirp marker.
* ``iqc_reject_in.txt``, ``iqc_reject_out.txt``, ``iqc_reject_regs.txt``: four
  windows of 2^14 frames back to back, the first with every channel rejected
  (every reason, x_Q exactly twice and exactly half of x_I, which pass the
  gain check and give a zero determinant, and x_Q a rounded multiple of x_I
  whose rounded determinant is negative), the second accepting the even
  channels and the third the odd ones. Each set swaps in at a chirp marker
  while the next window runs, one frame after a marker on channel 9 that
  must be ignored, the second with correction off until after its swap. A
  reset with the fourth set pending ends the run, and a chirp marker after
  it must swap nothing. The generator checks every channel's reason.
* ``iqc_ctrl_in.txt``, ``iqc_ctrl_out.txt``, ``iqc_ctrl_regs.txt``: windows
  of 2^14 frames with ``IQC_CTRL`` written while samples arrive, as ``A
  word err`` lines that do not pause the replay. Each write is decided in
  the cycle of the next ``D`` line and applies from that sample on. The
  writes set and clear ``ESTIMATE_EN`` on the first and last sample of a
  window and next to them, change ``WLOG`` within a window
  and while it is solved, toggle ``CORRECT_EN`` with a set active, turn
  ``CORRECT_EN`` on and then off in the cycle of a chirp-marked swap sample,
  and try a ``WLOG`` of 19. The generator checks that a window one frame
  earlier or later gives another set, and that the beats of each swap sample
  and of the sample before it change if the write or the swap moves by one
  sample.
* ``iqc_share_in.txt``, ``iqc_share_out.txt``, ``iqc_share_regs.txt``: two
  windows of 2^14 frames back to back, each set swapped in at a chirp marker
  after the solver's bound, with no reset, for a run beside a full request
  queue.
* ``iqc_race_samples.txt`` and ``iqc_race_sets.txt``: two windows of 2^14
  frames as ``channel x_i x_q`` lines in input order, and per set and
  channel ``set channel reason c_iq c_qq dc_i dc_q`` as the solver gives
  them, for a chirp marker timed on the solve of the second window.
* ``host_arith.txt`` with its ``_records.txt``, ``_rows.hex``, ``_cal.hex``
  and ``_steer.hex`` (proof size only): the requests of
  ``dv/tests/cases/top_arith.txt`` in the host script format, each alone
  with its own calibration and steering tables. The generator checks on the
  model's intermediate values that every request meets the corners its case
  names.
* ``host_ties.txt`` with its ``_records.txt``, ``_rows.hex``, ``_cal.hex`` and
  ``_steer.hex`` (proof size only): the requests of ``TIE_CASES``, whose Capon
  denominators tie (specification, Spectrum and peaks), each alone with its
  own steering table. The generator stops unless the model's peaks are the
  ones each case names and the equal denominators it names are equal, and
  unless a second reading of the peak rule gives the model's peaks.
"""

import argparse
import math
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from hakea import capon_ref, fp, gen_iqc, gen_request, host, iqc, iqsignal, lane  # noqa: E402
from hakea import precision, request, scenario  # noqa: E402
from hakea.params import PRODUCTION, PROOF  # noqa: E402

ARITH_CASES = os.path.join(ROOT, "dv", "tests", "cases", "top_arith.txt")
F16_MIN_NORMAL_UNITS = 1 << 34  # 2^-14 in the 2^-48 unit of a binary16 product


def write_lines(out, name, lines):
    with open(os.path.join(out, name), "w") as handle:
        for line in lines:
            handle.write(line)
            handle.write("\n")


def accept_reference(params, trials):
    """Reference peaks of every trial in the order host_accept.txt pushes them."""
    steer = scenario.steering_words(params)
    lines = ["# trial angle0 angle1 power0 power1 of the float64 Capon reference"]
    for index in range(trials):
        inp, _ = precision.trial_input(index, params, steer)
        reference = capon_ref.capon_reference(inp.row, inp.cal, inp.steer, inp.lam, params)
        angles = list(reference["angles"][:2]) + [0xFFFF] * 2
        powers = list(reference["powers"][:2]) + [0.0] * 2
        lines.append("%d %d %d %.17g %.17g" % (index, angles[0], angles[1], powers[0],
                                               powers[1]))
    return lines


def unscaled_overflow(solved):
    """Channels whose product vI*vQ reaches 2^128 when the moments are rounded to binary32
    without the 2^-2W scaling (specification, Solver, step 4), so that D would be infinite."""
    count = 1 << solved.wlog
    limit = 1 << (128 - 2 * fp.F32_UNIT)
    channels = []
    for chan, (s_i, s_q, s_ii, s_qq, _) in enumerate(solved.sums):
        v_i = fp.round_f32(False, count * s_ii - s_i * s_i, 0)
        v_q = fp.round_f32(False, count * s_qq - s_q * s_q, 0)
        if fp.f32_int(v_i) * fp.f32_int(v_q) >= limit:
            channels.append(chan)
    return channels


def w18_stream(seed=18):
    """W = 18 window with tones near full scale, solved, swapped and applied."""
    wlog = 18
    frames = 1 << wlog
    rng = np.random.default_rng(seed)
    writer = gen_iqc.StreamWriter(rng)
    writer.idle(4, ready=1)
    writer.config(iqc.ctrl_word(True, True, wlog))
    writer.check()

    # one tone per channel, the larger of I and Q near -3 dBFS (channel 0)
    # or up to -0.3 dBFS, with little noise
    gains = [1.528] + [float(g) for g in np.linspace(0.6, 1.9, iqc.CHANNELS - 1)]
    deltas = [30.0] + [float(d) for d in np.linspace(-35.0, 35.0, iqc.CHANNELS - 1)]
    after = 3000
    total = frames + after
    n = np.arange(total)
    x_i = np.zeros((iqc.CHANNELS, total), dtype=np.int64)
    x_q = np.zeros_like(x_i)
    for chan in range(iqc.CHANNELS):
        peak = 23170.0 if chan == 0 else 32400.0
        amplitude = peak / max(1.0, gains[chan]) - 200.0
        k = (97 + 131 * chan) | 1
        phase = rng.uniform(0, 2 * math.pi)
        s = amplitude * np.exp(1j * (2 * math.pi * k * n / frames + phase))
        s += 20.0 * (rng.standard_normal(total) + 1j * rng.standard_normal(total))
        dc_i, dc_q = rng.uniform(-100, 100, size=2)
        a, b = gen_iqc.iqsignal.impair(s, gains[chan], deltas[chan], dc_i, dc_q)
        x_i[chan] = a
        x_q[chan] = b

    for frame in range(frames):
        for chan in range(iqc.CHANNELS):
            writer.sample(chan, int(x_i[chan, frame]), int(x_q[chan, frame]))
    overflow = unscaled_overflow(writer.model.solved[0])
    print("iqc_w18 channels whose unscaled vI*vQ overflows binary32: %s" % overflow)
    if len(overflow) < 8:
        raise RuntimeError("iqc_w18 overflows binary32 unscaled on %d channels, at least 8 "
                           "wanted" % len(overflow))
    # the solver works on the W = 18 sums while WLOG changes for the next window
    writer.config(iqc.ctrl_word(True, True, iqc.WLOG_MIN))
    swapped = False
    for frame in range(frames, total):
        for chan in range(iqc.CHANNELS):
            chirp = 0
            if chan == 0 and not swapped and writer.can_chirp() and frame % 64 == 0:
                chirp = 1
                swapped = True
            writer.sample(chan, int(x_i[chan, frame]), int(x_q[chan, frame]), chirp)
    if not swapped:
        raise RuntimeError("no chirp marker fitted after the solve guard")
    writer.idle(16, ready=1)
    writer.check()
    return writer


def timed_ctrl(writer, word):
    """An IQC_CTRL write decided in the cycle of the next sample line, without a pause."""
    ok = writer.model.write_ctrl(word)
    writer.lines.append("A %08x %d" % (word, 0 if ok else 1))


def _window_set(x_i, x_q, first, wlog):
    sums = [iqsignal.moment_sums(x_i[chan, first:first + (1 << wlog)],
                                 x_q[chan, first:first + (1 << wlog)])
            for chan in range(iqc.CHANNELS)]
    reasons, coefs, _ = iqc.solve_set(sums, wlog)
    return reasons, coefs


def _check_aimed_writes(model, x_i, x_q, sample_cycles, aimed, old_set):
    """Each CORRECT_EN write set up on a swap sample must change that sample's beat.

    The model's beat of the marked sample must be the new set's correction when the
    write turns correction on and the raw sample when it turns it off, and the beat
    of the sample in the cycle before it the raw sample or the old set's correction. Each of the
    four must differ from what the other reading of the write or of the swap gives,
    so a write or a swap applied one sample early or late changes a beat."""
    beats = {beat.cycle: beat.tdata for beat in model.beats}
    for (frame, chan), correct_on in aimed.items():
        old = model.solved[old_set[frame]].coefs
        new = model.solved[old_set[frame] + 1].coefs
        before = (frame - 1, iqc.CHANNELS - 1)
        if sample_cycles[before] + 1 != sample_cycles[(frame, chan)]:
            raise RuntimeError("ctrl stream sample before frame %d is not in the cycle before"
                               % frame)
        cases = ((frame, chan), before)
        for key in cases:
            channel = key[1]
            raw = iqc.pack_beat(int(x_i[channel, key[0]]), int(x_q[channel, key[0]]))
            coef_old = old[channel] or iqc.IDENTITY
            coef_new = (new[channel] or coef_old) if key == (frame, chan) else coef_old
            corrected = iqc.pack_beat(*iqc.correct(coef_new, int(x_i[channel, key[0]]),
                                                   int(x_q[channel, key[0]])))
            other = iqc.pack_beat(*iqc.correct(coef_old, int(x_i[channel, key[0]]),
                                               int(x_q[channel, key[0]])))
            on_here = correct_on if key == (frame, chan) else not correct_on
            wanted = corrected if on_here else raw
            seen = beats.get(sample_cycles[key] + iqc.LATENCY)
            if seen != wanted:
                raise RuntimeError("ctrl stream beat of frame %d channel %d is %s, wanted %08x"
                                   % (key[0], channel, "none" if seen is None
                                      else "%08x" % seen, wanted))
            if corrected == raw or (key == (frame, chan) and corrected == other):
                raise RuntimeError("ctrl stream beat of frame %d channel %d does not tell the "
                                   "write or the swap apart" % key)


def ctrl_stream(seed=53, wlog=iqc.WLOG_MIN):
    """IQC_CTRL written while samples arrive, each write timed on one sample."""
    rng = np.random.default_rng(seed)
    window = 1 << wlog
    guard = (iqc.SOLVE_GUARD + 64) // iqc.CHANNELS + 8
    start_a = 10                        # estimation on at channel 0, window A starts here
    wide_a = start_a + 2000             # WLOG 15 within window A
    refused = start_a + 3000            # WLOG 19, refused
    end_a = start_a + window - 1        # estimation off on the next sample
    swap_a = end_a + 1 + guard
    correct_on = swap_a + 50            # on at channel 7
    correct_blip = swap_a + 80          # off at channel 0, on again at channel 4
    start_c = swap_a + 200              # estimation on at channel 0, W 14
    blip_c = start_c + 5000             # correction off for ten frames
    end_c = start_c + window - 1        # estimation off on the last sample
    start_d = end_c + 2                 # estimation on at channel 3 of end_c + 1
    end_d = start_d + window - 1
    swap_d = end_d + 1 + guard          # correction on at the marked sample, set A active
    start_e = end_d + 1                 # estimation stays on, window E follows D
    end_e = start_e + window - 1
    swap_e = end_e + 1 + guard          # correction off at the marked sample, set D active
    total = swap_e + 200
    x_i, x_q = gen_iqc.channel_samples(rng, gen_iqc.channel_plan(rng)[0], total)
    # frames whose samples tell a window start one frame off
    for frame in (start_a, end_c + 1):
        x_i[:, frame] = 29000
        x_q[:, frame] = -29000
    for first, other, label in ((start_a, start_a + 1, "A"), (start_d, start_d - 1, "D")):
        if _window_set(x_i, x_q, first, wlog) == _window_set(x_i, x_q, other, wlog):
            raise RuntimeError("window %s one frame off gives the same set" % label)

    # write -> (frame, channel, correct, estimate, wlog)
    writes = {
        (start_a, 0): (False, True, wlog),
        (wide_a, 6): (False, True, wlog + 1),
        (refused, 2): (True, True, iqc.WLOG_MAX + 1),
        (end_a + 1, 0): (False, False, wlog + 1),
        (correct_on, 7): (True, False, wlog + 1),
        (correct_blip, 0): (False, False, wlog + 1),
        (correct_blip, 4): (True, False, wlog + 1),
        (start_c, 0): (True, True, wlog),
        (blip_c, 9): (False, True, wlog),
        (blip_c + 10, 9): (True, True, wlog),
        (end_c, 15): (True, False, wlog),
        (end_c + 1, 3): (True, True, wlog),
        (swap_d - 100, 5): (False, True, wlog),
        (swap_d, 0): (True, True, wlog),
        (swap_e, 0): (False, True, wlog),
        (swap_e + 100, 5): (True, True, wlog),
    }
    aimed = {(swap_d, 0): True, (swap_e, 0): False}   # CORRECT_EN written on a swap sample
    sample_cycles = {}
    writer = gen_iqc.StreamWriter(rng)
    writer.idle(4, ready=1)
    writer.config(iqc.ctrl_word(False, False, wlog))
    writer.check()
    writer.idle(4, ready=1)
    # the frame before each aimed write runs straight into its marked sample
    for frame in range(total):
        chirp = frame in (swap_a, swap_d, swap_e)
        if frame in (swap_a, swap_d - 1, swap_e - 1, end_c + 40):
            writer.check()
            writer.idle(4, ready=1)
        for chan in range(iqc.CHANNELS):
            if (frame, chan) in writes:
                timed_ctrl(writer, iqc.ctrl_word(*writes[(frame, chan)]))
            sample_cycles[(frame, chan)] = writer.model.cycle
            writer.sample(chan, int(x_i[chan, frame]), int(x_q[chan, frame]),
                          1 if chirp and chan == 0 else 0)
        if chirp:
            writer.check()
            writer.idle(4, ready=1)
    writer.idle(16, ready=1)
    writer.check()

    # the bench needs a sample line before each write and four between writes
    since_write = since_pause = 0
    for line in writer.lines:
        if line.startswith("D"):
            since_write += 1
            since_pause += 1
        elif line.startswith("A"):
            if since_write < 4 or since_pause < 1:
                raise RuntimeError("timed IQC_CTRL writes too close in the ctrl stream")
            since_write = 0
        else:
            since_pause = 0

    model = writer.model
    solved = model.solved
    if len(solved) != 3 or model.swaps != 3 or [s.wlog for s in solved] != [wlog] * 3:
        raise RuntimeError("ctrl stream solved %d windows and swapped %d sets" % (
            len(solved), model.swaps))
    if [cycle for cycle, _ in model.swap_log] != [sample_cycles[(f, 0)]
                                                  for f in (swap_a, swap_d, swap_e)]:
        raise RuntimeError("ctrl stream swaps not on the marked samples")
    _check_aimed_writes(model, x_i, x_q, sample_cycles, aimed, {swap_d: 0, swap_e: 1})
    for entry, first in zip(solved, (start_a, start_d, start_e)):
        if (entry.reasons, entry.coefs) != _window_set(x_i, x_q, first, wlog):
            raise RuntimeError("ctrl stream window from frame %d solved otherwise" % first)
        if entry.mask == 0:
            raise RuntimeError("ctrl stream window from frame %d rejects every channel" % first)
    return writer


def share_stream(seed=61, wlog=iqc.WLOG_MIN):
    """Two windows back to back, each swapped in at a marker once its guard has passed."""
    rng = np.random.default_rng(seed)
    window = 1 << wlog
    guard = (iqc.SOLVE_GUARD + 64) // iqc.CHANNELS + 8
    swaps = (window + guard, 2 * window + guard)
    total = swaps[1] + 200
    x_i, x_q = gen_iqc.channel_samples(rng, gen_iqc.channel_plan(rng)[1], total)
    writer = gen_iqc.StreamWriter(rng)
    writer.stall_rate = 0.00005
    writer.idle(4, ready=1)
    writer.config(iqc.ctrl_word(True, True, wlog))
    writer.check()
    for frame in range(total):
        chirp = frame in swaps
        if chirp:
            writer.check()                        # the set pending, its reasons visible
        for chan in range(iqc.CHANNELS):
            writer.sample(chan, int(x_i[chan, frame]), int(x_q[chan, frame]),
                          1 if chirp and chan == 0 else 0)
        if chirp:
            writer.check()                        # swapped in
    writer.idle(16, ready=1)
    writer.check()
    model = writer.model
    if model.windows != 2 or model.swaps != 2 or 0 in [entry.mask for entry in model.solved]:
        raise RuntimeError("share stream solved %d windows and swapped %d sets" % (
            model.windows, model.swaps))
    return writer


def _proportional(rng, frames, numerator, denominator, offset=0):
    """x_I from a multi-tone and x_Q = x_I * numerator / denominator + offset, exactly."""
    s = iqsignal.clean_signal(rng, frames, amplitude=1500.0, noise_rms=200.0)
    base = np.round(s.real).astype(np.int64)
    x_i = base * denominator
    return x_i, base * numerator + offset


# Per window, per channel: ("tones", gain, delta), ("const_i", value), ("const_q", value),
# ("zero",), ("ratio", numerator, denominator, offset) or ("scaled", ratio), the last
# with a negative rounded determinant, and the reason the solver must give.
REJECT_PLANS = [
    # every channel rejected, so the set swaps in with an empty mask
    [(("const_i", 1234), iqc.REJ_ZERO_VAR), (("const_q", -77), iqc.REJ_ZERO_VAR),
     (("zero",), iqc.REJ_ZERO_VAR), (("const_q", 0), iqc.REJ_ZERO_VAR),
     (("tones", 2.6, 10.0), iqc.REJ_GAIN), (("tones", 0.35, -10.0), iqc.REJ_GAIN),
     (("ratio", 3, 1, 0), iqc.REJ_GAIN), (("ratio", 1, 3, 0), iqc.REJ_GAIN),
     (("ratio", 2, 1, 0), iqc.REJ_DET), (("ratio", -1, 2, 0), iqc.REJ_DET),
     (("scaled", 1.43), iqc.REJ_DET), (("ratio", -1, 1, 300), iqc.REJ_DET),
     (("tones", 1.0, 45.0), iqc.REJ_PHASE), (("tones", 1.2, -50.0), iqc.REJ_PHASE),
     (("tones", 0.9, 44.0), iqc.REJ_PHASE), (("tones", 1.0, -60.0), iqc.REJ_PHASE)],
    # even channels accepted, odd channels rejected
    [(("tones", 1.528, 30.0), iqc.REJ_NONE), (("ratio", 2, 1, 0), iqc.REJ_DET),
     (("tones", 0.6, -20.0), iqc.REJ_NONE), (("const_i", -5), iqc.REJ_ZERO_VAR),
     (("tones", 1.9, 15.0), iqc.REJ_NONE), (("tones", 2.5, 0.0), iqc.REJ_GAIN),
     (("tones", 0.8, 35.0), iqc.REJ_NONE), (("tones", 1.0, -48.0), iqc.REJ_PHASE),
     (("tones", 1.1, -35.0), iqc.REJ_NONE), (("scaled", 0.91), iqc.REJ_DET),
     (("tones", 0.7, 5.0), iqc.REJ_NONE), (("ratio", -4, 1, 0), iqc.REJ_GAIN),
     (("tones", 1.3, -5.0), iqc.REJ_NONE), (("zero",), iqc.REJ_ZERO_VAR),
     (("tones", 1.0, 25.0), iqc.REJ_NONE), (("tones", 1.0, 55.0), iqc.REJ_PHASE)],
    # odd channels accepted, even channels rejected
    [(("ratio", 1, 2, 7), iqc.REJ_DET), (("tones", 1.4, -25.0), iqc.REJ_NONE),
     (("const_q", 9), iqc.REJ_ZERO_VAR), (("tones", 0.55, 12.0), iqc.REJ_NONE),
     (("tones", 3.0, 0.0), iqc.REJ_GAIN), (("tones", 1.7, -30.0), iqc.REJ_NONE),
     (("tones", 1.0, 70.0), iqc.REJ_PHASE), (("tones", 0.9, 33.0), iqc.REJ_NONE),
     (("scaled", -1.12), iqc.REJ_DET), (("tones", 1.2, 20.0), iqc.REJ_NONE),
     (("tones", 0.3, 0.0), iqc.REJ_GAIN), (("tones", 1.05, -15.0), iqc.REJ_NONE),
     (("tones", 1.0, -43.0), iqc.REJ_PHASE), (("tones", 0.75, 28.0), iqc.REJ_NONE),
     (("const_i", 0), iqc.REJ_ZERO_VAR), (("tones", 1.25, -33.0), iqc.REJ_NONE)],
]


def _negative_determinant(rng, frames, ratio):
    """x_Q = round(ratio * x_I), one LSB off on a few samples, drawn until the solver's
    rounded determinant D is below zero (specification, Solver, steps 5 and 6)."""
    wlog = frames.bit_length() - 1
    for _ in range(200):
        s = iqsignal.clean_signal(rng, frames, amplitude=float(rng.uniform(500, 9000)),
                                  noise_rms=200.0)
        x_i = np.round(s.real).astype(np.int64)
        x_q = np.round(ratio * x_i).astype(np.int64)
        picks = rng.integers(0, frames, size=int(rng.integers(0, 5)))
        x_q[picks] += rng.integers(-1, 2, size=len(picks))
        x_q = np.clip(x_q, -32768, 32767)
        _, _, detail = iqc.solve_channel(iqsignal.moment_sums(x_i, x_q), wlog)
        if detail.get("D", 0) & 0x80000000 and fp.f32_int(detail["D"]) != 0:
            return x_i, x_q
    raise RuntimeError("no window with a negative determinant for ratio %g" % ratio)


def _plan_samples(rng, plan, frames):
    x_i = np.zeros((iqc.CHANNELS, frames), dtype=np.int64)
    x_q = np.zeros_like(x_i)
    for chan, (signal, _) in enumerate(plan):
        kind = signal[0]
        if kind == "tones":
            s = iqsignal.clean_signal(rng, frames)
            a, b = iqsignal.impair(s, signal[1], signal[2], *rng.uniform(-200, 200, size=2))
        elif kind == "ratio":
            a, b = _proportional(rng, frames, signal[1], signal[2], signal[3])
        elif kind == "scaled":
            a, b = _negative_determinant(rng, frames, signal[1])
        elif kind == "zero":
            a, b = np.zeros(frames, dtype=np.int64), np.zeros(frames, dtype=np.int64)
        else:
            s = iqsignal.clean_signal(rng, frames)
            a, b = iqsignal.impair(s, 1.0, 0.0)
            if kind == "const_i":
                a = np.full(frames, signal[1], dtype=np.int64)
            else:
                b = np.full(frames, signal[1], dtype=np.int64)
        x_i[chan] = a
        x_q[chan] = b
    return x_i, x_q


def reject_stream(seed=31, wlog=iqc.WLOG_MIN):
    """Four windows back to back with every reject reason and the gain limits, each of
    the first three swapped in at a chirp marker while the next window runs, then a
    reset with the fourth set pending and a chirp marker after it."""
    frames = 1 << wlog
    rng = np.random.default_rng(seed)
    writer = gen_iqc.StreamWriter(rng)
    writer.idle(4, ready=1)
    writer.config(iqc.ctrl_word(True, True, wlog))
    writer.check()
    plans = REJECT_PLANS + [REJECT_PLANS[1]]
    windows = [_plan_samples(rng, plan, frames) for plan in plans]
    for index, (x_i, x_q) in enumerate(windows):
        swapped = index == 0
        stray = None                              # frame of a marker off channel 0
        for frame in range(frames):
            if stray is None and not swapped and writer.can_chirp() and frame % 16 == 0:
                stray = frame
                if index == 2:
                    # this swap happens with correction off, and shows once it is on
                    writer.config(iqc.ctrl_word(False, True, wlog))
                writer.check()                    # the set pending, its reasons visible
            marked = stray is not None and frame == stray + 1
            for chan in range(iqc.CHANNELS):
                chirp = 1 if (marked and chan == 0) or (frame == stray and chan == 9) else 0
                writer.sample(chan, int(x_i[chan, frame]), int(x_q[chan, frame]), chirp)
            if frame == stray:
                writer.check()                    # still pending after the stray marker
            if marked:
                swapped = True
                writer.check()                    # swapped in, only the mask's channels
                if index == 2:
                    writer.config(iqc.ctrl_word(True, True, wlog))
        if not swapped:
            raise RuntimeError("no chirp marker fitted in window %d" % index)
    for index, plan in enumerate(plans):
        wanted = [reason for _, reason in plan]
        if writer.model.solved[index].reasons != wanted:
            raise RuntimeError("window %d solved with reasons %s, planned %s" % (
                index, writer.model.solved[index].reasons, wanted))

    # reset with the last set pending: the set is gone and a marker swaps nothing
    writer.idle(iqc.SOLVE_GUARD + 64, ready=1)
    writer.check()
    if writer.model.pending is None:
        raise RuntimeError("no set pending before the reset")
    writer.reset()
    writer.idle(4, ready=1)
    x_i, x_q = windows[1]
    for frame in range(8):
        for chan in range(iqc.CHANNELS):
            chirp = 1 if chan == 0 and frame == 2 else 0
            writer.sample(chan, int(x_i[chan, frame]), int(x_q[chan, frame]), chirp)
    writer.idle(16, ready=1)
    writer.check()
    return writer


def race_windows(seed=47, wlog=iqc.WLOG_MIN):
    """Samples of two windows and the sets they give, for a swap in the cycle of a solve.

    Returns (lines of "channel x_i x_q" in input order, lines "set channel reason
    c_iq c_qq dc_i dc_q" for set 0 and set 1)."""
    frames = 1 << wlog
    rng = np.random.default_rng(seed)
    samples = []
    sets = []
    for number, plan in enumerate((REJECT_PLANS[1], REJECT_PLANS[2])):
        x_i, x_q = _plan_samples(rng, plan, frames)
        sums = [iqsignal.moment_sums(x_i[chan], x_q[chan]) for chan in range(iqc.CHANNELS)]
        reasons, coefs, _ = iqc.solve_set(sums, wlog)
        wanted = [reason for _, reason in plan]
        if reasons != wanted:
            raise RuntimeError("race window %d solved with reasons %s, planned %s" % (
                number, reasons, wanted))
        for chan in range(iqc.CHANNELS):
            coef = coefs[chan] or iqc.Coef(0, 0, 0, 0)
            sets.append("%d %d %d %05x %05x %04x %04x" % (
                number, chan, reasons[chan], coef.c_iq & 0x3FFFF, coef.c_qq & 0x3FFFF,
                coef.dc_i & 0xFFFF, coef.dc_q & 0xFFFF))
        for frame in range(frames):
            for chan in range(iqc.CHANNELS):
                samples.append("%x %04x %04x" % (chan, int(x_i[chan, frame]) & 0xFFFF,
                                                 int(x_q[chan, frame]) & 0xFFFF))
    return samples, sets


def read_cases(path):
    """Requests of a case file as dicts with label, lam, row, cal and expect."""
    cases = []
    current = None
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            words = text.split("#", 1)[0].split()
            if not words:
                continue
            key = words[0]
            if key == "request":
                current = {"label": " ".join(words[1:]), "expect": {}}
            elif current is None:
                raise ValueError("%s line %d: %s outside a request" % (path, number, key))
            elif key == "lambda":
                current["lam"] = int(words[1], 16)
            elif key in ("row", "cal"):
                current[key] = [int(w, 16) for w in words[1:]]
            elif key == "steer":
                current.setdefault("steer", {})[int(words[1])] = int(words[2], 16)
            elif key == "expect":
                current["expect"][words[1]] = int(words[2])
            elif key == "end":
                cases.append(current)
                current = None
            else:
                raise ValueError("%s line %d: unknown key %s" % (path, number, key))
    return cases


def _exact_two_products(a, b, c, d, s2):
    """Exact a*b + s2*c*d in units of 2^-48 and whether a product is nonzero, or None."""
    values = [fp.F16_INT[v] for v in (a, b, c, d)]
    if None in values:
        return None
    first = values[0] * values[1]
    second = s2 * values[2] * values[3]
    return first + second, first != 0 or second != 0


def calibration_corners(row, cal):
    """Calibrated parts whose exact value is subnormal and rounds to normal, as
    (element, part) pairs, and the count of parts that cancel exactly, which must
    give +0 by the specification."""
    to_normal = []
    cancel = 0
    for index, (word, coef) in enumerate(zip(row, cal)):
        ur, ui = lane.unpack_cf16(word)
        gr, gi = lane.unpack_cf16(coef)
        x = request.calibrate((ur, ui), (gr, gi))
        for part, operands in enumerate(((ur, gr, ui, gi, -1), (ur, gi, ui, gr, 1))):
            exact = _exact_two_products(*operands)
            if exact is None:
                continue
            total, nonzero = exact
            if total != 0 and abs(total) < F16_MIN_NORMAL_UNITS and x[part] & 0x7C00:
                to_normal.append((index, part))
            if total == 0 and nonzero:
                if x[part] != 0:
                    raise RuntimeError("calibration cancels to %04x, not +0" % x[part])
                cancel += 1
    return to_normal, cancel


def chain_cancellations(x, params):
    """Covariance chain steps whose exact sum is zero with a nonzero term, and those
    among them whose addend is nonzero, where the chain passes through zero."""
    count = 0
    through_zero = 0
    size = params.sub_len
    for m in range(size):
        for n in range(m, size):
            acc = (0, 0)
            for s in range(params.snapshots):
                (xr, xi), (yr, yi) = x[s + m], x[s + n]
                result, _ = lane.lane_op(lane.LOP_MACC, x[s + m], x[s + n], acc)
                parts = ((xr, yr, xi, yi, 1), (xi, yr, xr, yi, -1))
                for part, operands in enumerate(parts):
                    exact = _exact_two_products(*operands)
                    if exact is None or not fp.f32_is_finite(acc[part]):
                        continue
                    total = (exact[0] << 101) + fp.f32_int(acc[part])
                    if total == 0 and (exact[1] or fp.f32_int(acc[part]) != 0):
                        if result[part] != 0:
                            raise RuntimeError("lane sum cancels to %08x, not +0" % result[part])
                        count += 1
                        through_zero += fp.f32_int(acc[part]) != 0
                acc = result
    return count, through_zero


def mirror_cancellations(trace, params):
    """Averaged off-diagonal parts whose two raw elements are exact opposites."""
    count = 0
    size = params.sub_len
    raw = trace["R"]
    for m in range(size):
        for n in range(m + 1, size):
            pm, pn = size - 1 - n, size - 1 - m
            if (pm, pn) <= (m, n):
                continue
            for part in range(2):
                p, q = raw[m][n][part], raw[pm][pn][part]
                if not (fp.f32_is_finite(p) and fp.f32_is_finite(q)) or fp.f32_int(p) == 0:
                    continue
                if fp.f32_int(p) + fp.f32_int(q) == 0:
                    if trace["An"][m][n][part] != 0:
                        raise RuntimeError("mirror pair cancels to %08x, not +0" %
                                           trace["An"][m][n][part])
                    count += 1
    return count


def denominator_classes(trace):
    """Counts of NaN and of infinite Capon denominators."""
    nan = sum(1 for d in trace["d"] if fp.f32_class(d) == fp.NAN)
    inf = sum(1 for d in trace["d"] if fp.f32_class(d) == fp.INF)
    return nan, inf


def arith_script(params, cases):
    """Each case request alone, with its calibration and steering tables, into an
    eight-record ring."""
    tables = []
    for case in cases:
        steer = list(scenario.steering_words(params))
        for index, word in case.get("steer", {}).items():
            steer[index] = word
        tables.append(steer)
    model = host.HostModel(params=params, steer_tables=tables)
    model.rows = [case["row"] for case in cases]
    model.cal_tables = [case["cal"] for case in cases]
    model.comment("arithmetic corners of dv/tests/cases/top_arith.txt")
    model.write(gen_request.REG_RING_BASE, gen_request.RING_BASE)
    model.write(gen_request.REG_RING_LOG, 3)
    model.write(gen_request.REG_CTRL, 1)
    for k, case in enumerate(cases):
        if len(case["row"]) != params.row_len or len(case["cal"]) != params.row_len:
            raise ValueError("case %r needs %d row and calibration words" % (case["label"],
                                                                           params.row_len))
        steer = tables[k]
        inp = request.RequestInput(row=case["row"], cal=case["cal"], steer=steer,
                                   lam=case["lam"], cell=0x700 + k, tag=model.tag)
        result = request.run_request(inp, params, keep_trace=True)
        found = {}
        to_normal, found["cal_cancel"] = calibration_corners(case["row"], case["cal"])
        found["cal_subnormal_to_normal"] = len(to_normal)
        # the record must tell each such result from the subnormal just below it
        for index, part in to_normal:
            element = list(result.trace["x"][index])
            element[part] -= 1
            altered = [lane.pack_cf16(value) for value in result.trace["x"]]
            altered[index] = lane.pack_cf16(tuple(element))
            other = request.run_request(request.RequestInput(
                row=altered, cal=request.identity_cal(params), steer=steer, lam=case["lam"],
                cell=inp.cell, tag=inp.tag), params)
            if other.record == result.record:
                raise RuntimeError("case %r: element %d part %d rounded down leaves the "
                                   "record unchanged" % (case["label"], index, part))
        found["lane_cancel"], found["chain_through_zero"] = chain_cancellations(
            result.trace["x"], params)
        found["mirror_cancel"] = mirror_cancellations(result.trace, params)
        found["nan_denominators"], found["inf_denominators"] = denominator_classes(result.trace)
        for name, least in case["expect"].items():
            if found.get(name, 0) < least:
                raise RuntimeError("case %r meets %s %d times, at least %d expected" % (
                    case["label"], name, found.get(name, 0), least))
        print("top_arith case %d (%s): flags %02x, %s" % (
            k, case["label"], result.flags,
            ", ".join("%s %d" % item for item in sorted(found.items()))))
        model.load_table(0, k)
        model.load_table(1, k)
        model.push_row(k, gen_request.ROW_BASE + gen_request.ROW_STRIDE * k, 0x700 + k,
                       case["lam"], comment=case["label"])
        model.drain()
        model.read(gen_request.REG_IRQ_STATUS)
        model.write(gen_request.REG_IRQ_STATUS, 0xF)
    model.read(gen_request.REG_RING_WR)
    return model


# PEAK TIES
# An impulse at element 3 of the proof-size row gives R = I exactly, so the
# covariance is the loading times the identity after scaling, U is diagonal
# and d[a] depends only on the magnitudes of steering vector a. Every vector
# below holds one magnitude v in four phases, so equal v gives bit-equal
# denominators and a larger v a larger one. A NaN magnitude puts a NaN in
# element 0 and a zero magnitude gives d = +0.
TIE_IMPULSE_ROW = [0, 0, 0, 0x00003C00, 0, 0, 0, 0]
TIE_ZERO_ROW = [0] * 8
TIE_TONE_ROW = [0x00003C00, 0, 0x0000BC00, 0, 0x00003C00, 0, 0x0000BC00, 0]
TIE_LAMBDA = 0x211F

# label, row, magnitudes per angle (None keeps the scenario table), peaks in
# record order as the rule gives them, pairs of angles whose denominators
# must be equal, and the flags and first power where they follow from the
# case alone. The tone lies on the grid at angles 2 and 6, and its real row
# gives a real covariance, so conjugate steering vectors see equal
# denominators.
TIE_CASES = [
    ("zero row, every pivot clamped to the floor and every angle equal",
     TIE_ZERO_ROW, [1.0] * 8, [0], [(0, 7), (3, 4)], 0x14, 0x30800000),
    ("impulse row, covariance a multiple of the identity and every angle equal",
     TIE_IMPULSE_ROW, [1.0] * 8, [0], [(0, 7), (1, 6)], 0x00, None),
    ("flat minima at the left edge and inside",
     TIE_IMPULSE_ROW, [0.5, 0.5, 1.0, 0.25, 0.25, 0.25, 0.75, 0.75], [3, 0],
     [(0, 1), (3, 5)], 0x00, None),
    ("plateau on a falling slope and a flat minimum at the right edge",
     TIE_IMPULSE_ROW, [1.0, 0.75, 0.75, 0.5, 1.0, 1.0, 0.25, 0.25], [6, 3, 1],
     [(1, 2), (4, 5), (6, 7)], 0x00, None),
    ("four equal peaks",
     TIE_IMPULSE_ROW, [0.25, 1.0, 0.25, 1.0, 0.25, 1.0, 0.25, 1.0], [0, 2, 4, 6],
     [(0, 6), (2, 4)], 0x00, None),
    ("two pairs of equal peaks",
     TIE_IMPULSE_ROW, [1.0, 0.5, 1.0, 0.25, 1.0, 0.5, 1.0, 0.25], [3, 7, 1, 5],
     [(3, 7), (1, 5)], 0x00, None),
    ("two zero denominators and a flat shoulder",
     TIE_IMPULSE_ROW, [1.0, 1.0, 0.0, 1.0, 1.0, 0.0, 1.0, 1.0], [2, 5, 0],
     [(2, 5), (0, 7)], 0x00, None),
    ("equal denominators on both sides of a NaN",
     TIE_IMPULSE_ROW, [1.0, 0.5, math.nan, 0.5, 1.0, 0.75, 1.25, 1.5], [1, 3, 5],
     [(1, 3)], None, None),
    ("real tone at both signs of broadside sine 0.5 with conjugate steering vectors",
     TIE_TONE_ROW, None, [2, 6], [(2, 6), (1, 7), (3, 5)], None, None),
]


def tie_vector(magnitude, angle, size):
    """One magnitude in the phases 1, j, -1, -j, turned by the angle index."""
    if math.isnan(magnitude):
        return [fp.F16_QNAN] + tie_vector(1.0, angle, size)[1:]
    part = fp.float_to_f16(magnitude)
    negative = part ^ 0x8000
    phases = [(part, 0), (0, part), (negative, 0), (0, negative)]
    return [lane.pack_cf16(phases[(angle + i) % 4]) for i in range(size)]


def tie_steering(params, magnitudes):
    if magnitudes is None:
        return list(scenario.steering_words(params))
    words = []
    for angle, magnitude in enumerate(magnitudes):
        words.extend(tie_vector(magnitude, angle, params.sub_len))
    return words


def rule_peaks(dens, peaks):
    """The peak rule and order of the specification read again from its text:
    a non-NaN d[a] is a peak when every existing non-NaN neighbour b has a
    larger d, or an equal one with b > a, and peaks go by d, then by angle."""
    def value(word):
        return None if fp.f32_is_nan(word) else fp.f32_sort_key(word)
    found = []
    for a, word in enumerate(dens):
        here = value(word)
        if here is None:
            continue
        left = value(dens[a - 1]) if a > 0 else None
        right = value(dens[a + 1]) if a + 1 < len(dens) else None
        if left is not None and not here < left:
            continue
        if right is not None and not here <= right:
            continue
        found.append((here, a))
    return [a for _, a in sorted(found)][:peaks]


def ties_script(params):
    """Each case of TIE_CASES alone, with its own steering table, into an
    eight-record ring."""
    if params.sub_len != 4 or params.angles != 8 or params.row_len != 8:
        raise ValueError("the tie cases are written for the proof size")
    tables = [tie_steering(params, case[2]) for case in TIE_CASES]
    model = host.HostModel(params=params, steer_tables=tables)
    model.rows = [case[1] for case in TIE_CASES]
    model.cal_tables = [request.identity_cal(params) for _ in TIE_CASES]
    model.comment("denominator ties of the peak rule")
    model.write(gen_request.REG_RING_BASE, gen_request.RING_BASE)
    model.write(gen_request.REG_RING_LOG, 3)
    model.write(gen_request.REG_CTRL, 1)
    for k, (label, row, _, angles, pairs, flags, power) in enumerate(TIE_CASES):
        inp = request.RequestInput(row=row, cal=model.cal_tables[k], steer=tables[k],
                                   lam=TIE_LAMBDA, cell=0x900 + k, tag=model.tag)
        result = request.run_request(inp, params, keep_trace=True)
        dens = result.trace["d"]
        if result.angles != angles:
            raise RuntimeError("tie case %r: model peaks %s, the rule gives %s" % (
                label, result.angles, angles))
        if rule_peaks(dens, params.peaks) != result.angles:
            raise RuntimeError("tie case %r: model peaks %s, second reading %s" % (
                label, result.angles, rule_peaks(dens, params.peaks)))
        for a, b in pairs:
            if fp.f32_is_nan(dens[a]) or fp.f32_sort_key(dens[a]) != fp.f32_sort_key(dens[b]):
                raise RuntimeError("tie case %r: d[%d] %08x and d[%d] %08x differ" % (
                    label, a, dens[a], b, dens[b]))
        if flags is not None and result.flags != flags:
            raise RuntimeError("tie case %r: flags %02x, expected %02x" % (
                label, result.flags, flags))
        if power is not None and result.powers[0] != power:
            raise RuntimeError("tie case %r: first power %08x, expected %08x" % (
                label, result.powers[0], power))
        print("top_peak_ties case %d (%s): flags %02x, peaks %s, powers %s, d %s" % (
            k, label, result.flags, result.angles,
            " ".join("%08x" % p for p in result.powers), " ".join("%08x" % d for d in dens)))
        model.load_table(0, k)
        model.load_table(1, k)
        model.push_row(k, gen_request.ROW_BASE + gen_request.ROW_STRIDE * k, 0x900 + k,
                       TIE_LAMBDA, comment=label)
        model.drain()
        model.read(gen_request.REG_IRQ_STATUS)
        model.write(gen_request.REG_IRQ_STATUS, 0xF)
    model.read(gen_request.REG_RING_WR)
    return model


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--proof-size", action="store_true",
                        help="only the reference of the proof-size acceptance script")
    parser.add_argument("--trials", type=int, default=precision.TRIALS)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    params = PROOF if args.proof_size else PRODUCTION
    write_lines(args.out, "host_accept_reference.txt", accept_reference(params, args.trials))
    if args.proof_size:
        model = arith_script(params, read_cases(ARITH_CASES))
        write_lines(args.out, "host_arith.txt", model.ops)
        write_lines(args.out, "host_arith_records.txt", gen_request.records_lines(model))
        write_lines(args.out, "host_arith_rows.hex", gen_request.table_lines(model.rows))
        write_lines(args.out, "host_arith_cal.hex", gen_request.table_lines(model.cal_tables))
        write_lines(args.out, "host_arith_steer.hex",
                    gen_request.table_lines(model.steer_tables))
        model = ties_script(params)
        write_lines(args.out, "host_ties.txt", model.ops)
        write_lines(args.out, "host_ties_records.txt", gen_request.records_lines(model))
        write_lines(args.out, "host_ties_rows.hex", gen_request.table_lines(model.rows))
        write_lines(args.out, "host_ties_cal.hex", gen_request.table_lines(model.cal_tables))
        write_lines(args.out, "host_ties_steer.hex",
                    gen_request.table_lines(model.steer_tables))
    if not args.proof_size:
        writer = w18_stream()
        write_lines(args.out, "iqc_w18_in.txt", writer.lines)
        write_lines(args.out, "iqc_w18_out.txt", writer.output_lines())
        write_lines(args.out, "iqc_w18_regs.txt", writer.checks)
        writer = gen_iqc.sequence_stream()
        write_lines(args.out, "iqc_seq_in.txt", writer.lines)
        write_lines(args.out, "iqc_seq_out.txt", writer.output_lines())
        write_lines(args.out, "iqc_seq_regs.txt", writer.checks)
        writer = reject_stream()
        write_lines(args.out, "iqc_reject_in.txt", writer.lines)
        write_lines(args.out, "iqc_reject_out.txt", writer.output_lines())
        write_lines(args.out, "iqc_reject_regs.txt", writer.checks)
        for entry in writer.model.solved:
            print("iqc_reject window: mask %04x reasons %s" % (entry.mask, entry.reasons))
        writer = ctrl_stream()
        write_lines(args.out, "iqc_ctrl_in.txt", writer.lines)
        write_lines(args.out, "iqc_ctrl_out.txt", writer.output_lines())
        write_lines(args.out, "iqc_ctrl_regs.txt", writer.checks)
        print("iqc_ctrl: %d lines, masks %s" % (
            len(writer.lines), ["%04x" % entry.mask for entry in writer.model.solved]))
        writer = share_stream()
        write_lines(args.out, "iqc_share_in.txt", writer.lines)
        write_lines(args.out, "iqc_share_out.txt", writer.output_lines())
        write_lines(args.out, "iqc_share_regs.txt", writer.checks)
        print("iqc_share: %d lines, masks %s" % (
            len(writer.lines), ["%04x" % entry.mask for entry in writer.model.solved]))
        samples, sets = race_windows()
        write_lines(args.out, "iqc_race_samples.txt", samples)
        write_lines(args.out, "iqc_race_sets.txt", sets)
        solved = writer.model.solved
        for entry in solved:
            print("solved W=%d: reasons %s" % (entry.wlog, entry.reasons))
            for chan, coef in enumerate(entry.coefs):
                if coef is not None:
                    print("  channel %2d c_iq %7d c_qq %7d dc %5d %5d" % (
                        chan, coef.c_iq, coef.c_qq, coef.dc_i, coef.dc_q))
    return 0


if __name__ == "__main__":
    sys.exit(main())
