#!/usr/bin/env python3
"""Summarize a synthesis run from the Yosys statistics and the OpenSTA log."""
import argparse
import re
import sys
from collections import OrderedDict

MACRO = re.compile(r"^fake(ram|regfile)")
COUNT = re.compile(r"^(\d+|-)\s+(?:([\d.]+(?:E[+-]\d+)?|-)\s+)?(\S.*)$")
ENDPOINT = re.compile(r"^(\S+) \((\S+)\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((VIOLATED|MET)\)$")


def fail(msg):
    sys.exit(f"report: {msg}")


def parse_stat(path, design):
    lines = open(path).read().splitlines()
    heads = [i for i, l in enumerate(lines) if l.startswith("=== ")]
    want = ["=== design hierarchy ===", f"=== {design} ==="]
    start = next((i for w in want for i in heads if lines[i].strip() == w), None)
    if start is None:
        fail(f"{path}: no statistics for {design}")
    end = next((i for i in heads if i > start), len(lines))
    cells = area = None
    macros = OrderedDict()
    for raw in lines[start + 1:end]:
        line = raw.strip()
        if not line or line[0] in "+|":
            continue
        m = COUNT.match(line)
        if not m:
            if line.startswith(("Chip area", "of which used for sequential")):
                continue
            fail(f"{path}: cannot parse '{line}'")
        count = 0 if m.group(1) == "-" else int(m.group(1))
        cell_area, name = m.group(2), m.group(3)
        if name == "cells":
            cells = count
            area = float(cell_area) if cell_area not in (None, "-") else None
        elif MACRO.match(name):
            macros[name] = macros.get(name, 0) + count
    # the summed area is printed with full precision on its own line
    for line in lines:
        m = re.match(r"^\s*Chip area for (?:top )?module '\\?(\S+)': ([\d.]+)$", line)
        if m and m.group(1) == design:
            area = float(m.group(2))
    if cells is None or area is None:
        fail(f"{path}: no cell count or area for {design}")
    # units: the first hierarchy list gives local cell counts of every module
    # instance, the second the area of each unit with its submodules
    units = OrderedDict()
    marker = "$" + design + ".u_"
    listing = 0
    for raw in lines[start + 1:end]:
        if "Count including submodules" in raw:
            listing += 1
            continue
        m = re.match(r"^\s*(\d+)\s+([\d.]+(?:E[+-]\d+)?|-)\s+(\S+)$", raw)
        if not m or marker not in m.group(3):
            continue
        unit = m.group(3).split("$" + design + ".")[1].split(".")[0]
        entry = units.setdefault(unit, [0, "-", 0])
        if listing == 1:
            entry[0] += int(m.group(1))
        elif m.group(3).endswith(marker + unit[2:]):
            entry[1] = m.group(2)
    block = None
    for line in lines:
        h = re.match(r"^=== (.+) ===$", line.strip())
        if h:
            block = h.group(1)
            continue
        m = COUNT.match(line.strip())
        if block and m and MACRO.match(m.group(3)) and "$" + design + ".u_" in block:
            unit = block.split("$" + design + ".")[1].split(".")[0]
            if unit in units:
                units[unit][2] += int(m.group(1))
    return cells, area, macros, units


def sections(path):
    found = OrderedDict()
    name = None
    for line in open(path).read().splitlines():
        if line.startswith("section "):
            name = line.split()[1]
            found[name] = []
        elif name:
            found[name].append(line)
    need = ["setup_paths", "setup_endpoints", "summary", "end"]
    # a run with the repair step must carry the second set of reports too
    if "repair" in found:
        need += ["repaired_setup_paths", "repaired_setup_endpoints", "repaired_summary"]
    for name in need:
        if name not in found:
            fail(f"{path}: section {name} missing")
    return found


def group_name(endpoint):
    # register bits and macro pins of one array are one group
    base = re.sub(r"\[\d+\]", "", endpoint)
    base = re.sub(r"\$_[A-Z0-9_]+_?(/\w+)?$", "", base)
    base = re.sub(r"/g_macros\..*$", "/<ram>", base)
    return base


