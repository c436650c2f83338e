#!/usr/bin/env python3
"""Write the cell instances of a Yosys netlist as assigns and processes.

A combinational cell becomes one assign per output, whose expression is the
gate network of the cell's model in the platform's Verilog, read from the
files given. A flip-flop becomes one reg, one always block with the function
of its model in gdr_seq_cells.v and one assign to the net on its output pin.
Every pin keeps the net it had in the netlist. An asynchronous pin tied to
1'h1 is left out of the block, because it can never act. Any other line is
copied unchanged.

With --bench, a testbench is written instead that drives every input
combination into each model and into its expression and compares the two.

usage: inline_cells.py NETLIST_IN NETLIST_OUT CELL_MODEL...
       inline_cells.py --bench BENCH_OUT CELL_MODEL...
"""

import os
import re
import sys

# cell: (clock edge, output pin, asynchronous set and reset)
CELLS = {
    "DFFHQNx1_ASAP7_75t_R": ("posedge", "QN", False),
    "DFFHQNx2_ASAP7_75t_R": ("posedge", "QN", False),
    "DFFHQNx3_ASAP7_75t_R": ("posedge", "QN", False),
    "DFFHQx4_ASAP7_75t_R": ("posedge", "Q", False),
    "DFFLQNx1_ASAP7_75t_R": ("negedge", "QN", False),
    "DFFLQNx2_ASAP7_75t_R": ("negedge", "QN", False),
    "DFFLQNx3_ASAP7_75t_R": ("negedge", "QN", False),
    "DFFLQx4_ASAP7_75t_R": ("negedge", "Q", False),
    "DFFASRHQNx1_ASAP7_75t_R": ("posedge", "QN", True),
}

