#!/usr/bin/env python3
import argparse
import collections
import json
import re
import sys

PERIOD = 2500
SEQUENTIAL = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
              "$dffsr", "$dffsre", "$memwr_v2", "$mem_v2"}
COMBINATIONAL = {"$and", "$or", "$xor", "$xnor", "$not", "$neg", "$pos", "$add", "$sub", "$mul", "$shl", "$shr",
                 "$sshl", "$sshr", "$shift", "$shiftx", "$eq", "$ne", "$lt", "$le", "$gt", "$ge", "$mux",
                 "$pmux", "$bmux", "$bwmux", "$demux", "$logic_and", "$logic_or", "$logic_not",
                 "$reduce_and", "$reduce_or", "$reduce_xor", "$reduce_xnor", "$reduce_bool", "$buf"}
MACRO = re.compile(r"^fake(ram|regfile)")


def fail(message):
    sys.exit(f"port-check: {message}")


def read_ports(paths):
    """Ports of every instance, from Yosys' select listings of the hierarchy before flattening."""
    instances = {}
    for path, direction in paths:
        with open(path) as listing:
            for line in filter(None, map(str.strip, listing)):
                match = re.fullmatch(r"([A-Za-z0-9_]+)(\$cit_top\.(\S+))?/(\S+)", line)
                if not match:
                    fail(f"cannot parse '{line}' in {path}")
                module, _, scope, port = match.groups()
                if module == "cit_top" or scope:
                    instances.setdefault(scope or "", (module, {}))[1][port] = direction
    if "" not in instances or len(instances) < 2:
        fail("no hierarchy in the port listings")
    return instances


def design_instances(instances, parts, layouts):
    """Instance path -> design name, for the parts timed alone and the layout runs."""
    def parent(path):
        return path.rpartition(".")[0] if "." in path else ("" if path else None)

    def ancestors(path):
        while (path := parent(path)) is not None:
            while path not in instances:
                path = parent(path)
            yield path
            if not path:
                return

    designs, part_owner = {}, {"": ""}
    for path in sorted(instances, key=lambda p: p.count(".") + bool(p)):
        module = instances[path][0]
        if path:
            owner = part_owner[next(ancestors(path))]
            is_part = module in parts.get(instances[owner][0], ())
            part_owner[path] = path if is_part else owner
            if is_part:
                designs[path] = module
        for unit, parent_unit in layouts:
            if module == unit and (parent_unit is None or any(instances[a][0] == parent_unit for a in ancestors(path))):
                designs[path] = module
    return designs


class Netlist:
    def __init__(self, path, scopes):
        with open(path) as handle:
            top = json.load(handle)["modules"]["cit_top"]
        self.net = top["netnames"]
        self.owner, self.comb, self.fanout, self.driver, self.inputs = [], [], collections.defaultdict(list), {}, []
        cache = {}
        for name, cell in top["cells"].items():
            kind = cell["type"]
            if kind == "$scopeinfo":
                continue
            if kind == "$memrd_v2":
                comb = int(cell["parameters"]["CLK_ENABLE"], 2) == 0
            elif kind in COMBINATIONAL or kind in SEQUENTIAL or MACRO.match(kind):
                comb = kind in COMBINATIONAL
            else:
                fail(f"unknown cell type {kind} ({name})")
            index = len(self.owner)
            self.owner.append(self.scope_of(name, scopes, cache))
            self.comb.append(comb)
            pins = []
            for pin, bits in cell["connections"].items():
                direction = cell["port_directions"][pin]
                for bit in bits:
                    if isinstance(bit, int):
                        if direction == "output":
                            self.driver[bit] = index
                        else:
                            self.fanout[bit].append(index)
                            pins.append(bit)
            self.inputs.append(pins)
        self.outputs = collections.defaultdict(list)
        for bit, index in self.driver.items():
            self.outputs[index].append(bit)

    @staticmethod
    def scope_of(name, scopes, cache):
        if not name.startswith("$flatten"):
            return ""
        text = name[len("$flatten"):].replace("\\", "")
        head = text.rpartition(".")[0]
        if head not in cache:
            probe = head
            while probe and probe not in scopes:
                probe = probe.rpartition(".")[0]
            cache[head] = probe
        return cache[head]

    def cone(self, bits, forward, inside):
        """Combinational cells reached from bits through cells on one side, their depth, and the nets visited."""
        steps = (lambda b: self.fanout.get(b, ())) if forward else (lambda b: [self.driver[b]] if b in self.driver else [])
        nexts = (lambda c: self.outputs[c]) if forward else (lambda c: self.inputs[c])
        cells, nets, depth = set(), set(bits), {}
        stack = list(bits)
        while stack:
            for cell in steps(stack.pop()):
                if self.comb[cell] and inside(cell) and cell not in cells:
                    cells.add(cell)
                    for bit in nexts(cell):
                        if bit not in nets:
                            nets.add(bit)
                            stack.append(bit)
        for cell in cells:
            order = [(cell, False)]
            while order:
                node, done = order.pop()
                if node in depth:
                    continue
                below = [n for b in nexts(node) for n in steps(b) if n in cells]
                if done:
                    depth[node] = 1 + max((depth[n] for n in below), default=0)
                else:
                    order.append((node, True))
                    order.extend((n, False) for n in below if n not in depth)
        return cells, max(depth.values(), default=0), nets


