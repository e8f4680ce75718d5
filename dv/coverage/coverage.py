#!/usr/bin/env python3
"""Runs the Verilator tests with coverage and reports the RTL's lines, branches and cover points."""

import argparse
import os
import re
import subprocess
import sys
import time
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor

SUMMARY = re.compile(r"^(\S+): (\d+) passed, (\d+) failed\s*$", re.M)
TB_TEST = re.compile(r"^\$\(eval \$\(call tb_test,([^,]*),([^,]*),([^,]*),(.*)\)\)\s*$")


def source(name, cache={}):
    if name not in cache:
        cache[name] = open(name).read().split("\n") if os.path.exists(name) else []
    return cache[name]


# Runs

def runs_of(options):
    """(name, make target, binary, plusargs) of every top-level test and unit run."""
    runs = []
    for line in open(options.rules):
        match = TB_TEST.match(line.strip())
        if not match:
            if "call tb_test," in line and not line.lstrip().startswith("#"):
                sys.exit(f"coverage: cannot read this test of {options.rules}: {line.strip()}")
            continue
        name, test, seed, plusargs = (field.strip() for field in match.groups())
        # The design starts from random register values, as in the simulator's runs
        runs.append((f"top-{name}", f"test-top-{name}", options.top,
                     [f"+test={test}", f"+name=top-{name}", f"+seed={seed}",
                      "+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + plusargs.split()))
    if not runs:
        sys.exit(f"coverage: no tb_test call found in {options.rules}")
    for spec in options.unit:
        name, target, binary, *args = spec.split(":")
        runs.append((name, target, binary, " ".join(args).split()))
    return runs


def run_one(run, out_dir, timeout):
    """Name, why the run failed (empty when it passed) and its seconds."""
    name, _, binary, args = run
    data = os.path.join(out_dir, "data", f"{name}.dat")
    log = os.path.join(out_dir, "logs", f"{name}.log")
    if os.path.exists(data):
        os.remove(data)
    start = time.time()
    with open(log, "w") as handle:
        try:
            status = subprocess.run([binary] + args + [f"+verilator+coverage+file+{data}"],
                                    stdout=handle, stderr=subprocess.STDOUT, timeout=timeout).returncode
            why = f"exit {status}" if status else ""
        except subprocess.TimeoutExpired:
            why = f"timed out after {timeout} s"
    text = open(log, errors="replace").read()
    summary = SUMMARY.findall(text)
    if not why:
        if "%Error" in text:
            why = "error message in the log"
        elif not summary:
            why = "no pass/fail summary line"
        elif int(summary[-1][2]) != 0 or int(summary[-1][1]) == 0:
            why = f"summary {summary[-1][1]} passed, {summary[-1][2]} failed"
        elif not os.path.exists(data):
            why = "no coverage data written"
    return name, why, time.time() - start


def command_run(options):
    for folder in ("data", "logs"):
        os.makedirs(os.path.join(options.out, folder), exist_ok=True)
    runs = runs_of(options)
    targets = {run[0]: run[1] for run in runs}
    known = set(options.known_fail.split())
    start = time.time()
    # Longest first, so that the campaign does not start last
    order = sorted(runs, key=lambda run: "campaign" not in run[0])
    with ThreadPoolExecutor(max_workers=options.jobs) as pool:
        results = sorted(pool.map(lambda run: run_one(run, options.out, options.timeout), order))
    failed = known_failed = 0
    for name, why, seconds in results:
        if not why:
            print(f"{name}: PASS ({seconds:.1f} s)")
        elif targets[name] in known:
            print(f"{name}: FAIL, a listed known issue, not counted ({why})")
            known_failed += 1
        else:
            print(f"{name}: FAIL ({why}), log in {options.out}/logs/{name}.log")
            failed += 1
    print(f"coverage runs: {len(runs) - failed - known_failed} passed, {failed} failed,"
          f" {known_failed} known issues, in {time.time() - start:.0f} s")
    return 1 if failed else 0


# Report

def read_points(path):
    """Every point summed over the instances that share its source location."""
    points = {}
    for line in open(path, errors="replace"):
        if not line.startswith("C '"):
            continue
        match = re.match(r"C '(.*)' (\d+)\s*$", line)
        if not match:
            sys.exit(f"coverage: cannot read this line of {path}: {line.strip()[:120]}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        kind = fields.get("page", "").split("/")[0]
        key = (kind, fields["h"]) if kind == "v_covergroup" else \
            (kind, fields.get("f"), int(fields.get("l", 0)), fields.get("n"), fields.get("o"))
        points.setdefault(key, dict(fields, point_kind=kind, count=0))["count"] += int(match.group(2))
    return points.values()


def read_exclusions(path):
    """Each line: file | text of the first line | text of the last line, or - | reason."""
    ranges = []
    for number, line in enumerate(open(path), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) != 4 or not fields[3]:
            sys.exit(f"coverage: {path}:{number}: expected file | first | last | reason")
        name, first, last, reason = fields
        if not os.path.exists(name):
            sys.exit(f"coverage: {path}:{number}: no file {name}")
        starts = [index for index, text in enumerate(source(name), 1) if first in text]
        if len(starts) != 1:
            sys.exit(f"coverage: {path}:{number}: '{first}' is on {len(starts)} lines of {name}")
        end = starts[0]
        if last != "-":
            ends = [index for index, text in enumerate(source(name), 1) if index >= end and last in text]
            if not ends:
                sys.exit(f"coverage: {path}:{number}: no '{last}' after line {end} of {name}")
            end = ends[0]
        ranges.append([name, starts[0], end, reason, 0])
    return ranges


def excluded(ranges, name, line, tally=True):
    for entry in ranges:
        if entry[0] == name and entry[1] <= line <= entry[2]:
            entry[4] += tally
            return True
    return False


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def rtl_figures(points, ranges, rtl):
    """Per file: source line -> hit, and [branches, branches hit]; with the points never reached."""
    lines = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    missed = set()
    for point in points:
        name, kind = point.get("f", ""), point["point_kind"]
        if kind not in ("v_line", "v_branch") or not name.startswith(rtl):
            continue
        line = int(point["l"])
        if excluded(ranges, name, line):
            continue
        hit = point["count"] > 0
        if kind == "v_line":
            for low, _, high in (part.partition("-") for part in point.get("S", str(line)).split(",") if part):
                for number in range(int(low), int(high or low) + 1):
                    if not excluded(ranges, name, number, tally=False):
                        lines[name][number] = lines[name].get(number, False) or hit
        else:
            branches[name][0] += 1
            branches[name][1] += hit
        if not hit:
            missed.add((name, line, kind[2:], point.get("o", "")))
    return lines, branches, missed


def cover_points(points):
    """Reachable bins by group, and the ignored or illegal bins with the reason on their line."""
    groups, left_out = {}, []
    for point in points:
        if point["point_kind"] == "v_covergroup":
            group, name = point["h"].rsplit(".", 1)
            if point.get("bin_type"):
                text = source(point.get("f", ""))
                line = int(point.get("l", 0))
                reason = text[line - 1].split("//", 1)[1].strip() \
                    if 0 < line <= len(text) and "//" in text[line - 1] else ""
                left_out.append((group, name, point["bin_type"], point["count"], reason,
                                 f"{point.get('f', '')}:{line}"))
            else:
                groups.setdefault(group, []).append((name, point["count"]))
        elif point["point_kind"] == "v_user":
            group = os.path.basename(point.get("f", "")).replace(".sv", "")
            groups.setdefault(group, []).append((point.get("o", ""), point["count"]))
    return groups, left_out


def command_report(options):
    points = list(read_points(options.data))
    ranges = read_exclusions(options.exclusions)
    lines, branches, missed = rtl_figures(points, ranges, options.rtl)

    print("RTL coverage in Verilator, all runs merged. A line is a source line inside one of")
    print("Verilator's line points (a procedural block, a branch body or a case item), and a")
    print("branch is one arm of an if (the implicit else included) or of a ?: operator.")
    print(f"\n{'file':32} {'lines':>16} {'branches':>16}")
    totals = [0, 0, 0, 0]
    for name in sorted(set(lines) | set(branches)):
        figures = [sum(lines[name].values()), len(lines[name]), branches[name][1], branches[name][0]]
        totals = [total + figure for total, figure in zip(totals, figures)]
        print(f"{name:32} {figures[0]:4}/{figures[1]:<4} {percent(figures[0], figures[1])}"
              f" {figures[2]:4}/{figures[3]:<4} {percent(figures[2], figures[3])}")
    print(f"{'total':32} {totals[0]:4}/{totals[1]:<4} {percent(totals[0], totals[1])}"
          f" {totals[2]:4}/{totals[3]:<4} {percent(totals[2], totals[3])}")

    print("\nExclusions")
    for name, first, last, reason, count in ranges:
        print(f"  {name}:{first}-{last} ({count} points): {reason}")
    print("\nPoints never reached")
    for name, line, kind, label in sorted(missed):
        print(f"  {name}:{line} {kind} {label}: {source(name)[line - 1].strip()[:80]}")

    print("\nCover points of the testbench")
    status = 0
    groups, left_out = cover_points(points)
    for group, name, bin_type, count, reason, place in left_out:
        if not reason:
            print(f"coverage: {bin_type} bin {group}.{name} has no reason at {place}")
            status = 1
        if bin_type == "illegal" and count:
            print(f"coverage: illegal bin {group}.{name} was hit {count} times")
            status = 1
    holes_total = 0
    for group, bins in groups.items():
        holes = sorted(name for name, count in bins if count == 0)
        holes_total += len(holes)
        print(f"  {group}: {len(bins) - len(holes)} of {len(bins)} reachable bins hit")
        if holes:
            print(f"    not hit: {', '.join(holes)}")
    if not groups:
        print("  none found in the data")
        status = 1
    reachable = sum(len(bins) for bins in groups.values())
    print(f"  {reachable - holes_total} of {reachable} reachable bins hit")

    print("\nBins left out of the cover-point target")
    for group, name, bin_type, count, reason, _ in left_out:
        print(f"  {group}.{name} ({bin_type}, sampled {count} times): {reason or 'no reason given'}")
    if not left_out:
        print("  none")

    # Failures
    if holes_total:
        print(f"coverage: {holes_total} reachable cover-point bins not hit")
        status = 1
    if not totals[1] or not totals[3]:
        print("\ncoverage: no RTL points in the data")
        status = 1
    for label, hit, total in (("lines", totals[0], totals[1]), ("branches", totals[2], totals[3])):
        if total and 100.0 * hit / total < options.threshold:
            print(f"coverage: RTL {label} {100.0 * hit / total:.1f}% is below {options.threshold}%")
            status = 1
    for name, first, last, reason, count in ranges:
        if count == 0:
            print(f"coverage: exclusion {name}:{first}-{last} matches no point")
            status = 1
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    run = commands.add_parser("run", help="run the tests of the coverage build")
    run.add_argument("--top", required=True, help="top-level testbench binary")
    run.add_argument("--rules", required=True, help="make fragment with the tb_test calls")
    run.add_argument("--unit", action="append", default=[], help="NAME:MAKE_TARGET:BINARY[:PLUSARGS]")
    run.add_argument("--out", required=True)
    run.add_argument("--jobs", type=int, default=os.cpu_count())
    run.add_argument("--timeout", type=int, default=1500)
    run.add_argument("--known-fail", default="")
    report = commands.add_parser("report", help="report merged coverage data")
    report.add_argument("--data", required=True)
    report.add_argument("--exclusions", required=True)
    report.add_argument("--rtl", default="rtl/")
    report.add_argument("--threshold", type=float, default=90.0)
    options = parser.parse_args()
    sys.exit(command_run(options) if options.command == "run" else command_report(options))


if __name__ == "__main__":
    main()
