#!/usr/bin/env python3
"""Run the unit test targets and the top-level list on one pool of CPU slots and summarise them."""
import argparse
import os
import re
import subprocess
import sys
import threading
import time

RESULT = re.compile(r"^RESULT (\S+) (PASS|FAIL)\b ?(.*)$")
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$")


def read_rows(path):
    rows = []
    if os.path.exists(path):
        for line in open(path):
            line = line.strip()
            if line and not line.startswith("#"):
                rows.append(line.split())
    return rows


def load_known(general, top):
    known = {}
    for path, prefix in ((general, ""), (top, "top/")):
        if os.path.exists(path):
            for line in open(path):
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[prefix + name] = reason.strip()
    return known


def run_timed(cmd, out):
    """Run cmd to its end; its exit code and the CPU seconds of it and every child it waited for."""
    proc = subprocess.Popen(cmd, stdout=out, stderr=subprocess.STDOUT)
    _, status, usage = os.wait4(proc.pid, 0)
    return os.waitstatus_to_exitcode(status), usage.ru_utime + usage.ru_stime


class Slots:
    """CPU slots shared by builds and simulations; a job takes one or more."""

    def __init__(self, count):
        self.count = count
        self.free = count
        self.cond = threading.Condition()

    def take(self, want):
        want = min(want, self.count)
        with self.cond:
            while self.free < want:
                self.cond.wait()
            self.free -= want
        return want

    def give(self, got):
        with self.cond:
            self.free += got
            self.cond.notify_all()


