#!/usr/bin/env python3
"""Draw, list and run the one-line RTL faults of dv/mutants.tsv.

draw:   picks lines once with shuf (half in control logic) and adds rows to the table; with
        --unit and --files, a later draw adds rows on the named files of one unit.
choose: finds the quickest top-level CI test that kills each top-level row without a test.
run:    applies each row to a copy of the repository and runs the row's catching test; the
        top-level rows recompile only what their fault changes in a model built once without
        coverage.
"""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
RESULTS = os.path.join(ROOT, "dv", "mutant_results.tsv")
RESULTS_HEADER = ("# Written by scripts/mutants.py run --record: the verdict of each row of dv/mutants.tsv.\n"
                  "# Cycles are those of the top-level test at its verdict, - for a unit test.\n"
                  "# id\tunit\tcatching test\tverdict\tseconds\tcycles\n")
HEADER = ("# Deliberate test bugs: each row is a one-line fault planted in a copy of the RTL,\n"
          "# never in the product, to show that its catching test fails.\n"
          "# id\tunit\tfile\tline\told text\tnew text\tcatching test\n")

# Control logic and datapath files, by unit
UNITS = {
    "cmd": ("control", "rtl/cit_cmd*.sv"),
    "stmu": ("control", "rtl/cit_stmu*.sv"),
    "dma": ("control", "rtl/cit_dma*.sv"),
    "gbuf": ("control", "rtl/cit_gbuf*.sv"),
    "sas": ("control", "rtl/cit_sas*.sv"),
    "kvq": ("datapath", "rtl/cit_kvq*.sv"),
    "fmcu": ("datapath", "rtl/cit_fmcu*.sv"),
    "rfu": ("datapath", "rtl/cit_rfu*.sv"),
    "pquant": ("datapath", "rtl/cit_pquant.sv"),
    "post": ("datapath", "rtl/cit_post.sv"),
    "fp": ("datapath", "rtl/cit_fp32_*.sv rtl/cit_recip.sv"),
}

# Catching test per unit: its own unit test where it has one. A top-level row is drawn with
# test-top and gets one top-level test (top:<name>) from choose.
TESTS = {
    "dma": "test-dma",
    "gbuf": "test-gbuf",
    "fmcu": "test-fmcu",
    "rfu": "test-rfu",
    "fp": "test-fp",
}
TOP_TEST = "test-top"
WAIVED = "waived"
MAX_WAIVED = 2

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"\(!", "("),
    (r"~", ""),
]

SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|localparam|parameter|typedef|"
                  r"logic|assert|assume|cover|\.|\)|`)")


def unit_files(pattern):
    out = subprocess.run(["bash", "-c", f"cd {ROOT} && ls {pattern}"], capture_output=True,
                         text=True, check=True)
    return [f for f in out.stdout.split() if not f.endswith("_pkg.sv")]


def mutate(text):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            return text[:match.start()] + replacement.replace("\\", "") + text[match.end():]
    return None


def candidates(kind):
    rows = []
    for unit, (unit_kind, pattern) in UNITS.items():
        if unit_kind != kind:
            continue
        for path in unit_files(pattern):
            with open(os.path.join(ROOT, path)) as handle:
                for number, text in enumerate(handle, 1):
                    text = text.rstrip("\n")
                    if SKIP.match(text) or mutate(text) is None:
                        continue
                    rows.append(f"{unit}\t{path}\t{number}")
    return rows


def shuf(lines, count, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True,
                            check=True).stdout
    source_path = os.path.join("/tmp", f"mutant_seed_{seed}")
    with open(source_path, "wb") as handle:
        handle.write(source)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source_path}"],
                         input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return out.stdout.split("\n")[:count]


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                rows.append(line.rstrip("\n").split("\t"))
    return rows


# A named draw takes only lines whose text is unique in their file, so that a row whose line
# is moved by a later edit is still planted at the same statement.
def named_candidates(unit, patterns, match):
    rows = []
    for path in unit_files(patterns):
        with open(os.path.join(ROOT, path)) as handle:
            lines = [text.rstrip("\n") for text in handle]
        counts = {}
        for text in lines:
            counts[text.strip()] = counts.get(text.strip(), 0) + 1
        for number, text in enumerate(lines, 1):
            if SKIP.match(text) or mutate(text) is None or counts[text.strip()] > 1:
                continue
            if match and not re.search(match, text):
                continue
            rows.append(f"{unit}\t{path}\t{number}")
    return rows


