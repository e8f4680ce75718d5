#!/usr/bin/env python3
"""Runs the Verilator tests with coverage and reports the RTL's lines, branches and cover points."""

import argparse
import os
import re
import subprocess
import sys
import time
from collections import OrderedDict, defaultdict
from concurrent.futures import ThreadPoolExecutor

SUMMARY = re.compile(r"^(\S+): (\d+) passed, (\d+) failed\s*$", re.M)
TB_TEST = re.compile(r"^\$\(eval \$\(call tb_test,([^,]*),([^,]*),([^,]*),(.*)\)\)\s*$")


# Test list

def top_runs(rules, binary):
    runs = []
    for line in open(rules):
        match = TB_TEST.match(line.strip())
        if not match:
            if "call tb_test," in line and not line.lstrip().startswith("#"):
                sys.exit(f"coverage: cannot read this test of {rules}: {line.strip()}")
            continue
        name, test, seed, plusargs = (field.strip() for field in match.groups())
        # The design starts from random register values, as in the simulator's runs
        args = [f"+test={test}", f"+name=top-{name}", f"+seed={seed}",
                "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
        args += plusargs.split()
        runs.append((f"top-{name}", f"test-top-{name}", binary, args))
    if not runs:
        sys.exit(f"coverage: no tb_test call found in {rules}")
    return runs


def unit_runs(specs):
    runs = []
    for spec in specs:
        name, target, binary, *args = spec.split(":")
        runs.append((name, target, binary, " ".join(args).split()))
    return runs


def run_one(run, out_dir, timeout):
    name, _, binary, args = run
    data = os.path.join(out_dir, "data", f"{name}.dat")
    log = os.path.join(out_dir, "logs", f"{name}.log")
    if os.path.exists(data):
        os.remove(data)
    start = time.time()
    with open(log, "w") as handle:
        try:
            status = subprocess.run([binary] + args + [f"+verilator+coverage+file+{data}"],
                                    stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout).returncode
            why = f"exit {status}" if status else ""
        except subprocess.TimeoutExpired:
            why = f"timed out after {timeout} s"
    seconds = time.time() - start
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
    return name, why, seconds


def command_run(options):
    for folder in ("data", "logs"):
        os.makedirs(os.path.join(options.out, folder), exist_ok=True)
    runs = top_runs(options.rules, options.top) + unit_runs(options.unit)
    known = set(options.known_fail.split())
    # Longest first, so that the campaign does not start last
    order = sorted(runs, key=lambda run: "campaign" not in run[0])
    failed = known_failed = 0
    start = time.time()
    targets = {run[0]: run[1] for run in runs}
    with ThreadPoolExecutor(max_workers=options.jobs) as pool:
        results = list(pool.map(lambda run: run_one(run, options.out, options.timeout), order))
    for name, why, seconds in sorted(results):
        if not why:
            print(f"{name}: PASS ({seconds:.1f} s)")
        elif targets[name] in known:
            print(f"{name}: FAIL, a listed known issue, not counted ({why})")
            known_failed += 1
        else:
            print(f"{name}: FAIL ({why}), log in {options.out}/logs/{name}.log")
            failed += 1
    passed = len(runs) - failed - known_failed
    print(f"coverage runs: {passed} passed, {failed} failed, {known_failed} known issues,"
          f" in {time.time() - start:.0f} s")
    return 1 if failed else 0


# Coverage data

def read_points(path):
    """Sums every point over the instances that share its source location."""
    points = OrderedDict()
    for line in open(path, errors="replace"):
        if not line.startswith("C '"):
            continue
        match = re.match(r"C '(.*)' (\d+)\s*$", line)
        if not match:
            sys.exit(f"coverage: cannot read this line of {path}: {line.strip()[:120]}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        kind = fields.get("page", "").split("/")[0]
        if kind == "v_covergroup":
            key = (kind, fields["h"])
        else:
            key = (kind, fields.get("f"), int(fields.get("l", 0)), fields.get("n"), fields.get("o"))
        if key not in points:
            points[key] = dict(fields, count=0)
        points[key]["count"] += int(match.group(2))
    return points


def line_set(spec):
    lines = set()
    for part in spec.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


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
        source = open(name).read().split("\n")
        starts = [index for index, text in enumerate(source, 1) if first in text]
        if len(starts) != 1:
            sys.exit(f"coverage: {path}:{number}: '{first}' is on {len(starts)} lines of {name}")
        end = starts[0]
        if last != "-":
            ends = [index for index, text in enumerate(source, 1) if index >= end and last in text]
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


def command_report(options):
    points = read_points(options.data)
    ranges = read_exclusions(options.exclusions)
    lines = defaultdict(dict)  # file -> source line -> hit
    branches = defaultdict(lambda: [0, 0])
    missed = []
    for (kind, *_), point in points.items():
        name = point.get("f", "")
        if kind not in ("v_line", "v_branch") or not name.startswith(options.rtl):
            continue
        line = int(point["l"])
        if excluded(ranges, name, line):
            continue
        hit = point["count"] > 0
        if kind == "v_line":
            for number in line_set(point.get("S", str(line))):
                if not excluded(ranges, name, number, tally=False):
                    lines[name][number] = lines[name].get(number, False) or hit
        else:
            branches[name][0] += 1
            branches[name][1] += hit
        if not hit:
            missed.append((name, line, kind[2:], point.get("o", "")))

    print("RTL coverage in Verilator, all runs merged. A line is a source line inside one of")
    print("Verilator's line points (a procedural block, a branch body or a case item), and a")
    print("branch is one arm of an if (the implicit else included) or of a ?: operator.")
    print(f"\n{'file':32} {'lines':>16} {'branches':>16}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    for name in sorted(set(lines) | set(branches)):
        line_total = len(lines[name])
        line_hit = sum(lines[name].values())
        branch_total, branch_hit = branches[name]
        total_lines[0] += line_total
        total_lines[1] += line_hit
        total_branches[0] += branch_total
        total_branches[1] += branch_hit
        print(f"{name:32} {line_hit:4}/{line_total:<4} {percent(line_hit, line_total)}"
              f" {branch_hit:4}/{branch_total:<4} {percent(branch_hit, branch_total)}")
    print(f"{'total':32} {total_lines[1]:4}/{total_lines[0]:<4} {percent(total_lines[1], total_lines[0])}"
          f" {total_branches[1]:4}/{total_branches[0]:<4} {percent(total_branches[1], total_branches[0])}")

    print("\nExclusions")
    for name, first, last, reason, count in ranges:
        print(f"  {name}:{first}-{last} ({count} points): {reason}")

    print("\nPoints never reached")
    source = {}
    for name, line, kind, label in sorted(set(missed)):
        if name not in source:
            source[name] = open(name).read().split("\n")
        print(f"  {name}:{line} {kind} {label}: {source[name][line - 1].strip()[:80]}")

    print("\nCover points of the testbench")
    groups = OrderedDict()
    excluded_bins = []
    status = 0
    source = {}
    for (kind, *_), point in points.items():
        if kind == "v_covergroup":
            group, name = point["h"].rsplit(".", 1)
            bin_type = point.get("bin_type", "")
            if bin_type:
                # An ignored or illegal bin carries its reason as a comment on its own line
                file_name, line = point.get("f", ""), int(point.get("l", 0))
                if file_name not in source and os.path.exists(file_name):
                    source[file_name] = open(file_name).read().split("\n")
                text = source.get(file_name, [])
                reason = ""
                if 0 < line <= len(text) and "//" in text[line - 1]:
                    reason = text[line - 1].split("//", 1)[1].strip()
                excluded_bins.append((group, name, bin_type, point["count"], reason))
                if not reason:
                    print(f"coverage: {bin_type} bin {group}.{name} has no reason at {file_name}:{line}")
                    status = 1
                if bin_type == "illegal" and point["count"]:
                    print(f"coverage: illegal bin {group}.{name} was hit {point['count']} times")
                    status = 1
                continue
            groups.setdefault(group, []).append((name, point["count"]))
        elif kind == "v_user":
            group = os.path.basename(point.get("f", "")).replace(".sv", "")
            groups.setdefault(group, []).append((point.get("o", ""), point["count"]))
    reachable = holes_total = 0
    for group, bins in groups.items():
        holes = sorted(name for name, count in bins if count == 0)
        reachable += len(bins)
        holes_total += len(holes)
        print(f"  {group}: {len(bins) - len(holes)} of {len(bins)} reachable bins hit")
        if holes:
            print(f"    not hit: {', '.join(holes)}")
    if not groups:
        print("  none found in the data")
        status = 1
    print(f"  {reachable - holes_total} of {reachable} reachable bins hit")

    print("\nBins left out of the cover-point target")
    for group, name, bin_type, count, reason in excluded_bins:
        print(f"  {group}.{name} ({bin_type}, sampled {count} times): {reason or 'no reason given'}")
    if not excluded_bins:
        print("  none")

    if holes_total:
        print(f"coverage: {holes_total} reachable cover-point bins not hit")
        status = 1
    if not total_lines[0] or not total_branches[0]:
        print("\ncoverage: no RTL points in the data")
        status = 1
    for label, (total, hit) in (("lines", total_lines), ("branches", total_branches)):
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
    run.add_argument("--unit", action="append", default=[],
                     help="NAME:MAKE_TARGET:BINARY[:PLUSARGS]")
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
