#!/usr/bin/env python3
"""Build and run the testbenches listed in dv/tb/*/tests.list, with Verilator or Icarus Verilog."""

import argparse
import glob
import heapq
import json
import os
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PARAM_NAMES = ("NENG", "MPAR", "LLR_WIDTH")
# Parameters that a tests.list line may set but the command line may not
LIST_PARAM_NAMES = PARAM_NAMES + ("QUEUE_DEPTH",)
# A list word for a test that fails today and is listed in the known issues
KNOWN_FAILURE = "known_failure"
# A list word that defines a macro for the test's build, not a plusarg
DEFINE_PREFIX = "+define+"
# A list word for a test run by Icarus Verilog, which keeps X and Z
ICARUS = "iverilog"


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
                    sys.exit(f"{path}:{number}: expected 'name top [PARAM=value] [{DEFINE_PREFIX}NAME] "
                             f"[+arg] [{KNOWN_FAILURE}]'")
                params, defines, plusargs, known = {}, [], [], False
                simulator = "verilator"
                for word in words[2:]:
                    if word == KNOWN_FAILURE:
                        known = True
                    elif word == ICARUS:
                        simulator = ICARUS
                    elif word.startswith(DEFINE_PREFIX) and len(word) > len(DEFINE_PREFIX):
                        defines.append(word[len(DEFINE_PREFIX):])
                    elif word.startswith("+"):
                        plusargs.append(word)
                    elif "=" in word and word.split("=", 1)[0] in LIST_PARAM_NAMES:
                        key, value = word.split("=", 1)
                        params[key] = value
                    else:
                        sys.exit(f"{path}:{number}: cannot parse '{word}'")
                tests.append({"name": words[0], "area": area, "top": words[1], "params": params,
                              "defines": defines, "plusargs": plusargs, "known_failure": known,
                              "simulator": simulator})
    return tests


def model_sources():
    return sorted(p for p in glob.glob(os.path.join(ROOT, "dv", "model", "*.c"))
                  if not p.endswith("_main.c"))


def build_key(test):
    params = "-".join(f"{k}{v}" for k, v in sorted(test["params"].items()))
    defines = "-".join(sorted(test.get("defines", [])))
    return (f"{test['area']}-{test['top']}" + (f"-{params}" if params else "")
            + (f"-{defines}" if defines else ""))


# The model's run-once code holds every coverage point's registration and
# compiles at -O0. The evaluation code at -O1 runs the tests about as fast as
# at -O2 and compiles in about half the time.
#
# Verilator writes evaluation functions of up to 15,000 lines, and gcc's time
# grows faster than their length, so they are split at 1,000 statements.
# Leaving FRE and DSE, which spend their time walking aliases, out of -O1
# saves a sixth more, and the tests run no slower. Together this takes close
# to half off the gcc time of a large model, and -O0 would then save too
# little to pay for tests that run three to ten times slower.
#
# Every model links the same Verilator runtime, which takes gcc about 20 s.
# With ccache installed, it is compiled once for each set of flags, in
# build/ccache unless told otherwise.
#
# Verilator's files are grouped into one per build job, which compiles
# fastest. Incremental builds ask for four groups, which leaves every large
# evaluation file on its own and gathers only the small ones, and name every
# source relative to the model folder, so that a copy of the tree generates
# the same text. A copy with one RTL line changed then finds all but one or
# two of its objects in ccache.
# Source files of a Verilator file list, each relative to the list's folder
def list_files(path):
    files = []
    folder = os.path.dirname(path)
    with open(path) as handle:
        for line in handle:
            words = line.split("//", 1)[0].split()
            if len(words) == 2 and words[0] == "-F":
                files += list_files(os.path.join(folder, words[1]))
            elif len(words) == 1:
                files.append(os.path.normpath(os.path.join(folder, words[0])))
            elif words:
                sys.exit(f"{path}: cannot parse '{line.strip()}'")
    return files


