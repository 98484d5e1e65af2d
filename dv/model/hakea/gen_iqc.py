"""Corrector stimulus with the model in the loop, and its expected results."""

import math

import numpy as np

from . import iqc, iqsignal

DRAIN_CYCLES = 8


# CHANNEL SIGNALS

def channel_plan(rng):
    """Per channel (gain, delta in degrees, dc_i, dc_q, kind) for two halves of the run."""
    plans = []
    for half in range(2):
        plan = []
        for chan in range(iqc.CHANNELS):
            gain = float(rng.uniform(0.7, 1.6))
            delta = float(rng.uniform(-35.0, 35.0))
            dc_i, dc_q = (float(v) for v in rng.uniform(-400, 400, size=2))
            kind = "tones"
            if chan == 0:
                gain, delta = 1.528, 30.0 if half == 0 else -30.0
            elif chan == 3:
                kind = "constant"                 # zero variance
            elif chan == 5:
                gain = 2.5                        # gain out of range
            elif chan == 7:
                delta = 45.0 if half == 0 else 20.0   # phase out of range, then fine
            elif chan == 9:
                kind = "equal"                    # x_Q = x_I, determinant zero
            elif chan == 11:
                gain, delta = 0.55, -38.0
            elif chan == 13:
                kind = "loud"                     # near full scale
            plan.append((gain, delta, dc_i, dc_q, kind))
        plans.append(plan)
    return plans


def channel_samples(rng, plan, frames):
    """Arrays x_i[chan][frame], x_q[chan][frame] of one half."""
    x_i = np.zeros((iqc.CHANNELS, frames), dtype=np.int64)
    x_q = np.zeros((iqc.CHANNELS, frames), dtype=np.int64)
    for chan, (gain, delta, dc_i, dc_q, kind) in enumerate(plan):
        if kind == "constant":
            x_i[chan, :] = int(dc_i)
            x_q[chan, :] = int(dc_q)
            continue
        amplitude = 6500.0 if kind == "loud" else iqsignal.TONE_AMPLITUDE
        length = 1 << max(10, int(math.ceil(math.log2(frames))))
        s = iqsignal.clean_signal(rng, length, amplitude=amplitude,
                                  noise_rms=iqsignal.NOISE_RMS * amplitude
                                  / iqsignal.TONE_AMPLITUDE)[:frames]
        a, b = iqsignal.impair(s, gain, delta, dc_i, dc_q)
        if kind == "equal":
            b = a.copy()
        x_i[chan] = a
        x_q[chan] = b
    return x_i, x_q


# STREAM WRITER

class StreamWriter:
    """Drives the model and collects the input, output and register files."""

    def __init__(self, rng, model=None):
        self.rng = rng
        self.model = model or iqc.Corrector()
        self.lines = []
        self.checks = []
        self.checkpoints = 0
        self.stall_left = 0
        self.stall_rate = 0.0
        self.gap_rate = 0.0

    def _ready(self):
        if self.stall_left > 0:
            self.stall_left -= 1
            return 0
        if self.stall_rate and self.rng.random() < self.stall_rate:
            self.stall_left = int(self.rng.integers(0, 4))
            return 0
        return 1

    def idle(self, count, ready=None):
        for _ in range(count):
            r = self._ready() if ready is None else ready
            self.model.step(0, tready=r)
            self.lines.append("D 0 0 0000 0000 0 %d" % r)

    def sample(self, chan, x_i, x_q, chirp=0):
        while self.gap_rate and self.rng.random() < self.gap_rate:
            self.idle(1)
        r = self._ready()
        self.model.step(1, chan, x_i, x_q, chirp, r)
        self.lines.append("D 1 %x %04x %04x %d %d" % (chan, x_i & 0xFFFF, x_q & 0xFFFF, chirp, r))

    def quiet(self):
        """Drain the pipeline with the sink ready before a pause line."""
        self.stall_left = 0
        self.idle(DRAIN_CYCLES, ready=1)

    def config(self, word):
        self.quiet()
        ok = self.model.write_ctrl(word)
        self.lines.append("C %08x %d" % (word, 0 if ok else 1))
        self.idle(DRAIN_CYCLES, ready=1)

    def check(self):
        self.quiet()
        index = self.checkpoints
        self.checkpoints += 1
        for offset, select, value, mask in self.model.registers():
            self.checks.append("%d %03x %d %08x %08x" % (index, offset, select, value, mask))
        self.lines.append("R %d" % index)
        return index

    def reset(self):
        self.quiet()
        self.lines.append("RST")
        self.model = _reset_model(self.model)

    def can_chirp(self):
        end = self.model.last_window_end
        return end is None or self.model.cycle - end > iqc.SOLVE_GUARD + 64

    def output_lines(self):
        return ["%d %08x %02x" % (b.cycle, b.tdata, b.tuser) for b in self.model.beats]


