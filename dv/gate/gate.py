#!/usr/bin/env python3
"""Gate-level checks of a laid-out unit: a top-level test on its netlist, and its exit from reset from X."""
import argparse
import glob
import os
import re
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
CONTROL = re.compile(r"(valid|ready|last|irq|busy|done|err|pready|pslverr|psel|penable|req|ack|grant|"
                     r"full|empty|stall|fence|flag|event|enable)", re.I)


STAGES = {"final": "6_final.v", "synth": "1_2_yosys.v"}


def netlist_of(build, design, stage):
    """The unit's netlist after layout (final) or after synthesis (synth) in its make pnr folder."""
    found = sorted(glob.glob(os.path.join(build, "pnr", design, "results", "asap7", "*", "pnr", STAGES[stage])))
    return found[0] if found else None


def write_if_changed(path, text):
    """Leave a file alone when its text is unchanged, so that a second run reuses the harness build."""
    if os.path.exists(path) and open(path).read() == text:
        return
    with open(path, "w") as out:
        out.write(text)


def cell_models(work, netlist):
    lib_dir = os.path.join(os.environ.get("FLOW_HOME", ""), "platforms", "asap7", "lib", "NLDM")
    if not os.path.isdir(lib_dir):
        print("gate: FAIL, no ASAP7 Liberty folder (FLOW_HOME must point at the OpenROAD flow scripts)")
        return None
    out = os.path.join(work, "asap7_cells.v")
    code = subprocess.call([sys.executable, os.path.join(ROOT, "dv", "gate", "asap7_cells.py"),
                            "--lib-dir", lib_dir, "--out", out + ".new", netlist])
    if code != 0:
        return None
    write_if_changed(out, open(out + ".new").read())
    os.remove(out + ".new")
    return out


def ports_of(netlist, design):
    """Direction, width and name of each port of the netlist's module."""
    text = open(netlist, errors="replace").read()
    start = re.search(r"^module\s+" + re.escape(design) + r"\s*\(", text, re.M)
    if not start:
        return None
    body = text[start.start():text.index("endmodule", start.start())]
    ports = []
    for match in re.finditer(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\\?\S+?)\s*;", body, re.M):
        width = abs(int(match.group(2)) - int(match.group(3))) + 1 if match.group(2) else 1
        ports.append((match.group(1), width, match.group(4)))
    return ports


def strip_binds(source, design):
    """Source text without the bind statements into the given module."""
    out = []
    position = 0
    pattern = re.compile(r"^\s*bind\s+" + re.escape(design) + r"\b", re.M)
    while True:
        match = pattern.search(source, position)
        if not match:
            out.append(source[position:])
            break
        out.append(source[position:match.start()])
        depth = 0
        index = match.end()
        while index < len(source):
            char = source[index]
            if char == "(":
                depth += 1
            elif char == ")":
                depth -= 1
            elif char == ";" and depth == 0:
                break
            index += 1
        position = index + 1
    return "".join(out)


def unit_file(design):
    """The RTL file of the file list that defines the unit's module."""
    for line in open(os.path.join(ROOT, "rtl", "bft.f")):
        line = line.strip()
        if not line or line.startswith(("+", "#")):
            continue
        text = open(os.path.join(ROOT, line), errors="replace").read()
        if re.search(r"^\s*module\s+" + re.escape(design) + r"\b", text, re.M):
            return line
    return None


