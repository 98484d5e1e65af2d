#!/usr/bin/env python3
"""Write the corrector stream of the gate-level run, iqc_gates.

It reaches the first coefficient swap in as few cycles as the corrector
allows: one 2^14-frame window from the start, the solver guard, the swap at
the next chirp marker, then corrected output and the registers. On the way
it keeps the events of the first part of iqc_main (a refused WLOG write, a
sequence error, an ignored chirp marker off channel 0, a long sink stall and
the rejected channels). Expected values come from the corrector model.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from hakea import gen_iqc, iqc  # noqa: E402

CHIRP_PERIOD = 64
SEQ_ERROR_FRAME = 6
STALL_FRAME = 40
IGNORED_CHIRP_FRAME = 300
FRAMES_AFTER_SWAP = 64


def gates_stream(seed=2024, wlog=iqc.WLOG_MIN):
    rng = np.random.default_rng(seed)
    window = 1 << wlog
    plan = gen_iqc.channel_plan(rng)[0]
    frames = SEQ_ERROR_FRAME + window + 2 * CHIRP_PERIOD + iqc.SOLVE_GUARD // iqc.CHANNELS + \
        FRAMES_AFTER_SWAP
    x_i, x_q = gen_iqc.channel_samples(rng, plan, frames)
    writer = gen_iqc.StreamWriter(rng)
    writer.gap_rate = 0.01
    writer.stall_rate = 0.00005
    writer.idle(4, ready=1)
    writer.check()
    writer.config(iqc.ctrl_word(True, True, 19))       # WLOG out of range, refused
    writer.config(iqc.ctrl_word(True, True, wlog))

    swap_frame = None
    for frame in range(frames):
        if frame == STALL_FRAME:
            writer.stall_left = 40
        for chan in range(iqc.CHANNELS):
            if frame == SEQ_ERROR_FRAME and chan == 7:
                continue
            chirp = 0
            if chan == 0 and frame % CHIRP_PERIOD == 0 and writer.can_chirp():
                chirp = 1
                if writer.model.pending is not None and swap_frame is None:
                    swap_frame = frame
            if chan == 5 and frame == IGNORED_CHIRP_FRAME:
                chirp = 1
            writer.sample(chan, int(x_i[chan, frame]), int(x_q[chan, frame]), chirp)
        if swap_frame == frame:
            writer.check()
        if swap_frame is not None and frame == swap_frame + FRAMES_AFTER_SWAP:
            break
    if swap_frame is None or len(writer.model.swap_log) != 1:
        raise RuntimeError("expected one coefficient swap within %d frames" % frames)
    writer.idle(16, ready=1)
    writer.check()
    return writer, swap_frame


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()
    writer, swap_frame = gates_stream()
    os.makedirs(arguments.out, exist_ok=True)
    name = "iqc_gates"
    files = {"_in.txt": writer.lines, "_out.txt": writer.output_lines(),
             "_regs.txt": writer.checks}
    for suffix, lines in files.items():
        with open(os.path.join(arguments.out, name + suffix), "w") as handle:
            handle.write("".join(line + "\n" for line in lines))
    model = writer.model
    print("%s: %d lines, %d beats, swap at frame %d of mask %04x, %d sequence errors, "
          "%d checkpoints" % (name, len(writer.lines), len(model.beats), swap_frame,
                              model.swap_log[0][1], model.seq_errors, writer.checkpoints))
    return 0


if __name__ == "__main__":
    sys.exit(main())
