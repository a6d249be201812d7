#!/usr/bin/env python3
"""Run the tests with coverage, merge the data and check the figures of rtl/."""

import argparse
import collections
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys

KINDS = ("line", "branch")
BUILDS = ("rabin", "gear")
UNCOVERED_GAP = 3
UNCOVERED_SHOWN = 25


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--top-tests", default="")
    parser.add_argument("--index-tests", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="document whose Cover points table is the test plan")
    parser.add_argument("--no-run", action="store_true", help="report on the data already in --build")
    return parser.parse_args()


def test_jobs(args):
    """Name, binary and test plusarg of every run, slowest benches first."""
    jobs = []
    for build in ("rabin", "gear"):
        binary = os.path.join(args.build, f"top_{build}", "obj", "Vsd_tb_top")
        jobs += [(f"top_{build}_{test}", binary, f"+TEST={test}") for test in args.top_tests.split()]
    binary = os.path.join(args.build, "index", "Vtb_sd_index")
    jobs += [(test, binary, f"+test={test}") for test in args.index_tests.split()]
    return jobs


def run_one(args, name, binary, test_arg):
    data = os.path.join(args.build, "dat", name + ".dat")
    command = ["dv/bin/run_test.sh", name, str(args.timeout), binary, test_arg,
               f"+seed={args.seed}", f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{data}"]
    result = subprocess.run(command, env=dict(os.environ, BUILD=args.build),
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    verdict = result.stdout.split()[0] if result.stdout else "FAIL"
    return name, verdict, result.stdout.strip(), os.path.exists(data)


def run_tests(args):
    for folder in ("dat", "results", "logs"):
        shutil.rmtree(os.path.join(args.build, folder), ignore_errors=True)
    os.makedirs(os.path.join(args.build, "dat"))
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for outcome in pool.map(lambda job: run_one(args, *job), test_jobs(args)):
            print(outcome[2].splitlines()[0] if outcome[2] else f"FAIL {outcome[0]}", flush=True)
            outcomes.append(outcome)
    return outcomes


def read_points(path):
    """Return (fields, count) for every point of a Verilator coverage file."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path, problems):
    """Exclusion rows: file, lines, arm, text on the first line, reason."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            cells = text.rstrip("\n").split("\t")
            where = f"{path}:{number}"
            if len(cells) != 5 or len(cells[4].split()) < 6:
                problems.append(f"{where}: needs file, lines, arm, anchor text and a written reason")
                continue
            source, lines, arm, anchor, reason = cells
            first, _, last = lines.partition("-")
            first, last = int(first), int(last or first)
            if not os.path.isfile(source):
                problems.append(f"{where}: {source} does not exist")
                continue
            with open(source, encoding="utf-8") as rtl:
                body = rtl.read().splitlines()
            if last < first or last > len(body) or anchor not in body[first - 1]:
                problems.append(f"{where}: line {first} of {source} no longer holds '{anchor}'")
                continue
            rows.append({"file": source, "first": first, "last": last, "arm": arm, "reason": reason,
                         "points": 0, "reached": 0, "where": where})
    return rows


def read_plan(path, problems):
    """Cover point names in the first column of the table under the Cover points heading."""
    names = []
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    inside = False
    for number, text in enumerate(lines):
        underline = number + 1 < len(lines) and re.fullmatch(r"-{3,}", lines[number + 1])
        if underline:
            inside = text.strip() == "Cover points"
        elif inside and text.startswith("   * - ``"):
            names += re.findall(r"``(\w+)``", text)
    if not names:
        problems.append(f"{path}: no cover points found under the Cover points heading")
    return names


def scope_of(name):
    """Which build a coverage file belongs to, or index for the index bench."""
    for build in BUILDS:
        if name.startswith(f"top_{build}_"):
            return build
    return "index"


# The delta engine is a block of its own with its own benches, and these runs
# never compile it, so its sources are left out of this report.
def sd_top_source(path):
    return not (path.startswith("rtl/delta/") or path == "rtl/sd_delta.v")


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def uncovered_ranges(misses):
    """Group missed points of one file into line ranges."""
    ranges = []
    for line in sorted(misses):
        if ranges and line - ranges[-1][1] <= UNCOVERED_GAP:
            ranges[-1][1] = line
            ranges[-1][2] += misses[line]
        else:
            ranges.append([line, line, misses[line]])
    return ranges


def main():
    args = parse_args()
    os.makedirs(args.build, exist_ok=True)
    problems = []
    out = []

    # tests
    if not args.no_run:
        outcomes = run_tests(args)
        out.append("Tests")
        for name, verdict, _, has_data in sorted(outcomes):
            out.append(f"  {verdict:6} {name}{'' if has_data else '  (no coverage data)'}")
            if verdict == "FAIL":
                problems.append(f"{name} failed, so its coverage is missing")
            elif verdict != "XFAIL" and not has_data:
                problems.append(f"{name} wrote no coverage data")

    # merge, once for all runs and once for each build alone
    dat_dir = os.path.join(args.build, "dat")
    inputs = sorted(f for f in os.listdir(dat_dir) if f.endswith(".dat")) if os.path.isdir(dat_dir) else []
    if not inputs:
        print("coverage: no coverage data", file=sys.stderr)
        return 1
    scopes = {"all": inputs}
    for scope in BUILDS + ("index",):
        scopes[scope] = [name for name in inputs if scope_of(name) == scope]
    merged = {}
    for scope, names in scopes.items():
        if not names:
            problems.append(f"no coverage data of {scope}")
            continue
        merged[scope] = os.path.join(args.build, "merged.dat" if scope == "all" else f"merged_{scope}.dat")
        subprocess.run(["verilator_coverage", "--write", merged[scope]] +
                       [os.path.join(dat_dir, name) for name in names], check=True)

    # rtl/ only, for the annotated sources and the lcov file
    design = os.path.join(args.build, "rtl.dat")
    with open(merged["all"], encoding="utf-8", errors="replace") as source, \
            open(design, "w", encoding="utf-8") as target:
        for text in source:
            if not text.startswith("C ") or "\x01f\x02rtl/" in text:
                target.write(text)
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(args.build, "rtl.info"), design],
                   check=True)
    shutil.rmtree(os.path.join(args.build, "annotate"), ignore_errors=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.build, "annotate"),
                    "--annotate-min", "1", design], check=True, stdout=subprocess.DEVNULL)
    exclusions = read_exclusions(args.exclusions, problems)
    plan = read_plan(args.plan, problems)

    # A point is one branch or block of the source. Parameter sets, instances and
    # runs of one module share it, and it counts as hit when any of them reached
    # it. A build counts only its own runs.
    reached = {scope: {} for scope in merged}
    covers = collections.defaultdict(lambda: collections.Counter())
    for scope, path in merged.items():
        for fields, count in read_points(path):
            source = os.path.relpath(fields.get("f", ""))
            kind = fields.get("t", "")
            if kind == "user" and source.startswith("dv/"):
                cover = (".".join(fields.get("h", "?").split(".")[-2:]), source, fields.get("l", "?"))
                covers[cover][scope] += count
            elif kind in KINDS and source.startswith("rtl/"):
                key = (source, int(fields.get("l", 0)), fields.get("n", ""), kind, fields.get("o", ""))
                reached[scope][key] = reached[scope].get(key, False) or count > 0

    # tally rtl/ points, per scope
    tally = collections.defaultdict(lambda: [0, 0])
    misses = collections.defaultdict(collections.Counter)
    for scope in merged:
        for (source, line, _, kind, arm), hit in reached[scope].items():
            excluded = [row for row in exclusions if row["file"] == source and row["first"] <= line <= row["last"]
                        and row["arm"] in ("*", arm)]
            if excluded:
                if scope == "all":
                    excluded[0]["points"] += 1
                    excluded[0]["reached"] += hit
                continue
            for key in (source, "unit " + unit_of(source), "total"):
                tally[(scope, key, kind)][0] += hit
                tally[(scope, key, kind)][1] += 1
            if not hit and scope == "all":
                misses[source][line] += 1

    # figures
    files = sorted({key for scope, key, _ in tally if scope == "all" and key.startswith("rtl/")})
    silent = sorted(set(filter(sd_top_source, glob.glob("rtl/**/*.v", recursive=True))) - set(files))
    units = sorted({key for scope, key, _ in tally if scope == "all" and key.startswith("unit ")})

    def row(scope, key):
        cells = []
        for kind in KINDS:
            hit, total = tally[(scope, key, kind)]
            cells.append(f"{hit:6}/{total:<6} {percent(hit, total):5.1f}%")
        return "   ".join(cells)

    header = f"  {'':40} {'lines hit/total':>21}   {'branches hit/total':>21}"
    out += ["", "Files, all runs", header] + [f"  {name:40} {row('all', name)}" for name in files]
    out += [f"  {name:40} no points" for name in silent]
    for scope, title in [(build, f"{build.capitalize()} build, its own top-level runs") for build in BUILDS] + \
            [("all", "All runs, both builds and the index bench")]:
        if scope not in merged:
            continue
        out += ["", title, header]
        out += [f"  {name[5:]:40} {row(scope, name)}" for name in units if tally[(scope, name, 'line')][1] or
                tally[(scope, name, 'branch')][1]]
        out += [f"  {'rtl/':40} {row(scope, 'total')}"]

    out += ["", "Exclusions"]
    for entry in exclusions:
        out.append(f"  {entry['file']}:{entry['first']}-{entry['last']} {entry['arm']} "
                   f"({entry['points']} points) {entry['reason']}")
        if entry["points"] == 0:
            problems.append(f"{entry['where']}: excludes no coverage point")
        if entry["reached"]:
            problems.append(f"{entry['where']}: excluded as unreachable, but the tests reached it")
    if not exclusions:
        out.append("  none")

    out += ["", f"Largest uncovered areas (ranges with {UNCOVERED_GAP} lines or fewer between misses)"]
    areas = [(count, source, first, last) for source in misses
             for first, last, count in uncovered_ranges(misses[source])]
    for count, source, first, last in sorted(areas, key=lambda area: (-area[0], area[1], area[2]))[:UNCOVERED_SHOWN]:
        out.append(f"  {count:4} points  {source}:{first}-{last}")

    columns = [scope for scope in BUILDS + ("index",) if scope in merged]
    out += ["", "Cover points", f"  {'all':>10} " + " ".join(f"{scope:>10}" for scope in columns)]
    for (name, source, line), counts in sorted(covers.items()):
        cells = " ".join(f"{counts[scope]:10}" for scope in columns)
        out.append(f"  {counts['all']:10} {cells}  {name}  ({source}:{line})")
        if counts["all"] == 0:
            problems.append(f"cover point {name} was never reached")
    if not covers:
        problems.append("no cover points in the coverage data")
    # A plan point of the top-level cover module must be reached on each build.
    found = {}
    for (name, source, _), counts in covers.items():
        found.setdefault(name.split(".")[-1], []).append((source, counts))
    for name in plan:
        if name not in found:
            problems.append(f"cover point {name} of the test plan is not in the coverage data")
            continue
        for source, counts in found[name]:
            if source == "dv/coverage/sd_cover_points.sv":
                for build in BUILDS:
                    if build in merged and counts[build] == 0:
                        problems.append(f"cover point {name} was never reached on the {build} build")

    # checks
    for folder in sorted({unit_of(path) for path in filter(sd_top_source, glob.glob("rtl/*/*.v"))}):
        if "unit " + folder not in units:
            problems.append(f"unit {folder} has no coverage points")
    for scope in ("all",) + BUILDS:
        if scope not in merged:
            continue
        label = "rtl/" if scope == "all" else f"the {scope} build"
        for kind in KINDS:
            hit, total = tally[(scope, "total", kind)]
            if total == 0:
                problems.append(f"no {kind} points in {label}")
            elif percent(hit, total) < args.min:
                problems.append(f"{kind} coverage of {label} is {percent(hit, total):.1f}%, below {args.min:g}%")
            for name in units:
                hit, total = tally[(scope, name, kind)]
                if total and percent(hit, total) < args.min:
                    problems.append(f"{name} {kind} coverage of {label} is {percent(hit, total):.1f}%, "
                                    f"below {args.min:g}%")

    out += ["", "Result"] + [f"  FAIL {problem}" for problem in problems]
    out.append("  PASS" if not problems else f"  {len(problems)} problems")
    text = "\n".join(out) + "\n"
    with open(os.path.join(args.build, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write(text)
    print(text, end="")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
