#!/usr/bin/env python3
"""Print the synthesis figures of one ekt_top build and fail on a missing or unparsed section."""

import os
import re
import sys

SECTIONS = ("cells", "area", "setup", "hold", "worst paths", "endpoints", "port times", "end")

# Units named in the endpoint report, by instance name, with the name that
# replaces it at MPAR = 16
UNITS = ("ingress", "band_buffer", "gearbox/wide_gearbox", "order_fifo", "egress", "out_fifo", "csr",
         "encoder", "frame_store", "sequencer", "iteration_control", "receive_feed", "emit_feed",
         "rprime_stage", "write_back", "receive", "algebraic", "select", "emit")


def split_sections(text):
    sections = {}
    name = None
    for line in text.splitlines():
        marker = re.match(r"^== (.+)$", line)
        if marker:
            name = marker.group(1)
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    return sections


def require(pattern, lines, what):
    for line in lines:
        match = re.search(pattern, line)
        if match:
            return match
    sys.exit(f"report: {what} not found or unparsed")


def main():
    if len(sys.argv) < 4 or not all("=" in arg for arg in sys.argv[3:]):
        sys.exit("usage: report.py STA_LOG STA_TIME PART=LOG_DIR ...")
    sta_log, sta_time = sys.argv[1], sys.argv[2]
    steps = [(f"{name} part", [f"{logs}/1_1_yosys_canonicalize.log", f"{logs}/1_2_yosys.log"])
             for name, logs in (arg.split("=", 1) for arg in sys.argv[3:])]
    steps.append(("linked timing", [sta_time]))
    absent = [log for _, logs in steps for log in logs if not os.path.isfile(log)]
    if absent:
        sys.exit(f"report: log(s) missing: {', '.join(absent)}")
    with open(sta_log) as handle:
        sections = split_sections(handle.read())
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        sys.exit(f"report: section(s) missing from {sta_log}: {', '.join(missing)}")

    cells = int(require(r"^cells (\d+)$", sections["cells"], "cell count").group(1))
    macros = int(require(r"^macros (\d+)$", sections["cells"], "macro count").group(1))
    registers = int(require(r"^registers (\d+)$", sections["cells"], "register count").group(1))
    linked = {}
    for part in ("engines", "lanes"):
        match = require(rf"^{part} (\d+) of (\d+)$", sections["cells"], f"{part} count")
        linked[part] = (int(match.group(1)), int(match.group(2)))
        if linked[part][0] != linked[part][1]:
            sys.exit(f"report: the linked design holds {match.group(1)} {part}, not {match.group(2)}")
    unlinked = int(require(r"^unlinked (\d+)$", sections["cells"], "unlinked count").group(1))
    if unlinked:
        sys.exit(f"report: {unlinked} cell(s) left unlinked")
    area = float(require(r"^area ([\d.]+) um\^2$", sections["area"], "area").group(1))
    wns = float(require(r"^worst slack(?: max)? (-?[\d.]+)", sections["setup"], "setup slack").group(1))
    tns = float(require(r"^tns(?: max)? (-?[\d.]+)", sections["setup"], "total negative slack").group(1))
    hold = float(require(r"^worst slack(?: min)? (-?[\d.]+)", sections["hold"], "hold slack").group(1))

    # Summary table rows: startpoint (cell or direction), endpoint (cell or direction), slack
    paths = []
    for line in sections["worst paths"]:
        row = re.match(r"^(\S+) \(([^)]*)\)\s+(\S+) \(([^)]*)\)\s+(-?\d+)$", line.strip())
        if row:
            paths.append((row.group(1), row.group(3), int(row.group(5))))
        elif line.strip() and not re.match(r"^(Startpoint\s+Endpoint\s+Slack|-+)$", line.strip()):
            sys.exit(f"report: unparsed path line: {line}")
    if not paths:
        sys.exit("report: no timed path")
    paths = sorted(paths, key=lambda path: path[2])[:10]

    # Worst endpoint of each unit, named by the innermost u_ instance on its path
    worst = {}
    groups = 0
    for line in sections["endpoints"]:
        if line.startswith("max_delay/setup group "):
            groups += 1
            continue
        row = re.match(r"^(\S+) \(([^)]*)\)\s+-?\d+\s+-?\d+\s+(-?\d+) \((MET|VIOLATED)\)$", line.strip())
        if row:
            endpoint, kind, slack = row.group(1), row.group(2), int(row.group(3))
            names = re.findall(r"u_([a-z_]+)", endpoint)
            unit = "output ports" if kind == "output" else (names[-1] if names else "top level")
            worst[unit] = min(worst.get(unit, slack), slack)
            if not groups:
                sys.exit(f"report: endpoint outside a path group: {line}")
        elif line.strip() and not re.match(r"^(Required Actual|Endpoint\s+Delay Delay Slack|-+)$", line.strip()):
            sys.exit(f"report: unparsed endpoint line: {line}")
    missing = [unit for unit in UNITS if not any(name in worst for name in unit.split("/"))]
    if missing:
        sys.exit(f"report: no timed endpoint in {', '.join(missing)}")

    # Latest input arrival and output time used outside, per unit and port
    ports = {}
    for line in sections["port times"]:
        row = re.match(r"^port (\S+) (\S+) (input|output) (-?\d+)$", line.strip())
        if row:
            unit, direction, used = row.group(1), row.group(3), int(row.group(4))
            key = (unit, direction)
            ports[key] = max(ports.get(key, used), used)
        elif line.strip():
            sys.exit(f"report: unparsed port line: {line}")
    if not ports:
        sys.exit("report: no unit port timed")

    # Wall time and peak memory of each step: Yosys's own figures for the two
    # synthesis steps of each part, which an up-to-date rerun keeps, and GNU
    # time for the linked timing
    usage = []
    for step, logs in steps:
        seconds, peak = 0.0, 0
        for log in logs:
            with open(log) as handle:
                text = handle.read().splitlines()
            if log.endswith(".time"):
                wall = require(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text, f"{step} wall time")
                rss = require(r"Maximum resident set size \(kbytes\): (\d+)", text, f"{step} peak memory")
                clock, kbytes = wall.group(1), int(rss.group(1))
            else:
                match = require(r"^Elapsed time: ([\d:.]+)\S* .*Peak memory: (\d+)KB", text, f"{step} time and memory")
                clock, kbytes = match.group(1), int(match.group(2))
            parts = [float(part) for part in clock.split(":")]
            while len(parts) < 3:
                parts.insert(0, 0.0)
            seconds += parts[0] * 3600 + parts[1] * 60 + parts[2]
            peak = max(peak, kbytes)
        usage.append((step, f"{int(seconds) // 60} min {int(seconds) % 60:02d} s", peak // 1024))

    print(f"cells           {cells}")
    print(f"registers       {registers}")
    print(f"macros          {macros}")
    print(f"area            {area:.0f} um^2")
    print(f"worst setup     {wns:.0f} ps")
    print(f"total negative  {tns:.0f} ps")
    print(f"worst hold      {hold:.0f} ps (before clock tree synthesis)")
    print(f"linked          {linked['engines'][0]} engines, {linked['lanes'][0]} lanes")
    for step, wall, peak in usage:
        print(f"{step:26s}{wall} wall, {peak} MB peak")
    print("ten worst setup paths (slack ps, start, end)")
    for start, end, slack in paths:
        print(f"  {slack:6d}  {start} -> {end}")
    print("worst setup slack by unit (ps)")
    for unit, slack in sorted(worst.items(), key=lambda item: item[1]):
        print(f"  {slack:6d}  {unit}")
    print("most of the cycle used outside each unit port group (ps, input arrival or output time)")
    for (unit, direction), used in sorted(ports.items()):
        print(f"  {used:6d}  {unit} {direction}s")
    if wns < 0:
        print("FAIL: negative setup slack at the slow corner")
        return 3
    print("PASS: setup met at the slow corner")
    return 0


if __name__ == "__main__":
    sys.exit(main())
