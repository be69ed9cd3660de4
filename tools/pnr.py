#!/usr/bin/env python3
"""Unit-by-unit layout: gatesyn, laypnr under OpenROAD-flow-scripts, eqcheck."""

import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

INSTANCE = re.compile(r"^\s*(lk_\w+)\s+(?:#\s*\(|\w+\s*\()", re.M)
CORNERS = ("WC", "BC")

# Cells that a unit of instances and wiring may keep
# A constant on a port needs a tie cell, and a net that drives two output
# ports, or an input port that drives an output port, needs a buffer.
TIE_CELL = re.compile(r"^TIE(HI|LO)\w*_ASAP7\w*$")
BUFFER_CELL = re.compile(r"^(BUF|HB)\w*_ASAP7\w*$")

# Memory plan
# The flow was seen to take up to 9 GB for 20,000 cells, so a layout with its
# proof is planned at that rate, and a synthesis run at the least amount.
GB_PER_CELL = 9.0 / 20000
LEAST_GB = 1.0

PRINT = threading.Lock()
STOP = threading.Event()


def say(text):
    with PRINT:
        print(f"pnr: {text}", flush=True)


def read_list(path):
    sources = []
    includes = []
    with open(path) as handle:
        for line in handle:
            for word in line.split("//")[0].split():
                if word.startswith("+incdir+"):
                    includes += [folder for folder in word[len("+incdir+"):].split("+") if folder]
                elif word.endswith(".v") or word.endswith(".sv"):
                    sources.append(word)
    return sources, includes


def module_file(sources, name):
    for file in sources:
        if os.path.basename(file) == f"{name}.v":
            return file
    return None


def children(sources, name):
    file = module_file(sources, name)
    found = []
    with open(file) as handle:
        text = handle.read()
    for child in INSTANCE.findall(text):
        if child != name and child not in found and module_file(sources, child):
            found.append(child)
    return found


def module_count(sources, name, args):
    """The module count that a unit takes, or "1" for a unit without the parameter."""
    with open(module_file(sources, name)) as handle:
        text = handle.read()
    return str(args.modules) if re.search(r"\bparameter\s+MODULES\b", text) else "1"


def ended(code, args):
    if code is None:
        return "was ended by an interrupt" if STOP.is_set() else f"ran past the unit's {args.timeout} s"
    return f"exit code {code}"


def stop_group(process):
    """End the command's process group, politely first; return the usage of its leader."""
    try:
        os.killpg(process.pid, signal.SIGTERM)
    except ProcessLookupError:
        pass
    limit = time.monotonic() + 10
    reaped = (0, 0, None)
    while time.monotonic() < limit:
        reaped = os.wait4(process.pid, os.WNOHANG)
        if reaped[0]:
            break
        time.sleep(0.2)
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass
    if not reaped[0]:
        reaped = os.wait4(process.pid, 0)
    process.returncode = -signal.SIGKILL
    return reaped[2]


def run(command, log, unit, args, cwd=None, env=None):
    """Run a command into a log within the unit's time; return its exit code, or None past it."""
    with open(log, "w") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        handle.flush()
        if unit.left(args) <= 0:
            return None
        started = time.monotonic()
        limit = started + unit.left(args)
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                                   cwd=cwd, env=env, start_new_session=True)
        code = None
        try:
            while True:
                pid, status, usage = os.wait4(process.pid, os.WNOHANG)
                if pid:
                    code = process.returncode = os.waitstatus_to_exitcode(status)
                    unit.peak_kb = max(unit.peak_kb, usage.ru_maxrss)
                    break
                if STOP.is_set() or time.monotonic() > limit:
                    usage = stop_group(process)
                    unit.peak_kb = max(unit.peak_kb, usage.ru_maxrss)
                    break
                time.sleep(0.5)
        finally:
            if process.returncode is None:
                stop_group(process)
            unit.seconds += time.monotonic() - started
    return code


def read_summary(path):
    values = {}
    if not os.path.isfile(path):
        return values
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 2:
                values[words[0]] = words[1]
    return values


class Unit:
    def __init__(self, name):
        self.name = name
        self.cells = None
        self.own = None
        self.slack = {}
        self.latency = {}
        self.drc = None
        self.routed = None
        self.equal = None
        self.state = "not run"
        self.faults = []
        self.paths = []
        self.seconds = 0.0
        self.peak_kb = 0
        self.need_gb = LEAST_GB
        self.below = []

    def left(self, args):
        return args.timeout - self.seconds

    def fail(self, text):
        self.faults.append(text)
        say(f"{self.name}: FAIL {text}")


