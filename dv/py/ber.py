#!/usr/bin/env python3
"""BER of the bit-exact C model and the floating-point model on shared AWGN frames."""

import argparse
import concurrent.futures
import glob
import math
import os
import subprocess
import sys

# small products from many processes at once run far slower on a BLAS thread pool
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import awgn  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TARGET_BER = 1e-5
TARGET_GAP_DB = 0.3
POWER_MARGIN_DB = 0.5
DUTY_TARGET = 0.40
MODELS = ("fixed", "float", "ideal")

# "Near-Optimum Decoding of Product Codes: Block Turbo Codes" (Pyndiah), alpha(m) of
# half-iteration m in 1/16 units rounded, 1 from the seventh on; alpha[h] here is
# the coefficient of the V that half-iteration h reads, so alpha(m) is alpha[m]
SCHEDULES = {
    "tuned": None,
    "published": "0,3,5,8,11,14,16",
}

# the cube's table, one entry a pass (alpha in 1/16 units, beta in R' units at Q = 5)
CUBE_ALPHA = "0,7,7,8,8,8,9,9,9,10,10,10,10,10,10,10"
CUBE_BETA = "5,8,11,14,17,20,23,26,29,29,29,29,29,29,29,29"
CUBE_SWEEP = (2.2, 2.9)


def build_cli(build_dir):
    sources = sorted(glob.glob(os.path.join(ROOT, "dv", "model", "*.c")))
    headers = glob.glob(os.path.join(ROOT, "dv", "model", "*.h"))
    target = os.path.join(build_dir, "ekt_cli")
    os.makedirs(build_dir, exist_ok=True)
    if os.path.exists(target) and all(os.path.getmtime(p) < os.path.getmtime(target) for p in sources + headers):
        return target
    cmd = ["gcc", "-O2", "-Wall", "-Wextra", "-o", target] + sources + ["-lm"]
    result = subprocess.run(cmd, capture_output=True, text=True)
    if result.returncode != 0 or result.stderr.strip():
        sys.stderr.write(result.stderr)
        sys.exit("model command line did not build cleanly")
    return target


class Totals:
    def __init__(self):
        self.frames = 0
        self.bit_errors = [0, 0, 0]
        self.frame_errors = [0, 0, 0]
        self.failures = [0, 0, 0]
        self.halves = [0, 0, 0]
        self.skipped = np.zeros(17, dtype=np.int64)
        self.reached = np.zeros(17, dtype=np.int64)
        self.lane_cycles = 0
        self.lane_reference = 0

    def add(self, other):
        self.frames += other.frames
        for i in range(len(MODELS)):
            self.bit_errors[i] += other.bit_errors[i]
            self.frame_errors[i] += other.frame_errors[i]
            self.failures[i] += other.failures[i]
            self.halves[i] += other.halves[i]
        self.skipped += other.skipped
        self.reached += other.reached
        self.lane_cycles += other.lane_cycles
        self.lane_reference += other.lane_reference


def run_chunk(job):
    """Generate one chunk of frames, decode it with both models and sum the results."""
    cli, work_dir, point, chunk, frames, options, seed, profile, model_args = job
    entropy = [seed, int(round(point * 1000)), chunk]
    info, codes, soft = awgn.make_frames(frames, point, profile["code"], profile["s_rows"], profile["s_cols"],
                                         profile["q"], profile["scale"], np.random.SeedSequence(entropy))
    path = os.path.join(work_dir, f"ber-{os.getpid()}-{chunk}.frm")
    awgn.write_frame_file(path, profile["q"], profile["code"], profile["s_rows"], profile["s_cols"],
                          info, codes, soft)
    try:
        result = subprocess.run([cli, "ber", path] + model_args + options, capture_output=True, text=True)
    finally:
        os.remove(path)
    if result.returncode != 0:
        raise RuntimeError(f"model failed: {result.stderr.strip()}")

    totals = Totals()
    for line in result.stdout.splitlines():
        fields = [int(x) for x in line.split()]
        _, fixed_errors, fixed_half, fixed_fail, float_errors, float_half, float_fail = fields[:7]
        skipped = fields[7:23]
        totals.lane_cycles += fields[23]
        totals.lane_reference += fields[24]
        ideal_errors, ideal_half, ideal_fail = fields[25:28]
        totals.frames += 1
        for i, (errors, half, fail) in enumerate(((fixed_errors, fixed_half, fixed_fail),
                                                  (float_errors, float_half, float_fail),
                                                  (ideal_errors, ideal_half, ideal_fail))):
            totals.bit_errors[i] += max(errors, 0)
            totals.frame_errors[i] += errors > 0
            totals.failures[i] += fail
            totals.halves[i] += half
        for h in range(1, fixed_half + 1):
            totals.skipped[h] += skipped[h - 1]
            totals.reached[h] += 1
    if totals.frames != frames:
        raise RuntimeError(f"model printed {totals.frames} frames of {frames}")
    return totals


