#!/usr/bin/env python3
"""Read the flow's reports of finished unit runs and check them for sign-off."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
COMMIT = re.compile(r"^[0-9a-f]{7,40}$")
CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")
SLACK = re.compile(r"^(WC|BC) (setup|hold) (\S+) (\S+)$")
NUMBER = re.compile(r"^-?\d+\.\d+$")
NO_PATHS = re.compile(r"^(WC|BC) (setup|hold) no paths$")
SETUP_CLEAN = "check_setup clean"
SETUP_PROBLEM = re.compile(r"^check_setup (.+)$")
UNROUTED_NET = re.compile(r"^unrouted net \S+$")
UNROUTED = re.compile(r"^unrouted (\d+)$")
NO_PARASITICS_AT = re.compile(r"^no parasitics at \S+$")
NO_PARASITICS = re.compile(r"^no parasitics (\d+)$")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")
STEP_FAILED = re.compile(r"^Command (exited with non-zero status|terminated by signal)")
STEP = re.compile(r"^([1-6])_\w+\.log$")
ESTIMATES = "Falling back to global route-based estimates"
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_]\w*);$")
CLOCK = re.compile(r"^create_clock -name (\S+) -period (\d+(?:\.\d+)?)(?: \[get_ports \{?([^}\]]*)\}?\])?\s*$")
PORT_DELAY = re.compile(r"^set_(input|output)_delay (-?\d+(?:\.\d+)?) (.*)\[get_ports (?:\{([^}]*)\}|(\S+))\]$")
DELAY_CLOCK = re.compile(r"-clock \[get_clocks (?:\{([^}]*)\}|([^\s\]]+))\] ")
REFERENCE_PIN = re.compile(r"-reference_pin \[get_pins (?:\{[^}]*\}|[^\s\]]+)\] ")
DELAY_FLAGS = {"-min", "-max", "-add_delay"}
PROPAGATED = re.compile(r"^set_propagated_clock \[get_clocks \{?[^}\]]*\}?\]$")

# 575 MHz, in ps as OpenSTA writes the constraints
CLOCK_PERIOD = 1739.0

# Port budgets and the one timing exception of every run (Layout, section
# Constraints). Any other command in the routed constraints, such as another
# exception, an uncertainty or a derate, fails the run.
PORT_DELAYS = {"max": 0.20 * CLOCK_PERIOD, "min": 0.0}
EXCEPTIONS = {"set_false_path -from [get_ports {rst_async_n}]"}
DRC_METRIC = "detailedroute__route__drc_errors"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    try:
        return path.read_text()
    except UnicodeDecodeError as error:
        raise ReportError(f"{path.name} is not text: {error}") from None


def read_commit(run):
    commit = read(run / "commit.txt")
    if not COMMIT.match(commit.strip()):
        raise ReportError(f"commit.txt holds {commit!r}, not one commit")
    return commit.strip()


def read_cells(reports):
    cells = [int(m.group(1)) for m in map(CELLS.match, read(reports / "synth_stat.txt").splitlines()) if m]
    if len(cells) != 1:
        raise ReportError(f"{len(cells)} cell counts in synth_stat.txt, expected one")
    return cells[0]


def read_signoff(reports):
    """Slack per corner and check, timing setup problems, drivers without
    parasitics and unrouted nets."""
    text = read(reports / "6_signoff.rpt")
    lines = text.splitlines()
    if not text.endswith("\n") or not lines or not UNROUTED.match(lines[-1]):
        raise ReportError("6_signoff.rpt does not end with its unrouted count, it was cut short")

    slack = {}
    problems = []
    clean = False
    listed = 0
    unannotated = []
    unannotated_listed = 0
    for line in lines[:-1]:
        if m := NO_PATHS.match(line):
            raise ReportError(f"no {m.group(1)} {m.group(2)} paths timed in 6_signoff.rpt")
        elif m := SLACK.match(line):
            corner, check, value = m.group(1, 2, 3)
            if (corner, check) in slack:
                raise ReportError(f"two {corner} {check} lines in 6_signoff.rpt")
            if not NUMBER.match(value):
                raise ReportError(f"{corner} {check} slack {value!r} in 6_signoff.rpt is not a number")
            slack[(corner, check)] = value
        elif line == SETUP_CLEAN:
            if clean:
                raise ReportError("two check_setup results in 6_signoff.rpt")
            clean = True
        elif m := SETUP_PROBLEM.match(line):
            problems.append(m.group(1))
        elif NO_PARASITICS_AT.match(line):
            unannotated_listed += 1
        elif m := NO_PARASITICS.match(line):
            unannotated.append(int(m.group(1)))
        elif UNROUTED_NET.match(line):
            listed += 1
        else:
            raise ReportError(f"unparsed line in 6_signoff.rpt: {line!r}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"no {corner} {check} slack in 6_signoff.rpt")

    if clean == bool(problems):
        raise ReportError("6_signoff.rpt has no single check_setup result")
    if len(unannotated) != 1:
        raise ReportError("6_signoff.rpt has no single count of drivers without parasitics "
                          "(run.sh -r writes it again with the current signoff.tcl)")
    if unannotated[0] != unannotated_listed:
        raise ReportError(f"6_signoff.rpt counts {unannotated[0]} drivers without parasitics "
                          f"and lists {unannotated_listed}")

    unrouted = int(UNROUTED.match(lines[-1]).group(1))
    if unrouted != listed:
        raise ReportError(f"6_signoff.rpt counts {unrouted} unrouted nets and lists {listed}")
    return slack, problems, unannotated[0], unrouted


def read_drc(reports, logs):
    """Router DRC count, on which the route metrics and the DRC report must agree."""
    try:
        metrics = json.loads(read(logs / "5_2_route.json"))
    except ValueError as error:
        raise ReportError(f"5_2_route.json does not parse: {error}") from None
    if not isinstance(metrics, dict) or DRC_METRIC not in metrics:
        raise ReportError("no DRC count in 5_2_route.json")
    drc = metrics[DRC_METRIC]
    if not isinstance(drc, int) or isinstance(drc, bool) or drc < 0:
        raise ReportError(f"DRC count {drc!r} in 5_2_route.json is not a count")

    # The router writes the report even when it is clean, so a missing one
    # means it never finished.
    listed = sum(line.strip().startswith("violation type:")
                 for line in read(reports / "5_route_drc.rpt").splitlines())
    if listed != drc:
        raise ReportError(f"5_route_drc.rpt lists {listed} violations, 5_2_route.json counts {drc}")
    return drc


def read_steps(logs):
    """Run time of the flow, from step logs that each ended without an error."""
    steps = sorted(logs.glob("*.log"))
    seconds = 0.0
    for log in steps:
        if log.name.endswith(".tmp.log"):
            raise ReportError(f"{log.name} is the log of a step still running or killed")
        if not STEP.match(log.name):
            raise ReportError(f"{log.name} is not the log of a step of the flow")
        lines = log.read_text(errors="replace").splitlines()
        for line in lines:
            if STEP_FAILED.match(line):
                raise ReportError(f"{log.name}: {line}")
        times = [line for line in lines if line.startswith("Elapsed time:")]
        if len(times) != 1:
            raise ReportError(f"{log.name} has {len(times)} elapsed times, expected one")
        if not (m := ELAPSED.match(times[0])):
            raise ReportError(f"unparsed elapsed time in {log.name}: {times[0]!r}")
        seconds += int(m.group(1) or 0) * 3600 + int(m.group(2)) * 60 + float(m.group(3))

    names = {log.name for log in steps}
    for name in ("5_2_route.log", "6_report.log"):
        if name not in names:
            raise ReportError(f"no {name}, the flow did not finish")
    for stage in "123456":
        if not any(name.startswith(stage) for name in names):
            raise ReportError(f"no log of stage {stage}, the flow did not finish")
    if ESTIMATES in (logs / "6_report.log").read_text(errors="replace"):
        raise ReportError("6_report.log timed global-route estimates, not extracted parasitics")
    return steps, seconds


def read_ports(results):
    """Input and output port bits of the routed netlist."""
    ports = {"input": set(), "output": set()}
    for line in read(results / "6_final.v").splitlines():
        if not re.match(r"^\s*(input|output|inout)\b", line):
            continue
        m = PORT.match(line)
        if not m or m.group(1) == "inout":
            raise ReportError(f"unparsed port in 6_final.v: {line!r}")
        direction, left, right, name = m.groups()
        if left is None:
            ports[direction].add(name)
        else:
            low, high = sorted((int(left), int(right)))
            ports[direction].update(f"{name}[{bit}]" for bit in range(low, high + 1))
    if not ports["input"] or not ports["output"]:
        raise ReportError("no input or no output ports in 6_final.v")
    return ports


def sdc_commands(text):
    """Commands of an SDC file, continued lines joined and spaces collapsed."""
    commands = []
    pending = ""
    for line in text.splitlines():
        if not pending and (not line.strip() or line.startswith("#")):
            continue
        pending += line.rstrip("\\") + " "
        if not line.endswith("\\"):
            commands.append(" ".join(pending.split()))
            pending = ""
    if pending:
        raise ReportError("6_final.sdc ends in a continued line")
    return commands


def check_constraints(results, ports):
    """Clock periods, the port budgets on every port but the clock, and nothing else."""
    text = read(results / "6_final.sdc")

    # The final report times 6_1_fill.sdc and a sign-off written again times
    # 6_final.sdc, so the two must be the same constraints.
    if read(results / "6_1_fill.sdc") != text:
        raise ReportError("6_final.sdc differs from the 6_1_fill.sdc that was timed")

    clocks = {}
    clock_ports = set()
    delays = {(direction, kind): set() for direction in ports for kind in PORT_DELAYS}
    budgets = []
    port_lines = []
    for command in sdc_commands(text):
        if command.startswith("current_design ") or PROPAGATED.match(command) or command in EXCEPTIONS:
            continue
        if command.startswith("create_clock"):
            if not (m := CLOCK.match(command)):
                raise ReportError(f"unparsed clock in 6_final.sdc: {command!r}")
            clocks[m.group(1)] = float(m.group(2))
            clock_ports.update((m.group(3) or "").split())
        elif command.startswith(("set_input_delay", "set_output_delay")):
            port_lines.append(command)
        else:
            raise ReportError(f"6_final.sdc has a command outside the unit constraints: {command!r}")
    if not clocks:
        raise ReportError("no clock in 6_final.sdc")

    for command in port_lines:
        m = PORT_DELAY.match(command)
        options = m and m.group(3)
        clock = options and DELAY_CLOCK.search(options)
        if not clock or (clock.group(1) or clock.group(2)) not in clocks or not REFERENCE_PIN.search(options):
            raise ReportError(f"unparsed port delay in 6_final.sdc: {command!r}")
        flags = set(REFERENCE_PIN.sub("", DELAY_CLOCK.sub("", options)).split())
        if not flags <= DELAY_FLAGS:
            raise ReportError(f"unparsed port delay in 6_final.sdc: {command!r}")
        direction, value = m.group(1), float(m.group(2))
        kinds = [kind for kind in PORT_DELAYS if f"-{kind}" in flags] or list(PORT_DELAYS)
        for port in (m.group(4) or m.group(5)).split():
            for kind in kinds:
                delays[(direction, kind)].add(port)
                if abs(value - PORT_DELAYS[kind]) > 0.001:
                    budgets.append(f"{port} {direction} {kind} delay {value:g} ps")

    failures = [f"{name} period {period:g} ps, not {CLOCK_PERIOD:g}"
                for name, period in sorted(clocks.items()) if period != CLOCK_PERIOD]
    if budgets:
        failures.append(f"{len(budgets)} port delays off the budgets of "
                        f"{PORT_DELAYS['max']:g} and {PORT_DELAYS['min']:g} ps ({budgets[0]} first)")
    for direction in ports:
        missing = sorted(port for port in ports[direction] - clock_ports
                         if any(port not in delays[(direction, kind)] for kind in PORT_DELAYS))
        if missing:
            failures.append(f"{len(missing)} {direction} ports without a minimum and a maximum "
                            f"delay ({missing[0]} first)")
    return failures


def check_order(stages):
    """Every file of a stage is at least as new as every file of the stages before.

    A flow that stops early, or a later run.sh that rewrites commit.txt, leaves
    reports of an earlier run behind, and their times give them away.
    """
    newest = None
    for stage in sorted(stages):
        files = [(path.stat().st_mtime_ns, path) for path in stages[stage]]
        if newest and min(files)[0] < newest[0]:
            raise ReportError(f"{min(files)[1].name} is older than {newest[1].name}, "
                              "left from an earlier run")
        newest = max([newest] + files) if newest else max(files)


def check_run(run):
    name = run.name
    reports = run / "reports" / "asap7" / name / "base"
    logs = run / "logs" / "asap7" / name / "base"
    results = run / "results" / "asap7" / name / "base"
    spef = results / "6_final.spef"
    failures = []

    commit = read_commit(run)
    cells = read_cells(reports)

    slack, problems, unannotated, unrouted = read_signoff(reports)
    for corner in CORNERS:
        for check in CHECKS:
            if slack[(corner, check)].startswith("-"):
                failures.append(f"{corner} {check} slack {slack[(corner, check)]}")
    if problems:
        failures.append(f"check_setup: {problems[0]}")
    if unannotated:
        failures.append(f"{unannotated} drivers with loads and no extracted parasitics")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")

    drc = read_drc(reports, logs)
    if drc:
        failures.append(f"{drc} DRC violations")

    failures += check_constraints(results, read_ports(results))

    steps, seconds = read_steps(logs)
    if not spef.is_file():
        raise ReportError(f"missing {spef.name}, the parasitics were not extracted")

    # stage 0 is the start of run.sh
    stages = {0: [run / "commit.txt"], 1: [reports / "synth_stat.txt"],
              5: [logs / "5_2_route.json", reports / "5_route_drc.rpt"],
              6: [results / "6_1_fill.sdc", results / "6_final.v", results / "6_final.sdc", spef,
                  reports / "6_signoff.rpt"]}
    for log in steps:
        stages.setdefault(int(log.name[0]), []).append(log)
    check_order(stages)

    figures = [commit, str(cells)]
    figures += [f"{float(slack[(c, k)]):.1f}" for c in CORNERS for k in CHECKS]
    figures += [str(drc), str(unrouted), f"{seconds / 60:.0f}"]
    return figures, failures


def main(runs):
    header = ["run", "commit", "cells", "WC setup", "WC hold", "BC setup", "BC hold",
              "DRC", "unrouted", "minutes", "result"]
    print("  ".join(header))
    ok = bool(runs)
    for run in map(Path, runs):
        try:
            figures, failures = check_run(run)
            result = "pass" if not failures else "FAIL " + ", ".join(failures)
        except ReportError as error:
            figures = ["-"] * 9
            failures = [str(error)]
            result = f"FAIL {error}"
        except Exception as error:
            figures = ["-"] * 9
            failures = [repr(error)]
            result = f"FAIL check crashed: {error!r}"
        ok = ok and not failures
        print("  ".join([run.name] + figures + [result]))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
