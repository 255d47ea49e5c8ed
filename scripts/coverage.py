#!/usr/bin/env python3
"""Line, branch and cover point figures of the last full test run."""

import argparse
import json
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
RUN_DIR = os.path.join(ROOT, "build", "sim")
OUT_DIR = os.path.join(ROOT, "build", "coverage")
TARGET = 90.0

# Scoreboard cover points of the test plan in the verification chapter
PLAN_POINTS = [
    "frame_converged", "frame_failed", "frame_lenerr",
    "code_0", "code_1", "code_2",
    "max_shortening", "profile_switch",
    "length_exact", "length_early", "length_late", "length_single",
    "all_slots_held", "refill_during_drain", "output_stall_2000",
    "first_cycle_beat", "apb_first_cycle", "reset_in_traffic",
    "commit_meets_first_beat", "commit_one_before_first_beat", "commit_one_after_first_beat",
    "read_meets_frame", "clear_meets_frame", "w1c_meets_cause",
    "first_beat_held_by_mask", "engine_drained_while_disabled", "all_engines_busy",
    "younger_done_early", "skip_decoded_word", "apb_read_error", "apb_write_error",
] + [f"half_{n}" for n in range(2, 17)] + [
    "enc_max_shortening", "enc_no_shortening", "enc_profile_switch",
    "enc_input_gap", "enc_input_pause_100", "enc_input_throttled", "enc_output_stall_100",
    "enc_length_exact", "enc_length_early", "enc_length_late", "enc_length_single", "enc_frame_lenerr",
    "enc_beside_decoder", "enc_beat_engines_off", "enc_first_cycle_beat", "enc_reset_mid_frame",
    "enc_commit_meets_first_beat", "enc_commit_before_first_beat", "enc_commit_after_first_beat",
    "enc_commit_mid_frame", "loopback_flipped",
] + [f"enc_code_{n}" for n in range(3)] + [f"loopback_code_{n}" for n in range(3)] + [
    "apb_first_cycle_write", "apb_setup_in_last_reset_cycle", "apb_access_held_whole_reset",
    "first_cycle_both_beats", "reset_both_inputs_busy", "reset_during_fill",
    "reset_both_streams", "reset_both_outputs_busy",
    "commit_mid_input", "commit_meets_input_last", "commit_frame_held", "commit_mid_output",
    "both_first_beats_meet_commit", "commit_while_beat_waits",
    "mask_write_after_first_beat", "mask_write_meets_first_beat", "mask_write_before_first_beat",
    "mask_zero_mid_frame", "mask_zero_frames_held", "mask_opens_waiting_beat",
    "mask_zero_holds_waiting_beat", "read_meets_hist", "clear_meets_failed_lenerr",
    "status_in_and_out_frames", "status_input_frame_only", "status_output_frame_only",
    "status_ports_idle_decoding", "engine_status_matched", "engine_choice_checked",
    "engine_choice_round_robin", "status_meets_first_beat", "status_after_first_beat",
    "status_meets_input_last", "status_after_input_last", "status_meets_output_first",
    "status_after_output_last",
    "soft_frame", "soft_frame_failed", "soft_stop_early", "soft_stop_limit", "soft_half_16", "soft_lenerr",
    "soft_max_shortening", "hard_then_soft", "soft_then_hard", "soft_last_waits_hard_ready",
    "hard_last_waits_soft_ready", "both_ready_rise_at_last",
] + [f"soft_code_{n}" for n in range(3)] + [
    "adapt_frame", "adapt_soft_frame", "adapt_max_shortening", "adapt_half_16",
    "adapt_stop_early", "adapt_stop_limit", "adapt_length_early", "adapt_length_late", "adapt_length_single",
    "adapt_estimate_zero", "adapt_coef_clamp", "adapt_alpha_zero",
    "adapt_update_context_alone", "adapt_stop_then_table_take", "reset_mid_division",
    "adapt_flip_meets_first_beat", "adapt_flip_mid_input", "adapt_flip_frame_held", "adapt_flip_mid_output",
] + [f"adapt_code_{n}" for n in range(3)] + [
    "cube_frame_converged", "cube_frame_failed", "cube_stop_early", "cube_stop_limit", "cube_half_3",
    "cube_half_15", "cube_max_shortening", "cube_lenerr", "cube_skip_x", "cube_skip_y", "cube_skip_z",
    "cube_soft_frame", "cube_soft_vmax", "cube_adapt_frame", "cube_grid_checked", "cube_younger_held",
    "enc_cube_max_shortening",
]