def synthesize(unit, args, folder, sources):
    say(f"{unit.name}: synthesis")
    synth = os.path.join(folder, "synth")
    stages = os.path.join(folder, "eq", "in", "stages")
    os.makedirs(synth)
    os.makedirs(os.path.dirname(stages))
    env = dict(os.environ, SYNTH_STAGES=stages, TMPDIR="/tmp")
    command = ["gatesyn", "tools/synth.tcl", unit.name, args.list, args.sdc, synth, "unit",
               str(args.cores), args.dont_use, module_count(sources, unit.name, args)] + args.libs
    code = run(command, os.path.join(synth, "synth.log"), unit, args, env=env)
    summary = read_summary(os.path.join(synth, "summary.txt"))
    if code != 0:
        unit.fail(f"synthesis {ended(code, args)}")
        return False
    if not re.fullmatch(r"[0-9]+", summary.get("cells", "")):
        unit.fail("synthesis summary has no cell count")
        return False
    unit.cells = int(summary["cells"])
    say(f"{unit.name}: {unit.cells} cells")
    return True


def check_split(unit, args, folder, sources, includes, below, reason):
    """Synthesize a unit that is replaced with its units as black boxes and count what is left."""
    say(f"{unit.name}: {reason}, synthesis with {' '.join(below)} as black boxes")
    split = os.path.join(folder, "split")
    os.makedirs(split)
    command = ["gatesyn", "--top", unit.name, "--sdc", args.sdc, "--same-polarity", "--no-loops",
               "--threads", str(args.cores), "--stat", os.path.join(split, "cell_usage.txt"),
               "-o", os.path.join(split, "netlist.v")]
    for folder_name in includes:
        command += ["-I", folder_name]
    for folder_name in dict.fromkeys(os.path.dirname(file) for file in sources):
        command += ["-y", folder_name]
    for lib in args.libs:
        command += ["--lib", lib]
    for pattern in args.dont_use.split():
        command += ["--dont-use", pattern]
    for child in below:
        command += ["--blackbox", child]
    if module_count(sources, unit.name, args) != "1":
        command += ["-G", f"MODULES={args.modules}"]
    command.append(module_file(sources, unit.name))
    code = run(command, os.path.join(split, "synth.log"), unit, args, env=dict(os.environ, TMPDIR="/tmp"))
    if code != 0:
        unit.fail(f"synthesis with black boxes {ended(code, args)}")
        return

    # Sort the cells of the statistics into boxes, wiring and logic
    counts = {"box": 0, "tie": 0, "buffer": 0, "logic": 0}
    logic = {}
    total = None
    rows = False
    with open(os.path.join(split, "cell_usage.txt")) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 3 and words[2] == "cells" and words[0].isdigit():
                total = int(words[0])
                rows = True
            elif rows and len(words) == 3 and words[0].isdigit():
                count, name = int(words[0]), words[2]
                if name in below or name == args.macro:
                    counts["box"] += count
                elif TIE_CELL.match(name):
                    counts["tie"] += count
                elif BUFFER_CELL.match(name):
                    counts["buffer"] += count
                else:
                    counts["logic"] += count
                    logic[name] = count
            elif rows and words:
                rows = False
    if total is None or total != sum(counts.values()):
        unit.fail("cell statistics of the black-box synthesis unreadable")
        return
    unit.own = counts["logic"]
    say(f"{unit.name}: {counts['box']} instances, {counts['tie']} tie cells, {counts['buffer']} buffers, "
        f"{counts['logic']} logic cells of its own")
    if unit.own:
        largest = sorted(logic.items(), key=lambda item: -item[1])[:5]
        unit.fail(f"{reason} with {unit.own} logic cells of its own "
                  f"({', '.join(f'{count} {name}' for name, count in largest)})")