def build_icarus(key, test, build_root, defines):
    mdir = os.path.join(build_root, key)
    files_f = os.path.join(ROOT, "dv", "tb", test["area"], "files.f")
    cmd = ["iverilog", "-g2005", "-o", "sim", "-s", test["top"],
           "-I", os.path.join(ROOT, "rtl", "include")]
    cmd += [f"-P{test['top']}.{k}={v}" for k, v in sorted(test["params"].items())]
    cmd += [f"-D{d}" for d in defines + test.get("defines", [])]
    cmd += list_files(files_f)
    os.makedirs(mdir, exist_ok=True)
    start = time.time()
    with open(os.path.join(mdir, "build.log"), "w") as log:
        ok = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT, cwd=mdir).returncode == 0
    return ok, os.path.join(mdir, "build.log"), time.time() - start


def build(key, test, build_root, jobs, defines, coverage, cache_dir, incremental=False, prune=False):
    if test.get("simulator") == ICARUS:
        return build_icarus(key, test, build_root, defines)
    mdir = os.path.join(build_root, key)
    tree = os.path.relpath(ROOT, mdir) if incremental else ROOT
    files_f = os.path.join(tree, "dv", "tb", test["area"], "files.f")
    groups = 4 if incremental else jobs
    cmd = ["verilator", "--main", "--exe", "--timing", "--assert", "-j", str(jobs),
           "--output-groups", str(groups), "--output-split-cfuncs", "1000",
           "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN",
           "--x-assign", "unique", "--x-initial", "unique",
           "+incdir+" + os.path.join(tree, "rtl", "include"),
           "+incdir+" + os.path.join(tree, "dv", "tb", "common"),
           "-CFLAGS", "-I" + os.path.join(tree, "dv", "model"),
           "-Mdir", ".", "-F", files_f, "--top-module", test["top"], "-o", "sim"]
    cmd += [f"-G{k}={v}" for k, v in sorted(test["params"].items())]
    cmd += [f"+define+{d}" for d in defines + test.get("defines", [])]
    if coverage:
        cmd += ["--coverage-line", "--coverage-user"]
    cmd += [os.path.join(tree, os.path.relpath(p, ROOT)) for p in model_sources()]
    make_cmd = ["make", "-C", mdir, "-f", f"V{test['top']}.mk", "-j", str(jobs),
                "OPT_FAST=-O1 -fno-tree-fre -fno-tree-dse", "OPT_SLOW=-O0", "OPT_GLOBAL=-O2"]
    env = dict(os.environ)
    if cache_dir and shutil.which("ccache"):
        make_cmd.append("OBJCACHE=ccache")
        env["CCACHE_DIR"] = cache_dir
    os.makedirs(mdir, exist_ok=True)
    start = time.time()
    with open(os.path.join(mdir, "build.log"), "w") as log:
        ok = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT, cwd=mdir).returncode == 0
        log.flush()
        ok = ok and subprocess.run(make_cmd + ["sim"], stdout=log, stderr=subprocess.STDOUT,
                                   env=env).returncode == 0
    if ok and prune:
        prune_model(mdir)
    return ok, os.path.join(mdir, "build.log"), time.time() - start


# A linked model needs only its executable to run. The generated C++, the
# objects and the precompiled headers, nine tenths of its folder or more, go.
# The next build of the folder compiles again, from ccache where it has the
# objects.
def prune_model(mdir):
    for name in os.listdir(mdir):
        path = os.path.join(mdir, name)
        if name not in ("sim", "build.log") and os.path.isfile(path):
            os.remove(path)


# The first error line of a failed build, so that a CI log shows the cause
def first_error(log):
    try:
        with open(log, errors="replace") as handle:
            for line in handle:
                if "%Error" in line or "error:" in line or "Killed" in line:
                    return "\n  " + line.strip()[:200]
    except OSError:
        pass
    return ""


def run(test, key, build_root, seed, timeout, coverage):
    mdir = os.path.join(build_root, key)
    log_path = os.path.join(mdir, f"{test['name']}-seed{seed}.log")
    if test.get("simulator") == ICARUS:
        cmd = ["vvp", "-n", os.path.join(mdir, "sim"), f"+seed={seed}"]
    else:
        cmd = [os.path.join(mdir, "sim"), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
               f"+seed={seed}"]
    cmd += test["plusargs"] + [f"+test={test['name']}"]
    if coverage:
        cmd.append("+verilator+coverage+file+" + coverage)
        if os.path.exists(coverage):
            os.remove(coverage)
    start = time.time()
    timed_out = False
    try:
        result = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                cwd=mdir, timeout=timeout)
        output = result.stdout.decode(errors="replace")
        code = result.returncode
        if code != 0:
            output += f"\nexit code {code}\n"
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") + "\nwall-clock time-out\n"
        code = -1
        timed_out = True
    with open(log_path, "w") as log:
        log.write(output)
    passed = (code == 0 and re.search(r"^TEST PASSED\s*$", output, re.M) is not None
              and "TEST FAILED" not in output and "%Error" not in output)
    return passed, log_path, time.time() - start, timed_out


