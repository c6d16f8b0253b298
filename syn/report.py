#!/usr/bin/env python3
"""Summarize a synthesis run from the Yosys statistics and the OpenSTA log."""
import argparse
import json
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
            if line.startswith(("Chip area", "of which used for sequential", "Area for cell type")):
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


def unit_of(pin, instances):
    # the first level of the stitched netlist is the unit instance
    if "/" not in pin:
        return "port"
    head = pin.split("/")[0]
    return instances.get(head, "glue")


def units_along(path, instances):
    # the units a path passes through, in order, without the glue and ports
    along = []
    for pin in [path["start"]] + path["pins"] + [path["end"]]:
        unit = unit_of(pin, instances)
        if unit not in ("glue", "port") and (not along or along[-1] != unit):
            along.append(unit)
    return along


def parse_paths(lines, path):
    """Full path reports: start, end, slack and the pins each passes."""
    paths, cur = [], None
    for line in lines:
        s = line.strip()
        m = re.match(r"^Startpoint: (\S+)", s)
        if m:
            cur = {"start": m.group(1), "end": None, "slack": None, "pins": []}
            paths.append(cur)
            continue
        if cur is None:
            continue
        m = re.match(r"^Endpoint: (\S+)", s)
        if m:
            cur["end"] = m.group(1)
            continue
        m = re.match(r"^(-?[\d.]+)\s+slack \((VIOLATED|MET)\)$", s)
        if m:
            cur["slack"] = float(m.group(1))
            continue
        m = re.match(r"^.*\s[v^]\s(\S+) \((\S+)\)$", s)
        if m and cur["slack"] is None:
            cur["pins"].append(m.group(1))
    for p in paths:
        if p["end"] is None or p["slack"] is None or not p["pins"]:
            fail(f"{path}: incomplete path report from {p['start']}")
    return paths


def fmt_time(seconds):
    return f"{seconds / 60:.1f} min"


def schedule(durations, slots):
    # longest first onto the earliest free slot, as syn/bottomup.py starts them
    free = [0.0] * slots
    for d in sorted(durations, reverse=True):
        free[free.index(min(free))] += d
    return max(free)


