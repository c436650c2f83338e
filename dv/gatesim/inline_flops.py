#!/usr/bin/env python3
"""Replace the flip-flop cell instances of a flat Yosys netlist by processes.

Each instance of a cell below becomes one reg, one always block with the
function of its model in gdr_seq_cells.v, and one assign to the net on its
output pin. Every pin keeps the net it had in the netlist. An asynchronous
pin tied to 1'h1 is left out of the block, because it can never act. Any
other line is copied unchanged.

usage: inline_flops.py NETLIST_IN NETLIST_OUT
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
KEYWORDS = {"module", "always", "assign", "wire", "reg", "input", "output", "inout", "initial"}
CONSTANT = re.compile(r"^\d*'[bh][01]$")


class NetlistError(Exception):
    pass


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


def rewrite(source, sink):
    counts = {}
    lines = iter(source)
    for line in lines:
        header = HEADER.match(line)
        if not header or header.group(1) in KEYWORDS:
            sink.write(line)
            continue
        cell, instance = header.groups()
        if cell not in CELLS:
            raise NetlistError(f"instance {instance.strip()} of {cell}, which has no process form")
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
        sink.write("\n".join(expand(cell, instance, pins)) + "\n")
        counts[cell] = counts.get(cell, 0) + 1
    return counts


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__.strip().splitlines()[-1])
    partial = sys.argv[2] + ".part"
    try:
        with open(sys.argv[1]) as source, open(partial, "w") as sink:
            counts = rewrite(source, sink)
    except NetlistError as error:
        os.remove(partial)
        sys.exit(f"inline_flops: {error}")
    os.replace(partial, sys.argv[2])
    for cell in sorted(counts):
        print(f"inline_flops: {counts[cell]} {cell}")
    print(f"inline_flops: {sum(counts.values())} flip-flops in total")


if __name__ == "__main__":
    main()
