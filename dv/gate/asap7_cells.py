#!/usr/bin/env python3
"""Write behavioural Verilog models of the ASAP7 cells that a netlist uses, from the Liberty functions."""
import argparse
import glob
import gzip
import os
import re
import sys

CELL_TYPE = re.compile(r"^\s*(\w+_ASAP7_75t_\w+)\s+(\\\S+|\w+)\s*\((.*)")
GROUP = re.compile(r"^\s*(\w+)\s*\(([^)]*)\)\s*\{")
ATTRIBUTE = re.compile(r"^\s*(\w+)\s*:\s*\"?([^\";]*)\"?\s*;")


class Cell:
    def __init__(self, name):
        self.name = name
        self.pins = []
        self.direction = {}
        self.function = {}
        self.state = None
        self.icg = None
        self.icg_pins = {}


def read_liberty(path, wanted):
    """Pins, functions, flop, latch and clock-gate groups of the wanted cells."""
    opener = gzip.open if path.endswith(".gz") else open
    cells = {}
    stack = []
    cell = None
    with opener(path, "rt", errors="replace") as lib:
        for line in lib:
            group = GROUP.match(line)
            if group:
                kind, name = group.group(1), group.group(2).strip().strip('"')
                stack.append(kind)
                if kind == "cell" and len(stack) == 2:
                    cell = Cell(name) if name in wanted else None
                    if cell:
                        cells[name] = cell
                elif cell and kind == "pin" and len(stack) == 3:
                    cell.pins.append(name)
                elif cell and kind in ("ff", "latch") and len(stack) == 3:
                    names = [word.strip() for word in name.split(",")]
                    cell.state = {"kind": kind, "vars": names}
                if line.count("}") > line.count("{") - 1:
                    stack.pop()
                continue
            if "}" in line and "{" not in line:
                for _ in range(line.count("}")):
                    if stack:
                        stack.pop()
                if len(stack) < 2:
                    cell = None
                continue
            if not cell:
                continue
            attribute = ATTRIBUTE.match(line)
            if not attribute:
                continue
            key, value = attribute.group(1), attribute.group(2).strip()
            top = stack[-1] if stack else None
            if top == "cell" and len(stack) == 2 and key == "clock_gating_integrated_cell":
                cell.icg = value
            elif top == "pin" and len(stack) == 3:
                pin = cell.pins[-1]
                if key == "direction":
                    cell.direction[pin] = value
                elif key == "function":
                    cell.function[pin] = value
                elif key.startswith("clock_gate_") and key.endswith("_pin") and value == "true":
                    cell.icg_pins[key[len("clock_gate_"):-len("_pin")]] = pin
            elif top in ("ff", "latch") and len(stack) == 3:
                cell.state[key] = value
    return cells


def tokens(text):
    return re.findall(r"\w+|[!'*&+|^()]", text)


def to_verilog(text):
    """Liberty function to a Verilog expression: ! and ' invert, * & or a space and, + | or, ^ xor."""
    words = tokens(text)
    position = 0

    def peek():
        return words[position] if position < len(words) else None

    def take():
        nonlocal position
        position += 1
        return words[position - 1]

    def primary():
        word = take()
        if word == "!":
            return f"~{primary()}"
        if word == "(":
            inner = disjunction()
            if take() != ")":
                raise ValueError(f"unbalanced function {text!r}")
            value = f"({inner})"
        elif word in ("0", "1"):
            value = f"1'b{word}"
        elif re.match(r"^\w+$", word):
            value = word
        else:
            raise ValueError(f"unexpected {word!r} in function {text!r}")
        while peek() == "'":
            take()
            value = f"~{value}"
        return value

    def exclusive():
        value = primary()
        while peek() == "^":
            take()
            value = f"({value} ^ {primary()})"
        return value

    def conjunction():
        value = exclusive()
        while peek() is not None and peek() not in ("+", "|", ")"):
            if peek() in ("*", "&"):
                take()
            value = f"({value} & {exclusive()})"
        return value

    def disjunction():
        value = conjunction()
        while peek() in ("+", "|"):
            take()
            value = f"({value} | {conjunction()})"
        return value

    result = disjunction()
    if peek() is not None:
        raise ValueError(f"trailing {peek()!r} in function {text!r}")
    return result