def run_sim(args):
    work = os.path.join(ROOT, args.build, "gate", args.design)
    os.makedirs(work, exist_ok=True)
    netlist = args.netlist or netlist_of(os.path.join(ROOT, args.build), args.design, args.stage)
    if not netlist or not os.path.exists(netlist):
        print(f"gate: {args.design} FAIL, no {STAGES[args.stage]} under {args.build}/pnr/{args.design} "
              "(run make pnr first)")
        return 1
    print(f"gate: {args.design} netlist {os.path.relpath(netlist, ROOT)}")
    cells = cell_models(work, netlist)
    if not cells:
        print(f"gate: {args.design} FAIL, no cell models")
        return 1
    rtl = unit_file(args.design)
    if not rtl:
        print(f"gate: {args.design} FAIL, module not found in the file list")
        return 1

    # File list: the RTL less the unit, then the netlist and its cells
    filelist = os.path.join(work, "gate.f")
    entries = []
    for line in open(os.path.join(ROOT, "rtl", "bft.f")):
        line = line.strip()
        if line.startswith("+incdir+"):
            entries.append(f"+incdir+{os.path.join(ROOT, line[len('+incdir+'):])}")
        elif line and not line.startswith("#") and line != rtl:
            entries.append(os.path.join(ROOT, line))
    write_if_changed(filelist, "\n".join(entries + [netlist, cells]) + "\n")

    # Checkers bound inside the unit look at its internal nets, which the netlist does not keep
    sva_dir = os.path.join(work, "sva")
    os.makedirs(sva_dir, exist_ok=True)
    sva = []
    dropped = 0
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "sva", "*.sv"))):
        text = open(path).read()
        kept = strip_binds(text, args.design)
        dropped += len(re.findall(r"^\s*bind\s+" + re.escape(args.design) + r"\b", text, re.M))
        target = os.path.join(sva_dir, os.path.basename(path))
        write_if_changed(target, kept)
        sva.append(target)
    print(f"gate: {args.design} {dropped} bound checkers of the unit left out, the others kept")

    sim_dir = os.path.join(work, "sim")
    os.makedirs(os.path.join(sim_dir, "obj"), exist_ok=True)
    sources = sorted(p for p in glob.glob(os.path.join(ROOT, "dv", "sim", "*.cpp"))
                     if not p.endswith("selftest.cpp"))
    command = [os.environ.get("VERILATOR", "verilator"), "--cc", "--exe", "--build", "-O1",
               "-j", str(args.jobs), "--x-assign", "unique", "--x-initial", "unique", "--assert",
               "--top-module", "bft_top", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-f", filelist] + sva + [
               "-CFLAGS", f"-std=c++17 -I{ROOT}/dv/sim -I{ROOT}/sw/include",
               "-MAKEFLAGS", "OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0",
               "-Mdir", os.path.join(sim_dir, "obj"), "-o", "../bressay_sim"] + sources
    start = time.time()
    with open(os.path.join(work, "build.log"), "w") as log:
        code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT, cwd=ROOT)
    binary = os.path.join(sim_dir, "bressay_sim")
    if code != 0 or not os.path.exists(binary):
        print(f"gate: {args.design} FAIL, harness build failed, see {os.path.relpath(work, ROOT)}/build.log")
        return 1
    print(f"gate: {args.design} harness built in {time.time() - start:.0f} s")

    # The tests and their options come from the top-level lists
    options = {}
    for name in ("top.list", "top_fast.list", "top_long.list"):
        for line in open(os.path.join(ROOT, "dv", "tests", "cases", name)):
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                options.setdefault(fields[0], fields[1:])
    status = 0
    for test in args.test:
        if test not in options:
            print(f"gate: {args.design} FAIL, test {test} is not in the top-level lists")
            status = 1
            continue
        log_path = os.path.join(work, f"{test}.log")
        start = time.time()
        with open(log_path, "w") as log:
            code = subprocess.call([binary, "--test", test] + options[test] + ["+verilator+rand+reset+2"],
                                   stdout=log, stderr=subprocess.STDOUT, cwd=work)
        text = open(log_path, errors="replace").read()
        results = re.findall(r"^RESULT .*$", text, re.M)
        cycles = re.findall(r"^(\d+) cycles in", text, re.M)
        for line in results:
            print(f"gate: {args.design} {line}")
        passed = code == 0 and results and all(" PASS" in line for line in results)
        verdict = "PASS" if passed else f"FAIL (exit {code}, see {os.path.relpath(log_path, ROOT)})"
        length = f"{cycles[-1]} cycles, " if cycles else ""
        print(f"gate: {args.design} {test} on the netlist {verdict} ({length}{time.time() - start:.0f} s)")
        if not passed:
            status = 1
    return status