HEADER = re.compile(r"^\s*([A-Za-z_]\w*)\s+(\\\S+ |[A-Za-z_][\w$]*)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
GATE = re.compile(r"^\s*(and|or|nand|nor|xor|xnor|not|buf)\s*\((.*)\);$")
OPERATORS = {"and": " & ", "nand": " & ", "or": " | ", "nor": " | ", "xor": " ^ ", "xnor": " ^ "}
KEYWORDS = {"module", "always", "assign", "wire", "reg", "input", "output", "inout", "initial"}
CONSTANT = re.compile(r"^\d*'[bh][01]$")


class NetlistError(Exception):
    pass


def read_models(paths):
    """Return cell: {output pin: expression over input pins} for every model
    built only from gate primitives; a model with anything else is left out."""
    models = {}
    for path in paths:
        with open(path) as source:
            text = re.sub(r"//[^\n]*", "", source.read())
        text = re.sub(r"\bspecify\b.*?\bendspecify\b", "", text, flags=re.S)
        for name, body in re.findall(r"\bmodule\s+(\w+)\s*\([^)]*\);(.*?)\bendmodule\b", text, flags=re.S):
            model = parse_model(body)
            if model is not None:
                models[name] = model
    return models


def parse_model(body):
    outputs, inputs, gates = [], set(), {}
    for statement in body.split(";"):
        statement = statement.strip()
        if not statement:
            continue
        words = statement.split(None, 1)
        names = [name.strip() for name in words[-1].split(",")]
        if words[0] == "output":
            outputs += names
        elif words[0] == "input":
            inputs.update(names)
        elif words[0] == "wire":
            pass
        else:
            gate = GATE.match(statement + ";")
            if not gate:
                return None
            terminals = [name.strip() for name in gate.group(2).split(",")]
            # not and buf drive every terminal but the last
            if gate.group(1) in ("not", "buf"):
                for out in terminals[:-1]:
                    gates[out] = (gate.group(1), terminals[-1:])
            else:
                gates[terminals[0]] = (gate.group(1), terminals[1:])

    def expression(signal, depth=0):
        if signal in inputs:
            return ("pin", signal)
        if CONSTANT.match(signal):
            return ("const", signal)
        if signal not in gates or depth > len(gates):
            return None
        kind, operands = gates[signal]
        terms = [expression(operand, depth + 1) for operand in operands]
        if None in terms:
            return None
        return (kind, terms)

    model = {out: expression(out) for out in outputs}
    return None if None in model.values() else model


def render(term, nets):
    kind, value = term
    if kind == "pin":
        return nets[value]
    if kind == "const":
        return value
    operands = [render(operand, nets) for operand in value]
    if kind == "buf":
        return operands[0]
    if kind == "not":
        return f"~{operands[0]}"
    inverted = kind in ("nand", "nor", "xnor")
    text = "(" + OPERATORS[kind].join(operands) + ")"
    return f"~{text}" if inverted else text


def expand_gate(model, instance, pins):
    inputs = set().union(*(pins_of(term) for term in model.values()))
    if set(pins) != set(model) | inputs:
        raise NetlistError(f"{instance.strip()}: pins {sorted(pins)} do not match the model")
    if not all(pins[pin] for pin in inputs):
        raise NetlistError(f"{instance.strip()}: an input pin is not connected")
    return [f"  assign {pins[out]} = {render(term, pins)};" for out, term in model.items() if pins[out]]


def pins_of(term):
    kind, value = term
    if kind == "pin":
        return {value}
    if kind == "const":
        return set()
    return set().union(*(pins_of(operand) for operand in value))


def reg_name(instance, pin):
    name = instance.rstrip()
    return (name if name.startswith("\\") else "\\" + name) + f".{pin} "


def expand(cell, instance, pins):
    edge, out_pin, asynchronous = CELLS[cell]
    expected = {"CLK", "D", out_pin} | ({"RESETN", "SETN"} if asynchronous else set())
    if set(pins) != expected:
        raise NetlistError(f"{instance.strip()}: pins {sorted(pins)}, expected {sorted(expected)}")
    if CONSTANT.match(pins["CLK"]):
        raise NetlistError(f"{instance.strip()}: clock tied to {pins['CLK']}")

    state = reg_name(instance, out_pin)
    inverted = out_pin == "QN"
    next_state = f"~{pins['D']}" if inverted else pins["D"]
    events = [f"{edge} {pins['CLK']}"]
    branches = []

    # SETN wins over RESETN, and the reset levels are those of Q
    if asynchronous:
        for pin, q_level in (("SETN", 1), ("RESETN", 0)):
            net = pins[pin]
            if CONSTANT.match(net):
                if net.endswith("1"):
                    continue
                raise NetlistError(f"{instance.strip()}: {pin} tied to {net}")
            events.append(f"negedge {net}")
            level = q_level ^ 1 if inverted else q_level
            branches.append(f"if (!{net}) {state} <= 1'b{level};")

    lines = [f"  reg {state};", f"  always @({' or '.join(events)})"]
    if branches:
        lines.append("    " + branches[0])
        lines.extend("    else " + branch for branch in branches[1:])
        lines.append(f"    else {state} <= {next_state};")
    else:
        lines.append(f"    {state} <= {next_state};")
    if pins[out_pin]:
        lines.append(f"  assign {pins[out_pin]} = {state};")
    return lines


def rewrite(source, sink, models):
    counts = {}
    lines = iter(source)
    for line in lines:
        header = HEADER.match(line)
        if not header or header.group(1) in KEYWORDS:
            sink.write(line)
            continue
        cell, instance = header.groups()
        if cell not in CELLS and cell not in models:
            raise NetlistError(f"instance {instance.strip()} of {cell}, which has no model")
        pins = {}
        for pin_line in lines:
            if pin_line.strip() == ");":
                break
            pin = PIN.match(pin_line)
            if not pin:
                raise NetlistError(f"{instance.strip()}: unparsed line {pin_line.strip()!r}")
            # an escaped name ends at white space, so one is kept after it
            net = pin.group(2).strip()
            pins[pin.group(1)] = net + " " if "\\" in net else net
        else:
            raise NetlistError(f"{instance.strip()}: instance not closed")
        if cell in CELLS:
            lines_out = expand(cell, instance, pins)
        else:
            lines_out = expand_gate(models[cell], instance, pins)
        sink.write("".join(line + "\n" for line in lines_out))
        counts[cell] = counts.get(cell, 0) + 1
    return counts


def write_bench(path, models):
    lines = ["module gdr_cell_check;", "  integer errors = 0;", "  integer vectors = 0;"]
    checks = []
    for number, cell in enumerate(sorted(models)):
        model = models[cell]
        inputs = sorted(set().union(*(pins_of(term) for term in model.values())))
        inputs_bits = f"[{max(len(inputs) - 1, 0)}:0]"
        stimulus = f"in_{number}"
        nets = {pin: f"{stimulus}[{index}]" for index, pin in enumerate(inputs)}
        lines.append(f"  reg {inputs_bits} {stimulus};")
        connections = [f".{pin}({nets[pin]})" for pin in inputs]
        for out in model:
            lines.append(f"  wire model_{number}_{out};")
            lines.append(f"  wire expr_{number}_{out} = {render(model[out], nets)};")
            connections.append(f".{out}(model_{number}_{out})")
        lines.append(f"  {cell} cell_{number} ({', '.join(connections)});")
        compare = " || ".join(f"model_{number}_{out} !== expr_{number}_{out}" for out in model)
        checks += [
            f"    for (i = 0; i < {1 << len(inputs)}; i = i + 1) begin",
            f"      {stimulus} = i;",
            "      #1 vectors = vectors + 1;",
            f"      if ({compare}) begin",
            f'        $display("mismatch: {cell} inputs %b", {stimulus});',
            "        errors = errors + 1;",
            "      end",
            "    end",
        ]
    lines += ["  integer i;", "  initial begin"] + checks
    lines += [
        f'    $display("gdr_cell_check: %0d cells, %0d vectors, %0d mismatches", {len(models)}, vectors, errors);',
        '    if (errors == 0 && vectors > 0) $display("gdr_cell_check: pass");',
        "    $finish;",
        "  end",
        "endmodule",
    ]
    with open(path, "w") as sink:
        sink.write("\n".join(lines) + "\n")


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "--bench":
        write_bench(sys.argv[2], read_models(sys.argv[3:]))
        return
    if len(sys.argv) < 4:
        sys.exit(__doc__.strip().splitlines()[-1])
    models = read_models(sys.argv[3:])
    partial = sys.argv[2] + ".part"
    try:
        with open(sys.argv[1]) as source, open(partial, "w") as sink:
            counts = rewrite(source, sink, models)
    except NetlistError as error:
        os.remove(partial)
        sys.exit(f"inline_cells: {error}")
    os.replace(partial, sys.argv[2])
    flops = sum(count for cell, count in counts.items() if cell in CELLS)
    print(f"inline_cells: {sum(counts.values())} cells, {flops} of them flip-flops, "
          f"{len(counts)} cell types")


if __name__ == "__main__":
    main()
