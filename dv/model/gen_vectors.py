#!/usr/bin/env python3
"""Write every vector file of the testbenches into one folder."""

import argparse
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hakea import gen_iqc, gen_request, iqc, iqsignal, precision, request  # noqa: E402
from hakea.params import PRODUCTION, PROOF  # noqa: E402

SOLVER_SUM_W = 34
SOLVER_SQ_W = 50


def write_lines(out, name, lines, manifest):
    path = os.path.join(out, name)
    with open(path, "w") as handle:
        for line in lines:
            handle.write(line)
            handle.write("\n")
    manifest.append("%s %d" % (name, len(lines)))


def _run(args):
    inp, params = args
    return request.run_request(inp, params)


def _trace(args):
    return gen_request.request_trace(*args)


def build_scripts(params, trials, pool):
    """Both host scripts, with every distinct request evaluated in parallel."""
    builders = [("host_accept", lambda cache, collect: _accept(params, trials, cache, collect)),
                ("host_directed", lambda cache, collect: _directed(params, cache, collect))]
    collect = {}
    for _, build in builders:
        build({}, collect)
    keys = list(collect)
    results = pool.map(_run, [(collect[k], params) for k in keys], chunksize=2)
    cache = dict(zip(keys, results))
    return [(name, build(cache, None)) for name, build in builders]


def _accept(params, trials, cache, collect):
    model = gen_request.host.HostModel(params=params, cache=cache, collect=collect,
                                       steer_tables=[gen_request.scenario.steering_words(params)])
    return gen_request.acceptance_script(params, trials, model)


def _directed(params, cache, collect):
    return gen_request.directed_script(params, model_args={"cache": cache, "collect": collect})


def script_files(out, name, model, manifest):
    write_lines(out, name + ".txt", model.ops, manifest)
    write_lines(out, name + "_records.txt", gen_request.records_lines(model), manifest)
    write_lines(out, name + "_rows.hex", gen_request.table_lines(model.rows), manifest)
    write_lines(out, name + "_cal.hex", gen_request.table_lines(model.cal_tables), manifest)
    write_lines(out, name + "_steer.hex", gen_request.table_lines(model.steer_tables), manifest)


