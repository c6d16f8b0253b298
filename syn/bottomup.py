#!/usr/bin/env python3
"""Bottom-up synthesis of bft_top: unit netlists, glue, stitched timing."""
import argparse
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
SYN = os.path.join(REPO, "syn")
RAM_WRAPPERS = {"bft_ram_1p.v", "bft_ram_1r1w.v"}
log_lock = threading.Lock()
# A flattened unit leaves one Yosys run with the whole unit in technology
# mapping, which takes far longer than mapping its modules one by one.
HIERARCHICAL = 1


def fail(msg):
    sys.exit(f"synth: {msg}")


def say(msg):
    with log_lock:
        print(f"[{time.strftime('%H:%M:%S')}] {msg}", flush=True)


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


# Sources: the file list with the flow's RAM wrappers, as in config.mk
def read_filelist():
    files, incdirs = [], []
    for line in open(os.path.join(REPO, "rtl/bft.f")).read().split():
        if line.startswith("+incdir+"):
            incdirs.append(line[len("+incdir+"):])
        elif os.path.basename(line) not in RAM_WRAPPERS:
            files.append(line)
    files += [f"syn/asap7/{name}" for name in sorted(RAM_WRAPPERS)]
    return files, incdirs


class Sources:
    def __init__(self):
        self.files, self.incdirs = read_filelist()
        self.module_file = {}
        self.text = {}
        for path in self.files:
            text = strip_comments(open(os.path.join(REPO, path)).read())
            self.text[path] = text
            for name in re.findall(r"^\s*module\s+(\w+)", text, re.M):
                self.module_file[name] = path

    def include(self, name):
        for folder in self.incdirs:
            path = os.path.join(folder, name)
            if os.path.exists(os.path.join(REPO, path)):
                return path
        fail(f"include file {name} not found")

    def closure(self, module):
        # files of the module and everything below it, and their headers
        seen, todo = set(), [self.module_file[module]]
        while todo:
            path = todo.pop()
            if path in seen:
                continue
            seen.add(path)
            text = self.text.get(path)
            if text is None:
                text = strip_comments(open(os.path.join(REPO, path)).read())
                self.text[path] = text
            for name in re.findall(r'`include\s+"([^"]+)"', text):
                todo.append(self.include(name))
            for name in re.findall(r"^\s*(\w+)\s*(?:#|\w+\s*\()", text, re.M):
                if name in self.module_file and name != module:
                    todo.append(self.module_file[name])
        return sorted(seen)


def digest(paths, extra):
    h = hashlib.sha256()
    h.update(extra.encode())
    for path in paths:
        h.update(path.encode() + b"\0")
        h.update(open(os.path.join(REPO, path), "rb").read())
    return h.hexdigest()[:16]


# Unit instances of the top level and the parameters each gets
def top_units(sources, top):
    text = sources.text[sources.module_file[top]]
    units = []
    pattern = re.compile(r"^\s*(bft_\w+)\s*(#\s*\()?", re.M)
    pos = 0
    while True:
        m = pattern.search(text, pos)
        if not m:
            break
        pos = m.end()
        module = m.group(1)
        if module not in sources.module_file or module == top:
            continue
        params = {}
        if m.group(2):
            depth, i = 1, m.end()
            while depth:
                depth += {"(": 1, ")": -1}.get(text[i], 0)
                i += 1
            body = text[m.end():i - 1]
            for name, value in re.findall(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)", body):
                params[name] = value
            pos = i
        inst = re.match(r"\s*(\w+)\s*\(", text[pos:])
        if not inst:
            continue
        units.append({"module": module, "instance": inst.group(1), "params": params})
    modules = [u["module"] for u in units]
    for u in units:
        if modules.count(u["module"]) > 1:
            fail(f"{u['module']} is instantiated more than once, which the unit cache does not handle")
    return units


def memory_available_gb():
    for line in open("/proc/meminfo"):
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / 1e6
    return 0.0


