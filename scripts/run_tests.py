#!/usr/bin/env python3
"""Run test make targets in parallel and summarise their RESULT lines."""
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

RESULT = re.compile(r"^RESULT (\S+) (PASS|FAIL)\b ?(.*)$")
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$")


def load_known(path):
    known = {}
    if os.path.exists(path):
        for line in open(path):
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def run_target(target, log_dir):
    log = os.path.join(log_dir, target + ".log")
    with open(log, "w") as out:
        proc = subprocess.run(["make", "--no-print-directory", target],
                              stdout=out, stderr=subprocess.STDOUT)
    results = []
    summary = None
    with open(log) as text:
        for line in text:
            match = RESULT.match(line.rstrip("\n"))
            if match:
                results.append(match.groups())
            plain = SUMMARY.match(line.strip())
            if plain:
                summary = plain.groups()
    # a target that only prints the plain closing line counts as one test
    if not results and summary:
        verdict = "PASS" if int(summary[1]) == 0 and proc.returncode == 0 else "FAIL"
        results.append((target, verdict, f"{summary[0]} passed, {summary[1]} failed"))
    return target, proc.returncode, results, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--known", default="dv/tests/known_failures.txt")
    parser.add_argument("targets", nargs="+")
    args = parser.parse_args()

    log_dir = os.path.join("build", "logs")
    os.makedirs(log_dir, exist_ok=True)
    known = load_known(args.known)

    passed, failed, known_failed = [], [], []
    workers = max(1, min(args.jobs // 2, len(args.targets)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        for target, code, results, log in pool.map(lambda t: run_target(t, log_dir), args.targets):
            if not results:
                failed.append((target, f"no test ran (exit {code}), see {log}"))
                continue
            for name, verdict, reason in results:
                if verdict == "PASS":
                    passed.append(name)
                elif name in known:
                    known_failed.append((name, known[name]))
                else:
                    failed.append((name, reason))
            if code != 0 and all(v == "PASS" for _, v, _ in results):
                failed.append((target, f"exit {code} after passing tests, see {log}"))

    for name, reason in failed:
        print(f"FAILED {name}: {reason}")
    for name, reason in known_failed:
        print(f"KNOWN {name}: {reason}")
    for name in known:
        if name in passed:
            print(f"NOTE {name} is listed as known-failing but passed")
    print(f"known failures: {len(known_failed)}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
