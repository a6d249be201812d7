#!/usr/bin/env python3
"""Read the flow's reports of finished unit runs and check them for sign-off."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\.")
CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")
SLACK = re.compile(r"^(WC|BC) (setup|hold) (-?[\d.]+)\s+\S+$")
UNROUTED_NET = re.compile(r"^unrouted net \S+$")
UNROUTED = re.compile(r"^unrouted (\d+)$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def check_run(run):
    name = run.name
    reports = run / "reports" / "asap7" / name / "base"
    logs = run / "logs" / "asap7" / name / "base"
    failures = []

    commit = read(run / "commit.txt").strip()

    # cells after synthesis
    cells = [int(m.group(1)) for m in map(CELLS.match, read(reports / "synth_stat.txt").splitlines()) if m]
    if not cells:
        raise ReportError(f"no cell count in {reports / 'synth_stat.txt'}")

    # per-corner slack and unrouted nets from signoff.tcl
    slack = {}
    unrouted = None
    for line in read(reports / "6_signoff.rpt").splitlines():
        if m := SLACK.match(line):
            slack[(m.group(1), m.group(2))] = float(m.group(3))
        elif m := UNROUTED.match(line):
            unrouted = int(m.group(1))
        elif not UNROUTED_NET.match(line):
            raise ReportError(f"unparsed line in 6_signoff.rpt: {line!r}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                raise ReportError(f"no {corner} {check} slack in 6_signoff.rpt")
            if slack[(corner, check)] < 0:
                failures.append(f"{corner} {check} slack {slack[(corner, check)]}")
    if unrouted is None:
        raise ReportError("no unrouted count in 6_signoff.rpt")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")

    # router DRC count, metric and report must agree
    metrics = json.loads(read(logs / "5_2_route.json"))
    if "detailedroute__route__drc_errors" not in metrics:
        raise ReportError("no DRC count in 5_2_route.json")
    drc = int(metrics["detailedroute__route__drc_errors"])
    listed = read(reports / "5_route_drc.rpt").count("violation type:") if (reports / "5_route_drc.rpt").exists() else 0
    if listed != drc:
        raise ReportError(f"5_route_drc.rpt lists {listed} violations, metric says {drc}")
    if drc:
        failures.append(f"{drc} DRC violations")

    # run time over every step of the flow
    seconds = 0.0
    steps = 0
    for log in sorted(logs.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            if m := ELAPSED.match(line):
                seconds += int(m.group(1) or 0) * 3600 + int(m.group(2)) * 60 + float(m.group(3))
                steps += 1
    if not (logs / "6_report.log").is_file() or steps == 0:
        raise ReportError("flow did not reach its final report")

    figures = [commit, str(cells[0])]
    figures += [f"{slack[(c, k)]:.1f}" for c in CORNERS for k in ("setup", "hold")]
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
        except (ReportError, OSError, ValueError) as error:
            figures = ["-"] * 9
            failures = [str(error)]
            result = f"FAIL {error}"
        ok = ok and not failures
        print("  ".join([run.name] + figures + [result]))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
