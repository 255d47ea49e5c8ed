#!/usr/bin/env python3
"""Writes the miter of a mutant row's SymbiYosys script from the unit's own ports and registers."""

import argparse
import json
import os
import re
import subprocess
import sys

HIERARCHICAL_NAME = re.compile(r"^[A-Za-z_]\w*(\[\d+\])*(\.[A-Za-z_]\w*(\[\d+\])*)*$")
STATE_CELL = re.compile(r"^\$_?(.*dff.*|.*latch.*|ff)$", re.IGNORECASE)
GATE_INSTANCE = "u_unit"


class MiterError(Exception):
    pass


def split_sections(text):
    sections = []
    for line in text.split("\n"):
        header = re.match(r"^\[([^\]]*)\]\s*$", line)
        if header:
            sections.append((header.group(1).strip(), []))
        elif sections:
            sections[-1][1].append(line)
        else:
            sections.append(("", [line]))
    return sections


def join_sections(sections):
    lines = []
    for name, body in sections:
        if name:
            lines.append(f"[{name}]")
        lines.extend(body)
    return "\n".join(lines)


def read_settings(body):
    settings = {"unit": None, "parameters": [], "rules": None, "unmatched": []}
    for line in body:
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        key, values = words[0], words[1:]
        if key == "unit" and len(values) == 1:
            settings["unit"] = values[0]
        elif key == "parameter" and len(values) == 2:
            settings["parameters"].append((values[0], values[1]))
        elif key == "rules" and len(values) == 1:
            settings["rules"] = values[0]
        elif key == "unmatched" and values:
            settings["unmatched"].extend(values)
        else:
            raise MiterError(f"cannot read miter setting: {line.strip()}")
    if not settings["unit"]:
        raise MiterError("the miter section names no unit")
    return settings


def read_files(body):
    files = []
    for line in body:
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        local, path = (words[0], words[1]) if len(words) > 1 else (os.path.basename(words[0]), words[0])
        files.append((local, path))
    return files


# Ports, registers and memories of the unit, flattened, as Yosys elaborates it
def elaborate(unit, parameters, sources, include_dirs, folder):
    json_path = os.path.join(folder, f"{unit}_miter.json")
    log_path = os.path.join(folder, f"{unit}_miter.log")
    read = ["read_slang"] + [f"-I {d}" for d in include_dirs] + [f"-G {n}={v}" for n, v in parameters]
    read += sources + [f"--top {unit}", "--no-proc"]

    # The tables stay logic, so that a ROM is never taken for state
    script = "; ".join([" ".join(read), f"hierarchy -top {unit}", "proc -norom", "flatten",
                        "memory_collect", f"write_json {json_path}"])
    result = subprocess.run(["yosys", "-q", "-l", log_path, "-p", script], stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, env=dict(os.environ, TMPDIR="/tmp"))
    if result.returncode != 0:
        tail = result.stdout.decode(errors="replace").strip().split("\n")[-3:]
        raise MiterError(f"yosys cannot read {unit}: " + " / ".join(tail))
    with open(json_path) as handle:
        module = json.load(handle)["modules"].get(unit)
    if module is None:
        raise MiterError(f"yosys gives no module {unit}")

    ports = []
    for name, port in module["ports"].items():
        if port["direction"] not in ("input", "output"):
            raise MiterError(f"{unit}.{name} is an {port['direction']} port")
        ports.append((name, port["direction"], len(port["bits"])))

    state_bits = set()
    memories = []
    for cell in module["cells"].values():
        kind = cell["type"]
        if kind.startswith("$mem"):
            if kind not in ("$mem", "$mem_v2"):
                raise MiterError(f"memory cell {kind} left after memory_collect")
            if int(cell["parameters"]["WR_PORTS"], 2) == 0:
                continue
            memid = cell["parameters"]["MEMID"].lstrip("\\")
            first = int(cell["parameters"]["OFFSET"], 2)
            size = int(cell["parameters"]["SIZE"], 2)
            memories.append((memid, [f"{memid}[{i}]" for i in range(first, first + size)]))
        elif STATE_CELL.match(kind) and "Q" in cell["connections"]:
            state_bits.update(b for b in cell["connections"]["Q"] if isinstance(b, int))

    registers = []
    named_bits = set()
    for name, net in module["netnames"].items():
        if net["hide_name"] or not state_bits.intersection(net["bits"]):
            continue
        registers.append(name)
        named_bits.update(net["bits"])
    unnamed = state_bits - named_bits
    if unnamed:
        raise MiterError(f"{len(unnamed)} register bits of {unit} have no name to compare")
    for name in registers + [memid for memid, _ in memories]:
        if not HIERARCHICAL_NAME.match(name):
            raise MiterError(f"register {name} of {unit} has no hierarchical name")
    return ports, sorted(registers), sorted(memories)


def connection_list(ports, signal):
    width = max(len(name) for name, _, _ in ports)
    lines = [f"      .{name:<{width}}({signal(name, direction)})" for name, direction, _ in ports]
    return ",\n".join(lines)


def declaration(kind, width, name):
    vector = f" [{width - 1}:0]" if width > 1 else ""
    return f"  {kind}{vector} {name};"


def override(parameters, value):
    if not parameters:
        return ""
    width = max(len(name) for name, _ in parameters)
    lines = [f"      .{name:<{width}}({value(name, setting)})" for name, setting in parameters]
    return " #(\n" + ",\n".join(lines) + "\n  )"


def equality(names):
    terms = [f"(gold.{name} == gate.{GATE_INSTANCE}.{name})" for name in names]
    return "\n      && ".join(terms) if terms else "1'b1"