def draw(args):
    rows = read_table()
    if rows and not args.add:
        sys.exit("the table exists; later draws only add rows (use --add)")
    drawn = []
    tests = dict(TESTS)
    if args.unit:
        if not args.files or not rows:
            sys.exit("a named draw needs --files and adds to an existing table")
        drawn = shuf(named_candidates(args.unit, args.files, args.match), args.count,
                     f"{args.seed}-{args.unit}")
        tests[args.unit] = args.test or TOP_TEST
    else:
        for kind in ("control", "datapath"):
            drawn += shuf(candidates(kind), args.count // 2, f"{args.seed}-{kind}")
    # Removed rows leave gaps, so numbering continues after the highest id
    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1
    with open(TABLE, "a" if rows else "w") as handle:
        if not rows:
            handle.write(HEADER)
        for entry in drawn:
            unit, path, number = entry.split("\t")
            with open(os.path.join(ROOT, path)) as source:
                old = source.read().split("\n")[int(number) - 1]
            new = mutate(old)
            handle.write(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{old.strip()}\t{new.strip()}\t"
                         f"{tests.get(unit, TOP_TEST)}\n")
            next_id += 1


def run_unit(row, copy, timeout):
    mutant_id, unit, path, number, old, new, test = row[:7]
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns(".git", "build"))
    if not plant(copy, path, number, old, new):
        return "line gone", None
    # The build check elaborates the mutated module alone, after the packages, and finds its
    # submodules in rtl/ by name (one module per file).
    module = os.path.splitext(os.path.basename(path))[0]
    with open(os.path.join(copy, "rtl", "cit_default.f")) as handle:
        packages = [line.strip() for line in handle if line.strip().endswith("_pkg.sv")]
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                           "-y", "rtl", "--top-module", module] + packages + [path], cwd=copy,
                          capture_output=True)
    if lint.returncode != 0:
        return "does not build", None
    try:
        with open(os.path.join(copy, "mutant.log"), "w") as log:
            status = subprocess.run(["make"] + test.split() + [f"BUILD={copy}/build"], cwd=copy, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return "TIMED OUT", None
    return ("killed" if status != 0 else "SURVIVED"), None


# TOP-LEVEL MODEL
# Every top-level mutant is verilated on its own. Its C++ is then synced into a copy of the
# unmutated model's object folder, keeping the time stamps of files whose text is unchanged,
# so make compiles only the split files that the fault touches. The RTL paths are relative,
# so unchanged files compare equal. The model has the options of the test build in
# dv/tb/top.mk without coverage, which a row does not need and which slows the simulation.
def make_variable(name):
    out = subprocess.run(["make", "-s", "-f", "dv/tb/top.mk", "--eval", f"print-var: ; @echo $({name})",
                          "print-var"], cwd=ROOT, capture_output=True, text=True, check=True)
    return out.stdout.split()


def verilate(rtl_root, mdir):
    cflags = " ".join(["-std=c++17", f"-I{ROOT}/dv/model", f"-I{ROOT}/dv/tb"] + make_variable("TOP_DEFINES"))
    command = (["verilator"] + make_variable("TOP_VERILATOR_FLAGS") +
               ["-CFLAGS", cflags, "--top-module", "cit_top"] + make_variable("TOP_FLISTS") +
               ["-Mdir", mdir] + make_variable("TOP_CXX"))
    return subprocess.run(command, cwd=rtl_root, capture_output=True, text=True)


def compile_model(mdir, jobs, log, fast="-O1"):
    return subprocess.run(["make", "-C", mdir, "-f", "Vcit_top.mk", f"-j{jobs}", f"OPT_FAST={fast}",
                           "OPT_GLOBAL=-O1", "OPT_SLOW=-O0"], stdout=log,
                          stderr=subprocess.STDOUT).returncode


# The top makefile holds only the options and the testbench's C++ files, never anything of the RTL.
# It names the source folders relative to the object folder, so the copy made in a mutant's folder
# always differs, and copying it would recompile the Verilator runtime files of every row.
SYNC_SKIP = ("Vcit_top.mk",)


def sync_changed(source, destination):
    changed = 0
    header_changed = False
    for name in os.listdir(source):
        if name in SYNC_SKIP:
            continue
        new_path = os.path.join(source, name)
        old_path = os.path.join(destination, name)
        with open(new_path, "rb") as handle:
            text = handle.read()
        if os.path.exists(old_path):
            with open(old_path, "rb") as handle:
                if handle.read() == text:
                    continue
        shutil.copyfile(new_path, old_path)
        changed += name.endswith(".cpp")
        header_changed |= name.endswith(".h")
    return changed, header_changed


def build_base(work, jobs, base_obj=""):
    if base_obj:
        if not os.path.exists(os.path.join(base_obj, "Vcit_top")):
            sys.exit(f"no unmutated model in {base_obj}")
        return os.path.abspath(base_obj)
    base = os.path.join(work, "base")
    shutil.rmtree(base, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(base, "rtl"))
    result = verilate(base, "obj")
    with open(os.path.join(base, "build.log"), "w") as log:
        log.write(result.stdout + result.stderr)
        if result.returncode != 0 or compile_model(os.path.join(base, "obj"), jobs, log) != 0:
            sys.exit(f"the unmutated model does not build, log {base}/build.log")
    return os.path.join(base, "obj")


# The wall-clock limit of a top-level row applies to its test, as for the test of a unit row, so a
# build slowed by the machine's load is not a verdict.
def run_top(row, copy, base_obj, timeout):
    mutant_id, unit, path, number, old, new, test = row[:7]
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(copy, "rtl"))
    if not plant(copy, path, number, old, new):
        return "line gone", None
    start = time.monotonic()
    obj = os.path.join(copy, "obj")
    shutil.copytree(base_obj, obj, symlinks=True)
    with open(os.path.join(copy, "build.log"), "w") as log:
        result = verilate(copy, "gen")
        log.write(result.stdout + result.stderr)
        if result.returncode != 0:
            return "does not build", None
        changed, header_changed = sync_changed(os.path.join(copy, "gen"), obj)
        # A fault that changes the model's header recompiles every split file. The evaluation code
        # is then compiled at -O0, in about a third of the processor time of -O1. The rows of this
        # kind (M02, M33, M34) fail smoke at its first jobs, and a hang is caught by the cycle
        # watchdogs, so the slower model costs little.
        fast = "-O0" if header_changed else "-O1"
        if header_changed:
            # gcc refuses a precompiled header made at another optimization level, so it is remade
            pch = os.path.join(obj, "Vcit_top__pch.h.fast.gch")
            if os.path.exists(pch):
                os.remove(pch)
        log.write(f"{changed} C++ files changed, evaluation code at {fast}\n")
        log.flush()
        # Such a row compiles every split file, so it gets more jobs to end near the others
        if compile_model(obj, 4 if header_changed else 2, log, fast) != 0:
            return "does not build", None
        log.write(f"model built after {round(time.monotonic() - start)} s\n")
    shutil.rmtree(os.path.join(copy, "gen"))
    start = time.monotonic()
    verdict, cycles = run_top_test(os.path.join(obj, "Vcit_top"), test.split(":", 1)[1], copy, start + timeout)
    shutil.rmtree(obj)
    return verdict, cycles, round(time.monotonic() - start)