def lay_out(unit, args, folder):
    say(f"{unit.name}: layout on {args.cores} cores, log in {folder}/flow.log")
    flow_home = os.environ.get("FLOW_HOME", "")
    laypnr = shutil.which("laypnr")
    if not flow_home or not laypnr:
        unit.fail("FLOW_HOME is not set or laypnr is not on PATH")
        return None
    work = os.path.join(folder, "flow")
    command = ["make", "-f", os.path.join(flow_home, "Makefile"),
               f"DESIGN_CONFIG={os.path.abspath(args.config)}",
               f"DESIGN_NAME={unit.name}",
               f"SYNTH_NETLIST_FILES={os.path.join(folder, 'synth', 'netlist.v')}",
               f"OPENROAD_EXE={laypnr}",
               f"NUM_CORES={args.cores}",
               f"WORK_HOME={work}",
               "finish"]
    code = run(command, os.path.join(folder, "flow.log"), unit, args)
    if code is None:
        unit.fail(f"layout {ended(code, args)}")
        return None
    if code != 0:
        unit.fail(f"layout ended with exit code {code}")
    return os.path.join(work, "{}", "asap7", unit.name, "base")


def judge_layout(unit, flow):
    reports = flow.format("reports")
    logs = flow.format("logs")

    # Slack by corner and routing state from the final report hook
    corners = os.path.join(reports, "6_corners.rpt")
    if not os.path.isfile(corners):
        unit.fail("6_corners.rpt missing")
    else:
        with open(corners) as handle:
            text = handle.read()
        for line in text.splitlines():
            words = line.split()
            if len(words) == 3 and words[0] in ("setup", "hold") and words[1] in CORNERS:
                if re.fullmatch(r"-?[0-9]+(\.[0-9]+)?", words[2]):
                    unit.slack[(words[0], words[1])] = float(words[2])
                else:
                    unit.fail(f"{words[0]} at {words[1]} is '{words[2]}'")
            elif len(words) == 2 and words[0] == "routed" and words[1] in ("0", "1"):
                unit.routed = words[1] == "1"
            elif len(words) >= 2 and words[0] == "latency" and words[1] in CORNERS:
                read_latency(unit, words[1], words[2:])
        for check in ("setup", "hold"):
            for corner in CORNERS:
                if (check, corner) not in unit.slack:
                    unit.fail(f"no {check} slack at {corner}")
                elif unit.slack[(check, corner)] < 0:
                    unit.fail(f"{check} slack {unit.slack[(check, corner)]} ps at {corner}")
        for corner in CORNERS:
            if corner not in unit.latency:
                unit.fail(f"no clock latency at {corner}")
        if unit.routed is None:
            unit.fail("routing state missing")
        elif not unit.routed:
            unit.fail("nets left unrouted")
        unit.paths = failing_paths(text)

    # Worst over both corners, as the flow reports it, must agree
    metrics = os.path.join(logs, "6_report.json")
    try:
        with open(metrics) as handle:
            finish = json.load(handle)
        for check in ("setup", "hold"):
            flow_worst = float(finish[f"finish__timing__{check}__ws"])
            ours = [unit.slack[(check, c)] for c in CORNERS if (check, c) in unit.slack]
            if len(ours) == len(CORNERS) and abs(min(ours) - flow_worst) > 0.01:
                unit.fail(f"{check} slack by corner disagrees with the flow's {flow_worst}")
    except (OSError, ValueError, KeyError, TypeError) as error:
        unit.fail(f"6_report.json unreadable ({error})")

    # Router violations from the route step's metrics and report
    route = os.path.join(logs, "5_2_route.json")
    drc_report = os.path.join(reports, "5_route_drc.rpt")
    try:
        with open(route) as handle:
            unit.drc = int(json.load(handle)["detailedroute__route__drc_errors"])
    except (OSError, ValueError, KeyError, TypeError) as error:
        unit.fail(f"router violation count unreadable ({error})")
    if not os.path.isfile(drc_report):
        unit.fail("5_route_drc.rpt missing")
    else:
        with open(drc_report) as handle:
            listed = sum(1 for line in handle if line.startswith("violation type"))
        if unit.drc is not None and listed != unit.drc:
            unit.fail(f"5_route_drc.rpt lists {listed} violations, the metrics {unit.drc}")
    if unit.drc:
        unit.fail(f"{unit.drc} router violations")


def read_latency(unit, corner, values):
    """Smallest and largest clock latency at a register clock pin, or None without a register."""
    if values == ["none"]:
        unit.latency[corner] = None
        return
    if len(values) == 2 and all(re.fullmatch(r"-?[0-9]+(\.[0-9]+)?", value) for value in values):
        smallest, largest = float(values[0]), float(values[1])
        if smallest <= largest:
            unit.latency[corner] = (smallest, largest)
            return
    unit.fail(f"clock latency at {corner} is '{' '.join(values)}'")


