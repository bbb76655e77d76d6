#!/usr/bin/env python3
"""Cells of a flattened part netlist by the sub-module that they feed.

A flop, a macro and a part instance keep their hierarchical names through the flow, and the
gates do not. Each gate is counted with the first flop, macro or part input whose input cone
holds it, searching backwards from all of them at once. Gates that reach only output ports are
counted as (outputs). Read the linked.v of make synth-part, which has no parameter blocks.
"""
import argparse
import collections
import re

OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "H", "L"}
PART_OUTPUTS = {"y", "out_y", "out_valid"}
CLOCK_PINS = {"CLK", "clk", "rclk", "wclk"}
BIT = re.compile(r"[^{},\s]+(?:\s*\[\d+\])?")


def is_part(cell_type):
    return cell_type.startswith("cit_")


def is_sink(cell_type):
    return is_part(cell_type) or cell_type.startswith("DFF") or cell_type.startswith("fake")


def is_output(cell_type, pin):
    return (pin in OUTPUT_PINS or pin.startswith("rdata") or pin.startswith("rd_out")
            or (is_part(cell_type) and pin in PART_OUTPUTS))


def group(name, depth, signals=False):
    parts = re.split(r"\.(?![^\[]*\])", name)
    key = ".".join(parts[:-1][:depth]) or "(top)"
    if signals and len(parts) - 1 <= depth:
        key += " " + re.sub(r"[\[$].*", "", parts[-1])
    return re.sub(r"\[\d+\]", "[*]", key)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist")
    parser.add_argument("--depth", type=int, default=1, help="hierarchy levels kept in a group")
    parser.add_argument("--signals", action="store_true",
                        help="split a group by the signal names of its own flops")
    args = parser.parse_args()

    text = open(args.netlist).read()
    body = text[text.index("module "):]
    cells = []
    for match in re.finditer(r"\n  ([A-Za-z0-9_]+) (\\\S+ |\S+) \((.*?)\n  \);", body, re.S):
        pins = {}
        for pin in re.finditer(r"\.([A-Za-z0-9_]+)\((.*?)\)(?:,|\s*$)", match.group(3), re.S):
            pins[pin.group(1)] = pin.group(2).strip()
        cells.append((match.group(1), match.group(2).strip().lstrip("\\"), pins))

    driver = {}
    for index, (cell_type, _, pins) in enumerate(cells):
        for pin, net in pins.items():
            if is_output(cell_type, pin):
                for bit in BIT.findall(net):
                    driver[bit.replace(" ", "")] = index

    # BREADTH-FIRST SEARCH FROM EVERY SINK
    owner = [None] * len(cells)
    queue = collections.deque()
    for index, (cell_type, name, _) in enumerate(cells):
        if is_sink(cell_type):
            owner[index] = (group(name + ".x", args.depth) + " (inputs of parts)"
                            if is_part(cell_type) else group(name, args.depth, args.signals))
            queue.append(index)
    while queue:
        index = queue.popleft()
        cell_type, _, pins = cells[index]
        for pin, net in pins.items():
            if is_output(cell_type, pin) or pin in CLOCK_PINS:
                continue
            for bit in BIT.findall(net):
                source = driver.get(bit.replace(" ", ""))
                if source is not None and owner[source] is None and not is_sink(cells[source][0]):
                    owner[source] = owner[index]
                    queue.append(source)

    # TOTALS
    gates = collections.Counter()
    flops = collections.Counter()
    macros = collections.Counter()
    for index, (cell_type, _, _) in enumerate(cells):
        key = owner[index] or "(outputs)"
        if cell_type.startswith("fake"):
            macros[key] += 1
        elif cell_type.startswith("DFF"):
            flops[key] += 1
        elif not is_part(cell_type):
            gates[key] += 1
    print(f"cells {len(cells)}, flops {sum(flops.values())}, gates {sum(gates.values())}, "
          f"macros {sum(macros.values())}")
    print(f"{'cells':>8} {'flops':>7} {'gates':>8} {'macros':>6}  group")
    for key in sorted(set(gates) | set(flops) | set(macros), key=lambda k: -(gates[k] + flops[k])):
        print(f"{gates[key] + flops[key]:8d} {flops[key]:7d} {gates[key]:8d} {macros[key]:6d}  {key}")


if __name__ == "__main__":
    main()
