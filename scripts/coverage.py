#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the top-level tests, merged with verilator_coverage."""
import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET_PERCENT = 90.0

# Verilator line-coverage comments that mark one arm of a decision
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond", "ternary", "default"}

# Cover checkers below a unit's own checker are reported with that unit
CHECKER_UNIT = {
    "rpool": "cmd_in",
    "alloc_pad": "alloc",
    "alloc_mj": "alloc",
    "dieq": "sched",
    "replay": "jrnl",
    "rpl_walk": "jrnl",
    "formal_mapc": "mapc",
    "formal_cfg": "cfg",
    "take": "sbt",
}


def read_list(path):
    rows = []
    with open(path) as f:
        for line in f:
            line = line.strip()
            if line and not line.startswith("#"):
                rows.append(line.split())
    return rows


def read_exclusions(path):
    """Rows 'line | file | source regex | reason' and 'cover | unit.point | reason'."""
    lines, covers, errors = [], [], []
    if not os.path.exists(path):
        return lines, covers, ["exclusion file %s not found" % path]
    with open(path) as f:
        for number, text in enumerate(f, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split(" | ")]
            where = "%s:%d" % (path, number)
            if fields[0] == "line" and len(fields) == 4 and fields[3]:
                lines.append({"file": fields[1], "regex": re.compile(fields[2]),
                              "reason": fields[3], "where": where, "used": 0})
            elif fields[0] == "cover" and len(fields) == 3 and fields[2]:
                covers.append({"point": fields[1], "reason": fields[2], "where": where, "used": 0})
            else:
                errors.append("%s: not 'line | file | regex | reason' or 'cover | point | reason'"
                              % where)
    return lines, covers, errors


def parse_dat(path):
    """Yield (keys, count) for each point of a Verilator coverage file."""
    with open(path, encoding="latin-1") as f:
        for line in f:
            if not line.startswith("C '"):
                continue
            body, count = line[3:].rstrip("\n").rsplit("' ", 1)
            keys = {}
            for field in body.split("\x01"):
                if "\x02" in field:
                    k, v = field.split("\x02", 1)
                    keys[k] = v
            yield keys, int(count)


class Sources:
    """Source lines as the harness was built, from the copy taken at build time if there is one."""

    def __init__(self, root):
        self.root = root
        self.cache = {}

    def line(self, path, number):
        if path not in self.cache:
            try:
                with open(os.path.join(self.root, path)) as f:
                    self.cache[path] = f.read().split("\n")
            except OSError:
                self.cache[path] = []
        text = self.cache[path]
        return text[number - 1] if 0 < number <= len(text) else ""