def report_manifest(manifest, summary, crossings):
    man = json.load(open(manifest))
    top = man["top"]
    instances = {u["instance"]: u["module"] for u in man["units"]}
    out = []
    unit_lines = []
    cells = macros = 0
    area = 0.0
    for u in man["units"]:
        ucells, uarea, umacros, _ = parse_stat(u["stat"], u["module"])
        wns, tns, failing, _, _, _ = parse_sta(u["sta"])
        cells += ucells
        area += uarea
        macros += sum(umacros.values())
        run = u["synth"]
        how = "netlist reused" if run.get("cached") else "synthesized"
        unit_lines.append(
            f"  unit {u['module']} ({u['instance']}): cells {ucells}, macros {sum(umacros.values())}, "
            f"area {uarea:.1f} um2, worst slack {wns:.1f} ps, tns {tns:.1f} ps, "
            f"failing endpoints {failing}; synthesis {fmt_time(run['wall_s'])} "
            f"({fmt_time(run.get('cpu_s', run['wall_s']))} CPU), "
            f"peak {run['peak_mb']} MB ({how}), timing {u['timing']['wall_s']:.0f} s")
    gcells, garea, gmacros, _ = parse_stat(man["glue"]["stat"], top)
    # the glue count includes one black box per unit instance
    boxes = re.findall(r"^\s*(\d+)\s+-\s+bft_\w+$", open(man["glue"]["stat"]).read(), re.M)
    gcells -= sum(int(n) for n in boxes)
    cells += gcells
    area += garea

    sec = sections(man["sta"])
    # every unit must be bound to its netlist in a whole-design run
    boxes = re.findall(r"module (\S+) not found", open(man["sta"]).read())
    if boxes and not man["partial"]:
        fail(f"{man['sta']}: no netlist for {' '.join(boxes)}")
    for name in ("violations", "failing_paths"):
        if name not in sec:
            fail(f"{man['sta']}: section {name} missing")
    wns, tns, _, groups, _, worst_by_unit = parse_sta(man["sta"])
    count = [l for l in sec["violations"] if l.startswith("failing endpoints ")]
    m = re.match(r"^failing endpoints (\d+)$", count[0]) if count else None
    if not m:
        fail(f"{man['sta']}: cannot parse the violation count")
    failing = int(m.group(1))
    rows = [p for p in parse_paths(sec["failing_paths"], man["sta"]) if p["slack"] < 0]
    if len(rows) != failing:
        fail(f"{man['sta']}: {failing} failing endpoints but {len(rows)} failing paths listed")
    worst = parse_paths(sec["setup_paths"], man["sta"])
    if wns < 0 and not worst:
        fail(f"{man['sta']}: no worst path")

    kind = "partial stitch" if man["partial"] else "bottom-up"
    out.append(f"synth {top} ({kind}, {len(man['units'])} units): cells {cells}, macros {macros}, "
               f"area {area:.1f} um2, wns {wns:.1f} ps, tns {tns:.1f} ps, failing endpoints {failing}")
    out.append(f"  run: {fmt_time(man['wall_s'])} wall on {man['jobs']} parallel runs, "
               f"glue synthesis {fmt_time(man['glue']['synth']['wall_s'])}, "
               f"whole-design timing {fmt_time(man['timing']['wall_s'])}, "
               f"peak {man['timing']['peak_mb']} MB")
    # A run without cached netlists on 2, 4 and 8 free cores, scheduled from
    # the CPU times of the runs. Wall times depend on the machine's load.
    def cpu(run):
        return run.get("cpu_s", run["wall_s"])
    runs = [cpu(u["synth"]) + cpu(u["timing"]) for u in man["units"]]
    runs.append(cpu(man["glue"]["synth"]))
    tail = cpu(man["timing"])
    out.append("  cold run estimate from CPU times: " + ", ".join(
        f"{fmt_time(schedule(runs, n) + tail)} on {n} cores" for n in (2, 4, 8)))
    out.append(f"  glue {top}: cells {gcells}, area {garea:.1f} um2")
    out += unit_lines
    for inst, module in instances.items():
        slack = worst_by_unit.get(inst)
        shown = f"{slack:.1f} ps" if slack is not None else "beyond the endpoint list"
        ending = sum(1 for p in rows if unit_of(p["end"], instances) == module)
        out.append(f"  in the design, {module}: worst slack of paths ending in {inst} {shown}, "
                   f"failing endpoints {ending}")
    for i, p in enumerate(worst, 1):
        start, end = unit_of(p["start"], instances), unit_of(p["end"], instances)
        out.append(f"  path {i}: {p['slack']:.1f} ps from {start} {p['start']} to {end} {p['end']}"
                   f" through {' > '.join(units_along(p, instances)) or 'glue only'}")
    # a path crosses units when its pins lie in two or more of them
    cross = [p for p in rows if len(set(units_along(p, instances))) > 1]
    chains = OrderedDict()
    for p in sorted(cross, key=lambda p: p["slack"]):
        key = " > ".join(units_along(p, instances))
        if key not in chains:
            chains[key] = [p["slack"], 0, p["start"], p["end"]]
        chains[key][1] += 1
    out.append(f"  cross-unit failing paths: {len(cross)} endpoints on {len(chains)} unit chains")
    for key, (sl, n, s, e) in chains.items():
        out.append(f"  cross {sl:8.1f} ps {n:6d} endpoints  {key}: worst {s} -> {e}")
    for name, (slack, n) in sorted(groups.items(), key=lambda kv: kv[1][0])[:25]:
        out.append(f"  fails {slack:8.1f} ps  {n:5d} endpoints  {name}")
    text = "\n".join(out)
    print(text)
    open(summary, "w").write(text + "\n")
    with open(crossings, "w") as f:
        for p in sorted(cross, key=lambda p: p["slack"]):
            f.write(f"{p['slack']:.1f} {unit_of(p['start'], instances)} {p['start']} "
                    f"{unit_of(p['end'], instances)} {p['end']} "
                    f"{'>'.join(units_along(p, instances))}\n")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--design")
    ap.add_argument("--stat")
    ap.add_argument("--sta")
    ap.add_argument("--summary", required=True)
    ap.add_argument("--manifest", help="the bottom-up run of syn/bottomup.py")
    ap.add_argument("--crossings", help="with --manifest: every failing cross-unit path")
    a = ap.parse_args()
    if a.manifest:
        report_manifest(a.manifest, a.summary, a.crossings or a.summary + ".cross")
        return
    if not (a.design and a.stat and a.sta):
        fail("--design, --stat and --sta are needed without --manifest")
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
