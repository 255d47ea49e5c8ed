#!/usr/bin/env python3
"""Build and run the Verilator testbenches listed in dv/tb/*/tests.list."""

import argparse
import concurrent.futures
import glob
import hashlib
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PARAM_NAMES = ("NENG", "MPAR", "LLR_WIDTH")


def parse_lists(area_filter):
    tests = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "tb", "*", "tests.list"))):
        area = os.path.basename(os.path.dirname(path))
        if area_filter and area != area_filter:
            continue
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                words = line.split()
                if len(words) < 2:
                    sys.exit(f"{path}:{number}: expected 'name top [PARAM=value] [+arg]'")
                params, plusargs = {}, []
                for word in words[2:]:
                    if word.startswith("+"):
                        plusargs.append(word)
                    elif "=" in word and word.split("=", 1)[0] in PARAM_NAMES:
                        key, value = word.split("=", 1)
                        params[key] = value
                    else:
                        sys.exit(f"{path}:{number}: cannot parse '{word}'")
                tests.append({"name": words[0], "area": area, "top": words[1],
                              "params": params, "plusargs": plusargs})
    return tests


def model_sources():
    return sorted(p for p in glob.glob(os.path.join(ROOT, "dv", "model", "*.c"))
                  if not p.endswith("_main.c"))


def build_key(test):
    params = "-".join(f"{k}{v}" for k, v in sorted(test["params"].items()))
    return f"{test['area']}-{test['top']}" + (f"-{params}" if params else "")


def build(key, test, build_root, jobs, defines):
    mdir = os.path.join(build_root, key)
    files_f = os.path.join(ROOT, "dv", "tb", test["area"], "files.f")
    cmd = ["verilator", "--binary", "--timing", "--assert", "-j", str(jobs),
           "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN",
           "--x-assign", "unique", "--x-initial", "unique",
           "+incdir+" + os.path.join(ROOT, "rtl", "include"),
           "+incdir+" + os.path.join(ROOT, "dv", "tb", "common"),
           "-CFLAGS", "-O2 -I" + os.path.join(ROOT, "dv", "model"),
           "-Mdir", mdir, "-F", files_f, "--top-module", test["top"], "-o", "sim"]
    cmd += [f"-G{k}={v}" for k, v in sorted(test["params"].items())]
    cmd += [f"+define+{d}" for d in defines]
    cmd += model_sources()
    os.makedirs(mdir, exist_ok=True)
    with open(os.path.join(mdir, "build.log"), "w") as log:
        result = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT, cwd=mdir)
    return key, result.returncode == 0, os.path.join(mdir, "build.log")


def run(test, key, build_root, seed, timeout):
    mdir = os.path.join(build_root, key)
    log_path = os.path.join(mdir, f"{test['name']}-seed{seed}.log")
    cmd = [os.path.join(mdir, "sim"), "+verilator+rand+reset+2",
           f"+verilator+seed+{seed}", f"+seed={seed}"] + test["plusargs"] + [f"+test={test['name']}"]
    start = time.time()
    try:
        result = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                cwd=mdir, timeout=timeout)
        output = result.stdout.decode(errors="replace")
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") + "\nwall-clock time-out\n"
        code = -1
    with open(log_path, "w") as log:
        log.write(output)
    passed = (code == 0 and re.search(r"^TEST PASSED\s*$", output, re.M) is not None
              and "TEST FAILED" not in output and "%Error" not in output)
    return test, passed, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", help="run only this test (name from a tests.list)")
    parser.add_argument("--area", help="run only the tests of dv/tb/AREA")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("-p", "--param", action="append", default=[],
                        help="override NENG, MPAR or LLR_WIDTH, e.g. -p MPAR=2")
    parser.add_argument("-D", "--define", action="append", default=[])
    parser.add_argument("--build-root", default=os.path.join(ROOT, "build", "sim"))
    parser.add_argument("--jobs", type=int, default=max(1, min(8, os.cpu_count() or 1)))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--list", action="store_true", help="print the tests and exit")
    args = parser.parse_args()

    tests = parse_lists(args.area)
    if args.test:
        tests = [t for t in tests if t["name"] == args.test]
        if not tests:
            sys.exit(f"no test named {args.test}")
    for override in args.param:
        key, _, value = override.partition("=")
        if key not in PARAM_NAMES or not value:
            sys.exit(f"bad parameter override '{override}'")
        for test in tests:
            test["params"][key] = value
    if args.list:
        for test in tests:
            print(test["name"], build_key(test), " ".join(test["plusargs"]))
        return 0
    if not tests:
        print("0 passed, 1 failed")
        print("no tests found")
        return 1

    build_root = os.path.abspath(args.build_root)
    builds = {}
    for test in tests:
        builds.setdefault(build_key(test), test)
    per_build_jobs = max(1, args.jobs // max(1, min(len(builds), args.jobs)))
    built = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=min(len(builds), args.jobs)) as pool:
        futures = [pool.submit(build, key, test, build_root, per_build_jobs, args.define)
                   for key, test in builds.items()]
        for future in concurrent.futures.as_completed(futures):
            key, ok, log = future.result()
            built[key] = ok
            print(f"build {key}: {'ok' if ok else 'FAILED, see ' + log}", flush=True)

    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for test in tests:
            key = build_key(test)
            if not built[key]:
                print(f"FAIL {test['name']} ({key}): build failed")
                failed += 1
                continue
            futures.append(pool.submit(run, test, key, build_root, args.seed, args.timeout))
        for future in concurrent.futures.as_completed(futures):
            test, ok, seconds, log = future.result()
            label = f"{test['name']} ({build_key(test)}) seed {args.seed}"
            if ok:
                passed += 1
                print(f"PASS {label} {seconds:.0f}s", flush=True)
            else:
                failed += 1
                print(f"FAIL {label} {seconds:.0f}s, see {log}", flush=True)
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