def analyse(build, netlist, instances, designs):
    """Ports with logic on both sides, keyed by (design, port)."""
    def within(path):
        return lambda cell: netlist.owner[cell] == path or netlist.owner[cell].startswith(path + ".")

    innermost = {}

    def design_of(scope):
        if scope not in innermost:
            probe = scope
            while probe and probe not in designs:
                probe = probe.rpartition(".")[0]
            innermost[scope] = designs.get(probe, "cit_top")
        return innermost[scope]

    port_bits = collections.defaultdict(list)
    for path, design in designs.items():
        for port, direction in instances[path][1].items():
            for bit in netlist.net.get(f"{path}.{port}", {}).get("bits", ()):
                if isinstance(bit, int):
                    port_bits[bit].append((path, design, port, direction))
    found = {}
    for path, design in sorted(designs.items()):
        inside = within(path)
        outside = lambda cell, inside=inside: not inside(cell)
        for port, direction in sorted(instances[path][1].items()):
            name = f"{path}.{port}"
            if name not in netlist.net:
                fail(f"{build}: no net for port {name}")
            bits = [b for b in netlist.net[name]["bits"] if isinstance(b, int)]
            if direction == "input":
                crossing = [b for b in bits if b in netlist.driver and netlist.comb[netlist.driver[b]]
                            and outside(netlist.driver[b])
                            and any(netlist.comb[c] and inside(c) for c in netlist.fanout.get(b, ()))]
            else:
                crossing = [b for b in bits if b in netlist.driver and netlist.comb[netlist.driver[b]]
                            and inside(netlist.driver[b])
                            and any(netlist.comb[c] and outside(c) for c in netlist.fanout.get(b, ()))]
            if not crossing:
                continue
            forward = direction == "input"
            own, own_depth, _ = netlist.cone(crossing, forward, inside)
            far, far_depth, nets = netlist.cone(crossing, not forward, outside)
            wanted = "output" if forward else "input"
            partners = {(d, p) for b in nets for (_, d, p, w) in port_bits.get(b, ()) if w == wanted}
            sides = collections.Counter(design_of(netlist.owner[c]) for c in far)
            entry = found.setdefault((design, port), {"direction": direction, "builds": set(), "instances": set(),
                                                      "inside": (0, 0), "outside": (0, 0), "far": collections.Counter(),
                                                      "partners": set()})
            entry["builds"].add(build)
            entry["instances"].add(path)
            entry["inside"] = max(entry["inside"], (len(own), own_depth))
            entry["outside"] = max(entry["outside"], (len(far), far_depth))
            entry["far"] |= sides
            entry["partners"] |= partners
    return found


def read_budget(path):
    budget = {}
    text = re.sub(r"#[^\n]*", "", open(path).read())
    match = re.search(r"set\s+port_budget\s*\{(.*)\}", text, re.S)
    if not match:
        fail(f"no 'set port_budget {{...}}' in {path}")
    for line in filter(None, map(str.strip, match.group(1).splitlines())):
        words = line.split()
        if len(words) != 4 or words[2] not in ("input", "output") or not words[3].isdigit():
            fail(f"{path}: cannot parse '{line}'")
        budget[(words[0], words[1])] = (words[2], int(words[3]))
    return budget


BUDGET_STEP, BUDGET_LOW, BUDGET_HIGH = 50, 250, 2250
BUDGET_HEADER = """\
# Generated by make port-budget from the analysis of make port-check, and checked by make port-check.
# One line per port with logic on both sides: design, port, direction and the maximum delay in
# ps outside the design. The period is split in proportion to the logic depth outside and inside
# the design, rounded to 50 ps and kept within 250 to 2,250 ps. Where the two ends of a path across
# a port still sum to less than the period, the end whose own logic is shallower gives up the rest.
"""


