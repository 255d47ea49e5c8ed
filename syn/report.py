#!/usr/bin/env python3
"""Print the synthesis figures of one ekt_top build and fail on a missing or unparsed section."""

import re
import sys

SECTIONS = ("cells", "area", "setup", "hold", "worst paths", "endpoints", "end")

# Units named in the endpoint report, by instance name
UNITS = ("ingress", "band_buffer", "gearbox", "order_fifo", "egress", "out_fifo", "csr", "encoder",
         "frame_store", "sequencer", "iteration_control", "receive_feed", "emit_feed",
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
    sta_log, yosys_log = sys.argv[1], sys.argv[2]
    with open(sta_log) as handle:
        sections = split_sections(handle.read())
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        sys.exit(f"report: section(s) missing from {sta_log}: {', '.join(missing)}")

    cells = int(require(r"^cells (\d+)$", sections["cells"], "cell count").group(1))
    macros = int(require(r"^macros (\d+)$", sections["cells"], "macro count").group(1))
    registers = int(require(r"^registers (\d+)$", sections["cells"], "register count").group(1))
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
    missing = [unit for unit in UNITS if unit not in worst]
    if missing:
        sys.exit(f"report: no timed endpoint in {', '.join(missing)}")

    # The flow's own measurement of the mapping step, kept when a run is up to date
    with open(yosys_log) as handle:
        usage = handle.read().splitlines()
    step = require(r"^Elapsed time: ([\d:.]+)\S* .*Peak memory: (\d+)KB", usage, "synthesis time and memory")

    print(f"cells           {cells}")
    print(f"registers       {registers}")
    print(f"macros          {macros}")
    print(f"area            {area:.0f} um^2")
    print(f"worst setup     {wns:.0f} ps")
    print(f"total negative  {tns:.0f} ps")
    print(f"worst hold      {hold:.0f} ps (before clock tree synthesis)")
    print(f"synthesis       {step.group(1)} wall, {int(step.group(2)) // 1024} MB peak (Yosys mapping step)")
    print("ten worst setup paths (slack ps, start, end)")
    for start, end, slack in paths:
        print(f"  {slack:6d}  {start} -> {end}")
    print("worst setup slack by unit (ps)")
    for unit, slack in sorted(worst.items(), key=lambda item: item[1]):
        print(f"  {slack:6d}  {unit}")
    if wns < 0:
        print("FAIL: negative setup slack at the slow corner")
        return 3
    print("PASS: setup met at the slow corner")
    return 0


if __name__ == "__main__":
    sys.exit(main())
