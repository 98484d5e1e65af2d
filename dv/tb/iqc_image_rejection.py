#!/usr/bin/env python3
"""Image rejection of corrected stream samples captured by a testbench.

The input has one accepted stream beat per line, ``tuser tdata`` in
hexadecimal, as the top-level testbench writes it. For every channel the
last LENGTH samples form the window. A tone is a frequency bin, away from
DC, whose power is at least 40 dB above the median bin of the window; of a
bin and its mirror image the stronger is the tone. The image rejection of a
channel is the smallest tone-to-image power ratio over its tones. One line
per channel, ``channel tones dB``, goes to the output file.
"""

import argparse
import math
import sys

import numpy as np

CHANNELS = 16
DETECT_DB = 40.0


def read_stream(path):
    users = []
    datas = []
    with open(path) as stream:
        for line in stream:
            parts = line.split()
            if len(parts) != 2:
                raise ValueError("unparsed line %r" % line)
            users.append(int(parts[0], 16))
            datas.append(int(parts[1], 16))
    return np.array(users, dtype=np.int64), np.array(datas, dtype=np.int64)


def to_signed16(values):
    return ((values & 0xFFFF) ^ 0x8000) - 0x8000


def image_rejection(y_i, y_q):
    length = len(y_i)
    power = np.abs(np.fft.fft(y_i.astype(float) + 1j * y_q.astype(float))) ** 2
    floor = max(float(np.median(power)), 1e-300)
    worst = math.inf
    tones = 0
    for k in range(1, length // 2):
        strong = max(power[k], power[length - k])
        weak = min(power[k], power[length - k])
        if strong < floor * 10.0 ** (DETECT_DB / 10.0):
            continue
        tones += 1
        worst = min(worst, 10.0 * math.log10(strong / max(weak, 1e-300)))
    return tones, worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stream")
    parser.add_argument("output")
    parser.add_argument("--length", type=int, default=1 << 16)
    args = parser.parse_args()

    users, datas = read_stream(args.stream)
    channels = users & 0xF
    lines = []
    status = 0
    for chan in range(CHANNELS):
        picked = datas[channels == chan]
        if len(picked) < args.length:
            print("channel %d: %d samples, %d needed" % (chan, len(picked), args.length))
            status = 1
            continue
        window = picked[-args.length:]
        y_i = to_signed16(window)
        y_q = to_signed16(window >> 16)
        tones, worst = image_rejection(y_i, y_q)
        if tones == 0:
            print("channel %d: no tone found" % chan)
            status = 1
            continue
        lines.append("%d %d %.3f" % (chan, tones, worst))
    with open(args.output, "w") as out:
        out.write("\n".join(lines) + ("\n" if lines else ""))
    return status


if __name__ == "__main__":
    sys.exit(main())