def edge(expression):
    """Sensitivity of a clock, clear or preset expression of one pin."""
    text = expression.replace(" ", "")
    if re.match(r"^\w+$", text):
        return f"posedge {text}", text
    if re.match(r"^!\w+$", text):
        return f"negedge {text[1:]}", f"~{text[1:]}"
    raise ValueError(f"unsupported clock or reset {expression!r}")


def model(cell):
    outputs = [pin for pin in cell.pins if cell.direction.get(pin) == "output"]
    inputs = [pin for pin in cell.pins if cell.direction.get(pin) == "input"]
    lines = [f"module {cell.name} ({', '.join(outputs + inputs)});"]
    for pin in outputs:
        lines.append(f"  output {pin};")
    for pin in inputs:
        lines.append(f"  input {pin};")

    if cell.icg:
        # Latch the enable while the clock is low, so the gated clock never glitches
        if cell.icg != "latch_posedge_precontrol":
            raise ValueError(f"{cell.name}: clock gate style {cell.icg} not modelled")
        pins = cell.icg_pins
        lines += ["  reg enable_latch;",
                  f"  always @(*) if (!{pins['clock']}) enable_latch = {pins['enable']} | {pins['test']};",
                  f"  assign {pins['out']} = {pins['clock']} & enable_latch;"]
    elif cell.state:
        state = cell.state
        true_var, inverse_var = state["vars"]
        lines += [f"  reg {true_var};", f"  wire {inverse_var} = ~{true_var};"]
        if state["kind"] == "ff":
            clock, _ = edge(state["clocked_on"])
            events = [clock]
            body = []
            for key, level in (("clear", "1'b0"), ("preset", "1'b1")):
                if key in state:
                    sense, condition = edge(state[key])
                    events.append(sense)
                    body.append(f"if ({condition}) {true_var} <= {level};")
            body.append(f"{true_var} <= {to_verilog(state['next_state'])};")
            lines.append(f"  always @({' or '.join(events)}) {' else '.join(body)}")
        else:
            _, enable = edge(state["enable"])
            lines.append(f"  always @(*) if ({enable}) {true_var} = {to_verilog(state['data_in'])};")
    for pin in outputs:
        if pin in cell.function:
            lines.append(f"  assign {pin} = {to_verilog(cell.function[pin])};")
        elif not cell.icg:
            raise ValueError(f"{cell.name}: output {pin} has no function")
    lines.append("endmodule")
    return "\n".join(lines)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--lib-dir", required=True, help="the platform's NLDM Liberty folder")
    ap.add_argument("--out", required=True)
    ap.add_argument("netlists", nargs="+")
    args = ap.parse_args()

    # Cell types of the netlists, and whether every instance has no connection (filler, tap, decap)
    used = {}
    for netlist in args.netlists:
        for line in open(netlist, errors="replace"):
            match = CELL_TYPE.match(line)
            if match:
                empty = match.group(3).strip().startswith(")")
                used[match.group(1)] = used.get(match.group(1), True) and empty
    if not used:
        print(f"gate: no ASAP7 cell found in {' '.join(args.netlists)}")
        return 1

    libs = sorted(glob.glob(os.path.join(args.lib_dir, "asap7sc7p5t_*_RVT_TT_*.lib*")))
    if not libs:
        print(f"gate: no RVT TT Liberty file in {args.lib_dir}")
        return 1
    cells = {}
    for lib in libs:
        for name, cell in read_liberty(lib, used).items():
            cells.setdefault(name, cell)

    modules = []
    missing = []
    for name in sorted(used):
        cell = cells.get(name)
        if cell and any(cell.direction.get(pin) == "output" for pin in cell.pins):
            try:
                modules.append(model(cell))
            except ValueError as error:
                missing.append(str(error))
        elif used[name]:
            modules.append(f"module {name} ();\nendmodule")
        else:
            missing.append(f"{name}: no Liberty cell with outputs")
    if missing:
        for line in missing:
            print(f"gate: {line}")
        return 1

    with open(args.out, "w") as out:
        out.write("// Generated by dv/gate/asap7_cells.py from the ASAP7 Liberty functions; do not edit\n")
        out.write("// verilator lint_off UNOPTFLAT\n")
        out.write("\n\n".join(modules) + "\n")
    print(f"gate: {len(modules)} cell models from {len(libs)} Liberty files in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