class Flow:
    def __init__(self, build, jobs, mem_floor):
        self.build = os.path.abspath(build)
        self.jobs = jobs
        self.mem_floor = mem_floor
        self.flow_home = os.environ.get("FLOW_HOME") or fail("FLOW_HOME must point at the OpenROAD flow scripts")
        self.yosys = subprocess.run(["yosys", "-V"], capture_output=True, text=True).stdout.strip()
        self.start_lock = threading.Lock()
        self.config = [os.path.relpath(os.path.join(SYN, "config.mk"), REPO)]
        self.timing = [os.path.relpath(os.path.join(SYN, n), REPO) for n in ("sta.tcl", "constraint.sdc")]

    def wait_for_memory(self, name):
        # hold a run back while the machine is short of memory
        with self.start_lock:
            while memory_available_gb() < self.mem_floor:
                say(f"{name}: waiting, {memory_available_gb():.1f} GB available")
                time.sleep(30)
            time.sleep(2)

    def synthesize(self, name, files, params=None, blackboxes=None):
        # the glue is flat, as keep_hierarchy has no size for a black box
        hier = 0 if blackboxes else HIERARCHICAL
        key = digest(files + self.config, f"{name}|{params}|{blackboxes}|{hier}|{self.yosys}")
        cache = os.path.join(self.build, "syn/cache", name, key)
        netlist = os.path.join(cache, "netlist.v")
        if os.path.exists(os.path.join(cache, "run.json")):
            run = json.load(open(os.path.join(cache, "run.json")))
            run["cached"] = True
            say(f"{name}: netlist reused ({key})")
            return cache, run
        self.wait_for_memory(name)
        work = os.path.join(self.build, "syn/units", name)
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        results = os.path.join(work, "results/asap7/bressay/synth")
        cmd = ["/usr/bin/time", "-f", "%e %M %U %S", "-o", os.path.join(work, "time.txt"),
               "make", "-C", self.flow_home, f"DESIGN_CONFIG={SYN}/config.mk",
               f"DESIGN_NAME={name}", f"WORK_HOME={work}", "FLOW_VARIANT=synth", "NUM_CORES=1",
               f"SYNTH_HIERARCHICAL={hier}", f"{results}/1_2_yosys.v"]
        if params:
            cmd.append("VERILOG_TOP_PARAMS=" + " ".join(f"{k} {v}" for k, v in params.items()))
        if blackboxes:
            cmd.append("SYNTH_BLACKBOXES=" + " ".join(blackboxes))
        say(f"{name}: synthesis started")
        with open(os.path.join(work, "synth.log"), "w") as out:
            rc = subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT).returncode
        if rc:
            fail(f"{name}: yosys failed, see {work}/synth.log")
        stat = os.path.join(work, "reports/asap7/bressay/synth/synth_stat.txt")
        for path in (f"{results}/1_2_yosys.v", stat):
            if not os.path.exists(path):
                fail(f"{name}: {path} missing after synthesis")
        wall, peak, user, system = open(os.path.join(work, "time.txt")).read().split()[-4:]
        run = {"wall_s": float(wall), "peak_mb": int(peak) // 1024,
               "cpu_s": float(user) + float(system), "key": key}
        tmp = cache + ".tmp"
        shutil.rmtree(tmp, ignore_errors=True)
        os.makedirs(tmp)
        shutil.copy(f"{results}/1_2_yosys.v", os.path.join(tmp, "netlist.v"))
        shutil.copy(stat, os.path.join(tmp, "synth_stat.txt"))
        json.dump(run, open(os.path.join(tmp, "run.json"), "w"))
        shutil.rmtree(cache, ignore_errors=True)
        os.rename(tmp, cache)
        say(f"{name}: synthesis done in {run['wall_s'] / 60:.1f} min, peak {run['peak_mb']} MB")
        run["cached"] = False
        return cache, run

    def time_netlist(self, name, netlist, log, whole=False):
        env = dict(os.environ, DESIGN_NAME=name, NETLIST=netlist, REPO_DIR=REPO, STA_REPAIR="0",
                   STA_WHOLE="1" if whole else "0")
        cmd = ["/usr/bin/time", "-f", "%e %M %U %S", "-o", log + ".time",
               "sta", "-exit", "-no_init", "-no_splash", os.path.join(SYN, "sta.tcl")]
        with open(log, "w") as out:
            rc = subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT, env=env).returncode
        if rc:
            fail(f"{name}: timing failed, see {log}")
        wall, peak, user, system = open(log + ".time").read().split()[-4:]
        return {"wall_s": float(wall), "peak_mb": int(peak) // 1024,
                "cpu_s": float(user) + float(system)}

    def unit(self, sources, unit):
        name = unit["module"]
        files = sources.closure(name)
        cache, run = self.synthesize(name, files, params=unit["params"])
        sta_key = digest(self.timing, "")
        log = os.path.join(cache, f"sta-{sta_key}.log")
        if os.path.exists(log + ".json"):
            sta = json.load(open(log + ".json"))
        else:
            sta = self.time_netlist(name, os.path.join(cache, "netlist.v"), log)
            json.dump(sta, open(log + ".json", "w"))
            say(f"{name}: unit timing done in {sta['wall_s']:.0f} s")
        entry = dict(unit, netlist=os.path.join(cache, "netlist.v"),
                     stat=os.path.join(cache, "synth_stat.txt"), sta=log, synth=run, timing=sta,
                     files=len(files))
        # unit figures as they come, so a long run reports early
        out = subprocess.run([sys.executable, os.path.join(SYN, "report.py"), "--design", name,
                              "--stat", entry["stat"], "--sta", log,
                              "--summary", os.path.join(cache, "summary.txt")],
                             capture_output=True, text=True)
        if out.returncode:
            fail(f"{name}: {out.stderr.strip()}")
        say(out.stdout.splitlines()[0])
        return entry