def run_reset_x(args):
    work = os.path.join(ROOT, args.build, "gate", args.design)
    os.makedirs(work, exist_ok=True)
    netlist = args.netlist or netlist_of(os.path.join(ROOT, args.build), args.design, args.stage)
    if not netlist or not os.path.exists(netlist):
        print(f"reset-x: {args.design} FAIL, no {STAGES[args.stage]} under {args.build}/pnr/{args.design} "
              "(run make pnr first)")
        return 1
    print(f"reset-x: {args.design} netlist {os.path.relpath(netlist, ROOT)}")
    cells = cell_models(work, netlist)
    ports = ports_of(netlist, args.design)
    if not cells or not ports:
        print(f"reset-x: {args.design} FAIL, no cell models or no ports")
        return 1
    names = {name for _, _, name in ports}
    if "clk" not in names or "rst_n" not in names:
        print(f"reset-x: {args.design} FAIL, no clk or rst_n port")
        return 1
    outputs = [(width, name) for direction, width, name in ports if direction == "output"]
    control = [(width, name) for width, name in outputs if CONTROL.search(name)]
    if not control:
        print(f"reset-x: {args.design} FAIL, no handshake or control output found")
        return 1

    # Every input idles at zero (no valid, no ready, no select) with the reset asserted
    bench = [f"`timescale 1ns/1ps", "module reset_x_tb;"]
    for direction, width, name in ports:
        vector = f"[{width - 1}:0] " if width > 1 else ""
        bench.append(f"  {'reg' if direction == 'input' else 'wire'} {vector}{name};")
    bench.append(f"  {args.design} dut (")
    bench.append(",\n".join(f"    .{name}({name})" for _, _, name in ports))
    bench.append("  );")
    bench.append("  integer cycle, unknown, data_unknown;")
    bench.append("  initial begin")
    for direction, width, name in ports:
        if direction == "input" and name != "clk":
            bench.append(f"    {name} = {width}'d0;")
    bench.append("    clk = 1'b0;")
    bench.append(f"    repeat ({args.reset_cycles}) begin #1 clk = 1'b1; #1 clk = 1'b0; end")
    bench.append("    rst_n = 1'b1;")
    bench.append("    unknown = 0;")
    bench.append(f"    for (cycle = 0; cycle < {args.idle_cycles}; cycle = cycle + 1) begin")
    for width, name in control:
        bench.append(f"      if (^{name} === 1'bx) begin unknown = unknown + 1; "
                     f"$display(\"reset-x: X on {name} = %b, cycle %0d after reset\", {name}, cycle); end")
    bench.append("      #1 clk = 1'b1; #1 clk = 1'b0;")
    bench.append("    end")
    for width, name in control:
        bench.append(f"    $display(\"reset-x: checked {name} = %b\", {name});")
    bench.append("    data_unknown = 0;")
    for width, name in outputs:
        if (width, name) not in control:
            bench.append(f"    if (^{name} === 1'bx) data_unknown = data_unknown + 1;")
    bench.append(f"    $display(\"reset-x: %0d of {len(outputs) - len(control)} data outputs hold X bits\", "
                 "data_unknown);")
    bench.append(f"    $display(\"reset-x: {len(control)} control outputs checked, %0d X findings\", unknown);")
    bench.append("    if (unknown == 0) $display(\"RESULT reset_x PASS\"); else $display(\"RESULT reset_x FAIL\");")
    bench.append("    $finish;")
    bench.append("  end")
    bench.append("endmodule")
    tb = os.path.join(work, "reset_x_tb.v")
    with open(tb, "w") as out:
        out.write("\n".join(bench) + "\n")

    binary = os.path.join(work, "reset_x.vvp")
    log_path = os.path.join(work, "reset_x.log")
    with open(log_path, "w") as log:
        code = subprocess.call(["iverilog", "-g2005", "-o", binary, "-s", "reset_x_tb", tb, netlist, cells],
                               stdout=log, stderr=subprocess.STDOUT)
        if code == 0:
            code = subprocess.call(["vvp", "-n", binary], stdout=log, stderr=subprocess.STDOUT)
    text = open(log_path, errors="replace").read()
    for line in text.splitlines():
        if line.startswith(("reset-x:", "RESULT")):
            print(f"{line} ({args.design})" if line.startswith("RESULT") else line)
    passed = code == 0 and "RESULT reset_x PASS" in text
    print(f"reset-x: {args.design} {'PASS' if passed else 'FAIL'}"
          f"{'' if passed else f', see {os.path.relpath(log_path, ROOT)}'}")
    return 0 if passed else 1


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("check", choices=("sim", "reset-x"))
    ap.add_argument("--design", required=True)
    ap.add_argument("--build", default="build")
    ap.add_argument("--stage", choices=sorted(STAGES), default="final")
    ap.add_argument("--netlist", help="netlist to use instead of the one of the unit's layout")
    ap.add_argument("--test", nargs="+", default=["write_read"])
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--reset-cycles", type=int, default=4)
    ap.add_argument("--idle-cycles", type=int, default=16)
    args = ap.parse_args()
    return run_sim(args) if args.check == "sim" else run_reset_x(args)


if __name__ == "__main__":
    sys.exit(main())
