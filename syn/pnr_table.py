#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

SUMMARY_KEYS = ("cells", "macros", "setup_WC", "hold_WC", "setup_BC", "hold_BC", "failing_setup_WC")
NUMBER = re.compile(r"^-?[0-9]+(\.[0-9]+)?$")
ELAPSED = re.compile(r"^Elapsed time: (?:([0-9]+):)?([0-9]+):([0-9.]+)\[h:\]min:sec\..*Peak memory: ([0-9]+)KB\.$")


class ReportError(Exception):
    pass


def read_summary(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    summary = {}
    for line in path.read_text().splitlines():
        if not line.startswith("SUMMARY "):
            continue
        fields = line.split()
        if len(fields) != 3 or fields[1] not in SUMMARY_KEYS or not NUMBER.match(fields[2]):
            raise ReportError(f"unparsed line in {path.name}: {line}")
        summary[fields[1]] = float(fields[2])
    missing = [key for key in SUMMARY_KEYS if key not in summary]
    if missing:
        raise ReportError(f"{path.name} has no {', '.join(missing)}")
    return summary


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return sum(1 for line in path.read_text().splitlines() if "violation type" in line)


def read_route(logs, results):
    log = logs / "5_2_route.log"
    metrics = logs / "5_2_route.json"
    for path in (log, metrics, results / "5_2_route.odb", results / "6_final.spef"):
        if not path.is_file():
            raise ReportError(f"missing {path}")
    data = json.loads(metrics.read_text())
    if "detailedroute__route__net" not in data:
        raise ReportError(f"{metrics.name} has no detailedroute__route__net")
    unrouted = sum(1 for line in log.read_text().splitlines() if "is not routed" in line)
    return int(data["detailedroute__route__net"]), unrouted


def read_port_delays(results, unit):
    # Every port but a clock needs its own minimum and maximum delay in the final constraints.
    netlist = results / "6_final.v"
    constraints = results / "6_final.sdc"
    for path in (netlist, constraints):
        if not path.is_file():
            raise ReportError(f"missing {path}")
    lines = iter(netlist.read_text().splitlines())
    for line in lines:
        if line.startswith(f"module {unit} ("):
            break
    for line in lines:
        if line.rstrip().endswith(");"):
            break
    ports = {}
    for line in lines:
        declaration = re.match(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);$", line)
        if not declaration:
            if line.strip():
                break
            continue
        direction, msb, lsb, name = declaration.groups()
        if msb:
            low, high = sorted((int(msb), int(lsb)))
            for bit in range(low, high + 1):
                ports[f"{name}[{bit}]"] = direction
        else:
            ports[name] = direction
    if not ports:
        raise ReportError(f"no ports in {netlist.name}")
    clocks = set()
    delays = {}
    for line in constraints.read_text().splitlines():
        clock = re.match(r"^create_clock .*\[get_ports \{(\S+)\}\]$", line)
        if clock:
            clocks.add(clock.group(1))
        delay = re.match(r"^set_(input|output)_delay .* -(min|max) .*\[get_ports \{(\S+)\}\]$", line)
        if delay:
            delays.setdefault(delay.group(3), set()).add((delay.group(1), delay.group(2)))
    timed = [port for port in ports if port not in clocks]
    complete = sum(1 for port in timed if delays.get(port, set()) >= {(ports[port], "min"), (ports[port], "max")})
    return complete, len(timed)


def read_cost(logs):
    # Every finished step log ends with the elapsed time and peak memory of its tool.
    seconds = 0.0
    peak_kb = 0
    steps = 0
    for path in sorted(logs.glob("*.log")):
        if path.name.endswith(".tmp.log"):
            continue
        for line in path.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line)
            if match:
                hours, minutes, secs, memory = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak_kb = max(peak_kb, int(memory))
                steps += 1
    if steps == 0:
        raise ReportError(f"no step times in {logs}")
    return seconds, peak_kb


def stopped_at(logs):
    # A run without its final report names the last step that wrote a log, and its first error.
    steps = sorted(path for path in logs.glob("*.log") if not path.name.startswith("report_")) if logs.is_dir() else []
    if not steps:
        return "not run"
    last = steps[-1]
    if last.name.startswith("1_"):
        return "layout not started, synthesis only"
    errors = [line.strip() for line in last.read_text(errors="replace").splitlines()
              if line.startswith(("[ERROR", "Command terminated by signal", "Terminated"))]
    step = last.name.replace(".tmp", "").removesuffix(".log")
    return f"no final report, stopped in {step}" + (f": {errors[0]}" if errors else "")