def split_budget(found, pairs):
    budget = {}
    for key, e in found.items():
        inside, outside = e["inside"][1], e["outside"][1]
        share = BUDGET_STEP * round(PERIOD * outside / (inside + outside) / BUDGET_STEP)
        budget[key] = (e["direction"], min(BUDGET_HIGH, max(BUDGET_LOW, share)))

    # Delays only grow here, so a pair met once stays met.
    for first, second in sorted(pairs):
        short = PERIOD - budget[first][1] - budget[second][1]
        if short > 0:
            shallower = first if found[first]["inside"][1] <= found[second]["inside"][1] else second
            budget[shallower] = (budget[shallower][0], budget[shallower][1] + short)
    return budget


def write_budget(path, budget):
    design_width = max(len(d) for d, _ in budget)
    port_width = max(len(p) for _, p in budget)
    with open(path, "w") as table:
        table.write(BUDGET_HEADER + "set port_budget {\n")
        for (design, port), (direction, delay) in sorted(budget.items()):
            table.write(f"  {design:<{design_width}} {port:<{port_width}} {direction:<6} {delay}\n")
        table.write("}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", nargs=4, action="append", metavar=("NAME", "JSON", "INPUTS", "OUTPUTS"), required=True)
    parser.add_argument("--parts", action="append", default=[], help="PARENT=CHILD,CHILD")
    parser.add_argument("--layout", nargs="*", default=[], help="UNIT@BUILD[@PARENT]")
    table = parser.add_mutually_exclusive_group(required=True)
    table.add_argument("--budget", help="table to check")
    table.add_argument("--write-budget", help="table to write from this analysis and then check")
    parser.add_argument("--report", required=True)
    args = parser.parse_args()
    parts = {p: cs.split() for p, cs in (item.split("=") for item in args.parts)}
    layouts = [(run.split("@")[0], run.split("@")[2] if run.count("@") == 2 else None) for run in args.layout]

    found, existing, seen = {}, set(), set()
    for build, json_path, inputs, outputs in args.build:
        instances = read_ports([(inputs, "input"), (outputs, "output")])
        designs = design_instances(instances, parts, layouts)
        seen |= set(designs.values())
        existing |= {(d, p, w) for path, d in designs.items() for p, w in instances[path][1].items()}
        for key, entry in analyse(build, Netlist(json_path, set(instances)), instances, designs).items():
            if key in found:
                old = found[key]
                for field in ("builds", "instances", "partners"):
                    old[field] |= entry[field]
                old["inside"], old["outside"] = max(old["inside"], entry["inside"]), max(old["outside"], entry["outside"])
                old["far"] |= entry["far"]
            else:
                found[key] = entry

    missing = ({child for children in parts.values() for child in children} | {u for u, _ in layouts}) - seen
    if missing:
        fail(f"no instance of {' '.join(sorted(missing))} in either build")
    pairs = {tuple(sorted([key, other])) for key, e in found.items() for other in e["partners"] if other in found}
    if args.write_budget:
        budget = split_budget(found, pairs)
        write_budget(args.write_budget, budget)
    budget = read_budget(args.write_budget or args.budget)

    errors = []
    with open(args.report, "w") as report:
        report.write("design\tport\tdirection\tbuilds\tinstances\tinside cells\tinside depth\toutside cells"
                     "\toutside depth\tfar side\tpartners\n")
        for (design, port), e in sorted(found.items()):
            far = " ".join(f"{d}:{n}" for d, n in e["far"].most_common())
            partners = sorted(other for other in e["partners"] if other in found)
            report.write(f"{design}\t{port}\t{e['direction']}\t{','.join(sorted(e['builds']))}\t{len(e['instances'])}"
                         f"\t{e['inside'][0]}\t{e['inside'][1]}\t{e['outside'][0]}\t{e['outside'][1]}\t{far}"
                         f"\t{' '.join(f'{d}.{p}' for d, p in partners)}\n")
            if (design, port) not in budget:
                errors.append(f"{design} {port} ({e['direction']}) has logic on both sides and no budget")
    for first, second in sorted(pairs):
        if first in budget and second in budget and budget[first][1] + budget[second][1] < PERIOD:
            errors.append(f"{first[0]} {first[1]} {budget[first][1]} ps and {second[0]} {second[1]} "
                          f"{budget[second][1]} ps sum to less than {PERIOD} ps")
    for (design, port), (direction, delay) in sorted(budget.items()):
        if (design, port, direction) not in existing:
            errors.append(f"budget entry {design} {port} {direction} names no port of a design timed alone")
        if not 0 < delay < PERIOD:
            errors.append(f"budget entry {design} {port} has {delay} ps, outside the period")
    print(f"port-check: {len(found)} ports with logic on both sides, {len(budget)} budget entries, "
          f"report in {args.report}")
    for error in errors:
        print(f"port-check: {error}")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