def _reset_model(old):
    """A fresh corrector that keeps the collected beats and the cycle count."""
    fresh = iqc.Corrector()
    fresh.beats = old.beats
    fresh.cycle = old.cycle
    fresh.history = getattr(old, "history", []) + [old]
    return fresh


def main_stream(seed=2024, wlog=iqc.WLOG_MIN, chirp_period=2048):
    """The directed corrector run. Returns the StreamWriter."""
    rng = np.random.default_rng(seed)
    window = 1 << wlog
    plans = channel_plan(rng)
    half_frames = 3 * window + 6000
    halves = [channel_samples(rng, plan, half_frames) for plan in plans]
    writer = StreamWriter(rng)
    writer.gap_rate = 0.04
    writer.stall_rate = 0.00005
    writer.idle(4, ready=1)
    writer.check()                                     # reset values
    writer.config(iqc.ctrl_word(True, True, 19) | 0)   # WLOG out of range, refused
    writer.config(iqc.ctrl_word(True, True, wlog))

    # frame plan
    seq_error_frame = 3000
    restart_frame = seq_error_frame + 1
    window_b_start = restart_frame + window
    window_b_end = window_b_start + window
    wide_frame = window_b_start + 4000                 # WLOG + 1, captured at the next start
    correct_off = window_b_start + 1500
    correct_on = window_b_start + 2500
    estimate_off = window_b_end + 2500                 # discards the wide window
    window_d_end = estimate_off + 1 + window
    total_frames = window_d_end + 2 * chirp_period + 600
    suppress = (window_b_end, window_d_end + 800)      # no chirp marker while P2 waits

    checks_after_swap = []
    for frame in range(total_frames):
        half = 0 if frame < window_b_end else 1
        x_i, x_q = halves[half]
        local = frame if half == 0 else frame - window_b_end
        if frame == correct_off:
            writer.config(iqc.ctrl_word(False, True, wlog))
        if frame == correct_on:
            writer.config(iqc.ctrl_word(True, True, wlog))
        if frame == wide_frame:
            writer.config(iqc.ctrl_word(True, True, wlog + 1))
        if frame == estimate_off:
            writer.config(iqc.ctrl_word(True, False, wlog))
            writer.config(iqc.ctrl_word(True, True, wlog))
        if frame == window_b_end + 700 or frame == window_d_end + 700:
            writer.check()                             # a set pending, reasons visible
        if frame == 8000:
            writer.stall_left = 40                     # long sink stall
        for chan in range(iqc.CHANNELS):
            if frame == seq_error_frame and chan == 7:
                continue
            chirp = 0
            if chan == 0 and frame % chirp_period == 0 and writer.can_chirp() and \
                    not (suppress[0] - 2 <= frame <= suppress[1] + 2):
                chirp = 1
                if writer.model.pending is not None:
                    checks_after_swap.append(frame)
            if chan == 5 and frame % 5003 == 17:
                chirp = 1                              # ignored off channel 0
            writer.sample(chan, int(x_i[chan, local]), int(x_q[chan, local]), chirp)
        if checks_after_swap and checks_after_swap[-1] == frame:
            writer.check()
    writer.idle(64, ready=1)
    writer.check()

    # reset with a window in progress, then identity output from any channel
    for frame in range(300):
        for chan in range(iqc.CHANNELS):
            writer.sample(chan, int(halves[1][0][chan, frame]), int(halves[1][1][chan, frame]))
    writer.reset()
    writer.idle(4, ready=1)
    writer.check()
    for frame in range(40):
        for chan in list(range(5, 16)) + list(range(0, 5)):
            writer.sample(chan, int(halves[0][0][chan, frame]), int(halves[0][1][chan, frame]))
    writer.idle(16, ready=1)
    writer.check()
    return writer


