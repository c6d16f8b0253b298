#!/usr/bin/env python3
"""Line and branch coverage of the top-level tests, merged with verilator_coverage."""
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
from collections import defaultdict

# Coverage points left out of the figures: (path regex, point comment regex, reason).
# Every entry needs a written reason.
EXCLUSIONS = []

TARGET_PERCENT = 90.0


def read_list(path):
    rows = []
    with open(path) as f:
        for line in f:
            line = line.strip()
            if line and not line.startswith("#"):
                rows.append(line.split())
    return rows


def run_test(sim_bin, sim_dir, words):
    name = words[0]
    log = os.path.join(sim_dir, "logs", name + ".log")
    dat = os.path.join(sim_dir, "dat", name + ".dat")
    cmd = [sim_bin, "--test", name] + words[1:] + [
        "+verilator+rand+reset+2", "+verilator+coverage+file+" + dat]
    with open(log, "w") as out:
        rc = subprocess.call(cmd, stdout=out, stderr=subprocess.STDOUT)
    with open(log) as f:
        text = f.read()
    passed = re.search(r"^RESULT \S+ PASS", text, re.M) is not None
    return name, rc, passed, log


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


def excluded(path, comment):
    for path_re, comment_re, _reason in EXCLUSIONS:
        if re.search(path_re, path) and re.search(comment_re, comment):
            return True
    return False


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--sim-dir", required=True)
    ap.add_argument("--top-list", default="dv/tests/cases/top.list")
    ap.add_argument("--known", default="dv/tests/known_failures.txt")
    ap.add_argument("--tests", default="",
                    help="space-separated test names, a subset of the top list")
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--sim-jobs", type=int, default=2)
    ap.add_argument("--no-build", action="store_true",
                    help="measure the harness already built in --sim-dir")
    args = ap.parse_args()

    sim_dir = args.sim_dir
    sim_bin = os.path.join(sim_dir, "bressay_sim")
    os.makedirs(os.path.join(sim_dir, "logs"), exist_ok=True)
    os.makedirs(os.path.join(sim_dir, "dat"), exist_ok=True)

    # Build: the make sim recipe with line coverage added
    rc = 0 if args.no_build else subprocess.call(["make", "--no-print-directory", "-f", "dv/sim/sim.mk",
                          "SIM_DIR=" + sim_dir, "SIM_JOBS=%d" % args.sim_jobs,
                          "VERILATOR=verilator --coverage-line", "sim"])
    if rc != 0 or not os.path.exists(sim_bin):
        print("coverage: FAIL, no harness built")
        return 1

    # Tests: the top list less the known failures
    known = {row[0].split("/", 1)[-1] for row in read_list(args.known)}
    tests = [row for row in read_list(args.top_list) if row[0] not in known]
    if args.tests:
        wanted = args.tests.split()
        missing = [t for t in wanted if t not in {row[0] for row in tests}]
        if missing:
            print("coverage: FAIL, not in the passing top list: " + " ".join(missing))
            return 1
        tests = [row for row in tests if row[0] in wanted]
    print("coverage: running %d tests: %s" % (len(tests), " ".join(r[0] for r in tests)))

    for old in os.listdir(os.path.join(sim_dir, "dat")):
        os.remove(os.path.join(sim_dir, "dat", old))

    failed = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for name, rc, passed, log in pool.map(
                lambda row: run_test(sim_bin, sim_dir, row), tests):
            state = "PASS" if rc == 0 and passed else "FAIL"
            print("RESULT top/%s %s" % (name, state))
            if state != "PASS":
                failed.append("%s (exit %d, see %s)" % (name, rc, log))

    # Merge
    dats = sorted(os.path.join(sim_dir, "dat", d) for d in os.listdir(os.path.join(sim_dir, "dat")))
    merged = os.path.join(sim_dir, "coverage.dat")
    if not dats or subprocess.call(["verilator_coverage", "--write", merged] + dats) != 0:
        print("coverage: FAIL, no coverage data to merge")
        return 1

    # Points per source location: one instance hitting a point covers it
    points = {}
    for keys, count in parse_dat(merged):
        path = os.path.relpath(keys.get("f", ""))
        if not path.startswith("rtl/"):
            continue
        comment = keys.get("o", "")
        if excluded(path, comment):
            continue
        key = (path, keys.get("l"), keys.get("n"), keys.get("S"), comment)
        points[key] = points.get(key, 0) + count

    per_unit = defaultdict(lambda: [0, 0])
    for (path, *_rest), count in points.items():
        unit = path.split("/")[1]
        per_unit[unit][1] += 1
        per_unit[unit][0] += 1 if count else 0
    if not per_unit:
        print("coverage: FAIL, no RTL coverage point found")
        return 1

    print("%-10s %8s %8s %8s" % ("unit", "hit", "points", "percent"))
    total_hit = total = 0
    for unit in sorted(per_unit):
        hit, count = per_unit[unit]
        total_hit += hit
        total += count
        print("%-10s %8d %8d %7.1f%%" % (unit, hit, count, 100.0 * hit / count))
    percent = 100.0 * total_hit / total
    print("%-10s %8d %8d %7.1f%%" % ("total", total_hit, total, percent))

    status = 0
    if failed:
        print("coverage: FAIL, runs that did not pass: " + ", ".join(failed))
        status = 1
    if percent < TARGET_PERCENT:
        print("coverage: FAIL, total %.1f%% is below %.0f%%" % (percent, TARGET_PERCENT))
        status = 1
    if status == 0:
        print("coverage: total %.1f%%, at or above %.0f%%" % (percent, TARGET_PERCENT))
    return status


if __name__ == "__main__":
    sys.exit(main())
