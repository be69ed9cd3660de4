#!/usr/bin/env python3
"""Unit-by-unit layout: gatesyn, laypnr under OpenROAD-flow-scripts, eqcheck."""

import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import time

INSTANCE = re.compile(r"^\s*(lk_\w+)\s+(?:#\s*\(|\w+\s*\()", re.M)
CORNERS = ("WC", "BC")


def say(text):
    print(f"pnr: {text}", flush=True)


def read_list(path):
    sources = []
    with open(path) as handle:
        for line in handle:
            for word in line.split("//")[0].split():
                if word.endswith(".v") or word.endswith(".sv"):
                    sources.append(word)
    return sources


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


def run(command, log, timeout, cwd=None, env=None):
    """Run a command into a log; return its exit code, or None on a time-out."""
    with open(log, "w") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                    cwd=cwd, env=env, timeout=timeout)
        except subprocess.TimeoutExpired:
            return None
    return result.returncode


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
        self.slack = {}
        self.drc = None
        self.routed = None
        self.equal = None
        self.state = "not run"
        self.faults = []
        self.paths = []
        self.seconds = 0.0

    def fail(self, text):
        self.faults.append(text)
        say(f"{self.name}: FAIL {text}")


def synthesize(unit, args, folder):
    say(f"{unit.name}: synthesis")
    synth = os.path.join(folder, "synth")
    stages = os.path.join(folder, "eq", "in", "stages")
    os.makedirs(synth)
    os.makedirs(os.path.dirname(stages))
    env = dict(os.environ, SYNTH_STAGES=stages, TMPDIR="/tmp")
    command = ["gatesyn", "tools/synth.tcl", unit.name, args.list, args.sdc, synth, "unit",
               str(args.cores), args.dont_use] + args.libs
    code = run(command, os.path.join(synth, "synth.log"), args.timeout, env=env)
    summary = read_summary(os.path.join(synth, "summary.txt"))
    if code != 0:
        unit.fail(f"synthesis ended with {'a time-out' if code is None else f'exit code {code}'}")
        return False
    if not re.fullmatch(r"[0-9]+", summary.get("cells", "")):
        unit.fail("synthesis summary has no cell count")
        return False
    unit.cells = int(summary["cells"])
    say(f"{unit.name}: {unit.cells} cells")
    return True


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
    code = run(command, os.path.join(folder, "flow.log"), args.timeout)
    if code is None:
        unit.fail(f"layout ran past {args.timeout} s")
    elif code != 0:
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
        for check in ("setup", "hold"):
            for corner in CORNERS:
                if (check, corner) not in unit.slack:
                    unit.fail(f"no {check} slack at {corner}")
                elif unit.slack[(check, corner)] < 0:
                    unit.fail(f"{check} slack {unit.slack[(check, corner)]} ps at {corner}")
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


def prove(unit, args, folder, flow):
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
    code = run(ref, os.path.join(job, "ref.log"), args.timeout)
    if code != 0:
        unit.fail(f"reference not written ({'time-out' if code is None else f'exit code {code}'})")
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
budget_wall_s: {args.timeout}
report_json: 'report.json'
""")
    code = run(["eqcheck", "--config", "job.yaml"], os.path.join(job, "eqcheck.log"),
               args.timeout + 60, cwd=job)
    verdict = ""
    with open(os.path.join(job, "eqcheck.log")) as handle:
        for line in handle:
            if "Verdict:" in line:
                verdict = line.split("Verdict:", 1)[1].strip()
    unit.equal = code == 0 and verdict.startswith("EQUIVALENT")
    if not unit.equal:
        meaning = {None: "time-out", 1: "not equivalent", 2: "no answer"}.get(code, f"exit code {code}")
        unit.fail(f"equivalence: {meaning}, {verdict or 'no verdict line'}")


def run_unit(unit, args):
    folder = os.path.abspath(os.path.join(args.out, unit.name))
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    started = time.time()
    if not synthesize(unit, args, folder):
        unit.state = "FAIL"
        return
    if unit.cells > args.max_cells:
        unit.state = "too large"
        say(f"{unit.name}: over {args.max_cells} cells, not laid out")
        return
    flow = lay_out(unit, args, folder)
    if flow is not None:
        judge_layout(unit, flow)
        prove(unit, args, folder, flow)
    unit.seconds = time.time() - started
    unit.state = "FAIL" if unit.faults else "PASS"
    say(f"{unit.name}: {unit.state} after {unit.seconds / 60:.1f} min")


def number(value):
    return "-" if value is None else f"{value:.1f}"


def table(units):
    head = ("unit", "cells", "setup WC", "setup BC", "hold WC", "hold BC", "DRC", "routed",
            "equivalent", "minutes", "result")
    rows = [head]
    for unit in units:
        rows.append((unit.name,
                     "-" if unit.cells is None else str(unit.cells),
                     number(unit.slack.get(("setup", "WC"))),
                     number(unit.slack.get(("setup", "BC"))),
                     number(unit.slack.get(("hold", "WC"))),
                     number(unit.slack.get(("hold", "BC"))),
                     "-" if unit.drc is None else str(unit.drc),
                     "-" if unit.routed is None else ("yes" if unit.routed else "no"),
                     "-" if unit.equal is None else ("yes" if unit.equal else "no"),
                     f"{unit.seconds / 60:.1f}" if unit.seconds else "-",
                     unit.state))
    widths = [max(len(row[i]) for row in rows) for i in range(len(head))]
    for row in rows:
        print("  " + "  ".join(cell.rjust(width) if 0 < i < len(head) - 1 else cell.ljust(width)
                               for i, (cell, width) in enumerate(zip(row, widths))), flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--config", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--cores", type=int, default=3)
    parser.add_argument("--max-cells", type=int, default=40000)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--dont-use", required=True)
    parser.add_argument("--macro", required=True)
    parser.add_argument("--macro-model", required=True)
    parser.add_argument("--lib", dest="libs", action="append", required=True)
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()

    # Pick the units: those the top instantiates, unless named
    sources = read_list(args.list)
    names = args.units or children(sources, args.top)
    unknown = [name for name in names if not module_file(sources, name)]
    if unknown:
        say(f"not in {args.list}: {' '.join(unknown)}")
        return 1
    say(f"units: {' '.join(names)}")

    # Lay out each unit, and the units below one that is too large
    units = []
    queue = list(names)
    while queue:
        name = queue.pop(0)
        if any(unit.name == name for unit in units):
            continue
        unit = Unit(name)
        units.append(unit)
        run_unit(unit, args)
        if unit.state == "too large":
            below = children(sources, name)
            if below:
                say(f"{name}: laying out its units instead: {' '.join(below)}")
            else:
                unit.fail("over the cell limit and has no units of its own")
                unit.state = "FAIL"
            queue[0:0] = [child for child in below if child not in queue]

    # Print the table, the failures and the paths that miss
    say("results (slack in ps)")
    table(units)
    for unit in units:
        for fault in unit.faults:
            say(f"{unit.name}: {fault}")
        for path in unit.paths:
            say(f"{unit.name}: failing path at {path}")
    too_large = [u.name for u in units if u.state == "too large"]
    if too_large:
        say(f"not laid out, over {args.max_cells} cells: {' '.join(too_large)} "
            "(their own units are laid out; their top-level logic is not)")
    failed = [u.name for u in units if u.state not in ("PASS", "too large")]
    passed = sum(1 for u in units if u.state == "PASS")
    say(f"{passed} passed, {len(failed)} failed{': ' + ' '.join(failed) if failed else ''}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