# The harness names the cycle of every failure and prints the cycles simulated at its end. A verdict
# needs one of them: a test that ends without either has not been judged.
FAIL_LINE = re.compile(r"\] FAIL at cycle (\d+): (.*)")
CYCLES_LINE = re.compile(r"\] (\d+) cycles in ")


def run_top_test(sim, name, folder, deadline):
    environment = dict(os.environ)
    environment.setdefault("CIT_GENERATOR_CASE", os.path.join(folder, "generator_case.bin"))
    log_path = os.path.join(folder, f"{name}.log")
    with open(log_path, "w") as log:
        process = subprocess.Popen([sim, f"+test={name}", "+seed=1", "+verilator+rand+reset+2"],
                                   cwd=folder, stdout=log, stderr=subprocess.STDOUT, env=environment)
        # The harness never clears a failure, so the first one decides the verdict, and the
        # test is stopped there instead of running on.
        while process.poll() is None:
            time.sleep(1)
            with open(log_path, errors="replace") as text:
                failure = FAIL_LINE.search(text.read())
            if failure:
                process.kill()
                process.wait()
                return "killed", int(failure.group(1))
            if time.monotonic() > deadline:
                process.kill()
                process.wait()
                return "TIMED OUT", None  # a wall-clock time-out is not a kill
    with open(log_path, errors="replace") as text:
        output = text.read()
    failure = FAIL_LINE.search(output)
    cycles = CYCLES_LINE.search(output)
    if failure:
        return "killed", int(failure.group(1))
    if not cycles:
        return f"NO CYCLE COUNT (exit {process.returncode})", None
    return ("killed" if process.returncode != 0 else "SURVIVED"), int(cycles.group(1))


