#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.tsv, or run the table's rows that have joined CI."""

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import tempfile
import threading
import time

import sby_miter

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault applied to a copy of the RTL, never to the",
    "# product, and run against the named test, which must fail (a mismatch, an assertion or its cycle",
    "# watchdog). A build error or a wall-clock time-out is not a kill. Rows are drawn by",
    "# 'scripts/mutants.py draw' and only added. A fault whose line has gone comes back as a new row on",
    "# the line that now does the same job, and a row leaves only if it does not build.",
    "# ci = yes once the unit's own tests pass in CI. A test of 'eqy' or 'sby' means the row is proved",
    "# equivalent by eqy, or by its own SymbiYosys script, in every run, and 'waived' rows (two at",
    "# most) give their reason as a note.",
]
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "ci", "note"]

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("lt-to-ge", r"(?<![<=])<(?![<=])", ">="),
    ("gt-to-le", r"(?<![->=])>(?![>=])", "<="),
    ("ge-to-lt", r">=", "<"),
    ("le-to-gt", r"(?<!<)<=(?=\s*[^=])", ">"),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|])", "&"),
    ("xor-to-xnor", r"\^(?!~)", "~^"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("drop-not", r"!(?!=)\s*", ""),
    ("drop-invert", r"~(?![^&|])\s*", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
]

# Unit of each RTL file and the test its faults run against
UNITS = {
    "ekt_gf_mul": ("algebraic", "alg_rand"),
    "ekt_gf_inv": ("algebraic", "alg_rand"),
    "ekt_algebraic": ("algebraic", "alg_rand"),
    "ekt_peterson": ("algebraic", "alg_rand"),
    "ekt_root_finder": ("algebraic", "alg_rand"),
    "ekt_word_check": ("iteration_control", "eng_two_contexts_m8"),
    "ekt_receive": ("receive", "lane_rand_m8"),
    "ekt_select": ("select", "lane_rand_m8"),
    "ekt_select_score": ("select", "select_pairs_m16"),
    "ekt_select_pair": ("select", "select_pairs_m16"),
    "ekt_emit": ("emit", "lane_rand_m8"),
    "ekt_lane": ("receive", "lane_rand_m8"),
    "ekt_frame_store": ("frame_store", "eng_two_contexts_m8"),
    "ekt_ram_1r1w": ("frame_store", "eng_two_contexts_m8"),
    "ekt_engine": ("engine", "eng_two_contexts_m8"),
    "ekt_sequencer": ("engine", "eng_two_contexts_m8"),
    "ekt_band_addr": ("engine", "eng_cube_m8"),
    "ekt_skip_path": ("engine", "eng_two_contexts_m8"),
    "ekt_band_delay": ("engine", "eng_two_contexts_m8"),
    "ekt_stage_follower": ("engine", "eng_two_contexts_m8"),
    "ekt_rprime_stage": ("engine", "eng_two_contexts_m8"),
    "ekt_rprime_word": ("engine", "eng_two_contexts_m8"),
    "ekt_lane_steer": ("engine", "eng_steer_m8"),
    "ekt_receive_feed": ("engine", "eng_two_contexts_m8"),
    "ekt_emit_feed": ("engine", "eng_two_contexts_m8"),
    "ekt_write_back": ("engine", "eng_two_contexts_m8"),
    "ekt_iteration_control": ("iteration_control", "eng_two_contexts_m8"),
    "ekt_alpha_adapt": ("alpha_adapt", "eng_adapt_random_profiles_m8"),
    "ekt_coef_divide": ("alpha_adapt", "eng_adapt_random_profiles_m8"),
    "ekt_ingress": ("ingress", "top_rand_profiles"),
    "ekt_gearbox": ("ingress", "top_rand_profiles"),
    "ekt_band_buffer": ("ingress", "top_rand_profiles"),
    "ekt_wide_gearbox": ("ingress", "ingress_rand_m16"),
    "ekt_egress": ("egress", "top_rand_profiles"),
    "ekt_egress_soft": ("egress", "top_soft_mixed"),
    "ekt_egress_soft_buffer": ("egress", "top_soft_mixed"),
    "ekt_egress_chunk": ("egress", "top_rand_profiles"),
    "ekt_egress_wide": ("egress", "egress_rand_m16"),
    "ekt_egress_wide_soft": ("egress", "egress_rand_m16"),
    "ekt_csr": ("csr", "top_regs"),
    "ekt_fifo": ("egress", "top_rand_profiles"),
    "ekt_top": ("egress", "top_rand_profiles"),
    "ekt_encoder": ("encoder", "top_enc_random"),
    "ekt_enc_columns": ("encoder", "top_enc_random"),
    "ekt_enc_output": ("encoder", "top_enc_random"),
    "ekt_enc_output_wide": ("encoder", "enc_rand_m16"),
    "ekt_enc_widen": ("encoder", "enc_mixed_m16"),
    "ekt_enc_cube": ("encoder", "enc_cube"),
    "ekt_enc_planes": ("encoder", "enc_cube"),
    "ekt_enc_packer": ("encoder", "enc_cube"),
}
CONTROL_WORDS = re.compile(
    r"state|valid|ready|_en\b|enable|count|last|first|owner|slot|take|done|busy|start|"
    r"context|half|limit|seq|head|tail|ptr|full|empty|skip|stop|commit|bank")
SKIP_LINE = re.compile(r"^\s*(//|/\*|\*|input|output|inout|wire|reg|integer|genvar|localparam|"
                       r"parameter|module|endmodule|`|function|endfunction|assert|cover|initial)")


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            row = dict(zip(COLUMNS, fields))
            row.setdefault("note", "")
            rows.append(row)
    return rows


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("\n".join(HEADER) + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


LVALUE = re.compile(r"^\s*[A-Za-z_][\w.]*(\s*\[[^\]]*\])*\s*$")


def candidates():
    # Lines built only for synthesis with the ASAP7 macros are left out,
    # because no simulation test builds them.
    found = []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        module = name[:-2]
        if not name.endswith(".v") or module not in UNITS:
            continue
        path = os.path.join("rtl", name)
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().split("\n")
        macro_depth = 0
        for number, text in enumerate(lines, 1):
            code = text.split("//", 1)[0]
            if re.match(r"\s*`ifdef\s+EKT_ASAP7_MACROS", text):
                macro_depth = 1
            elif macro_depth and re.match(r"\s*`(else|endif)", text):
                macro_depth = 0
            if macro_depth or SKIP_LINE.match(text) or not code.strip():
                continue
            if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                found.append((path, number, kind, text))
    return found


def shuffled(items, tag):
    source = os.path.join(tempfile.gettempdir(), "ekt-mutant-random")
    with open(source, "wb") as handle:
        block = hashlib.sha256(tag.encode()).digest()
        for _ in range(4096):
            handle.write(block)
            block = hashlib.sha256(block).digest()
    text = "\n".join(str(i) for i in range(len(items)))
    result = subprocess.run(["shuf", f"--random-source={source}"], input=text.encode(),
                            stdout=subprocess.PIPE, check=True)
    return [items[int(i)] for i in result.stdout.decode().split()]


def mutate(text, tag):
    for name, pattern, replacement in shuffled(OPERATORS, tag):
        code, sep, comment = text.partition("//")
        match = None
        for found in re.finditer(pattern, code):
            # A nonblocking assignment is not a comparison
            if found.group(0) == "<=" and LVALUE.match(code[:found.start()]):
                continue
            match = found
            break
        if match:
            new_code = code[:match.start()] + replacement + code[match.end():]
            return name, new_code + sep + comment
    return None, None


def added_lines(since):
    # Lines of rtl/ that the commits after `since` added or changed
    diff = subprocess.run(["git", "diff", "-U0", since, "--", "rtl"], cwd=ROOT, stdout=subprocess.PIPE,
                          check=True).stdout.decode()
    added = set()
    path = None
    for line in diff.split("\n"):
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            if not match:
                sys.exit(f"cannot parse diff hunk: {line}")
            first, length = int(match.group(1)), int(match.group(2) or "1")
            added.update((path, number) for number in range(first, first + length))
    return added


def draw(count, units, since):
    rows = read_table()
    taken = {(r["file"], r["old"]) for r in rows}
    pool = [c for c in candidates() if (c[0], c[3]) not in taken]
    if since:
        fresh = added_lines(since)
        pool = [c for c in pool if (c[0], c[1]) in fresh]
    if units:
        pool = [c for c in pool if UNITS[os.path.basename(c[0])[:-2]][0] in units]
    per_kind = {"control": count // 2, "data": count - count // 2}
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    added = 0
    for kind, wanted in per_kind.items():
        chosen = 0
        for path, number, _, text in shuffled([c for c in pool if c[2] == kind], f"{kind}{next_id}"):
            if chosen == wanted:
                break
            operator, new = mutate(text, f"{path}:{number}")
            if new is None or new == text:
                continue
            unit, test = UNITS[os.path.basename(path)[:-2]]
            rows.append({"id": next_id, "unit": unit, "file": path, "line": number, "kind": kind,
                         "old": text.strip(), "new": new.strip(), "test": test, "ci": "no",
                         "note": ""})
            next_id += 1
            chosen += 1
            added += 1
    write_table(rows)
    print(f"drew {added} rows into {os.path.relpath(TABLE, ROOT)}")


def apply(row, copy_root):
    path = os.path.join(copy_root, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not hits:
        return False
    index = min(hits, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


# An eqy proof of a register-block row takes about 5 GB, so at most two run
# at once, which keeps the stage inside 24 GB on eight cores.
EQY_SLOTS = threading.BoundedSemaphore(2)
# The egress row splits into about 9,000 small partitions, whose solver runs
# take about 25 minutes one after the other, so each proof runs three at once.
EQY_JOBS = 3


PROOFS = {"eqy", "sby"}


# A row's own proof script with @GOLD@ and @GATE@ set to the two rtl folders
# and @WORK@ to the row's own folder
def fill_script(path, work):
    text = open(path).read().replace("@GOLD@", os.path.join(ROOT, "rtl"))
    return text.replace("@GATE@", os.path.join(work, "rtl")).replace("@WORK@", work)


def prove_equivalent(row, work):
    # A row may bring its own eqy script (dv/mutants/eqy/ROW.eqy) to prove a
    # large module at a reduced size; @GOLD@ and @GATE@ name the two rtl folders.
    module = os.path.basename(row["file"])[:-2]
    include = os.path.join(ROOT, "rtl", "include")
    custom = os.path.join(ROOT, "dv", "mutants", "eqy", f"{row['id']}.eqy")
    config = os.path.join(work, "mutant.eqy")
    if os.path.exists(custom):
        text = fill_script(custom, work)
    else:
        text = ""
        for side, path in (("gold", os.path.join(ROOT, row["file"])),
                           ("gate", os.path.join(work, row["file"]))):
            text += (f"[{side}]\nread_slang -I {include} {path} --top {module}\n"
                     f"prep -top {module}\nmemory_map\nopt_clean\n\n")
        text += "[strategy sat]\nuse sat\ndepth 3\n"
    with open(config, "w") as handle:
        handle.write(text)
    with EQY_SLOTS:
        result = subprocess.run(["eqy", "-f", "-j", str(EQY_JOBS), "-d", os.path.join(work, "eqy"), config],
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, cwd=work,
                                env=dict(os.environ, TMPDIR="/tmp"))
    output = result.stdout.decode(errors="replace")
    if result.returncode == 0 and "Successfully proved designs equivalent" in output:
        return "equivalent (eqy)"
    return "not proved equivalent"


# A row may instead bring a SymbiYosys script (dv/mutants/sby/ROW.sby),
# with the same @GOLD@ and @GATE@ names, that proves the two copies equal
# from reset. Its miter section, if any, is written out as the miter by
# sby_miter.py first. Anything but a PASS fails the row.
def prove_sby(row, work):
    custom = os.path.join(ROOT, "dv", "mutants", "sby", f"{row['id']}.sby")
    if not os.path.exists(custom):
        return "not proved equivalent, no sby script"
    try:
        text = sby_miter.prepare(fill_script(custom, work))
    except sby_miter.MiterError as error:
        return f"not proved equivalent, no miter: {error}"
    config = os.path.join(work, "mutant.sby")
    with open(config, "w") as handle:
        handle.write(text)
    result = subprocess.run(["sby", "-f", "-d", os.path.join(work, "sby"), config],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, cwd=work,
                            env=dict(os.environ, TMPDIR="/tmp"))
    output = result.stdout.decode(errors="replace")
    if result.returncode == 0 and "DONE (PASS" in output:
        return "equivalent (sby)"
    return "not proved equivalent"


def copy_tree(work):
    for folder in ("rtl", "dv", "include"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder),
                        ignore=shutil.ignore_patterns("build", "__pycache__"))


def test_command(work, tests, jobs, seed):
    cmd = [sys.executable, os.path.join(work, "dv", "run_tests.py"), "--seed", str(seed),
           "--jobs", str(jobs), "--build-root", os.path.join(work, "build"), "--incremental", "--prune",
           "--cache-dir", os.path.join(ROOT, "build", "ccache")]
    for test in tests:
        cmd += ["--test", test]
    return cmd


# The rows' tests run first on an unmodified copy, laid out like the rows'
# copies. This fills the compiler cache, so that each row compiles only the
# files its fault changes, and a row is judged only if its test passes there.
def run_unmodified(tests, jobs, seed):
    if not tests:
        return set()
    work = tempfile.mkdtemp(prefix="ekt-mutant-base-")
    start = time.time()
    try:
        copy_tree(work)
        result = subprocess.run(test_command(work, tests, jobs, seed), stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT)
        try:
            with open(os.path.join(work, "build", "last_run.json")) as handle:
                outcomes = {t["name"]: t["outcome"] for t in json.load(handle)["tests"]}
        except (OSError, ValueError, KeyError):
            outcomes = {}
        if result.returncode != 0:
            print(result.stdout.decode(errors="replace"), end="")
        passing = {test for test in tests if outcomes.get(test) == "PASS"}
        print(f"unmodified copy: {len(passing)} of {len(tests)} tests pass ({time.time() - start:.0f} s)",
              flush=True)
        return passing
    finally:
        shutil.rmtree(work, ignore_errors=True)


# A row's time starts once the unmodified copy has finished
def run_timed(row, jobs, seed, unmodified):
    if row["test"] not in PROOFS:
        unmodified.result()
    start = time.time()
    row, outcome = run_row(row, jobs, seed, unmodified)
    return row, outcome, time.time() - start


def run_row(row, jobs, seed, unmodified):
    if row["test"] == "waived":
        return row, "waived: " + row["note"]
    if row["test"] not in PROOFS and row["test"] not in unmodified.result():
        return row, f"not judged, {row['test']} fails without the fault"
    work = tempfile.mkdtemp(prefix=f"ekt-mutant-{row['id']}-")
    try:
        copy_tree(work)
        if not apply(row, work):
            return row, "line gone"
        if row["test"] == "eqy":
            return row, prove_equivalent(row, work)
        if row["test"] == "sby":
            return row, prove_sby(row, work)
        result = subprocess.run(test_command(work, [row["test"]], jobs, seed),
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
        output = result.stdout.decode(errors="replace")
        if "build failed" in output:
            log = re.search(r"FAILED, see (\S+)", output)
            detail = ""
            if log and os.path.exists(log.group(1)):
                errors = [l for l in open(log.group(1)) if "%Error" in l or "error:" in l or "Killed" in l]
                detail = (": " + errors[0].strip()[:160]) if errors else ""
            return row, "does not build" + detail
        if result.returncode == 0:
            return row, "survived"
        log = re.search(r"see (\S+\.log)", output)
        text = open(log.group(1)).read() if log and os.path.exists(log.group(1)) else ""
        if "wall-clock time-out" in text:
            return row, "time-out (not a kill)"
        return row, "killed"
    finally:
        shutil.rmtree(work, ignore_errors=True)


def run(jobs, seed, only_ci, units, ids=None):
    rows = [r for r in read_table() if (r["ci"] == "yes" or not only_ci) and (not units or r["unit"] in units)]
    if ids:
        rows = [r for r in rows if r["id"] in ids]
    if not rows:
        print("0 passed, 1 failed")
        print("no mutant rows to run")
        return 1
    # Rows with the longest tests of the last test run start first
    try:
        with open(os.path.join(ROOT, "build", "sim", "durations.json")) as handle:
            history = json.load(handle)
    except (OSError, ValueError):
        history = {}
    # The proofs take minutes each, so they start first, beside the run of
    # the unmodified copy, which every simulated row waits for. The pool
    # takes tasks in order, so that run has started before any row.
    rows.sort(key=lambda r: (r["test"] not in PROOFS, -history.get("run " + r["test"], 0)))
    # One task a core, so that an eqy proof or a simulation, which runs on one
    # core, leaves no other core idle
    killed = proved = failed = waived = 0
    tests = sorted({r["test"] for r in rows} - PROOFS - {"waived"})
    workers = max(1, min(len(rows) + 1, jobs))
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        unmodified = pool.submit(run_unmodified, tests, 1, seed)
        futures = [pool.submit(run_timed, row, 1, seed, unmodified) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, seconds = future.result()
            print(f"mutant {row['id']:>3} {row['unit']:<18} {row['test']:<22} {outcome} ({seconds:.0f} s)",
                  flush=True)
            if outcome == "killed":
                killed += 1
            elif outcome in ("equivalent (eqy)", "equivalent (sby)"):
                proved += 1
            elif outcome.startswith("waived") and row["note"]:
                waived += 1
            else:
                failed += 1
    print(f"{len(rows)} rows: {killed} killed, {proved} proved equivalent, {waived} waived, "
          f"{failed} neither")
    if waived > 2:
        print(f"{waived} rows are waived, and at most two may be")
        failed += 1
    print(f"{killed + proved + waived} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--unit", action="append", default=[], help="draw only on this unit's files")
    draw_parser.add_argument("--since", help="draw only on lines added or changed since this commit")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--seed", type=int, default=1)
    run_parser.add_argument("--all", action="store_true", help="also rows not yet in CI")
    run_parser.add_argument("--unit", action="append", default=[], help="run only this unit's rows")
    run_parser.add_argument("--ids", help="run only these rows, a comma list of ids")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.unit, args.since)
        return 0
    return run(args.jobs, args.seed, not args.all, args.unit, args.ids.split(",") if args.ids else None)


if __name__ == "__main__":
    sys.exit(main())