def parse_sta(path, prefix=""):
    sec = sections(path)
    wns = tns = None
    for line in sec[prefix + "summary"]:
        m = re.match(r"^worst slack(?: max)? (-?[\d.]+)$", line.strip())
        if m:
            wns = float(m.group(1))
            continue
        m = re.match(r"^tns(?: max)? (-?[\d.]+)$", line.strip())
        if m:
            tns = float(m.group(1))
            continue
        if line.strip():
            fail(f"{path}: cannot parse summary line '{line}'")
    if wns is None or tns is None:
        fail(f"{path}: no worst slack or total negative slack")
    groups = OrderedDict()
    worst_by_unit = {}
    failing = 0
    for line in sec[prefix + "setup_endpoints"]:
        s = line.strip()
        if not s or s.startswith(("max_delay/setup", "Required", "Endpoint", "---", "Delay")):
            continue
        m = ENDPOINT.match(s)
        if not m:
            fail(f"{path}: cannot parse endpoint line '{s}'")
        slack = float(m.group(5))
        unit = m.group(1).split("/")[0] if "/" in m.group(1) else "(ports)"
        worst_by_unit[unit] = min(slack, worst_by_unit.get(unit, slack))
        if slack < 0:
            failing += 1
            g = group_name(m.group(1))
            if g not in groups or slack < groups[g][0]:
                groups[g] = (slack, groups.get(g, (0, 0))[1] + 1)
            else:
                groups[g] = (groups[g][0], groups[g][1] + 1)
    start = re.search(r"^Startpoint: (\S+)", "\n".join(sec[prefix + "setup_paths"]), re.M)
    if wns < 0 and not start:
        fail(f"{path}: no worst path")
    return wns, tns, failing, groups, start.group(1) if start else "-", worst_by_unit


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--design", required=True)
    ap.add_argument("--stat", required=True)
    ap.add_argument("--sta", required=True)
    ap.add_argument("--summary", required=True)
    a = ap.parse_args()
    cells, area, macros, units = parse_stat(a.stat, a.design)
    wns, tns, failing, groups, start, worst_by_unit = parse_sta(a.sta)
    out = [f"synth {a.design}: cells {cells}, macros {sum(macros.values())}, "
           f"area {area:.1f} um2, wns {wns:.1f} ps, tns {tns:.1f} ps, "
           f"failing endpoints {failing}"]
    for name, count in macros.items():
        out.append(f"  macro {name} x {count}")
    for unit, (ucells, uarea, umacros) in units.items():
        slack = worst_by_unit.get(unit)
        shown = f"{slack:.1f} ps" if slack is not None else "beyond the endpoint list"
        out.append(f"  unit {unit}: cells {ucells}, macros {umacros}, area {uarea} um2, "
                   f"worst slack {shown}")
    for name, (slack, count) in sorted(groups.items(), key=lambda kv: kv[1][0])[:25]:
        out.append(f"  fails {slack:8.1f} ps  {count:5d} endpoints  {name}")
    if wns < 0:
        out.append(f"  worst path starts at {start}")
    if "repair" in sections(a.sta):
        note = [l.strip() for l in sections(a.sta)["repair"] if l.startswith("cells before")]
        m = re.match(r"^cells before (\d+) after (\d+)$", note[0]) if note else None
        if not m:
            fail(f"{a.sta}: cannot parse the repair section")
        rwns, rtns, rfailing, rgroups, rstart, _ = parse_sta(a.sta, "repaired_")
        out.append(f"after repair_design: cells {m.group(2)} (from {m.group(1)}), "
                   f"wns {rwns:.1f} ps, tns {rtns:.1f} ps, failing endpoints {rfailing}")
        for name, (slack, count) in sorted(rgroups.items(), key=lambda kv: kv[1][0])[:25]:
            out.append(f"  fails {slack:8.1f} ps  {count:5d} endpoints  {name}")
        if rwns < 0:
            out.append(f"  worst path starts at {rstart}")
    text = "\n".join(out)
    print(text)
    open(a.summary, "w").write(text + "\n")


if __name__ == "__main__":
    main()
