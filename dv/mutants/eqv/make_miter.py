#!/usr/bin/env python3
"""Print a miter of a module and its mutant copy: shared inputs, outputs compared.

usage: make_miter.py FILE MODULE [OUTPUT=CONDITION ...]
An OUTPUT=CONDITION pair compares that output only while CONDITION holds
(a gold_* name may be used in it); every other output is compared always.
"""
import re
import sys


def ports(path, module):
    text = open(path).read()
    header = re.search(r"module\s+%s\s*\((.*?)\);" % module, text, re.S).group(1)
    found = []
    for line in header.split("\n"):
        line = line.split("//")[0].strip().rstrip(",")
        match = re.match(r"(input|output)\s+(?:wire|reg)?\s*(\[[^\]]*\])?\s*(\w+)$", line)
        if match:
            found.append((match.group(1), match.group(2) or "", match.group(3)))
    return found


def main():
    path, module = sys.argv[1], sys.argv[2]
    masks = dict(arg.split("=", 1) for arg in sys.argv[3:])
    plist = ports(path, module)
    out = ['`include "bft_defs.vh"', "", "module miter ("]
    inputs = [p for p in plist if p[0] == "input"]
    out.append(",\n".join(f"    input wire {w} {n}".replace("  ", " ") for _, w, n in inputs))
    out.append(");")
    out.append("")
    for _, width, name in plist:
        if _ == "output":
            out.append(f"  wire {width} gold_{name};")
            out.append(f"  wire {width} gate_{name};")
    for inst, suffix in (("gold", ""), ("gate", "_mutant")):
        out.append("")
        out.append(f"  {module}{suffix} {inst} (")
        conns = []
        for kind, _, name in plist:
            target = name if kind == "input" else f"{inst}_{name}"
            conns.append(f"      .{name}({target})")
        out.append(",\n".join(conns))
        out.append("  );")
    out.append("")
    out.append("  // both copies leave the same reset")
    out.append("  reg reset_seen = 1'b0;")
    out.append("  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;")
    out.append("  always @(*) if (!reset_seen) assume (!rst_n);")
    out.append("")
    terms = []
    for kind, _, name in plist:
        if kind != "output":
            continue
        compare = f"gold_{name} == gate_{name}"
        if name in masks:
            compare = f"(!({masks[name]}) || {compare})"
        terms.append(compare)
    out.append("  wire same = " + " &&\n      ".join(terms) + ";")
    out.append("")
    out.append("  always @(*) if (reset_seen) assert (same);")
    out.append("")
    out.append("endmodule")
    print("\n".join(out))


if __name__ == "__main__":
    main()