# Bound-checker cover properties that named tests must hit in their own run
TEST_COVERS = {
    "c_younger_done_held": ["top_reorder", "top_reorder_e2", "top_reorder_m8"],
    "c_gate_forced_open": ["top_gates_open", "top_gates_open_m8"],
    "c_drain_ready": ["top_commit_first_beat", "top_first_cycle_m8"],
    "c_stop_then_table_take": ["top_adapt_stop_table", "top_adapt_stop_table_m8"],
    "c_enc_order_bound_stalled": ["enc_order_bound", "enc_order_bound_d2", "enc_order_bound_deep"],
    "c_ingress_cube_at_limit": ["top_3d_ingress_bound_m8"],
}

# Lines left out of the figures, with the reason for each: (file, first, last, reason)
EXCLUSIONS = []

# Encoder data registers, each with the covers of ekt_encoder_checker that
# count the cycles in which its stage takes a value: (instance below the
# encoder, file, registers, covers)
ENCODER_CHECKER = ".u_encoder_checker"
ENCODER_RESET_COVER = "c_enc_reset_cycle"
ENABLE_BOUNDS = [
    ("", "rtl/ekt_encoder.v", ["frame_code_reg", "frame_scol_reg", "frame_width_reg", "split_from_reg"],
     ["c_enc_first_beat"]),
    ("", "rtl/ekt_encoder.v", ["rest_data_reg", "rest_last_reg", "rest_lenerr_reg"], ["c_enc_split"]),
    ("", "rtl/ekt_encoder.v",
     ["beat_data_reg", "beat_start_reg", "beat_end_reg", "beat_bits_reg", "beat_place_reg", "beat_row_zero_reg",
      "beat_last_reg", "beat_lenerr_reg", "beat_code_reg", "beat_scol_reg"], ["c_enc_beat_take"]),
    ("", "rtl/ekt_encoder.v", ["row_reg"], ["c_enc_row_take"]),
    ("", "rtl/ekt_encoder.v",
     ["info_row_reg", "info_row_zero_reg", "info_last_reg", "info_lenerr_reg", "info_code_reg", "info_scol_reg"],
     ["c_enc_row_done"]),
    ("", "rtl/ekt_encoder.v",
     ["coded_row_reg", "coded_row_zero_reg", "coded_last_reg", "coded_lenerr_reg", "coded_code_reg",
      "coded_width_reg"], ["c_enc_coded_take"]),
    (".u_row_queue", "rtl/ekt_fifo.v", ["mem_reg"], ["c_enc_queue_take"]),
    (".u_columns", "rtl/ekt_enc_columns.v", ["check_reg", "parity_reg"], ["c_enc_queue_take"]),
    (".u_columns", "rtl/ekt_enc_columns.v", ["snap_width_reg", "snap_lenerr_reg", "snap_parity_reg"],
     ["c_enc_snap_load"]),
    (".u_columns", "rtl/ekt_enc_columns.v", ["snap_check_reg"], ["c_enc_snap_load", "c_enc_snap_shift"]),
    (".g_output.u_output", "rtl/ekt_enc_output.v", ["cur_row_reg", "cur_lenerr_reg"], ["c_enc_gearbox_take"]),
    (".g_output.u_output", "rtl/ekt_enc_output.v", ["out_data_reg", "out_last_reg", "out_user_reg"],
     ["c_enc_output_take"]),
    (".g_output.u_output", "rtl/ekt_enc_output_wide.v", ["lenerr_reg"], ["c_enc_snap_load"]),
    (".g_output.u_output", "rtl/ekt_enc_output_wide.v", ["out_data_reg", "out_last_reg", "out_user_reg"],
     ["c_enc_output_take"]),
]


def fail(message):
    print(f"coverage: FAILED, {message}")
    sys.exit(1)


def read_points(path):
    """Coverage points of a Verilator data file as (fields, count)."""
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                fail(f"{path}:{number}: cannot parse '{line.strip()[:80]}'")
            fields = {}
            for part in match.group(1).split("\x01")[1:]:
                key, _, value = part.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def user_covers(path):
    """Hit counts of the bound checkers' cover properties, by name."""
    hits = {}
    for fields, count in read_points(path):
        if not fields.get("page", "").startswith("v_user"):
            continue
        if "/dv/sva/" not in os.path.normpath(fields.get("f", "")).replace(os.sep, "/") + "/":
            continue
        name = fields.get("o", "").split(".")[-1] or f"{os.path.basename(fields['f'])}:{fields['l']}"
        hits[name] = hits.get(name, 0) + count
    return hits


def excluded(path, line):
    rel = os.path.relpath(path, ROOT)
    return any(rel == e[0] and e[1] <= line <= e[2] for e in EXCLUSIONS)