def failing_paths(text):
    """Start, end and corner of each failing path in the appended reports."""
    paths = []
    start = end = corner = None
    for line in text.splitlines():
        if line.startswith("Startpoint:"):
            start = line.split(None, 1)[1]
        elif line.startswith("Endpoint:"):
            end = line.split(None, 1)[1]
        elif line.startswith("Corner:"):
            corner = line.split(None, 1)[1]
        elif "slack (VIOLATED)" in line:
            paths.append(f"{corner}: {start} -> {end}, slack {line.split()[0]} ps")
    return paths


def prove(unit, args, folder, flow, sources):
    say(f"{unit.name}: equivalence of the routed netlist with the RTL")
    job = os.path.join(folder, "eq")
    inputs = os.path.join(job, "in")
    routed = os.path.join(flow.format("results"), "6_final.v")
    if not os.path.isfile(routed):
        unit.fail("routed netlist 6_final.v missing")
        unit.equal = False
        return
    shutil.copy(routed, os.path.join(inputs, "routed.v"))
    ref = ["gatesyn", "ref", "--top", unit.name, "--blackbox", args.macro,
           "-o", os.path.join(inputs, "ref.v"), "--findings", os.path.join(job, "ref.found"),
           "-f", args.list, args.macro_model]
    if module_count(sources, unit.name, args) != "1":
        ref[2:2] = ["-G", f"MODULES={args.modules}"]
    code = run(ref, os.path.join(job, "ref.log"), unit, args)
    if code != 0:
        unit.fail(f"reference not written ({ended(code, args)})")
        unit.equal = False
        return
    # The macro is a box of the reference in both designs, not a library cell
    libs = ", ".join(f"'{lib}'" for lib in args.libs
                     if not os.path.basename(lib).startswith(args.macro))
    with open(os.path.join(inputs, "routed.v")) as handle:
        clocked = re.search(r"^\s*input\s+clk\s*;", handle.read(), re.M) is not None
    clock = "clock: ['clk']\n" if clocked else ""
    with open(os.path.join(job, "job.yaml"), "w") as handle:
        handle.write(f"""input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '{unit.name}'
verilog_design2_top: '{unit.name}'
liberty_files: [{libs}]
mode: replace
golden_x: free
coarse_cells: true
{clock}hints: ['in/stages']
threads: {args.cores}
budget_wall_s: {max(1, int(unit.left(args)) - 60)}
report_json: 'report.json'
""")
    code = run(["eqcheck", "--config", "job.yaml"], os.path.join(job, "eqcheck.log"),
               unit, args, cwd=job)
    verdict = ""
    with open(os.path.join(job, "eqcheck.log")) as handle:
        for line in handle:
            if "Verdict:" in line:
                verdict = line.split("Verdict:", 1)[1].strip()
    unit.equal = code == 0 and verdict.startswith("EQUIVALENT")
    if not unit.equal:
        meaning = {1: "not equivalent", 2: "no answer"}.get(code) or ended(code, args)
        unit.fail(f"equivalence: {meaning}, {verdict or 'no verdict line'}")


def first_steps(unit, args, sources, includes):
    """Synthesis, and the split check of a unit over the limit; return the units to add."""
    folder = os.path.abspath(os.path.join(args.out, unit.name))
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    if unit.name == args.top:
        reason = "top of the design"
    else:
        if not synthesize(unit, args, folder, sources):
            unit.state = "FAIL"
            return []
        if unit.cells <= args.max_cells:
            unit.need_gb = max(LEAST_GB, unit.cells * GB_PER_CELL)
            unit.state = "waiting"
            return []
        reason = f"over {args.max_cells} cells"
    below = children(sources, unit.name)
    if not below:
        unit.fail("over the cell limit and has no units of its own")
        unit.state = "FAIL"
        return []
    unit.below = below
    check_split(unit, args, folder, sources, includes, below, reason)
    unit.state = "FAIL" if unit.faults else "split"
    say(f"{unit.name}: laying out its units instead: {' '.join(below)}")
    return below


def last_steps(unit, args, sources):
    """Layout, its reports and the proof of a unit within the limit."""
    folder = os.path.abspath(os.path.join(args.out, unit.name))
    flow = lay_out(unit, args, folder)
    if flow is not None:
        judge_layout(unit, flow)
        prove(unit, args, folder, flow, sources)
    unit.state = "FAIL" if unit.faults else "PASS"