def stitch(glue, units, path, instances):
    # The glue netlist holds bft_top only and each unit netlist its own top.
    # Slang names a submodule after its instance path, which begins with the
    # unit, so no module can come from two netlists.
    defined = {}
    with open(path, "w") as out:
        for name, netlist in [("bft_top", glue)] + [(u["module"], u["netlist"]) for u in units]:
            text = open(netlist).read()
            modules = re.findall(r"^module\s+\\?(\S+?)\s*\(", text, re.M)
            if modules.count(name) != 1 or (name == "bft_top" and len(modules) != 1):
                fail(f"{netlist}: expected module {name}, found {' '.join(modules) or 'none'}")
            for module in modules:
                if module in defined:
                    fail(f"module {module} comes from {defined[module]} and {netlist}")
                defined[module] = netlist
            if name == "bft_top":
                text = drop_parameters(text, instances)
            out.write(text)
            out.write("\n")


def drop_parameters(text, units):
    # The black boxes carry the units' parameter values, which OpenSTA cannot
    # read. The unit netlists were built with the same values, so drop them.
    params = r"#\s*\((?:[^()]|\([^()]*\))*\)"
    for u in units:
        pattern = rf"^(\s*\\?{u['module']})\s*(?:{params})?\s*(\\?{u['instance']}\s*\()"
        text, n = re.subn(pattern, r"\1 \2", text, flags=re.M)
        if n != 1:
            fail(f"glue netlist has {n} instances {u['instance']} of {u['module']}")
    return text


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--top", default="bft_top")
    ap.add_argument("--build", default="build")
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--units", help="only these unit modules (a partial stitch for tests)")
    ap.add_argument("--mem-floor", type=float, default=3.0,
                    help="start no synthesis while less memory than this (GB) is available")
    a = ap.parse_args()
    os.environ["TMPDIR"] = "/tmp"
    if os.environ.get("TERM", "dumb") == "dumb":
        os.environ["TERM"] = "xterm"
    for tool in ("yosys", "sta", "make", "/usr/bin/time"):
        if not shutil.which(tool):
            fail(f"{tool} not found")
    flow = Flow(a.build, a.jobs, a.mem_floor)
    start = time.time()
    sources = Sources()
    units = top_units(sources, a.top)
    if a.units:
        keep = a.units.split(",")
        unknown = set(keep) - {u["module"] for u in units}
        if unknown:
            fail(f"not a unit of {a.top}: {' '.join(sorted(unknown))}")
        units = [u for u in units if u["module"] in keep]
    # longest first, so the long runs start early: by the last recorded
    # synthesis times when every unit has one, else by source size
    def recorded(module):
        times = [json.load(open(os.path.join(root, "run.json")))["wall_s"]
                 for root, _, names in os.walk(os.path.join(flow.build, "syn/cache", module))
                 if "run.json" in names]
        return max(times) if times else None
    weight = {u["module"]: recorded(u["module"]) for u in units}
    if None in weight.values():
        weight = {u["module"]: sum(len(sources.text.get(p, "")) for p in sources.closure(u["module"]))
                  for u in units}
    order = sorted(units, key=lambda u: -weight[u["module"]])
    say(f"{len(units)} units, {a.jobs} at a time: " + " ".join(u["module"] for u in order))

    work = os.path.join(flow.build, "syn", a.top + ("_partial" if a.units else ""))
    os.makedirs(work, exist_ok=True)
    # glue: the top level with every unit as a black box
    top_files = [sources.module_file[a.top]]
    top_files += [sources.include(n) for n in re.findall(r'`include\s+"([^"]+)"',
                                                        sources.text[top_files[0]])]
    all_units = [u["module"] for u in top_units(sources, a.top)]
    with ThreadPoolExecutor(max_workers=a.jobs) as pool:
        glue_job = pool.submit(flow.synthesize, a.top, top_files, blackboxes=all_units)
        jobs = [pool.submit(flow.unit, sources, u) for u in order]
        try:
            glue_cache, glue_run = glue_job.result()
            done = [j.result() for j in jobs]
        except SystemExit:
            # let the running syntheses finish into the cache, start no more
            pool.shutdown(cancel_futures=True)
            raise
    done.sort(key=lambda e: [u["module"] for u in units].index(e["module"]))

    # a partial stitch leaves the other units unbound, and OpenSTA links them as black boxes
    netlist = os.path.join(work, "bft_top_stitched.v")
    stitch(os.path.join(glue_cache, "netlist.v"), done, netlist, top_units(sources, a.top))
    say("whole design: timing started")
    sta_log = os.path.join(work, "sta.log")
    sta = flow.time_netlist(a.top, netlist, sta_log, whole=True)
    say(f"whole design: timing done in {sta['wall_s'] / 60:.1f} min, peak {sta['peak_mb']} MB")

    manifest = {"top": a.top, "jobs": a.jobs, "partial": bool(a.units), "wall_s": time.time() - start,
                "glue": {"stat": os.path.join(glue_cache, "synth_stat.txt"), "synth": glue_run},
                "units": done, "sta": sta_log, "timing": sta}
    path = os.path.join(work, "manifest.json")
    json.dump(manifest, open(path, "w"), indent=1)
    rc = subprocess.run([sys.executable, os.path.join(SYN, "report.py"), "--manifest", path,
                         "--summary", os.path.join(work, "summary.txt"),
                         "--crossings", os.path.join(work, "cross_unit.txt")]).returncode
    sys.exit(rc)


if __name__ == "__main__":
    main()