def in_rtl(path):
    return os.path.normpath(path).startswith(os.path.join(ROOT, "rtl") + os.sep)


def branch_figures(data_path):
    """Branch arms of rtl/ by file, line, column and kind, over every instance.

    An arm is an if, else, else-if or case item, or either side of a ?:. The
    lcov file numbers every arm of a line as block 0, so two arms of one kind
    on one line would fall together there, and the data file keeps them apart."""
    branches = {}
    for fields, count in read_points(data_path):
        page = fields.get("page", "")
        arm = page.startswith("v_branch") or (page.startswith("v_line") and fields.get("o") != "block")
        if not arm or not in_rtl(fields.get("f", "")):
            continue
        source = os.path.normpath(fields["f"])
        if excluded(source, int(fields["l"])):
            continue
        key = (source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        branches[key] = branches.get(key, 0) + count
    return branches


def line_figures(info_path):
    """Lines of rtl/ from an lcov file, each counted once."""
    lines = {}
    source = None
    with open(info_path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if text.startswith("SF:"):
                source = os.path.normpath(text[3:]) if in_rtl(text[3:]) else None
            elif text.startswith("DA:") and source:
                line, count = text[3:].split(",")[:2]
                if not excluded(source, int(line)):
                    key = (source, int(line))
                    lines[key] = lines.get(key, 0) + int(count)
            elif not re.match(r"^(TN:|SF:|DA:|BRDA:|BRF:|BRH:|LF:|LH:|FN|end_of_record|$)", text):
                fail(f"{info_path}:{number}: cannot parse '{text[:80]}'")
    return lines


def scoreboard_hits(log_path):
    """Cover points that a top-level test printed at its end."""
    hits = {}
    with open(log_path, errors="replace") as handle:
        text = handle.read()
    section = re.search(r"^cover points \(hits\):\n(.*?)^frames accepted", text, re.M | re.S)
    if not section:
        fail(f"{log_path}: no cover point report")
    for line in section.group(1).splitlines():
        match = re.match(r"^\s+(\w+)\s+(\d+)$", line)
        if not match:
            fail(f"{log_path}: cannot parse cover point line '{line}'")
        hits[match.group(1)] = int(match.group(2))
    return hits


def span_lines(span):
    """Line numbers of a coverage point's span, such as '12-14,20'."""
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def assignment_lines(path, register):
    """Lines of a file that start a nonblocking assignment to the register."""
    pattern = re.compile(r"^\s*" + re.escape(register) + r"(\s*\[[^\]]*\])*\s*<=")
    with open(path) as handle:
        return [number for number, text in enumerate(handle, 1) if pattern.match(text)]


def enable_bounds(data_path):
    """Load cycles of every encoder data register against its stage's takes.

    A register loads in the cycles in which the branch arm that holds its
    assignment runs, which Verilator counts per arm. Each arm is the innermost
    one whose span holds the assignment, leaving out the arms of ?: inside it.
    The takes are counted outside reset, so every reset cycle allows one more
    load. Returns rows of (instance, register, loads, takes, resets) and the
    problems found, or None when the data holds no encoder checker."""
    points = read_points(data_path)
    covers = {}
    for fields, count in points:
        name = fields.get("o", "").split(".")[-1]
        hierarchy = fields.get("h", "")
        if hierarchy.endswith("." + name):
            hierarchy = hierarchy[:-len(name) - 1]
        if fields.get("page", "").startswith("v_user") and hierarchy.endswith(ENCODER_CHECKER):
            key = (hierarchy[:-len(ENCODER_CHECKER)], name)
            covers[key] = covers.get(key, 0) + count
    encoders = sorted({key[0] for key in covers})
    if not encoders:
        return None

    arms = {}
    for fields, count in points:
        if fields.get("t") not in ("line", "branch") or "S" not in fields:
            continue
        if fields.get("o", "").startswith("cond"):
            continue
        # Sources may be named relative to the model folder
        key = (os.path.normpath(fields["f"]).replace(os.sep, "/"), fields["h"])
        arms.setdefault(key, []).append(((fields["l"], fields.get("n"), fields.get("o")),
                                         span_lines(fields["S"]), count))

    rows, problems = [], []
    for encoder in encoders:
        resets = covers.get((encoder, ENCODER_RESET_COVER))
        if resets is None:
            problems.append(f"{encoder}: no {ENCODER_RESET_COVER} in the coverage data")
            continue
        for instance, file_name, registers, names in ENABLE_BOUNDS:
            missing = [name for name in names if (encoder, name) not in covers]
            if missing:
                problems.append(f"{encoder}: no {', '.join(missing)} in the coverage data")
                continue
            takes = sum(covers[(encoder, name)] for name in names)
            source = os.path.join(ROOT, file_name)
            candidates = [arm for (name, hierarchy), found in arms.items()
                          if hierarchy == encoder + instance and name.endswith("/" + file_name)
                          for arm in found]
            # The 32-bit and 128-bit gearboxes share an instance name, and a
            # build holds only one of them
            if not candidates and instance:
                continue
            for register in registers:
                lines = assignment_lines(source, register)
                if not lines:
                    problems.append(f"{file_name}: no assignment to {register}")
                    continue
                used = {}
                for line in lines:
                    holding = [arm for arm in candidates if line in arm[1]]
                    if not holding:
                        problems.append(f"{encoder + instance}: no branch arm holds {file_name}:{line}")
                        continue
                    key, _, count = min(holding, key=lambda arm: len(arm[1]))
                    used[key] = count
                loads = sum(used.values())
                rows.append((encoder + instance, register, loads, takes, resets))
                if loads > takes + resets:
                    problems.append(f"{register} of {encoder + instance} loaded in {loads} cycles, "
                                    f"its stage took a value in {takes} and reset lasted {resets}")
    return rows, problems


def check_enables(tests, verbose):
    """Encoder register enables of every test with coverage data that holds the encoder."""
    problems = []
    checked = 0
    print("encoder register loads (cycles loaded, taken by the stage, in reset)")
    for test in tests:
        if not test["passed"] or not test.get("coverage"):
            continue
        result = enable_bounds(test["coverage"])
        if result is None:
            continue
        rows, found = result
        checked += 1
        loads = sum(row[2] for row in rows)
        print(f"  {test['name']:<32} {len(rows)} registers, {loads} loads, {len(found)} problems")
        if verbose:
            for instance, register, count, takes, resets in rows:
                print(f"    {instance + '.' + register:<40} {count:>9} {takes:>9} {resets:>6}")
        problems += [f"test {test['name']}: {problem}" for problem in found]
    if not checked:
        problems.append("no test with the encoder left coverage data")
    return problems


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--files", action="store_true", help="print the figures of every file")
    parser.add_argument("--enables", action="store_true",
                        help="check only the encoder register loads of the last run with coverage, full or not")
    args = parser.parse_args()

    if args.enables:
        manifest_path = os.path.join(RUN_DIR, "last_run.json")
        if not os.path.exists(manifest_path):
            fail("no test run in build/sim")
        with open(manifest_path) as handle:
            manifest = json.load(handle)
        if not manifest.get("coverage"):
            fail("the last test run was not built with coverage")
        tests = [t for t in manifest["tests"] if t.get("simulator") != "iverilog"]
        problems = [f"test {t['name']}: {t.get('outcome', 'FAIL').lower()}" for t in tests if not t["passed"]]
        problems += check_enables(tests, True)
        if not any(t["passed"] and t.get("coverage") for t in tests):
            problems.append("no test left coverage data")
        for problem in problems:
            print(f"coverage: {problem}")
        print("coverage: " + ("FAILED" if problems else "passed"))
        return 1 if problems else 0

    # The data of the last full run with coverage, or a new run
    manifest_path = os.path.join(RUN_DIR, "last_run.json")
    manifest = None
    if os.path.exists(manifest_path):
        with open(manifest_path) as handle:
            manifest = json.load(handle)
    if not manifest or not manifest.get("full") or not manifest.get("coverage"):
        print(f"coverage: no full test run with coverage in build/sim, running the tests at seed {args.seed}",
              flush=True)
        subprocess.run([sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--seed",
                        str(args.seed), "--jobs", str(args.jobs), "--coverage"])
        if not os.path.exists(manifest_path):
            fail("the test run left no record")
        with open(manifest_path) as handle:
            manifest = json.load(handle)
        if not manifest.get("full") or not manifest.get("coverage"):
            fail("the test run was not a full run with coverage")

    # A known failure is left out of the figures, and any other outcome than a
    # pass fails them, an unexpected pass of a known failure included
    tests = manifest["tests"]
    outcomes = {t["name"]: t.get("outcome", "PASS" if t["passed"] else "FAIL") for t in tests}
    failed = [(name, result) for name, result in outcomes.items() if result not in ("PASS", "KNOWN FAILURE")]
    for name, result in outcomes.items():
        if result == "KNOWN FAILURE":
            print(f"coverage: known failure {name} left out")
    # Icarus Verilog writes no coverage data, so its four-state tests are left out
    icarus = sorted(t["name"] for t in tests if t.get("simulator") == "iverilog")
    for name in icarus:
        print(f"coverage: four-state test {name} left out, Icarus Verilog writes no coverage data")
    tests = [t for t in tests if t.get("simulator") != "iverilog"]
    missing = [t["name"] for t in tests if t["passed"] and not (t["coverage"] and os.path.exists(t["coverage"]))]
    print(f"coverage: {len(tests)} tests of the run at seed {manifest['seed']}")
    if missing:
        fail("no coverage data from " + ", ".join(missing))

    # Merge every data file, then write lcov records for lines and branches
    os.makedirs(OUT_DIR, exist_ok=True)
    merged = os.path.join(OUT_DIR, "merged.dat")
    info = os.path.join(OUT_DIR, "merged.info")
    for path in (merged, info):
        if os.path.exists(path):
            os.remove(path)
    data = [t["coverage"] for t in tests if t["passed"]]
    for command in (["verilator_coverage", "--write", merged] + data,
                    ["verilator_coverage", "--write-info", info, merged]):
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
        if result.returncode != 0:
            fail(f"{command[0]} {command[1]}: " + result.stdout.decode(errors="replace")[-400:])
    if not os.path.exists(info) or not os.path.exists(merged):
        fail("verilator_coverage wrote no report")

    lines = line_figures(info)
    branches = branch_figures(merged)
    if not lines or not branches:
        fail("the report holds no rtl/ lines or branches")
    line_hit = sum(1 for count in lines.values() if count)
    branch_hit = sum(1 for count in branches.values() if count)
    line_pct = percent(line_hit, len(lines))
    branch_pct = percent(branch_hit, len(branches))

    if args.files:
        print(f"{'file':<34} {'lines':>16} {'branches':>16}")
        for path in sorted({key[0] for key in lines}):
            file_lines = [c for k, c in lines.items() if k[0] == path]
            file_branches = [c for k, c in branches.items() if k[0] == path]
            lh = sum(1 for c in file_lines if c)
            bh = sum(1 for c in file_branches if c)
            print(f"{os.path.relpath(path, ROOT):<34} {lh:>6}/{len(file_lines):<5} "
                  f"{percent(lh, len(file_lines)):5.1f}% {bh:>5}/{len(file_branches):<5} "
                  f"{percent(bh, len(file_branches)):5.1f}%")

    problems = list(f"test {name}: {result.lower()}" for name, result in failed)
    print(f"lines     {line_hit:>6} of {len(lines):<6} {line_pct:5.1f}%  (target {TARGET:.0f}%)")
    print(f"branches  {branch_hit:>6} of {len(branches):<6} {branch_pct:5.1f}%  (target {TARGET:.0f}%)")
    print(f"excluded line ranges: {len(EXCLUSIONS)}")
    if line_pct < TARGET:
        problems.append(f"line coverage {line_pct:.1f}% is under {TARGET:.0f}%")
    if branch_pct < TARGET:
        problems.append(f"branch coverage {branch_pct:.1f}% is under {TARGET:.0f}%")

    # Scoreboard cover points, summed over the top-level tests
    totals = {}
    top_tests = [t for t in tests if t["passed"] and t["build"].startswith("top-")]
    if not top_tests:
        problems.append("no top-level test passed")
    for test in top_tests:
        for name, count in scoreboard_hits(test["log"]).items():
            totals[name] = totals.get(name, 0) + count
    print("test plan cover points (hits)")
    for name in PLAN_POINTS:
        print(f"  {name:<32} {totals.get(name, 0)}")
        if not totals.get(name):
            problems.append(f"cover point {name} was never hit")

    # Cover properties of the bound checkers, in total and per named test
    covers = user_covers(merged)
    if not covers:
        problems.append("no cover property in the coverage data")
    print("cover properties (hits)")
    by_test = {t["name"]: t for t in tests}
    for name in sorted(covers):
        print(f"  {name:<32} {covers[name]}")
        if not covers[name]:
            problems.append(f"cover property {name} was never hit")
    for name, required in TEST_COVERS.items():
        if name not in covers:
            problems.append(f"cover property {name} is not in the coverage data")
            continue
        for test_name in required:
            test = by_test.get(test_name)
            count = user_covers(test["coverage"]).get(name, 0) if test and test["passed"] else 0
            print(f"  {name:<32} {count} in {test_name}")
            if not count:
                problems.append(f"cover property {name} was not hit by {test_name}")

    # Encoder data registers load only when their stage takes a value
    problems += check_enables(tests, args.files)

    for problem in problems:
        print(f"coverage: {problem}")
    print("coverage: " + ("FAILED" if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
