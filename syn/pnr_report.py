#!/usr/bin/env python3
"""Print the layout figures of one unit and fail on a missing report, an unparsed line or a missed criterion."""

import re
import sys

from report import split_sections

SECTIONS = ("cells", "area", "routing", "timing", "end")
CORNERS = ("WC", "BC")


def fail(message):
    sys.exit(f"pnr report: {message}")


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError as error:
        fail(f"cannot read {path}: {error.strerror}")


def sta_sections(path, corner):
    sections = split_sections(read(path))
    if f"timing {corner}" in sections:
        sections["timing"] = sections.pop(f"timing {corner}")
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        fail(f"section(s) missing from {path}: {', '.join(missing)}")
    return sections


def parse(lines, patterns, what):
    """Every non-empty line must match one pattern, and every pattern once."""
    values = {}
    for line in lines:
        if not line.strip():
            continue
        for key, pattern in patterns.items():
            match = re.fullmatch(pattern, line.strip())
            if match:
                values[key] = match.group(1) if match.lastindex == 1 else match.groups()
                break
        else:
            fail(f"unparsed line in {what}: {line}")
    missing = [key for key in patterns if key not in values]
    if missing:
        fail(f"{', '.join(missing)} not found in {what}")
    return values


def drc_count(report, route_log):
    # The router's own count at the end of its last iteration
    counts = re.findall(r"\[INFO DRT-\d+\]\s+Number of violations = (\d+)", read(route_log))
    if not counts:
        fail(f"no violation count in {route_log}")
    logged = int(counts[-1])
    listed = len(re.findall(r"^\s*violation type:", read(report), re.MULTILINE))
    if listed != logged:
        fail(f"{report} lists {listed} violations but the router counted {logged}")
    return logged


def run_time(time_log):
    text = read(time_log)
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", text)
    memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not wall or not memory:
        fail(f"run time or peak memory not found in {time_log}")
    seconds = 0.0
    for part in wall.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    return seconds, int(memory.group(1)) / 1024 / 1024


def main():
    if len(sys.argv) != 6:
        fail("usage: pnr_report.py STA_WC_LOG STA_BC_LOG DRC_REPORT ROUTE_LOG TIME_LOG")
    sta_logs = dict(zip(CORNERS, sys.argv[1:3]))
    drc_report, route_log, time_log = sys.argv[3:]

    slack = {}
    for corner in CORNERS:
        sections = sta_sections(sta_logs[corner], corner)
        layout = (
            parse(sections["cells"], {
                "cells": r"cells (\d+)",
                "macros": r"macros (\d+)",
                "registers": r"registers (\d+)",
            }, "cells"),
            parse(sections["area"], {
                "area": r"Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.",
            }, "area"),
            parse(sections["routing"], {
                "nets": r"nets (\d+)",
                "unrouted": r"unrouted (\d+)",
            }, "routing"),
        )
        if corner == CORNERS[0]:
            cells, area, routing = layout
        elif layout != (cells, area, routing):
            fail("the two corner runs read different layouts")
        slack[corner] = {key: float(value) for key, value in parse(sections["timing"], {
            "setup": r"setup worst (-?[\d.]+)",
            "setup_tns": r"setup tns (-?[\d.]+)",
            "hold": r"hold worst (-?[\d.]+)",
            "hold_tns": r"hold tns (-?[\d.]+)",
        }, f"timing {corner}").items()}
    violations = drc_count(drc_report, route_log)
    seconds, peak = run_time(time_log)

    print(f"cells           {int(cells['cells'])} logic, {int(cells['macros'])} macros, "
          f"{int(cells['registers'])} registers")
    print(f"area            {float(area['area'][0]):.0f} um^2, {float(area['area'][1]):.0f}% utilization")
    print(f"nets            {int(routing['nets'])} routed {int(routing['nets']) - int(routing['unrouted'])}, "
          f"unrouted {int(routing['unrouted'])}")
    print(f"router DRC      {violations} violations")
    for corner in CORNERS:
        figures = slack[corner]
        print(f"{corner} setup        {figures['setup']:.1f} ps worst, {figures['setup_tns']:.1f} ps total")
        print(f"{corner} hold         {figures['hold']:.1f} ps worst, {figures['hold_tns']:.1f} ps total")
    print(f"run time        {seconds / 60:.0f} min wall, {peak:.1f} GB peak")

    misses = []
    if int(routing["nets"]) == 0:
        misses.append("no routed net")
    if int(routing["unrouted"]):
        misses.append("unrouted nets")
    if violations:
        misses.append("router DRC violations")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if slack[corner][check] < 0:
                misses.append(f"negative {check} slack at {corner}")
    if misses:
        print(f"FAIL: {', '.join(misses)}")
        return 3
    print("PASS: routed, no router DRC violation, setup and hold met at WC and BC")
    return 0


if __name__ == "__main__":
    sys.exit(main())
