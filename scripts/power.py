#!/usr/bin/env python3
"""Lane clock-enable duty on AWGN frames of the square and the 3D code, for make power."""

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "dv", "py"))
import run_tests  # noqa: E402
import awgn  # noqa: E402
import ber  # noqa: E402

# 0.5 dB above the 1e-5 point of the floating-point model at four iterations,
# 3.40 dB for the (128,106) code and 2.38 dB for the cube with its own table
# (from the measured results of the reference model chapter)
POWER_EBN0 = 3.90
POWER_EBN0_3D = 2.88
TARGET_PCT = 40.0
# Tile sizes of the model's duty prediction
MODEL_MPARS = (2, 4, 8)
# A build at MPAR 16 is measured beside the default tile size
BASELINE_MPAR = 8


def write_frames(path, code, frames, ebn0, q, seed):
    command = [sys.executable, os.path.join(ROOT, "dv", "py", "awgn.py"), "--out", path, "--code", str(code),
               "--frames", str(frames), "--ebn0", str(ebn0), "--q", str(q), "--seed", str(seed)]
    return subprocess.run(command).returncode == 0


# Enabled and reference lane-cycles of the model's prediction for the power
# profile on the same frames
def model_lane_cycles(cli, path, mpar, tables):
    if mpar not in MODEL_MPARS:
        return None
    command = [cli, "ber", path, "--no-float", "--iter", "4", "--et", "1", "--thr", "0", "--mpar", str(mpar)]
    for option, table in zip(("--alpha", "--beta"), tables):
        if table:
            command += [option, table]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        return None
    enabled = 0
    reference = 0
    for line in result.stdout.splitlines():
        fields = [int(x) for x in line.split()]
        enabled += fields[23]
        reference += fields[24]
    return (enabled, reference) if reference else None


def model_text(lane_cycles):
    if lane_cycles is None:
        return "no C model prediction, its lane schedule covers MPAR 2, 4 and 8"
    enabled, reference = lane_cycles
    return f"the C model predicts {100.0 * enabled / reference:.1f}% ({enabled} of {reference} lane-cycles)"


def simulate(name, build_root, key, seed, timeout, plusargs):
    test = {"name": name, "area": "perf", "top": "tb_perf", "plusargs": plusargs}
    passed, log, seconds, _ = run_tests.run(test, key, build_root, seed, timeout, None)
    with open(log) as handle:
        output = handle.read()

    found = {"duty": [], "adaptive": [], "skips": []}
    for line in output.splitlines():
        if re.match(r"^(frames|power profile|fixed run|adaptive power profile|engine \d+|decoded words|all checks)",
                    line):
            print(line)
        match = re.match(r"^engine (\d+): duty ([\d.]+)%", line)
        if match:
            found["duty"].append((int(match.group(1)), float(match.group(2))))
        match = re.match(r"^engine (\d+): adaptive duty ([\d.]+)%", line)
        if match:
            found["adaptive"].append((int(match.group(1)), float(match.group(2))))
        match = re.match(r"^engine (\d+): skipped (?:row|X-line) decodes (\d+), (?:column|Y-line) decodes (\d+)"
                         r"(?:, Z-line decodes (\d+))?", line)
        if match:
            found["skips"].append(match.groups())
    found["passed"] = passed
    found["checked"] = re.search(r"^all checks passed", output, re.M) is not None
    print(f"simulation {seconds:.0f} s, log {log}")
    return found


