#!/usr/bin/env python3
import argparse
import re
from pathlib import Path

# The IO placer puts pins two tracks apart on M4 and M5 (48 nm pitch), and a core
# edge is kept at most 85% full so that it can still choose where each pin goes.
PIN_SPACING_UM = 2 * 0.048
EDGE_FILL = 0.85
PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);", re.M)


def port_count(netlist, unit):
    text = netlist.read_text()
    start = text.find(f"module {unit}(")
    if start < 0:
        start = text.find(f"module {unit} (")
    body = text[start:text.find("endmodule", start)]
    count = 0
    for match in PORT.finditer(body):
        msb, lsb = match.group(2), match.group(3)
        count += abs(int(msb) - int(lsb)) + 1 if msb else 1
    return count


def main():
    parser = argparse.ArgumentParser(description="core utilization that leaves room for every pin")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--results", type=Path, required=True, help="folder of 1_2_yosys.v")
    parser.add_argument("--reports", type=Path, required=True, help="folder of synth_stat.txt")
    parser.add_argument("--utilization", type=float, required=True, help="utilization set for the unit")
    args = parser.parse_args()

    netlist = args.results / "1_2_yosys.v"
    stat = args.reports / "synth_stat.txt"
    utilization = args.utilization
    if netlist.is_file() and stat.is_file():
        area = re.search(rf"Chip area for module '\\{args.unit}': ([0-9.]+)", stat.read_text())
        ports = port_count(netlist, args.unit)
        if area and ports:
            side = ports * PIN_SPACING_UM / EDGE_FILL / 4
            utilization = min(utilization, 100 * float(area.group(1)) / side**2)
    print(f"{utilization:.1f}")


if __name__ == "__main__":
    main()