class Run:
    def __init__(self, args):
        self.args = args
        self.slots = Slots(args.jobs)
        self.lock = threading.Lock()
        self.results = []   # (name, verdict, reason)
        self.problems = []  # (target, reason) for targets that ran no test or crashed
        self.times = []     # (name, cpu seconds) of the top-level tests
        self.unit_times = []  # (target, cpu seconds) of the make targets
        self.build_cpu = None
        self.log_dir = os.path.join(args.build, "logs")
        os.makedirs(self.log_dir, exist_ok=True)

    def note(self, text):
        with self.lock:
            print(text, flush=True)

    def make_target(self, target, weight):
        """A make target that builds and runs; its RESULT lines or its plain closing line count."""
        got = self.slots.take(weight)
        log = os.path.join(self.log_dir, target + ".log")
        start = time.time()
        try:
            with open(log, "w") as out:
                code, cpu = run_timed(["make", "--no-print-directory", target, "BUILD=" + self.args.build,
                                       "SIM_DIR=" + self.args.sim_dir], out)
        finally:
            self.slots.give(got)
        results, summary = [], None
        for line in open(log, errors="replace"):
            match = RESULT.match(line.rstrip("\n"))
            if match:
                results.append(match.groups())
            plain = SUMMARY.match(line.strip())
            if plain:
                summary = plain.groups()
        # a target that prints only the plain closing line counts as one test
        if not results and summary:
            verdict = "PASS" if int(summary[1]) == 0 and code == 0 else "FAIL"
            results.append((target, verdict, f"{summary[0]} passed, {summary[1]} failed"))
        with self.lock:
            if not results:
                self.problems.append((target, f"no test ran (exit {code}), see {log}"))
            elif code != 0 and all(v == "PASS" for _, v, _ in results):
                self.problems.append((target, f"exit {code} after passing tests, see {log}"))
            self.results += results
        with self.lock:
            self.unit_times.append((target, cpu))
        self.note(f"done {target} in {time.time() - start:.0f} s, {cpu:.0f} CPU s")
        return code

    def top_test(self, words, sim_dir, coverage):
        name = words[0]
        try:
            self.run_top_test(words, sim_dir, coverage)
        except Exception as error:
            # a test that could not run is a failure, never a skip
            with self.lock:
                self.results.append((f"top/{name}", "FAIL", f"did not run: {error}"))
                self.times.append((name, 0.0))
            print(f"top/{name} FAIL did not run: {error}", flush=True)

    def run_top_test(self, words, sim_dir, coverage):
        name = words[0]
        sim_bin = os.path.join(sim_dir, "bressay_sim")
        log = os.path.join(sim_dir, "logs", name + ".log")
        cmd = [sim_bin, "--test", name] + words[1:] + ["+verilator+rand+reset+2"]
        if coverage:
            cmd.append("+verilator+coverage+file+" + os.path.join(sim_dir, "dat", name + ".dat"))
        try:
            with open(log, "w") as out:
                code, cpu = run_timed(cmd, out)
        finally:
            self.slots.give(1)
        lines = [RESULT.match(l.rstrip("\n")) for l in open(log, errors="replace")]
        found = [m.groups() for m in lines if m]
        if not found:
            found = [(f"top/{name}", "FAIL", f"no result line, exit {code} (see {log})")]
        elif code != 0 and found[0][1] == "PASS":
            found = [(found[0][0], "FAIL", f"exit {code} after a PASS line (see {log})")]
        with self.lock:
            self.results += found
            self.times.append((name, cpu))
            print(f"{found[0][0]} {found[0][1]} {cpu:.0f} s", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build", default="build")
    parser.add_argument("--sim-dir", default="build/sim")
    parser.add_argument("--known", default="dv/tests/known_failures.txt")
    parser.add_argument("--top-list", default="dv/tests/cases/top.list")
    parser.add_argument("--top-known", default="dv/tests/cases/top_known.list")
    parser.add_argument("--fast-list", default="dv/tests/cases/top_fast.list",
                        help="top-level tests run on a harness without coverage counters")
    parser.add_argument("--fast-sim-dir", default="build/simfast")
    parser.add_argument("--top", action="store_true", help="also build the harness and run the top list")
    parser.add_argument("--coverage", action="store_true", help="the harness counts coverage")
    parser.add_argument("targets", nargs="*", help="make targets that build and run unit tests")
    args = parser.parse_args()

    run = Run(args)
    known = load_known(args.known, args.top_known)
    threads = []

    def start(fn, *fn_args):
        thread = threading.Thread(target=fn, args=fn_args)
        thread.start()
        threads.append(thread)

    # Both harnesses build first, side by side, each on its share of the slots, because every
    # top-level test waits for one of them. Their tests then share one queue: the fast list first,
    # as it holds the longest tests, then the coverage list, each in its own longest-first order.
    # A test whose harness is not built yet is passed over for one whose harness is.
    pending = {}          # sim_dir -> remaining rows, in dispatch order
    built = {}            # sim_dir -> True once built, False if the build failed
    queue_cond = threading.Condition()

    def build_harness(sim_dir, coverage, log_name, share):
        sim_bin = os.path.join(sim_dir, "bressay_sim")
        got = run.slots.take(share)
        log = os.path.join(run.log_dir, log_name)
        ok = False
        try:
            with open(log, "w") as out:
                code, cpu = run_timed(["make", "--no-print-directory", "sim", "SIM_DIR=" + sim_dir,
                                       "SIM_JOBS=%d" % got, "SIM_COV=%d" % int(coverage)], out)
            with run.lock:
                run.build_cpu = (run.build_cpu or 0.0) + cpu
            ok = code == 0 and os.path.exists(sim_bin)
            if not ok:
                with run.lock:
                    run.problems.append(("sim", f"harness in {sim_dir} did not build, see {log}"))
            else:
                run.note(f"done harness build in {sim_dir}")
                os.makedirs(os.path.join(sim_dir, "logs"), exist_ok=True)
                if coverage:
                    dat_dir = os.path.join(sim_dir, "dat")
                    os.makedirs(dat_dir, exist_ok=True)
                    for old in os.listdir(dat_dir):
                        os.remove(os.path.join(dat_dir, old))
        except Exception as error:
            with run.lock:
                run.problems.append(("sim", f"harness build in {sim_dir} stopped: {error}"))
        finally:
            run.slots.give(got)
            with queue_cond:
                built[sim_dir] = ok
                queue_cond.notify_all()

    def dispatch(order, coverage_of):
        workers = []
        while True:
            # a slot is taken only once a test can start, so no slot idles through a build
            with queue_cond:
                while True:
                    ready = [d for d in order if built.get(d) and pending[d]]
                    waiting = [d for d in order if d not in built and pending[d]]
                    if ready or not waiting:
                        break
                    queue_cond.wait()
            if not ready:
                break
            run.slots.take(1)
            with queue_cond:
                ready = [d for d in order if built.get(d) and pending[d]]
                sim_dir = ready[0]
                words = pending[sim_dir].pop(0)
            thread = threading.Thread(target=run.top_test, args=(words, sim_dir, coverage_of[sim_dir]))
            thread.start()
            workers.append(thread)
        for thread in workers:
            thread.join()
        # the tests of a harness that did not build are failures, never skips
        for sim_dir in order:
            if not built.get(sim_dir):
                for words in pending[sim_dir]:
                    with run.lock:
                        run.results.append((f"top/{words[0]}", "FAIL", f"harness in {sim_dir} did not build"))
                        run.times.append((words[0], 0.0))

    if args.top:
        # The fast list runs on a second harness without coverage counters when the first counts,
        # and with the rest otherwise
        rows, fast_rows = read_rows(args.top_list), read_rows(args.fast_list)
        if not args.coverage:
            rows, fast_rows = fast_rows + rows, []
        harnesses = [(args.sim_dir, args.coverage, rows, "sim.log")]
        if fast_rows:
            harnesses.insert(0, (args.fast_sim_dir, False, fast_rows, "sim_fast.log"))
        share = max(1, args.jobs // len(harnesses))
        coverage_of = {}
        for sim_dir, coverage, list_rows, log_name in harnesses:
            pending[sim_dir] = list(list_rows)
            coverage_of[sim_dir] = coverage
            start(build_harness, sim_dir, coverage, log_name, share)
        start(dispatch, [h[0] for h in harnesses], coverage_of)

    # A unit target compiles on two threads but runs on one, so it takes one slot. With two, a core
    # stood idle through every unit run, which on a two-core machine is half of it.
    for target in args.targets:
        start(run.make_target, target, 1)
    for thread in threads:
        thread.join()

    # the lists that ran, with each verdict and CPU time, for make coverage
    if args.top:
        verdicts = {r[0]: r[1] for r in run.results if r[0].startswith("top/")}
        with open(os.path.join(args.sim_dir, "top_results.txt"), "w") as out:
            for name, cpu in sorted(run.times, key=lambda t: -t[1]):
                out.write(f"{name} {verdicts.get('top/' + name, 'FAIL')} {cpu:.1f}\n")

    passed, failed, known_failed = [], [], []
    for name, verdict, reason in run.results:
        if verdict == "PASS":
            passed.append(name)
        elif name in known:
            known_failed.append((name, known[name]))
        else:
            failed.append((name, reason))
    failed += run.problems
    if run.build_cpu is not None:
        print(f"harness builds: {run.build_cpu / 60:.1f} CPU minutes")
    if run.unit_times:
        total = sum(cpu for _, cpu in run.unit_times)
        print(f"unit targets: {len(run.unit_times)}, {total / 60:.1f} CPU minutes "
              f"({', '.join(f'{name} {cpu:.0f} s' for name, cpu in sorted(run.unit_times))})")
    if run.times:
        total = sum(cpu for _, cpu in run.times)
        slowest = max(run.times, key=lambda t: t[1])
        print(f"top list: {len(run.times)} tests, {total / 60:.1f} CPU minutes, longest {slowest[0]} "
              f"{slowest[1]:.0f} s")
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
