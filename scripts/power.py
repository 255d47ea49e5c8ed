#!/usr/bin/env python3
"""Lane clock-enable duty on AWGN frames, for make power."""

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

# 0.5 dB above the 1e-5 point of the floating-point model at four iterations
# (3.40 dB, from the measured results of the reference model chapter)
POWER_EBN0 = 3.90
TARGET_PCT = 40.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=64)
    parser.add_argument("--ebn0", type=float, default=POWER_EBN0)
    parser.add_argument("-p", "--param", action="append", default=[],
                        help="override NENG, MPAR or LLR_WIDTH, e.g. -p MPAR=2")
    parser.add_argument("--build-root", default=os.path.join(ROOT, "build", "power"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()

    params = {"NENG": "1", "MPAR": "8", "LLR_WIDTH": "5"}
    for override in args.param:
        key, _, value = override.partition("=")
        if key not in params or not value:
            sys.exit(f"bad parameter override '{override}'")
        params[key] = value
    build_root = os.path.abspath(args.build_root)
    os.makedirs(build_root, exist_ok=True)

    # Frames
    frame_file = os.path.join(build_root, f"power_frames_seed{args.seed}.bin")
    command = [sys.executable, os.path.join(ROOT, "dv", "py", "awgn.py"), "--out", frame_file,
               "--frames", str(args.frames), "--ebn0", str(args.ebn0), "--q", params["LLR_WIDTH"],
               "--seed", str(args.seed)]
    if subprocess.run(command).returncode != 0:
        print("power: could not write the AWGN frames, FAILED")
        return 1

    # Build and run
    test = {"name": "perf_power", "area": "perf", "top": "tb_perf", "params": params,
            "plusargs": [f"+frame_file={frame_file}", f"+frames={args.frames}"]}
    key = run_tests.build_key(test)
    built, build_log, _ = run_tests.build(key, test, build_root, args.jobs, [], False,
                                          os.path.join(ROOT, "build", "ccache"))
    if not built:
        print(f"power: build failed, see {build_log}")
        return 1
    passed, log, seconds, _ = run_tests.run(test, key, build_root, args.seed, args.timeout, None)
    with open(log) as handle:
        output = handle.read()

    duties = []
    adaptive = []
    skips = []
    for line in output.splitlines():
        if re.match(r"^(frames|power profile|fixed run|adaptive power profile|engine \d+|decoded words|all checks)",
                    line):
            print(line)
        found = re.match(r"^engine (\d+): duty ([\d.]+)%", line)
        if found:
            duties.append((int(found.group(1)), float(found.group(2))))
        found = re.match(r"^engine (\d+): adaptive duty ([\d.]+)%", line)
        if found:
            adaptive.append((int(found.group(1)), float(found.group(2))))
        found = re.match(r"^engine (\d+): skipped row decodes (\d+), column decodes (\d+)"
                         r"(?:, Z-line decodes (\d+))?", line)
        if found:
            skips.append(found.groups())

    # Z-line skips come from 3D frames only, and a run whose testbench does
    # not count them says so rather than printing zero
    for engine_id, rows, cols, lines in skips:
        z_text = f"{lines} Z-line decodes" if lines is not None else "Z-line decodes not counted"
        print(f"power: engine {engine_id} skipped {rows} row decodes, {cols} column decodes, {z_text}")

    print(f"simulation {seconds:.0f} s, log {log}")
    checked = re.search(r"^all checks passed", output, re.M) is not None
    if not duties or not adaptive or not checked:
        print("power: FAILED, the run did not complete its checks")
        return 1
    engine, worst = max(duties, key=lambda item: item[1])
    met = passed and worst <= TARGET_PCT
    adaptive_engine, adaptive_worst = max(adaptive, key=lambda item: item[1])
    print(f"power: duty {worst:.1f}% (engine {engine}) at {args.ebn0:.2f} dB, "
          f"target {TARGET_PCT:.0f}%, {'met' if met else 'MISSED'}")
    print(f"power: duty with ADAPT set {adaptive_worst:.1f}% (engine {adaptive_engine}), no target")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