class Plan:
    """Units and their steps, run side by side within the jobs and the memory."""

    def __init__(self, args, sources, includes, names):
        self.args = args
        self.sources = sources
        self.includes = includes
        self.ready = threading.Condition()
        self.units = {}
        self.steps = []
        self.busy = 0
        self.used_gb = 0.0
        self.add(names)

    def add(self, names):
        for name in names:
            if name not in self.units:
                self.units[name] = Unit(name)
                self.steps.append(("first", self.units[name]))

    def in_order(self, names):
        """Each unit followed by the units that replace it, as a serial run would list them."""
        found = []

        def visit(names):
            for name in names:
                if name in self.units and self.units[name] not in found:
                    found.append(self.units[name])
                    visit(self.units[name].below)

        visit(names)
        return found + [unit for unit in self.units.values() if unit not in found]

    def pick(self):
        """Synthesis first, then the largest layout that fits in the memory left."""
        firsts = [step for step in self.steps if step[0] == "first"]
        if firsts:
            return firsts[0], LEAST_GB
        for step in sorted(self.steps, key=lambda step: -step[1].cells):
            need = step[1].need_gb
            if self.busy == 0 or self.used_gb + need <= self.args.memory:
                return step, need
        return None, 0.0

    def take(self):
        with self.ready:
            while not STOP.is_set():
                step, need = self.pick()
                if step:
                    self.steps.remove(step)
                    self.busy += 1
                    self.used_gb += need
                    return step, need
                if self.busy == 0:
                    return None
                self.ready.wait(1.0)
            return None

    def give_back(self, step, need, names):
        with self.ready:
            self.busy -= 1
            self.used_gb -= need
            kind, unit = step
            if kind == "first" and unit.state == "waiting":
                self.steps.append(("last", unit))
            self.add(names)
            self.ready.notify_all()

    def work(self):
        while True:
            taken = self.take()
            if taken is None:
                with self.ready:
                    self.ready.notify_all()
                return
            (kind, unit), need = taken
            names = []
            try:
                if kind == "first":
                    names = first_steps(unit, self.args, self.sources, self.includes)
                else:
                    say(f"{unit.name}: {self.busy} steps running, {self.used_gb:.1f} of "
                        f"{self.args.memory} GB planned")
                    last_steps(unit, self.args, self.sources)
            except Exception as error:
                unit.fail(f"script error in its {kind} steps: {error!r}")
                unit.state = "FAIL"
            if STOP.is_set() and unit.state not in ("PASS", "FAIL", "split"):
                unit.fail("stopped before its end")
                unit.state = "FAIL"
            if kind == "last" or unit.state != "waiting":
                say(f"{unit.name}: {unit.state} after {unit.seconds / 60:.1f} min, "
                    f"peak {unit.peak_kb / 1048576:.1f} GB")
            self.give_back((kind, unit), need, names)


def number(value):
    return "-" if value is None else f"{value:.1f}"


def latency(unit, corner, end):
    if corner not in unit.latency:
        return "-"
    if unit.latency[corner] is None:
        return "none"
    return number(unit.latency[corner][end])


def table(units):
    head = ("unit", "cells", "own logic", "setup WC", "setup BC", "hold WC", "hold BC",
            "latency WC min", "latency WC max", "latency BC min", "latency BC max", "DRC", "routed",
            "equivalent", "minutes", "result")
    rows = [head]
    for unit in units:
        rows.append((unit.name,
                     "-" if unit.cells is None else str(unit.cells),
                     "-" if unit.own is None else str(unit.own),
                     number(unit.slack.get(("setup", "WC"))),
                     number(unit.slack.get(("setup", "BC"))),
                     number(unit.slack.get(("hold", "WC"))),
                     number(unit.slack.get(("hold", "BC"))),
                     latency(unit, "WC", 0),
                     latency(unit, "WC", 1),
                     latency(unit, "BC", 0),
                     latency(unit, "BC", 1),
                     "-" if unit.drc is None else str(unit.drc),
                     "-" if unit.routed is None else ("yes" if unit.routed else "no"),
                     "-" if unit.equal is None else ("yes" if unit.equal else "no"),
                     f"{unit.seconds / 60:.1f}" if unit.seconds else "-",
                     unit.state))
    widths = [max(len(row[i]) for row in rows) for i in range(len(head))]
    with PRINT:
        for row in rows:
            print("  " + "  ".join(cell.rjust(width) if 0 < i < len(head) - 1 else cell.ljust(width)
                                   for i, (cell, width) in enumerate(zip(row, widths))), flush=True)


