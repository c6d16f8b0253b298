#!/usr/bin/env python3
"""Pass criteria of make pnr, read from the flow's reports: routing, DRC and slack at both corners."""
import argparse
import glob
import json
import os
import re
import subprocess
import sys


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--design", required=True)
    ap.add_argument("--work", required=True)
    args = ap.parse_args()

    failures = []
    logs = glob.glob(os.path.join(args.work, "logs", "*", "*", "*"))
    results = glob.glob(os.path.join(args.work, "results", "*", "*", "*"))
    if not logs or not results:
        print(f"pnr: {args.design} FAIL, no flow logs or results in {args.work}")
        return 1
    logs, results = logs[0], results[0]

    # Routing: every net routed and no DRC violation left by the detailed router
    try:
        route = json.load(open(os.path.join(logs, "5_2_route.json")))
        final = json.load(open(os.path.join(logs, "6_report.json")))
    except (OSError, ValueError) as error:
        print(f"pnr: {args.design} FAIL, metrics not readable: {error}")
        return 1
    drc = route.get("detailedroute__route__drc_errors")
    if drc is None:
        failures.append("no DRC count in 5_2_route.json")
    elif int(drc) != 0:
        failures.append(f"{drc} DRC violations after detailed routing")

    # Every signal net with two or more pins has a wire in the final database
    env = dict(os.environ, RESULTS=results, DESIGN_NAME=args.design)
    nets_log = os.path.join(args.work, "nets_signoff.log")
    with open(nets_log, "w") as out:
        subprocess.call(["openroad", "-exit", "-no_init", "-no_splash",
                         os.path.join(os.path.dirname(__file__), "pnr_nets.tcl")],
                        stdout=out, stderr=subprocess.STDOUT, env=env)
    found = re.findall(r"^unrouted nets (\d+)$", open(nets_log, errors="replace").read(), re.M)
    unrouted = int(found[-1]) if found else None
    if unrouted is None:
        failures.append(f"no unrouted-net count in {nets_log}")
    elif unrouted != 0:
        failures.append(f"{unrouted} nets not routed")

    # Timing at both corners on the extracted parasitics
    sta_log = os.path.join(args.work, "sta_signoff.log")
    with open(sta_log, "w") as out:
        code = subprocess.call(["sta", "-exit", "-no_init", "-no_splash",
                                os.path.join(os.path.dirname(__file__), "pnr_sta.tcl")],
                               stdout=out, stderr=subprocess.STDOUT, env=env)
    if code != 0:
        failures.append(f"signoff STA failed, see {sta_log}")
    # the first endpoint row after each section header is the worst one
    slack = {}
    section = None
    for line in open(sta_log, errors="replace"):
        line = line.strip()
        if line.startswith("section "):
            words = line.split()
            section = (words[1], words[2]) if len(words) == 3 else None
            continue
        match = re.match(r"\S+ \(\w+\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$", line)
        if not match:
            match = re.match(r"\S+\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$", line)
        if match and section and section not in slack:
            slack[section] = float(match.group(3))
    for corner in ("WC", "BC"):
        for kind in ("setup", "hold"):
            value = slack.get((corner, kind))
            if value is None:
                failures.append(f"no {kind} slack at {corner} in {sta_log}")
            elif value < 0:
                failures.append(f"{kind} slack {value:.1f} ps at {corner}")

    cells = final.get("finish__design__instance__count__stdcell")
    area = final.get("finish__design__instance__area")
    figures = ", ".join(f"{c} {k} {slack[(c, k)]:.1f} ps" for c in ("WC", "BC")
                        for k in ("setup", "hold") if (c, k) in slack)
    print(f"pnr: {args.design} cells {cells} area {area} um2, DRC {drc}, unrouted {unrouted}, {figures}")
    for failure in failures:
        print(f"pnr: {args.design} FAIL, {failure}")
    if not failures:
        print(f"pnr: {args.design} PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