def sequence_stream(seed=77, wlog=iqc.WLOG_MIN, chirp_period=1024):
    """A reset in mid-window, then estimation from a first sample on channel 5, a dropped
    channel that discards the window, and the next window solved and swapped in."""
    rng = np.random.default_rng(seed)
    window = 1 << wlog
    drop_frame, drop_channel = 100, 3
    total_frames = drop_frame + 1 + window + 2 * chirp_period + 200
    x_i, x_q = channel_samples(rng, channel_plan(rng)[0], total_frames)
    writer = StreamWriter(rng)
    writer.gap_rate = 0.04
    writer.stall_rate = 0.00005
    writer.idle(4, ready=1)
    writer.config(iqc.ctrl_word(True, True, wlog + 2))
    for frame in range(400):
        for chan in range(iqc.CHANNELS):
            writer.sample(chan, int(x_i[chan, frame]), int(x_q[chan, frame]))
    if writer.model.window is None:
        raise RuntimeError("no window in progress at the reset")
    writer.reset()
    writer.idle(4, ready=1)
    writer.check()
    writer.config(iqc.ctrl_word(True, True, wlog))

    for chan in range(5, iqc.CHANNELS):
        writer.sample(chan, int(x_i[chan, 0]), int(x_q[chan, 0]))
    swapped = False
    for frame in range(total_frames):
        chirp = 0
        if frame % chirp_period == 0 and writer.can_chirp():
            if writer.model.pending is not None:
                writer.check()                     # the set pending, its reasons visible
            chirp = 1
        pending = writer.model.pending is not None
        for chan in range(iqc.CHANNELS):
            if frame == drop_frame and chan == drop_channel:
                continue
            writer.sample(chan, int(x_i[chan, frame]), int(x_q[chan, frame]),
                          chirp if chan == 0 else 0)
        if chirp and pending:
            swapped = True
            writer.check()                         # swapped in, only the mask's channels
    writer.idle(16, ready=1)
    writer.check()

    model = writer.model
    if (model.seq_errors, model.windows, model.swaps) != (1, 1, 1) or not swapped:
        raise RuntimeError("sequence stream gave %d sequence errors, %d windows, %d swaps" % (
            model.seq_errors, model.windows, model.swaps))
    mask = model.solved[0].mask
    if mask in (0, (1 << iqc.CHANNELS) - 1):
        raise RuntimeError("sequence stream solved with mask %04x" % mask)
    return writer


def acceptance_stream(seed=11, wlog=16, gain=1.528):
    """One estimation window and one corrected window per channel for the image-rejection run.

    Channel 0 is the reference case (30 degrees), channels 1 to 15 sweep the
    phase error from -35 to +35 degrees. Returns the writer and the cycle at
    which the corrected window starts.
    """
    rng = np.random.default_rng(seed)
    window = 1 << wlog
    deltas = [30.0] + [float(d) for d in range(-35, 36, 5)]
    x_i = np.zeros((iqc.CHANNELS, 2 * window + 64), dtype=np.int64)
    x_q = np.zeros_like(x_i)
    for chan in range(iqc.CHANNELS):
        dc_i, dc_q = rng.uniform(-300, 300, size=2)
        first = iqsignal.clean_signal(rng, window)
        second = iqsignal.clean_signal(rng, window)
        a, b = iqsignal.impair(np.concatenate([first, second, second[:64]]), gain, deltas[chan],
                               dc_i, dc_q)
        x_i[chan] = a
        x_q[chan] = b
    writer = StreamWriter(rng)
    writer.idle(4, ready=1)
    writer.config(iqc.ctrl_word(True, True, wlog))
    for frame in range(window):
        for chan in range(iqc.CHANNELS):
            writer.sample(chan, int(x_i[chan, frame]), int(x_q[chan, frame]))
    writer.idle(iqc.SOLVE_GUARD + 64, ready=1)
    start = None
    for frame in range(window, 2 * window + 1):
        for chan in range(iqc.CHANNELS):
            chirp = 1 if (frame == window and chan == 0) else 0
            if chirp:
                start = writer.model.cycle
            writer.sample(chan, int(x_i[chan, frame]), int(x_q[chan, frame]), chirp)
    writer.idle(iqc.SOLVE_GUARD + 64, ready=1)
    writer.check()
    return writer, start


def image_rejection_of_output(beats, start, window):
    """Worst image rejection per channel of the corrected window, from output beats."""
    y_i = [[] for _ in range(iqc.CHANNELS)]
    y_q = [[] for _ in range(iqc.CHANNELS)]
    for beat in beats:
        if beat.cycle < start + iqc.LATENCY:
            continue
        chan = beat.tuser & 0xF
        if len(y_i[chan]) < window:
            value_i = beat.tdata & 0xFFFF
            value_q = beat.tdata >> 16
            y_i[chan].append(value_i - 0x10000 if value_i & 0x8000 else value_i)
            y_q[chan].append(value_q - 0x10000 if value_q & 0x8000 else value_q)
    return [iqsignal.image_rejection_db(np.array(y_i[c]), np.array(y_q[c]))
            for c in range(iqc.CHANNELS)]
