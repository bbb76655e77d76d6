#!/usr/bin/env python3
"""Arithmetic operators, flop bits and array bits per sub-module, before technology mapping.

The JSON comes from Yosys on the RTL with the unit's parts as black boxes, for example:

  yosys -p "read_liberty -lib <fakeram .lib files>; read_slang -D SYNTHESIS -D CIT_FAKERAM
    --keep-hierarchy --top cit_post -G HAS_INT8OUT=1 --blackboxed-module cit_fp32_mul
    --blackboxed-module cit_recip rtl/*.sv; hierarchy -top cit_post; proc; opt -fast; wreduce;
    memory -nomap; opt_clean; write_json cit_post.json"
"""
import argparse
import collections
import json

FLOPS = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
         "$dffsr", "$dffsre"}
ARITHMETIC = {"$add", "$sub", "$mul", "$neg", "$alu", "$macc", "$macc_v2", "$div", "$mod"}
COMPARES = {"$lt", "$le", "$gt", "$ge"}


def parameter(cell, name):
    value = cell["parameters"].get(name, "0")
    return int(value, 2) if isinstance(value, str) else int(value)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("design")
    parser.add_argument("top")
    args = parser.parse_args()
    modules = json.load(open(args.design))["modules"]

    def is_unit(type_name):
        return type_name in modules and not modules[type_name].get("attributes", {}).get("blackbox")

    def count(module):
        totals = own_counts(modules, module)
        for cell in modules[module]["cells"].values():
            if is_unit(cell["type"]):
                totals.update(count(cell["type"]))
        return totals

    rows = [("(own)", own_counts(modules, args.top))]
    for name, cell in sorted(modules[args.top]["cells"].items()):
        if is_unit(cell["type"]):
            rows.append((name, count(cell["type"])))

    columns = ["flop bits", "array bits", "multipliers", "adders", "compares"]
    print(f"{'sub-module':48s} " + " ".join(f"{column:>11s}" for column in columns))
    grand = collections.Counter()
    for name, totals in rows:
        grand.update(totals)
        print(f"{name[:48]:48s} " + " ".join(f"{totals[column]:11d}" for column in columns))
    print(f"{'total':48s} " + " ".join(f"{grand[column]:11d}" for column in columns))


def own_counts(modules, module):
    totals = collections.Counter()
    for cell in modules[module]["cells"].values():
        kind = cell["type"]
        if kind in FLOPS:
            totals["flop bits"] += parameter(cell, "WIDTH")
        elif kind == "$mem_v2":
            totals["array bits"] += parameter(cell, "SIZE") * parameter(cell, "WIDTH")
        elif kind == "$mul":
            totals["multipliers"] += 1
        elif kind in ARITHMETIC:
            totals["adders"] += 1
        elif kind in COMPARES:
            totals["compares"] += 1
    return totals


if __name__ == "__main__":
    main()