def measure(args, cli, point, frames, model_args, pool):
    profile = {"code": args.code, "s_rows": args.srows, "s_cols": args.scols, "q": args.q, "scale": args.scale}
    options = [] if args.float else ["--no-float"]
    if args.ideal:
        options.append("--ideal")
    jobs = []
    chunk = 0
    remaining = frames
    while remaining > 0:
        size = min(args.chunk, remaining)
        jobs.append((cli, args.work_dir, point, chunk, size, options, args.seed, profile, model_args))
        remaining -= size
        chunk += 1
    totals = Totals()
    for part in pool.map(run_chunk, jobs):
        totals.add(part)
    return totals


def passes_per_iteration(args):
    return 3 if args.code == awgn.CODE_3D else 2


def words_of_pass(args, h):
    if args.code != awgn.CODE_3D:
        return 128
    return 1024 if h % 3 == 0 else 512


def model_arguments(args, threshold=None):
    result = ["--iter", str(args.iter), "--et", str(args.et), "--mpar", str(args.mpar), "--adapt", str(int(args.adapt))]
    if threshold is not None:
        result += ["--thr", str(threshold)]
    elif args.thr is not None:
        result += ["--thr", str(args.thr)]
    cube_table = args.code == awgn.CODE_3D and args.schedule == "tuned"
    alpha = args.alpha or (CUBE_ALPHA if cube_table else SCHEDULES[args.schedule])
    beta = args.beta or (scaled_beta(CUBE_BETA, args.q) if cube_table else None)
    if alpha:
        result += ["--alpha", alpha]
    if beta:
        result += ["--beta", beta]
    return result


def scaled_beta(table, q):
    """A beta table at Q = 5 in the units of Q, as the reset table is scaled."""
    if table is None:
        return None
    return ",".join(str(int(value) << q >> 5) for value in table.split(","))


def info_bits(args):
    return awgn.info_count(args.code, args.srows, args.scols)


def print_point(args, point, totals):
    bits = totals.frames * info_bits(args)
    for i, name in enumerate(MODELS):
        if (i == 1 and not args.float) or (i == 2 and not args.ideal):
            continue
        ber = totals.bit_errors[i] / bits
        fer = totals.frame_errors[i] / totals.frames
        iterations = totals.halves[i] / totals.frames / passes_per_iteration(args)
        print(f"{point:6.2f}  {name:5s}  {totals.frames:7d}  {totals.bit_errors[i]:9d}  {ber:10.3e}  "
              f"{fer:10.3e}  {totals.failures[i]:7d}  {iterations:5.2f}", flush=True)


def print_header():
    print(" Eb/N0  model   frames  bit errs         BER         FER  failed  iters")


def print_skips(args, totals):
    print("half  frames  skip rate")
    for h in range(1, 17):
        if totals.reached[h]:
            rate = totals.skipped[h] / (words_of_pass(args, h) * totals.reached[h])
            print(f"{h:4d}  {totals.reached[h]:6d}  {rate:9.3f}")
    print(f"predicted lane duty {duty(args, totals):.3f} of a fixed {args.iter}-iteration run")


def duty(args, totals):
    return totals.lane_cycles / totals.lane_reference


def crossing(points, bers, bits):
    """Eb/N0 where log10(BER) falls through the target, by linear interpolation.

    A point without errors is taken at half an error, so the result is then an
    upper bound rather than an estimate.
    """
    floor = 0.5 / bits
    for (x0, b0), (x1, b1) in zip(zip(points, bers), zip(points[1:], bers[1:])):
        if b0 >= TARGET_BER > b1:
            y0, y1 = math.log10(b0), math.log10(max(b1, floor))
            if y1 >= y0:
                return x1
            return x0 + (math.log10(TARGET_BER) - y0) * (x1 - x0) / (y1 - y0)
    return None


def sweep(args, cli, pool):
    points = [round(args.start + i * args.step, 3) for i in range(int(round((args.stop - args.start) / args.step)) + 1)]
    model_args = model_arguments(args)
    print_header()
    bers = [[] for _ in MODELS]
    for point in points:
        totals = measure(args, cli, point, args.frames, model_args, pool)
        print_point(args, point, totals)
        bits = totals.frames * info_bits(args)
        for i in range(len(MODELS)):
            bers[i].append(totals.bit_errors[i] / bits)

    bits = args.frames * info_bits(args)
    float_point = crossing(points, bers[1], bits)
    fixed_point = crossing(points, bers[0], bits)
    if args.ideal:
        ideal_point = crossing(points, bers[2], bits)
        where = "not inside the sweep" if ideal_point is None else f"at {ideal_point:.2f} dB"
        print(f"ideal adaptive float model reaches BER 1e-5 {where}")
    if float_point is None or fixed_point is None:
        print("BER 1e-5 not crossed inside the sweep; widen --start/--stop")
        return 1
    gap = fixed_point - float_point
    verdict = "met" if gap <= TARGET_GAP_DB else "missed"
    mode = "adaptive" if args.adapt else "table"
    print(f"{mode} float model reaches BER 1e-5 at {float_point:.2f} dB, fixed-point model at {fixed_point:.2f} dB")
    print(f"fixed-point distance {gap:.2f} dB against the {TARGET_GAP_DB} dB target: {verdict}")
    if args.power:
        return power_report(args, cli, pool, float_point + POWER_MARGIN_DB)
    return 0 if verdict == "met" else 1


