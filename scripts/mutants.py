#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw: pick lines with shuf across the named units and give each the first
operator of a fixed list that applies to it; new rows are appended to the
table, existing rows are never changed.
run: apply each active mutant to a copy of the repository and run its test;
the mutant is killed when the test reports a failure or its watchdog fires.
A test is a make target, or a unit target and one of its tests as in
unit-mapc:same_row, which runs make unit-mapc UNIT_TEST=same_row.
check: report every active row whose old text is not its file line, with the
lines that hold that text now; --fix moves such a row to the nearest of them.
"""
import argparse
import concurrent.futures
import csv
import ctypes
import os
import random
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading

TABLE = "dv/mutants/mutants.tsv"
TEST_FOR = {"wbuf": "unit-wbuf_alloc", "alloc": "unit-wbuf_alloc", "ddr_arb": "unit-mapc"}
TIMEOUT_S = 1800
PR_SET_CHILD_SUBREAPER = 36
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "active"]

# Fixed operator list, tried in order from a random start for each line
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("drop_not", r"!(?=[a-z_(])", ""),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("ge_to_gt", r">=", ">"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("plus_to_minus", r"\+ 1'b1", "- 1'b1"),
    ("minus_to_plus", r"- 1'b1", "+ 1'b1"),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|busy|full|empty|grant)\b")
SKIP = re.compile(r"^\s*(//|`|module|input|output|wire|reg|localparam|parameter|end|begin|\)|\.)")


def candidate_lines(path):
    lines = []
    for number, text in enumerate(open(path), 1):
        if SKIP.match(text) or "assert" in text or not text.strip():
            continue
        if any(re.search(pattern, text) for _, pattern, _ in OPERATORS):
            lines.append((number, text.rstrip("\n")))
    return lines


def load_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def save_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = load_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    pool = []
    for unit in args.units:
        for root, _, files in os.walk(os.path.join("rtl", unit)):
            for name in sorted(files):
                if name.endswith(".v"):
                    path = os.path.join(root, name)
                    pool += [(unit, path, n, t) for n, t in candidate_lines(path)]
    listing = "\n".join(f"{i}" for i in range(len(pool)))
    os.makedirs("build", exist_ok=True)
    source = os.path.join("build", "mutant_seed.bin")
    with open(source, "wb") as handle:
        handle.write(random.Random(args.seed).randbytes(1 << 16))
    picked = subprocess.run(["shuf", f"--random-source={source}"],
                            input=listing, capture_output=True, text=True, check=True)
    order = [int(x) for x in picked.stdout.split()]
    rng = random.Random(args.seed)
    wanted = {"control": args.count // 2, "data": args.count - args.count // 2}
    added = 0
    for index in order:
        unit, path, number, text = pool[index]
        kind = "control" if CONTROL.search(text) else "data"
        if wanted[kind] == 0 or (path, str(number)) in taken:
            continue
        start = rng.randrange(len(OPERATORS))
        for step in range(len(OPERATORS)):
            name, pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
            if re.search(pattern, text):
                new = re.sub(pattern, replacement, text, count=1)
                rows.append({"id": str(next_id), "unit": unit, "file": path, "line": str(number),
                             "kind": kind, "operator": name, "old": text.strip(),
                             "new": new.strip(), "test": args.test_for.get(unit, f"unit-{unit}"),
                             "active": "yes"})
                next_id += 1
                wanted[kind] -= 1
                added += 1
                taken.add((path, str(number)))
                break
        if added == args.count:
            break
    save_table(rows)
    print(f"drew {added} mutants into {TABLE}")


def make_command(test):
    target, _, only = test.partition(":")
    return ["make", "--no-print-directory", target] + ([f"UNIT_TEST={only}"] if only else [])


def run_one(row, base, name, env):
    copy = os.path.join(base, name)
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(".", copy, ignore=shutil.ignore_patterns("build", "build_*", ".git"))
    path = os.path.join(copy, row["file"])
    lines = open(path).read().split("\n")
    number = int(row["line"]) - 1
    if lines[number].strip() != row["old"]:
        shutil.rmtree(copy, ignore_errors=True)
        return row, "FAIL line changed since the draw"
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    # The test's output is read as it comes, and the run stops at its first failure, because one
    # failing check kills the mutant and the rest of the unit's tests would only cost time.
    proc = subprocess.Popen(make_command(row["test"]), cwd=copy, env=env,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            errors="replace", start_new_session=True)
    timer = threading.Timer(TIMEOUT_S, lambda: os.killpg(proc.pid, signal.SIGKILL))
    timer.start()
    output, stopped = [], None
    for line in proc.stdout:
        output.append(line)
        if re.search(r"Assertion failed in \S+|^RESULT \S+ FAIL", line):
            stopped = line
            os.killpg(proc.pid, signal.SIGKILL)
            break
    proc.stdout.close()
    code = proc.wait()
    timed_out = not timer.is_alive() and stopped is None and code == -signal.SIGKILL
    timer.cancel()
    shutil.rmtree(copy, ignore_errors=True)
    output = "".join(output)
    with open(os.path.join(base, f"{row['id']}.log"), "w") as log:
        log.write(output)
    if timed_out:
        return row, "FAIL wall-clock time-out, not a kill"
    # a bound assertion stops the simulation before any RESULT line
    assertion = re.search(r"Assertion failed in (\S+)", output)
    if assertion:
        return row, f"PASS killed by an assertion in {row['test']} ({assertion.group(1)})"
    if "RESULT " not in output:
        return row, "FAIL did not build or ran no test"
    failure = re.search(r"^RESULT (\S+) FAIL", output, re.M)
    if code != 0 or failure:
        return row, f"PASS killed by {row['test']}" + (f" ({failure.group(1)})" if failure else "")
    return row, f"FAIL survived {row['test']}"


def listed_rows(path):
    """Row ids in the first column of a Markdown table."""
    ids = set()
    if os.path.exists(path):
        for line in open(path):
            match = re.match(r"^\|\s*(\d+)\s*\|", line)
            if match:
                ids.add(match.group(1))
    return ids


def check(args):
    bad = 0
    rows = load_table()
    for row in rows:
        if row["active"] != "yes":
            continue
        if not os.path.exists(row["file"]):
            print(f"row {row['id']}: {row['file']} is gone")
            bad += 1
            continue
        lines = [text.strip() for text in open(row["file"]).read().split("\n")]
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1] == row["old"]:
            continue
        now = [n for n, text in enumerate(lines, 1) if text == row["old"]]
        if args.fix and now:
            nearest = min(now, key=lambda n: abs(n - number))
            print(f"row {row['id']}: {row['file']}:{number} moved to line {nearest}")
            row["line"] = str(nearest)
            continue
        print(f"row {row['id']}: {row['file']}:{number} differs, the text is on line(s) "
              f"{', '.join(str(n) for n in now) or 'none'}")
        bad += 1
    if args.fix:
        save_table(rows)
    print(f"mutants check: {bad} rows differ")
    return 1 if bad else 0


def reap_orphans():
    while True:
        try:
            os.waitpid(-1, 0)
        except ChildProcessError:
            break


def run(args):
    rows = [row for row in load_table() if row["active"] == "yes"]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if args.skip_units:
        for row in rows:
            if row["unit"] in args.skip_units:
                print(f"PENDING mutant/{row['id']}_{row['unit']} unit share not yet in CI")
        rows = [row for row in rows if row["unit"] not in args.skip_units]
    # proved rows are checked by make mutants-eqv, waived rows carry a reason
    equivalent = listed_rows("dv/mutants/equivalent.md")
    waived = listed_rows("dv/mutants/waivers.md")
    if len(waived) > 2:
        print(f"mutants: {len(waived)} waivers, at most two are allowed")
        return 1
    for row in rows:
        if row["id"] in equivalent:
            print(f"EQUIVALENT mutant/{row['id']}_{row['unit']} proved by make mutants-eqv")
        elif row["id"] in waived:
            print(f"WAIVED mutant/{row['id']}_{row['unit']} see dv/mutants/waivers.md")
    rows = [row for row in rows if row["id"] not in equivalent | waived]
    if not rows:
        print("mutants: 0 killed, 0 survived")
        return 0
    if not rows:
        print("mutants: table is empty")
        return 1
    base = os.path.abspath(os.path.join("build", "mutants"))
    os.makedirs(base, exist_ok=True)
    # A run stopped early leaves its simulator orphaned. Adopting orphans and reaping them at the
    # end puts their CPU time into ours, so that the CI stage time counts them too.
    ctypes.CDLL(None).prctl(PR_SET_CHILD_SUBREAPER, 1, 0, 0, 0)

    # The mutants of one test target run one after another in one copy named after the target, so
    # the generated model files keep their paths from one mutant to the next and ccache compiles
    # again only the few that the mutated line changed. A target with more rows than its share of
    # the jobs is split over several copies.
    env = dict(os.environ)
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_DIR=os.path.join(base, "ccache"))
    by_test = {}
    for row in rows:
        by_test.setdefault(row["test"].partition(":")[0], []).append(row)
    share = -(-len(rows) // args.jobs)
    chunks = []
    for test, members in by_test.items():
        for start in range(0, len(members), share):
            chunks.append((f"{test}.{start // share}", members[start:start + share]))
    chunks.sort(key=lambda chunk: -len(chunk[1]))
    print(f"mutants: {len(rows)} rows in {len(chunks)} copies on {args.jobs} jobs, "
          f"compiler cache {'ccache' if 'OBJCACHE' in env else 'none'}", flush=True)

    verdicts = []
    lock = threading.Lock()

    def cpu_seconds():
        usage = resource.getrusage(resource.RUSAGE_CHILDREN)
        return usage.ru_utime + usage.ru_stime

    # with one job the children's CPU time between two rows is that row's
    def run_chunk(chunk):
        name, members = chunk
        for row in members:
            before = cpu_seconds()
            row, verdict = run_one(row, base, name, env)
            if args.jobs == 1:
                reap_orphans()
                verdict += f", {cpu_seconds() - before:.0f} CPU seconds"
            with lock:
                verdicts.append(verdict)
                print(f"RESULT mutant/{row['id']}_{row['unit']} {verdict}", flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(run_chunk, chunks))
    killed = sum(1 for verdict in verdicts if verdict.startswith("PASS"))
    survived = len(rows) - killed
    reap_orphans()
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"mutants: {killed} killed, {survived} survived, "
          f"{(usage.ru_utime + usage.ru_stime) / 60:.1f} CPU minutes")
    return 0 if survived == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    parser_draw = sub.add_parser("draw")
    parser_draw.add_argument("--count", type=int, required=True)
    parser_draw.add_argument("--seed", type=int, default=1)
    parser_draw.add_argument("units", nargs="+")
    parser_run = sub.add_parser("run")
    parser_run.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser_run.add_argument("--skip-units", nargs="*", default=[])
    parser_run.add_argument("only", nargs="*")
    parser_check = sub.add_parser("check")
    parser_check.add_argument("--fix", action="store_true")
    args = parser.parse_args()
    if args.command == "check":
        return check(args)
    if args.command == "draw":
        args.test_for = TEST_FOR
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