def solver_vectors(rng, count):
    """Window sums and the solver's outcome: signals, degenerate sums and free sums."""
    cases = []
    for k in range(count):
        wlog = int(rng.integers(iqc.WLOG_MIN, iqc.WLOG_MAX + 1))
        n = 1 << wlog
        kind = k % 4
        if kind == 0:
            gain = float(rng.uniform(0.4, 2.3))
            delta = float(rng.uniform(-45.0, 45.0))
            amplitude = float(2.0 ** rng.uniform(4, 13.4))
            s = iqsignal.clean_signal(rng, n, amplitude=amplitude,
                                      noise_rms=amplitude * 0.1)
            x_i, x_q = iqsignal.impair(s, gain, delta, *rng.uniform(-2000, 2000, size=2))
            sums = iqsignal.moment_sums(x_i, x_q)
        elif kind == 1:
            value_i = int(rng.integers(-32768, 32768))
            value_q = int(rng.integers(-32768, 32768))
            choice = k % 3
            if choice == 0:
                sums = (n * value_i, n * value_q, n * value_i ** 2, n * value_q ** 2,
                        n * value_i * value_q)
            else:
                spread = int(rng.integers(1, 20000))
                ratio = [1, -1][choice - 1]
                x_i = rng.integers(-spread, spread + 1, size=n) + value_i // 2
                x_q = ratio * x_i
                sums = iqsignal.moment_sums(x_i, x_q)
        else:
            s_i = int(rng.integers(-n * 32768, n * 32767))
            s_q = int(rng.integers(-n * 32768, n * 32767))
            low_i = -(-s_i * s_i // n)
            low_q = -(-s_q * s_q // n)
            s_ii = int(rng.integers(low_i, max(low_i + 1, min(n << 30, low_i + (n << int(rng.integers(1, 30)))))))
            s_qq = int(rng.integers(low_q, max(low_q + 1, min(n << 30, low_q + (n << int(rng.integers(1, 30)))))))
            bound = int(np.sqrt(float(s_ii) * float(s_qq)))
            s_iq = int(rng.integers(-bound - 1, bound + 1))
            sums = (s_i, s_q, s_ii, s_qq, s_iq)
        reason, coef, _ = iqc.solve_channel(sums, wlog)
        coef = coef or iqc.Coef(0, 0, 0, 0)
        cases.append("%d %09x %09x %013x %013x %013x %d %05x %05x %04x %04x" % (
            wlog, sums[0] & (2 ** SOLVER_SUM_W - 1), sums[1] & (2 ** SOLVER_SUM_W - 1),
            sums[2] & (2 ** SOLVER_SQ_W - 1), sums[3] & (2 ** SOLVER_SQ_W - 1),
            sums[4] & (2 ** SOLVER_SQ_W - 1), reason, coef.c_iq & 0x3FFFF,
            coef.c_qq & 0x3FFFF, coef.dc_i & 0xFFFF, coef.dc_q & 0xFFFF))
    return cases


def stream_files(out, name, writer, manifest):
    write_lines(out, name + "_in.txt", writer.lines, manifest)
    write_lines(out, name + "_out.txt", writer.output_lines(), manifest)
    write_lines(out, name + "_regs.txt", writer.checks, manifest)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--proof-size", action="store_true",
                        help="request-path vectors at the proof-size parameters")
    parser.add_argument("--trials", type=int, default=precision.TRIALS)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--iqc-acceptance", action="store_true",
                        help="also write the 2^16-sample image-rejection stream")
    args = parser.parse_args()
    params = PROOF if args.proof_size else PRODUCTION
    os.makedirs(args.out, exist_ok=True)
    manifest = ["# parameters row_len %d sub_len %d lanes %d angles %d queue_depth %d" % (
        params.row_len, params.sub_len, params.lanes, params.angles, params.queue_depth)]
    start = time.time()
    rng = np.random.default_rng(99)

    with multiprocessing.Pool(args.jobs) as pool:
        for name, model in build_scripts(params, args.trials, pool):
            script_files(args.out, name, model, manifest)
        print("host scripts %.1f s" % (time.time() - start))

        rows = gen_request.directed_rows(params, np.random.default_rng(5))
        tables = gen_request.cal_tables(params, np.random.default_rng(6))
        steer = gen_request.scenario.steering_words(params)
        jobs = []
        for k, (label, words, lam, cal, error_beat) in enumerate(rows):
            inp = request.RequestInput(row=words, cal=tables[cal], steer=steer, lam=lam,
                                       cell=k, tag=k, read_error=error_beat != 0xFF)
            jobs.append((inp, params, "%d %s" % (k, label), cal))
        traces = pool.map(_trace, jobs)
        write_lines(args.out, "req_trace.txt", [line for t in traces for line in t], manifest)
        write_lines(args.out, "req_trace_rows.hex", gen_request.table_lines([r[1] for r in rows]),
                    manifest)
        write_lines(args.out, "req_trace_cal.hex", gen_request.table_lines(tables), manifest)
        write_lines(args.out, "req_trace_steer.hex", gen_request.table_lines([steer]), manifest)
        print("traces %.1f s" % (time.time() - start))

    write_lines(args.out, "lane.txt", gen_request.lane_vectors(rng, 20000), manifest)
    write_lines(args.out, "sfu.txt", gen_request.sfu_vectors(rng, 20000), manifest)
    write_lines(args.out, "cal.txt", gen_request.calibration_vectors(rng, 5000), manifest)
    write_lines(args.out, "peaks.txt", gen_request.peak_vectors(rng, params, 400), manifest)
    write_lines(args.out, "iqc_solver.txt", solver_vectors(rng, 400), manifest)
    print("unit vectors %.1f s" % (time.time() - start))

    if not args.proof_size:
        writer = gen_iqc.main_stream()
        stream_files(args.out, "iqc_main", writer, manifest)
        print("corrector stream %.1f s" % (time.time() - start))
        if args.iqc_acceptance:
            wlog = 16
            writer, begin = gen_iqc.acceptance_stream(wlog=wlog)
            stream_files(args.out, "iqc_accept", writer, manifest)
            rejection = gen_iqc.image_rejection_of_output(writer.model.beats, begin, 1 << wlog)
            manifest.append("# iqc_accept image rejection per channel (dB) " +
                            " ".join("%.1f" % v for v in rejection))
            print("acceptance stream, worst image rejection %.1f dB" % min(rejection))

    write_lines(args.out, "manifest.txt", manifest, [])
    print("vectors written to %s in %.1f s" % (args.out, time.time() - start))
    return 0


if __name__ == "__main__":
    sys.exit(main())