def power_report(args, cli, pool, point):
    vmax = (1 << args.q) - 1
    thresholds = [int(x) for x in args.thresholds.split(",")] if args.thresholds else [vmax, vmax // 2, vmax // 3,
                                                                                         vmax // 4, vmax // 6]
    print(f"skip rates at {point:.2f} dB, {args.power_frames} frames")
    print_header()
    for threshold in thresholds:
        totals = measure(args, cli, point, args.power_frames, model_arguments(args, threshold), pool)
        print(f"skip threshold {threshold}")
        print_point(args, point, totals)
        print_skips(args, totals)
        verdict = "met" if duty(args, totals) <= DUTY_TARGET else "missed"
        print(f"duty target {DUTY_TARGET:.2f}: {verdict}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ebn0", type=float, default=3.0, help="Eb/N0 in dB of a single run")
    parser.add_argument("--frames", type=int, default=1000)
    parser.add_argument("--code", type=int, choices=(0, 1, 2, 3), default=0)
    parser.add_argument("--srows", type=int, default=0)
    parser.add_argument("--scols", type=int, default=0)
    parser.add_argument("--q", type=int, choices=(4, 5, 6), default=5)
    parser.add_argument("--scale", type=float, default=None, help="quantizer scale, R units per unit amplitude")
    parser.add_argument("--iter", type=int, default=4, help="iteration limit L")
    parser.add_argument("--mpar", type=int, choices=(2, 4, 8), default=8, help="lanes of the duty prediction")
    parser.add_argument("--et", type=int, choices=(0, 1), default=1)
    parser.add_argument("--thr", type=int, default=None, help="skip threshold (default VMAX)")
    parser.add_argument("--alpha", help="alpha[1..] as a comma list, 1/16 units")
    parser.add_argument("--beta", help="beta[1..] as a comma list, R' units")
    parser.add_argument("--schedule", choices=sorted(SCHEDULES), default="tuned",
                        help="alpha table when --alpha is not given: the reset table or the published one")
    parser.add_argument("--adapt", action="store_true", help="adaptive coefficient, alpha in normalized units")
    parser.add_argument("--ideal", action=argparse.BooleanOptionalAction, default=None,
                        help="also run the ideal adaptive float model (default with --adapt)")
    parser.add_argument("--no-float", dest="float", action="store_false", help="run the fixed-point model only")
    parser.add_argument("--sweep", action="store_true", help="find the 1e-5 points of both models")
    parser.add_argument("--start", type=float, default=None, help="default 3.0, or the cube's own range")
    parser.add_argument("--stop", type=float, default=None, help="default 3.8, or the cube's own range")
    parser.add_argument("--step", type=float, default=0.1)
    parser.add_argument("--power", action="store_true",
                        help="with --sweep, skip rates and lane duty 0.5 dB above the float 1e-5 point")
    parser.add_argument("--power-point", type=float, help="skip rates and lane duty at this Eb/N0 instead")
    parser.add_argument("--power-frames", type=int, default=64)
    parser.add_argument("--thresholds", help="skip thresholds for the power report, comma list")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--chunk", type=int, default=100, help="frames a model process decodes")
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "model"))
    args = parser.parse_args()

    if args.ideal is None:
        args.ideal = args.adapt
    default_range = CUBE_SWEEP if args.code == awgn.CODE_3D else (3.0, 3.8)
    if args.start is None:
        args.start = default_range[0]
    if args.stop is None:
        args.stop = default_range[1]
    if args.scale is None:
        args.scale = awgn.default_scale(args.q)
    args.work_dir = os.path.join(args.build_dir, "ber")
    os.makedirs(args.work_dir, exist_ok=True)
    cli = build_cli(args.build_dir)

    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        if args.sweep:
            return sweep(args, cli, pool)
        if args.power_point is not None:
            return power_report(args, cli, pool, args.power_point)
        print_header()
        totals = measure(args, cli, args.ebn0, args.frames, model_arguments(args), pool)
        print_point(args, args.ebn0, totals)
        print_skips(args, totals)
    return 0


if __name__ == "__main__":
    sys.exit(main())