def measure(args, params, build_root):
    q = int(params["LLR_WIDTH"])
    mpar = int(params["MPAR"])
    os.makedirs(build_root, exist_ok=True)

    # Frames
    square_file = os.path.join(build_root, f"power_frames_seed{args.seed}.bin")
    cube_file = os.path.join(build_root, f"power_frames_3d_seed{args.seed}.bin")
    if not (write_frames(square_file, 0, args.frames, args.ebn0, q, args.seed) and
            write_frames(cube_file, awgn.CODE_3D, args.frames_3d, args.ebn0_3d, q, args.seed)):
        print("power: could not write the AWGN frames, FAILED")
        return None
    cube_tables = (ber.CUBE_ALPHA, ber.scaled_beta(ber.CUBE_BETA, q))

    # Build, once for both codes
    test = {"name": "perf_power", "area": "perf", "top": "tb_perf", "params": params, "plusargs": []}
    key = run_tests.build_key(test)
    built, build_log, _ = run_tests.build(key, test, build_root, args.jobs, [], False,
                                          os.path.join(ROOT, "build", "ccache"))
    if not built:
        print(f"power: build failed, see {build_log}")
        return None

    print(f"square code (128,106): {args.frames} frames at {args.ebn0:.2f} dB")
    square = simulate("perf_power", build_root, key, args.seed, args.timeout,
                      [f"+frame_file={square_file}", f"+frames={args.frames}"])
    print(f"3D code: {args.frames_3d} frames at {args.ebn0_3d:.2f} dB with the cube's own table")
    cube = simulate("perf_power_3d", build_root, key, args.seed, args.timeout,
                    [f"+frame_file={cube_file}", f"+frames={args.frames_3d}", "+adapt_pass=0",
                     f"+alpha={cube_tables[0]}", f"+beta={cube_tables[1]}"])

    cli = ber.build_cli(os.path.join(build_root, "model"))
    square["model"] = model_lane_cycles(cli, square_file, mpar, (None, None))
    cube["model"] = model_lane_cycles(cli, cube_file, mpar, cube_tables)

    # Z-lines exist only in 3D frames, and a 3D run without a Z count fails
    for engine_id, rows, cols, _ in square["skips"]:
        print(f"power: engine {engine_id} skipped {rows} row decodes and {cols} column decodes")
    for engine_id, rows, cols, lines in cube["skips"]:
        z_text = f"{lines} Z-line decodes" if lines is not None else "Z-line decodes not counted"
        print(f"power 3D: engine {engine_id} skipped {rows} X-line decodes, {cols} Y-line decodes, {z_text}")
    square["complete"] = square["checked"] and square["duty"] and square["adaptive"]
    cube["complete"] = (cube["passed"] and cube["checked"] and cube["duty"] and cube["skips"] and
                        all(lines is not None for *_, lines in cube["skips"]))
    failed = False
    for name, run in (("", square), (" 3D", cube)):
        if not run["complete"] or (run["model"] is None and mpar in MODEL_MPARS):
            print(f"power{name}: FAILED, the run did not complete its checks")
            failed = True
    if failed:
        return None
    return {"square": square, "cube": cube}


def summary(args, result, label):
    square = result["square"]
    cube = result["cube"]
    engine, worst = max(square["duty"], key=lambda item: item[1])
    met = square["passed"] and worst <= TARGET_PCT
    adaptive_engine, adaptive_worst = max(square["adaptive"], key=lambda item: item[1])
    print(f"power{label}: duty {worst:.1f}% (engine {engine}) at {args.ebn0:.2f} dB, "
          f"target {TARGET_PCT:.0f}%, {'met' if met else 'MISSED'}")
    print(f"power{label}: duty with ADAPT set {adaptive_worst:.1f}% (engine {adaptive_engine}), no target")
    print(f"power{label}: {model_text(square['model'])}")
    cube_engine, cube_worst = max(cube["duty"], key=lambda item: item[1])
    print(f"power 3D{label}: duty {cube_worst:.1f}% (engine {cube_engine}) at {args.ebn0_3d:.2f} dB, no target")
    print(f"power 3D{label}: {model_text(cube['model'])}")
    return met


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=64)
    parser.add_argument("--frames-3d", type=int, default=8)
    parser.add_argument("--ebn0", type=float, default=POWER_EBN0)
    parser.add_argument("--ebn0-3d", type=float, default=POWER_EBN0_3D)
    parser.add_argument("-p", "--param", action="append", default=[],
                        help="override NENG, MPAR or LLR_WIDTH, e.g. -p MPAR=2")
    parser.add_argument("--build-root", default=os.path.join(ROOT, "build", "power"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()

    params = {"NENG": "1", "MPAR": str(BASELINE_MPAR), "LLR_WIDTH": "5"}
    for override in args.param:
        key, _, value = override.partition("=")
        if key not in params or not value:
            sys.exit(f"bad parameter override '{override}'")
        params[key] = value
    mpar = int(params["MPAR"])
    build_root = os.path.abspath(args.build_root)

    # MPAR 16 runs after the default tile size, and the two summaries are
    # printed together at the end
    sizes = [mpar]
    if mpar == 16:
        sizes = [BASELINE_MPAR, 16]
    results = {}
    for size in sizes:
        if len(sizes) > 1:
            print(f"MPAR {size}")
        results[size] = measure(args, dict(params, MPAR=str(size)), build_root)
        if results[size] is None:
            return 1

    met = True
    for size in sizes:
        label = f" MPAR {size}" if len(sizes) > 1 else ""
        met = summary(args, results[size], label) and met
    if len(sizes) > 1:
        duties = ", ".join(f"MPAR {size} {max(d for _, d in results[size]['square']['duty']):.1f}%"
                           for size in sizes)
        print(f"power: duty side by side, {duties}, target {TARGET_PCT:.0f}% each")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