class Scheduler:
    """Runs builds and simulations on a fixed number of workers, longest first.

    A build queues its own tests when it is done, so that simulations start
    while the last models are still compiling. Durations of the previous run
    give the order, and a new task counts as a long one."""

    def __init__(self, workers, history):
        self.workers = workers
        self.history = history
        self.heap = []
        self.order = 0
        self.active = 0
        self.errors = []
        self.lock = threading.Condition()

    def submit(self, name, action):
        with self.lock:
            estimate = self.history.get(name, 1e6)
            heapq.heappush(self.heap, (-estimate, self.order, name, action))
            self.order += 1
            self.lock.notify()

    def worker(self):
        while True:
            with self.lock:
                while not self.heap and self.active:
                    self.lock.wait()
                if not self.heap:
                    self.lock.notify_all()
                    return
                _, _, name, action = heapq.heappop(self.heap)
                self.active += 1
            try:
                action()
            except Exception as error:  # reported as a failure of the task, never lost
                self.errors.append(f"{name}: {type(error).__name__}: {error}")
            finally:
                with self.lock:
                    self.active -= 1
                    self.lock.notify_all()

    def run(self):
        threads = [threading.Thread(target=self.worker) for _ in range(self.workers)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", action="append", default=[],
                        help="run only this test (name from a tests.list), more than once for more")
    parser.add_argument("--area", help="run only the tests of dv/tb/AREA")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("-p", "--param", action="append", default=[],
                        help="override NENG, MPAR or LLR_WIDTH, e.g. -p MPAR=2")
    parser.add_argument("-D", "--define", action="append", default=[])
    parser.add_argument("--build-root", default=os.path.join(ROOT, "build", "sim"))
    parser.add_argument("--cache-dir", default=os.path.join(ROOT, "build", "ccache"),
                        help="ccache folder, used when ccache is installed")
    parser.add_argument("--incremental", action="store_true",
                        help="build for reuse of unchanged objects by a copy of the tree")
    parser.add_argument("--jobs", type=int, default=max(1, min(8, os.cpu_count() or 1)))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage, one data file per test")
    parser.add_argument("--prune", action="store_true",
                        help="keep only the executable of each linked model, to save disk")
    parser.add_argument("--list", action="store_true", help="print the tests and exit")
    args = parser.parse_args()

    tests = parse_lists(args.area)
    if args.test:
        unknown = sorted(set(args.test) - {t["name"] for t in tests})
        if unknown:
            sys.exit("no test named " + ", ".join(unknown))
        tests = [t for t in tests if t["name"] in args.test]
    for override in args.param:
        key, _, value = override.partition("=")
        if key not in PARAM_NAMES or not value:
            sys.exit(f"bad parameter override '{override}'")
        for test in tests:
            test["params"][key] = value
    if args.list:
        for test in tests:
            words = [test["name"], build_key(test)] + test["plusargs"]
            print(" ".join(words + ([KNOWN_FAILURE] if test["known_failure"] else [])))
        return 0
    if not tests:
        print("0 passed, 1 failed")
        print("no tests found")
        return 1

    # A coverage build lives apart, so that switching back and forth never
    # runs a stale model
    build_root = os.path.abspath(args.build_root)
    cache_dir = os.path.abspath(args.cache_dir)
    suffix = "-cov" if args.coverage else ""
    coverage_dir = os.path.join(build_root, "coverage")
    os.makedirs(coverage_dir, exist_ok=True)
    history_path = os.path.join(build_root, "durations.json")
    try:
        with open(history_path) as handle:
            history = json.load(handle)
    except (OSError, ValueError):
        history = {}

    builds = {}
    for test in tests:
        builds.setdefault(build_key(test) + suffix, []).append(test)
    per_build_jobs = max(1, args.jobs // max(1, min(len(builds), args.jobs)))
    scheduler = Scheduler(args.jobs, history)
    results = []
    print_lock = threading.Lock()

    def report(line):
        with print_lock:
            print(line, flush=True)

    # A marked test that fails is reported apart and does not fail the run,
    # and one that passes fails it, so that the mark is removed with the bug.
    # A wall-clock time-out decides nothing, so it fails the run either way.
    def outcome(test, ok, timed_out):
        if not test["known_failure"]:
            return "PASS" if ok else "FAIL"
        if ok:
            return "UNEXPECTED PASS"
        return "FAIL" if timed_out else "KNOWN FAILURE"

    def run_action(test, key):
        def action():
            data = (os.path.join(coverage_dir, f"{test['name']}.dat")
                    if args.coverage and test.get("simulator") != ICARUS else None)
            ok, log, seconds, timed_out = run(test, key, build_root, args.seed, args.timeout, data)
            history["run " + test["name"]] = seconds
            label = f"{test['name']} ({key}) seed {args.seed}"
            result = outcome(test, ok, timed_out)
            report(f"PASS {label} {seconds:.0f}s" if result == "PASS"
                   else f"{result} {label} {seconds:.0f}s, see {log}")
            results.append({"name": test["name"], "build": key, "passed": ok, "log": log,
                            "coverage": data, "known_failure": test["known_failure"],
                            "outcome": result, "simulator": test["simulator"]})
        return action

    def build_action(key, members):
        def action():
            ok, log, seconds = build(key, members[0], build_root, per_build_jobs, args.define,
                                     args.coverage, cache_dir, args.incremental, args.prune)
            history["build " + key] = seconds
            report(f"build {key}: {'ok' if ok else 'FAILED, see ' + log + first_error(log)}")
            for test in members:
                if ok:
                    scheduler.submit("run " + test["name"], run_action(test, key))
                else:
                    result = "KNOWN FAILURE" if test["known_failure"] else "FAIL"
                    report(f"{result} {test['name']} ({key}): build failed")
                    results.append({"name": test["name"], "build": key, "passed": False,
                                    "log": log, "coverage": None,
                                    "known_failure": test["known_failure"], "outcome": result,
                                    "simulator": test["simulator"]})
        return action

    for key, members in builds.items():
        scheduler.submit("build " + key, build_action(key, members))
    scheduler.run()

    with open(history_path, "w") as handle:
        json.dump(history, handle, indent=1, sort_keys=True)
    # A test whose build or run raised in the runner has no result, and fails
    for error in scheduler.errors:
        print(f"runner error in {error}")
    reported = {r["name"] for r in results}
    for test in tests:
        if test["name"] not in reported:
            print(f"FAIL {test['name']} ({build_key(test) + suffix}): no result, "
                  "its build or run stopped with a runner error")
            results.append({"name": test["name"], "build": build_key(test) + suffix, "passed": False,
                            "log": None, "coverage": None, "known_failure": test["known_failure"],
                            "outcome": "FAIL", "simulator": test["simulator"]})
    passed = sum(1 for r in results if r["outcome"] == "PASS")
    known = sorted((r for r in results if r["outcome"] == "KNOWN FAILURE"), key=lambda r: r["name"])
    failed = len(results) - passed - len(known)
    full = not (args.test or args.area or args.param or args.define)
    with open(os.path.join(build_root, "last_run.json"), "w") as handle:
        json.dump({"seed": args.seed, "full": full, "coverage": args.coverage,
                   "tests": sorted(results, key=lambda r: r["name"])}, handle, indent=1)
    for r in sorted(results, key=lambda r: r["name"]):
        if r["outcome"] == "UNEXPECTED PASS":
            print(f"{r['name']} seed {args.seed} passed unexpectedly: remove its {KNOWN_FAILURE} mark")
    for r in known:
        print(f"known failure {r['name']} seed {args.seed}, see {r['log']}")
    print(f"{passed} passed, {failed} failed" + (f", {len(known)} known failure" if known else "")
          + ("s" if len(known) > 1 else ""))
    return 0 if failed == 0 and passed + len(known) == len(tests) else 1


if __name__ == "__main__":
    sys.exit(main())