def evaluate(work, run, sizes):
    unit, build, parent = (run.split("@") + [""])[:3]
    size = f"part of {parent}" if parent else "full"
    if unit in sizes:
        size += f", {sizes[unit]}"
    folder = work / f"{unit}_{build}"
    logs = folder / "logs" / "asap7" / unit / "base"
    results = folder / "results" / "asap7" / unit / "base"
    reports = folder / "reports" / "asap7" / unit / "base"
    row = {"unit": unit, "build": build, "size": size}
    stat = reports / "synth_stat.txt"
    if stat.is_file():
        counts = re.findall(r"^\s+([0-9]+)\s+\S+\s+cells$", stat.read_text(), re.M)
        if counts:
            row["synth_cells"] = int(counts[-1])
    if not (folder / "pnr_timing.log").is_file():
        row["error"] = stopped_at(logs)
        try:
            seconds, peak_kb = read_cost(logs)
            row.update(minutes=seconds / 60, memory_gb=peak_kb / 1e6)
        except (ReportError, OSError):
            pass
        return row
    try:
        if "synth_cells" not in row:
            raise ReportError(f"no cell count in {stat}")
        summary = read_summary(folder / "pnr_timing.log")
        nets, unrouted = read_route(logs, results)
        drc = count_drc(reports / "5_route_drc.rpt")
        delayed, ports = read_port_delays(results, unit)
        seconds, peak_kb = read_cost(logs)
    except (ReportError, ValueError, OSError) as error:
        row["error"] = str(error)
        return row
    row.update(
        macros=int(summary["macros"]),
        nets=nets,
        unrouted=unrouted,
        drc=drc,
        ports=f"{delayed}/{ports}",
        wns=summary["setup_WC"],
        whs=summary["hold_BC"],
        minutes=seconds / 60,
        memory_gb=peak_kb / 1e6,
    )
    missed = [f"{unrouted} unrouted"] if unrouted else []
    missed += [f"{drc} DRC"] if drc else []
    missed += [f"port delays {delayed}/{ports}"] if delayed != ports else []
    for key in ("setup_WC", "hold_WC", "setup_BC", "hold_BC"):
        if summary[key] < 0:
            check, corner = key.split("_")
            missed.append(f"{check} {corner} {summary[key]:+.1f}")
    row["missed"] = missed
    row["pass"] = not missed
    return row


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", type=Path, required=True, help="folder holding <unit>_<build> run folders")
    parser.add_argument("--size", action="append", default=[], metavar="UNIT=PARAMS",
                        help="parameters that reduce a unit, as its runs were made")
    parser.add_argument("runs", nargs="+", help="unit@build, or unit@build@parent for a part of a larger unit")
    args = parser.parse_args()

    sizes = dict(entry.split("=", 1) for entry in args.size)
    rows = [evaluate(args.work, run, sizes) for run in args.runs]
    header = ("unit", "build", "size", "cells at synthesis", "routed/unrouted", "DRC", "port delays", "WNS WC (ps)", "WHS BC (ps)",
              "time (min)", "memory (GB)", "result")
    lines = [header]
    for row in rows:
        if "error" in row:
            cost = [f"{row['minutes']:.0f}", f"{row['memory_gb']:.1f}"] if "minutes" in row else ["-", "-"]
            cells = str(row.get("synth_cells", "-"))
            lines.append((row["unit"], row["build"], row["size"], cells, "-", "-", "-", "-", "-", *cost,
                          "FAIL: " + row["error"]))
            continue
        cells = f"{row['synth_cells']}" + (f" + {row['macros']} macros" if row["macros"] else "")
        lines.append((row["unit"], row["build"], row["size"], cells, f"{row['nets']}/{row['unrouted']}",
                      str(row["drc"]), row["ports"], f"{row['wns']:+.1f}", f"{row['whs']:+.1f}", f"{row['minutes']:.0f}",
                      f"{row['memory_gb']:.1f}", "pass" if row["pass"] else "FAIL: " + ", ".join(row["missed"])))
    widths = [max(len(line[column]) for line in lines) for column in range(len(header))]
    for line in lines:
        print("  ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip())

    failed = sum(1 for row in rows if not row.get("pass"))
    print(f"pnr: {len(rows) - failed} of {len(rows)} runs pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