def miter_text(settings, ports, registers, memories, gate_files):
    unit = settings["unit"]
    parameters = settings["parameters"]
    unmatched = set(settings["unmatched"])
    outputs = [name for name, direction, _ in ports if direction == "output"]
    inputs = [(name, width) for name, direction, width in ports if direction == "input"]
    for name in ("clk", "rst_n"):
        if name not in dict(inputs):
            raise MiterError(f"{unit} has no {name} input")
    known = set(outputs) | set(registers) | {memid for memid, _ in memories}
    stale = sorted(unmatched - known)
    if stale:
        raise MiterError(f"unmatched names that {unit} does not have: {' '.join(stale)}")

    matched_state = [r for r in registers if r not in unmatched]
    unmatched_state = [r for r in registers if r in unmatched]
    for memid, elements in memories:
        if memid in unmatched:
            unmatched_state += elements
        else:
            matched_state += elements

    text = [f"// Generated by scripts/sby_miter.py from {unit}, do not edit",
            f"module {unit}_miter (",
            ",\n".join(f"    {name}" for name, _ in inputs),
            ");", ""]
    text += [f"  localparam integer {name} = {value};" for name, value in parameters]
    text += [""] if parameters else []
    text += [declaration("input wire", width, name) for name, width in inputs]
    text += [""]
    for side in ("gold", "gate"):
        text += [declaration("wire", width, f"{side}_{name}")
                 for name, direction, width in ports if direction == "output"]
    text += [""]

    def gold_signal(name, direction):
        return f"gold_{name}" if direction == "output" else name

    def gate_signal(name, direction):
        return f"gate_{name}" if direction == "output" else name

    text += [f"  {unit}{override(parameters, lambda name, value: name)} gold (",
             connection_list(ports, gold_signal), "  );", ""]
    text += [f"  {unit}_gate gate (", connection_list(ports, gate_signal), "  );", ""]

    text += ["  // Reset in the first cycle, free afterwards",
             "  reg started_reg = 1'b0;", "",
             "  always @(posedge clk) started_reg <= 1'b1;", "",
             "  always @(*) begin",
             "    if (!started_reg) assume (!rst_n);",
             "  end", ""]

    text += ["  // Registers of the two copies but the unmatched ones",
             "  wire same_state;", "",
             f"  assign same_state = {equality(matched_state)};", ""]

    text += ["  // Both copies power up alike",
             "  always @(*) begin"]
    if unmatched_state:
        text += [f"    if (!started_reg) assume (same_state\n        && {equality(unmatched_state)});"]
    else:
        text += ["    if (!started_reg) assume (same_state);"]
    text += ["  end", ""]

    text += ["  // Ports", "  always @(*) begin"]
    text += [f"    assert (gold_{name} == gate_{name});" for name in outputs if name not in unmatched]
    text += ["  end", ""]

    text += ["  // Helper invariant for the induction",
             "  always @(*) begin",
             "    if (started_reg) assert (same_state);",
             "  end", ""]

    if settings["rules"]:
        text += [f"  `include \"{settings['rules']}\"", ""]
    text += ["endmodule", ""]

    # The changed copy sits inside its own wrapper, so that its module names
    # do not meet those of the original
    text += ["// The changed copy in a wrapper of its own",
             f"module {unit}_gate (",
             ",\n".join(f"    {name}" for name, _, _ in ports),
             ");", ""]
    text += [declaration(f"{direction} wire", width, name) for name, direction, width in ports]
    text += [""]
    text += [f"  `include \"{local}\"" for local in gate_files]
    text += [""]
    text += [f"  {unit}{override(parameters, lambda name, value: value)} {GATE_INSTANCE} (",
             connection_list(ports, lambda name, direction: name), "  );", "",
             "endmodule", ""]
    return "\n".join(text)


# Takes a filled script, writes its miter and returns the script without the
# miter section, ready for sby
def prepare(script):
    sections = split_sections(script)
    names = [name for name, _ in sections]
    if "miter" not in names:
        return script
    settings = read_settings(sections[names.index("miter")][1])
    if "files" not in names:
        raise MiterError("the script has no files section")
    files = read_files(sections[names.index("files")][1])
    unit = settings["unit"]
    paths = dict(files)

    output = f"{unit}_miter.sv"
    if output not in paths:
        raise MiterError(f"the files section does not place {output}")
    if settings["rules"] and not os.path.exists(paths.get(settings["rules"], "")):
        raise MiterError(f"the files section places no rules file {settings['rules']}")
    sources = [path for local, path in files if "/" not in local and local.endswith(".v")]
    gate_files = [local for local, _ in files if local.startswith("gate/") and local.endswith(".v")]
    include_dirs = sorted({os.path.dirname(path) for local, path in files if local.startswith("include/")})
    if not sources or not gate_files:
        raise MiterError("the files section places no sources of the original or of the copy")

    folder = os.path.dirname(os.path.abspath(paths[output]))
    os.makedirs(folder, exist_ok=True)
    ports, registers, memories = elaborate(unit, settings["parameters"], sources, include_dirs, folder)
    with open(paths[output], "w") as handle:
        handle.write(miter_text(settings, ports, registers, memories, gate_files))
    return join_sections([(name, body) for name, body in sections if name != "miter"])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("script", help="a row's script with its @ names already filled in")
    parser.add_argument("output", help="where the script for sby goes")
    args = parser.parse_args()
    try:
        text = prepare(open(args.script).read())
    except MiterError as error:
        print(f"sby_miter: {error}", file=sys.stderr)
        return 1
    with open(args.output, "w") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