def plant(copy, path, number, old, new):
    target = os.path.join(copy, path)
    if not os.path.exists(target):
        return False
    with open(target) as handle:
        lines = handle.read().split("\n")
    # A line moved by later edits is planted at the nearest line of the same text
    matches = [index for index, text in enumerate(lines) if text.strip() == old]
    if not matches:
        return False
    index = min(matches, key=lambda match: abs(match - (int(number) - 1)))
    lines[index] = lines[index].replace(old, new)
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_one(row, work, base_obj, timeout):
    mutant_id, unit, test = row[0], row[1], row[6]
    copy = os.path.join(work, mutant_id)
    shutil.rmtree(copy, ignore_errors=True)
    start = time.monotonic()
    test_seconds = None
    if test.startswith("top:"):
        verdict, cycles, *test_seconds = run_top(row, copy, base_obj, timeout)
    else:
        verdict, cycles = run_unit(row, copy, timeout)
    seconds = round(time.monotonic() - start)
    cycles_text = "-" if cycles is None else str(cycles)
    at = "" if cycles is None else f" at cycle {cycles}"
    test_time = f", test {test_seconds[0]} s" if test_seconds else ""
    print(f"{mutant_id} {unit} {test}: {verdict}{at} ({seconds} s{test_time})", flush=True)
    return mutant_id, unit, test, verdict, seconds, cycles_text


def write_results(results):
    known = {}
    if os.path.exists(RESULTS):
        with open(RESULTS) as handle:
            for line in handle:
                if not line.startswith("#") and line.strip():
                    fields = line.rstrip("\n").split("\t")
                    known[fields[0]] = (fields + ["-"])[:6]
    for mutant_id, unit, test, verdict, seconds, cycles in results:
        known[mutant_id] = [mutant_id, unit, test, verdict, str(seconds), cycles]
    with open(RESULTS, "w") as handle:
        handle.write(RESULTS_HEADER)
        for key in sorted(known):
            handle.write("\t".join(known[key]) + "\n")


# Rows start longest first by their last recorded time, so that no long row starts near the end. A
# row without a recorded time for its test starts first. A top-level row waits for the unmutated
# model, which is built beside the first unit-test rows, and a free worker takes the longest row
# that can start.
class Queue:
    def __init__(self, rows):
        self.rows = list(rows)
        self.base_ready = False
        self.condition = threading.Condition()

    def take(self):
        with self.condition:
            while True:
                for index, row in enumerate(self.rows):
                    if self.base_ready or not row[6].startswith("top:"):
                        return self.rows.pop(index)
                if not self.rows:
                    return None
                self.condition.wait()

    def open_base(self):
        with self.condition:
            self.base_ready = True
            self.condition.notify_all()