def spread(units):
    """Largest clock latency of any unit less the smallest, at each corner."""
    laid_out = [unit for unit in units if unit.state != "split"]
    for corner in CORNERS:
        known = [unit for unit in laid_out if unit.latency.get(corner)]
        if not known:
            say(f"clock latency spread at {corner}: no unit has latency figures")
            continue
        early = min(known, key=lambda unit: unit.latency[corner][0])
        late = max(known, key=lambda unit: unit.latency[corner][1])
        smallest, largest = early.latency[corner][0], late.latency[corner][1]
        say(f"clock latency spread at {corner}: {largest - smallest:.1f} ps, from {smallest:.1f} ps "
            f"in {early.name} to {largest:.1f} ps in {late.name}, over {len(known)} units")
    no_register = [unit.name for unit in laid_out if any(
        corner in unit.latency and unit.latency[corner] is None for corner in CORNERS)]
    unknown = [unit.name for unit in laid_out if unit.name not in no_register
               and not all(unit.latency.get(corner) for corner in CORNERS)]
    if no_register:
        say(f"clock latency spread leaves out units without a register: {' '.join(no_register)}")
    if unknown:
        say(f"clock latency spread leaves out units without latency figures: {' '.join(unknown)}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--config", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--cores", type=int, default=3)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--memory", type=float, default=20.0)
    parser.add_argument("--max-cells", type=int, default=40000)
    parser.add_argument("--timeout", type=int, default=10800)
    parser.add_argument("--dont-use", required=True)
    parser.add_argument("--macro", required=True)
    parser.add_argument("--macro-model", required=True)
    parser.add_argument("--lib", dest="libs", action="append", required=True)
    parser.add_argument("--modules", type=int, choices=(1, 2), default=1)
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()
    if args.jobs < 1 or args.cores < 1 or args.memory <= 0 or args.timeout < 1:
        say("jobs, cores, memory and time-out must be positive")
        return 1

    # Pick the units: the top, which its units replace, unless units are named
    sources, includes = read_list(args.list)
    names = args.units or [args.top]
    unknown = [name for name in names if not module_file(sources, name)]
    if unknown:
        say(f"not in {args.list}: {' '.join(unknown)}")
        return 1
    say(f"units: {' '.join(names)}, at {args.modules} module{'s' if args.modules > 1 else ''}")
    say(f"{args.jobs} jobs of {args.cores} cores, layouts planned within {args.memory} GB, "
        f"{args.timeout} s for each unit")

    # End the running steps on an interrupt or a termination
    def stop(number, frame):
        STOP.set()
    signal.signal(signal.SIGINT, stop)
    signal.signal(signal.SIGTERM, stop)

    # Run the units side by side, and the units below one that is too large
    plan = Plan(args, sources, includes, names)
    workers = [threading.Thread(target=plan.work, daemon=True) for _ in range(args.jobs)]
    for worker in workers:
        worker.start()
    for worker in workers:
        while worker.is_alive():
            worker.join(0.5)
    if STOP.is_set():
        say("interrupted, the running steps were ended")
    units = plan.in_order(names)
    for unit in units:
        if unit.state not in ("PASS", "FAIL", "split"):
            unit.fail("never finished")
            unit.state = "FAIL"

    # Print the table, the failures and the paths that miss
    say("results (slack and clock latency in ps, own logic in cells)")
    table(units)
    spread(units)
    for unit in units:
        for fault in unit.faults:
            say(f"{unit.name}: {fault}")
        for path in unit.paths:
            say(f"{unit.name}: failing path at {path}")
    split = [u.name for u in units if u.state == "split"]
    if split:
        say(f"not laid out, the top or over {args.max_cells} cells, with only instances and wiring: "
            f"{' '.join(split)} (their units are laid out in their place)")
    failed = [u.name for u in units if u.state != "PASS" and u.state != "split"]
    passed = sum(1 for u in units if u.state == "PASS")
    say(f"{passed} passed, {len(failed)} failed{': ' + ' '.join(failed) if failed else ''}")
    return 1 if failed or STOP.is_set() else 0


if __name__ == "__main__":
    sys.exit(main())