def cover_name(keys):
    """Unit and name of a cover point: bft_cover_gc_check.c_lost gives ('gc', 'c_lost')."""
    module = keys.get("page", "").split("/", 1)[-1]
    label = keys.get("o", "") or "line%s" % keys.get("l", "?")
    match = re.match(r"bft_(?:cover_)?(\w+)_check$", module)
    if match:
        unit = CHECKER_UNIT.get(match.group(1), match.group(1))
        return unit, "%s.%s" % (match.group(1), label)
    return "other", "%s.%s" % (module, label)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--sim-dir", required=True)
    ap.add_argument("--top-list", default="dv/tests/cases/top.list")
    ap.add_argument("--known", default="dv/tests/cases/top_known.list")
    ap.add_argument("--exclusions", default="dv/tests/cases/coverage_exclusions.txt")
    args = ap.parse_args()

    sim_dir = args.sim_dir
    dat_dir = os.path.join(sim_dir, "dat")
    snapshot = os.path.join(sim_dir, "src")

    line_excl, cover_excl, errors = read_exclusions(args.exclusions)
    if errors:
        for error in errors:
            print("coverage: FAIL, " + error)
        return 1

    # The verdicts of the last top-list run; every test of the list less the known failures must
    # have passed, and only the passing tests' coverage files are merged
    results_path = os.path.join(sim_dir, "top_results.txt")
    if not os.path.exists(results_path):
        print("coverage: FAIL, %s not found: run make test or make test-top first" % results_path)
        return 1
    verdicts = {row[0]: row[1] for row in read_list(results_path)}
    known = {row[0].split("/", 1)[-1] for row in read_list(args.known)}
    failed = []
    wanted = []
    for row in read_list(args.top_list):
        name = row[0]
        if name in known:
            continue
        if verdicts.get(name) != "PASS":
            failed.append("%s (%s)" % (name, verdicts.get(name, "did not run")))
        else:
            wanted.append(name)
    print("coverage: %d passing tests of the top list, %d known failures left out" % (
        len(wanted), len(known)))

    # Merge
    dats = []
    if os.path.isdir(dat_dir):
        dats = sorted(os.path.join(dat_dir, d) for d in os.listdir(dat_dir)
                      if d.split(".dat", 1)[0] in wanted)
    missing = sorted(set(wanted) - {os.path.basename(d).split(".dat", 1)[0] for d in dats})
    if missing:
        print("coverage: FAIL, no coverage file for " + " ".join(missing) +
              " (was the harness built with SIM_COV=1?)")
        return 1
    merged = os.path.join(sim_dir, "coverage.dat")
    if not dats or subprocess.call(["verilator_coverage", "--write", merged] + dats) != 0:
        print("coverage: FAIL, no coverage data to merge")
        return 1

    # Points per source location and per cover point: one instance hitting a point covers it
    if not os.path.isdir(snapshot):
        print("coverage: FAIL, no copy of the built RTL in %s" % snapshot)
        return 1
    sources = Sources(snapshot)
    points = {}
    covers = {}
    excluded_points = defaultdict(int)
    for keys, count in parse_dat(merged):
        if keys.get("t") == "user":
            unit, name = cover_name(keys)
            covers.setdefault((unit, name), 0)
            covers[(unit, name)] += count
            continue
        path = os.path.relpath(keys.get("f", ""))
        if not path.startswith("rtl/"):
            continue
        comment = keys.get("o", "")
        number = int(keys.get("l", "0"))
        key = (path, number, keys.get("n"), keys.get("S"), comment)
        rule = next((r for r in line_excl if r["file"] == path and
                     r["regex"].search(sources.line(path, number))), None)
        if rule is not None:
            if key not in points and key not in excluded_points:
                rule["used"] += 1
            excluded_points[key] += count
            continue
        points[key] = points.get(key, 0) + count

    # Line and branch figures per unit folder
    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _number, _col, _span, comment), count in points.items():
        row = per_unit[path.split("/")[1]]
        branch = comment.split("_")[0] in BRANCH_KINDS
        row[2 if branch else 0] += 1 if count else 0
        row[3 if branch else 1] += 1
    if not per_unit:
        print("coverage: FAIL, no RTL coverage point found")
        return 1

    def pct(hit, count):
        return "%7.1f%%" % (100.0 * hit / count) if count else "      -"

    print()
    print("%-10s %8s %8s %8s %8s %8s %8s" % ("unit", "lines", "of", "branches", "of",
                                            "hit", "percent"))
    total = [0, 0, 0, 0]
    for unit in sorted(per_unit):
        row = per_unit[unit]
        total = [a + b for a, b in zip(total, row)]
        print("%-10s %8d %8d %8d %8d %8d %s" % (unit, row[0], row[1], row[2], row[3],
                                                 row[0] + row[2], pct(row[0] + row[2],
                                                                      row[1] + row[3])))
    percent = 100.0 * (total[0] + total[2]) / (total[1] + total[3])
    print("%-10s %8d %8d %8d %8d %8d %7.1f%%" % ("total", total[0], total[1], total[2], total[3],
                                                 total[0] + total[2], percent))
    print("lines %s, branches %s; %d points excluded by %d rules" % (
        pct(total[0], total[1]).strip(), pct(total[2], total[3]).strip(),
        len(excluded_points), len(line_excl)))

    # Every point missed, with its source line, for the exclusion review
    missed_path = os.path.join(sim_dir, "coverage_missed.txt")
    with open(missed_path, "w") as out:
        for (path, number, _col, _span, comment), count in sorted(points.items()):
            if not count:
                out.write("%s:%d %s | %s\n" % (path, number, comment,
                                               sources.line(path, number).strip()))
    print("points missed: %s" % missed_path)

    # Cover points
    print()
    print("%-8s %-44s %10s" % ("unit", "cover point", "hits"))
    cover_missed = []
    for (unit, name) in sorted(covers):
        count = covers[(unit, name)]
        rule = next((r for r in cover_excl if r["point"] == name), None)
        note = ""
        if rule is not None:
            rule["used"] += 1
            note = "  excluded: " + rule["reason"]
        elif count == 0:
            cover_missed.append(name)
            note = "  MISSED"
        print("%-8s %-44s %10d%s" % (unit, name, count, note))
    hit = sum(1 for c in covers.values() if c)
    print("cover points: %d hit of %d, %d excluded, %d missed" % (
        hit, len(covers), sum(1 for r in cover_excl if r["used"]), len(cover_missed)))

    status = 0
    reached = sorted({"%s:%d" % (key[0], key[1]) for key, count in excluded_points.items() if count})
    if reached:
        print("coverage: FAIL, excluded as unreachable but hit: " + ", ".join(reached))
        status = 1
    stale = [r["where"] for r in line_excl + cover_excl if not r["used"]]
    if stale:
        print("coverage: FAIL, exclusions that match no point: " + ", ".join(stale))
        status = 1
    if not covers:
        print("coverage: FAIL, no cover point found (was the harness built with --coverage-user?)")
        status = 1
    if cover_missed:
        print("coverage: FAIL, cover points never hit: " + " ".join(cover_missed))
        status = 1
    if failed:
        print("coverage: FAIL, runs that did not pass: " + ", ".join(failed))
        status = 1
    if percent < TARGET_PERCENT:
        print("coverage: FAIL, total %.1f%% is below %.0f%%" % (percent, TARGET_PERCENT))
        status = 1
    if status == 0:
        print("coverage: total %.1f%%, at or above %.0f%%, every cover point hit" % (
            percent, TARGET_PERCENT))
    return status


if __name__ == "__main__":
    sys.exit(main())