def run(args):
    rows = read_table()
    selected = [row for row in rows if (not args.units or row[1] in args.units.split(","))
                and (not args.ids or row[0] in args.ids.split(","))]
    unchosen = [row[0] for row in selected if row[6] == TOP_TEST]
    if unchosen:
        sys.exit(f"no catching test chosen for {' '.join(unchosen)} (run choose)")
    # A waived row is not run. Its reason is given in the Verification section, Mutants.
    waived = [row[0] for row in rows if row[6] == WAIVED]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"{len(waived)} rows waived ({' '.join(waived)}), at most {MAX_WAIVED} may be")
    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)
    recorded = {}
    if os.path.exists(RESULTS):
        with open(RESULTS) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if not line.startswith("#") and len(fields) >= 5 and fields[4].isdigit():
                    recorded[fields[0]] = (fields[2], int(fields[4]))

    def expected_seconds(row):
        test, seconds = recorded.get(row[0], ("", 0))
        return seconds if test == row[6] else float("inf")

    queue = Queue(sorted((row for row in selected if row[6] != WAIVED), key=expected_seconds, reverse=True))
    base = {"obj": None}
    results = []
    lock = threading.Lock()

    def prepare_base():
        try:
            if any(row[6].startswith("top:") for row in selected):
                start = time.monotonic()
                base["obj"] = build_base(work, args.jobs, args.base_obj)
                print(f"unmutated model ready ({round(time.monotonic() - start)} s)", flush=True)
        except SystemExit as error:
            print(error, flush=True)
        finally:
            queue.open_base()

    def worker():
        while True:
            row = queue.take()
            if row is None:
                return
            if row[6].startswith("top:") and base["obj"] is None:
                result = (row[0], row[1], row[6], "NO BASE MODEL", 0, "-")
            else:
                result = run_one(row, work, base["obj"], args.timeout)
            with lock:
                results.append(result)

    threads = [threading.Thread(target=prepare_base)]
    threads += [threading.Thread(target=worker) for _ in range(args.parallel)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    results.sort()
    results += [(row[0], row[1], WAIVED, WAIVED, 0, "-") for row in selected if row[6] == WAIVED]
    if args.record:
        write_results(results)
    survivors = [r for r in results if r[3] not in ("killed", WAIVED)]
    print(f"{len(results)} rows, {len(results) - len(survivors)} killed or waived, "
          f"{len(survivors)} not killed")
    for mutant_id, unit, test, verdict, seconds, cycles in results:
        print(f"  {mutant_id} {unit} {test} {verdict} {seconds} s {cycles} cycles")
    slowest = sorted(results, key=lambda result: result[4], reverse=True)[:5]
    print("slowest rows: " + ", ".join(f"{r[0]} {r[4]} s" for r in slowest) +
          f" (wall-clock limit {args.timeout} s)")
    sys.exit(1 if survivors else 0)


# CATCHING TEST CHOICE
# Each top-level row without a test gets the quickest CI test (timed on the unmutated model)
# that kills it, written into the table as top:<name>.
def choose(args):
    rows = read_table()
    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)
    base_obj = os.path.join(work, "base", "obj")
    if args.base_obj:
        base_obj = build_base(work, args.jobs, args.base_obj)
    elif not args.reuse_base or not os.path.exists(os.path.join(base_obj, "Vcit_top")):
        base_obj = build_base(work, args.jobs)
    if args.order:
        order = args.order.split(",")
    else:
        timing = {}
        for name in make_variable("TOP_CI_TESTS"):
            start = time.monotonic()
            verdict, cycles = run_top_test(os.path.join(base_obj, "Vcit_top"), name, os.path.dirname(base_obj),
                                           start + args.timeout)
            timing[name] = time.monotonic() - start
            print(f"base {name}: {verdict} ({timing[name]:.0f} s, {cycles} cycles)", flush=True)
        order = sorted(timing, key=timing.get)
    pending = [row for row in rows if row[6] == TOP_TEST and (not args.ids or row[0] in args.ids.split(","))]

    def pick(row):
        copy = os.path.join(work, row[0])
        start = time.monotonic()
        for name in order:
            shutil.rmtree(copy, ignore_errors=True)
            verdict, cycles, *_ = run_top(row[:6] + [f"top:{name}"], copy, base_obj, args.timeout)
            print(f"{row[0]} {name}: {verdict} ({cycles} cycles)", flush=True)
            if verdict in ("killed", "line gone", "does not build"):
                return row[0], name, verdict, round(time.monotonic() - start), cycles
        return row[0], None, "SURVIVED", round(time.monotonic() - start), None

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        picks = list(pool.map(pick, pending))
    chosen = {mutant_id: name for mutant_id, name, verdict, seconds, cycles in picks if verdict == "killed"}
    units = {row[0]: row[1] for row in rows}
    write_results([(mutant_id, units[mutant_id], f"top:{name}" if name else TOP_TEST, verdict, seconds,
                    "-" if cycles is None else str(cycles))
                   for mutant_id, name, verdict, seconds, cycles in picks])
    with open(TABLE) as handle:
        lines = handle.read().split("\n")
    for index, line in enumerate(lines):
        fields = line.split("\t")
        if not line.startswith("#") and fields[0] in chosen:
            fields[6] = f"top:{chosen[fields[0]]}"
            lines[index] = "\t".join(fields)
    with open(TABLE, "w") as handle:
        handle.write("\n".join(lines))
    for mutant_id, name, verdict, seconds, cycles in picks:
        print(f"  {mutant_id} {name or '-'} {verdict}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="cittern")
    draw_parser.add_argument("--add", action="store_true")
    draw_parser.add_argument("--unit", default="")
    draw_parser.add_argument("--files", default="")
    draw_parser.add_argument("--match", default="")
    draw_parser.add_argument("--test", default="")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    run_parser.add_argument("--timeout", type=int, default=3600)
    run_parser.add_argument("--parallel", type=int, default=1)
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--record", action="store_true")
    run_parser.add_argument("--base-obj", default="")
    choose_parser = sub.add_parser("choose")
    choose_parser.add_argument("--ids", default="")
    choose_parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    choose_parser.add_argument("--timeout", type=int, default=600)
    choose_parser.add_argument("--parallel", type=int, default=1)
    choose_parser.add_argument("--jobs", type=int, default=2)
    choose_parser.add_argument("--reuse-base", action="store_true")
    choose_parser.add_argument("--order", default="")
    choose_parser.add_argument("--base-obj", default="")
    args = parser.parse_args()
    {"draw": draw, "run": run, "choose": choose}[args.command](args)


if __name__ == "__main__":
    main()
