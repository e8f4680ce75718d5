#!/usr/bin/env python3
"""Runs the Verilator tests with coverage and reports the RTL's lines, branches and cover points."""

import argparse
import functools
import os
import re
import subprocess
import sys
import time
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor

SUMMARY = re.compile(r"^(\S+): (\d+) passed, (\d+) failed\s*$", re.M)
TB_TEST = re.compile(r"^\$\(eval \$\(call tb_test,([^,]*),([^,]*),([^,]*),(.*)\)\)\s*$")
HEADER = """RTL coverage in Verilator, all runs merged. A line is a source line inside one of
Verilator's line points (a procedural block, a branch body or a case item), and a
branch is one arm of an if (the implicit else included) or of a ?: operator.
"""
failures = []


@functools.lru_cache(maxsize=None)
def source(name):
    return open(name).read().split("\n") if os.path.exists(name) else []


def fail(message):
    print(message)
    failures.append(message)


def run_one(name, binary, args, out, timeout):
    """Why the run failed, empty when it passed, and its seconds."""
    data, log = f"{out}/data/{name}.dat", f"{out}/logs/{name}.log"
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
    summary = SUMMARY.findall(text)[-1:]
    why = why or ("error message in the log" if "%Error" in text else
                  "no pass/fail summary line" if not summary else
                  f"summary {summary[0][1]} passed, {summary[0][2]} failed"
                  if int(summary[0][2]) or not int(summary[0][1]) else
                  "" if os.path.exists(data) else "no coverage data written")
    return why, time.time() - start


def command_run(options):
    # Every top-level test from random register values, as in the simulator's runs, then the units
    runs = []
    for line in open(options.rules):
        match = TB_TEST.match(line.strip())
        if match:
            name, test, seed, plusargs = (field.strip() for field in match.groups())
            runs.append((f"top-{name}", f"test-top-{name}", options.top,
                         [f"+test={test}", f"+name=top-{name}", f"+seed={seed}", "+verilator+rand+reset+2",
                          f"+verilator+seed+{seed}"] + plusargs.split()))
        elif "call tb_test," in line and not line.lstrip().startswith("#"):
            sys.exit(f"coverage: cannot read this test of {options.rules}: {line.strip()}")
    if not runs:
        sys.exit(f"coverage: no tb_test call found in {options.rules}")
    for spec in options.unit:
        name, target, binary, *args = spec.split(":")
        runs.append((name, target, binary, " ".join(args).split()))
    for folder in ("data", "logs"):
        os.makedirs(os.path.join(options.out, folder), exist_ok=True)

    # Longest first, so that the campaign does not start last
    start = time.time()
    runs.sort(key=lambda run: "campaign" not in run[0])
    with ThreadPoolExecutor(max_workers=options.jobs) as pool:
        results = list(pool.map(lambda run: run_one(run[0], run[2], run[3], options.out, options.timeout), runs))
    counts = {"passed": 0, "failed": 0, "known": 0}
    for (name, target, _, _), (why, seconds) in sorted(zip(runs, results)):
        status = "passed" if not why else "known" if target in options.known_fail.split() else "failed"
        counts[status] += 1
        print(f"{name}: PASS ({seconds:.1f} s)" if status == "passed" else
              f"{name}: FAIL, a listed known issue, not counted ({why})" if status == "known" else
              f"{name}: FAIL ({why}), log in {options.out}/logs/{name}.log")
    print(f"coverage runs: {counts['passed']} passed, {counts['failed']} failed,"
          f" {counts['known']} known issues, in {time.time() - start:.0f} s")
    return 1 if counts["failed"] else 0


def read_points(path):
    """Every point summed over the instances that share its source location."""
    points = {}
    for line in open(path, errors="replace"):
        match = re.match(r"C '(.*)' (\d+)\s*$", line)
        if line.startswith("C '") and not match:
            sys.exit(f"coverage: cannot read this line of {path}: {line.strip()[:120]}")
        if match:
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            kind = fields.get("page", "").split("/")[0]
            key = (kind, fields["h"]) if kind == "v_covergroup" else \
                (kind, fields.get("f"), int(fields.get("l", 0)), fields.get("n"), fields.get("o"))
            points.setdefault(key, dict(fields, point_kind=kind, count=0))["count"] += int(match.group(2))
    return list(points.values())


def read_exclusions(path):
    """Each line: file | text of the first line | text of the last line, or - | reason."""
    ranges = []
    for number, line in enumerate(open(path), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        where = f"coverage: {path}:{number}:"
        if len(fields) != 4 or not fields[3]:
            sys.exit(f"{where} expected file | first | last | reason")
        name, first, last, reason = fields
        if not os.path.exists(name):
            sys.exit(f"{where} no file {name}")
        starts = [index for index, text in enumerate(source(name), 1) if first in text]
        if len(starts) != 1:
            sys.exit(f"{where} '{first}' is on {len(starts)} lines of {name}")
        ends = [starts[0]] if last == "-" else \
            [index for index, text in enumerate(source(name), 1) if index >= starts[0] and last in text]
        if not ends:
            sys.exit(f"{where} no '{last}' after line {starts[0]} of {name}")
        ranges.append([name, starts[0], ends[0], reason, 0])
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

    # RTL lines and branches outside the exclusions, and cover-point bins by group
    lines, branches, missed = defaultdict(dict), defaultdict(lambda: [0, 0]), set()
    groups, left_out = defaultdict(list), []
    for point in points:
        name, kind, count = point.get("f", ""), point["point_kind"], point["count"]
        if kind in ("v_line", "v_branch") and name.startswith(options.rtl):
            line = int(point["l"])
            if excluded(ranges, name, line):
                continue
            if kind == "v_branch":
                branches[name][0] += 1
                branches[name][1] += count > 0
            for low, _, high in (part.partition("-") for part in point.get("S", str(line)).split(",")
                                 if part and kind == "v_line"):
                for number in range(int(low), int(high or low) + 1):
                    if not excluded(ranges, name, number, tally=False):
                        lines[name][number] = lines[name].get(number, False) or count > 0
            if not count:
                missed.add((name, line, kind[2:], point.get("o", "")))
        elif kind == "v_covergroup" and point.get("bin_type"):
            # An ignored or illegal bin gives its reason in a comment on its line
            text, line = source(name), int(point.get("l", 0))
            reason = text[line - 1].split("//", 1)[1].strip() if 0 < line <= len(text) and "//" in text[line - 1] else ""
            left_out.append((point["h"], point["bin_type"], count, reason, f"{name}:{line}"))
        elif kind == "v_covergroup":
            groups[point["h"].rsplit(".", 1)[0]].append((point["h"].rsplit(".", 1)[1], count))
        elif kind == "v_user":
            groups[os.path.basename(name).replace(".sv", "")].append((point.get("o", ""), count))

    print(HEADER)
    print(f"{'file':32} {'lines':>16} {'branches':>16}")
    totals = [0, 0, 0, 0]
    for name in sorted(set(lines) | set(branches)) + [None]:
        figures = [sum(lines[name].values()), len(lines[name]), branches[name][1], branches[name][0]] if name else totals
        totals = [total + figure for total, figure in zip(totals, figures)] if name else totals
        print(f"{name or 'total':32} {figures[0]:4}/{figures[1]:<4} {percent(figures[0], figures[1])}"
              f" {figures[2]:4}/{figures[3]:<4} {percent(figures[2], figures[3])}")
    print("\nExclusions")
    for name, first, last, reason, count in ranges:
        print(f"  {name}:{first}-{last} ({count} points): {reason}")
    print("\nPoints never reached")
    for name, line, kind, label in sorted(missed):
        print(f"  {name}:{line} {kind} {label}: {source(name)[line - 1].strip()[:80]}")

    print("\nCover points of the testbench")
    for bin_name, bin_type, count, reason, place in left_out:
        if not reason:
            fail(f"coverage: {bin_type} bin {bin_name} has no reason at {place}")
        if bin_type == "illegal" and count:
            fail(f"coverage: illegal bin {bin_name} was hit {count} times")
    for group, bins in groups.items():
        holes = sorted(name for name, count in bins if count == 0)
        print(f"  {group}: {len(bins) - len(holes)} of {len(bins)} reachable bins hit")
        if holes:
            print(f"    not hit: {', '.join(holes)}")
    if not groups:
        fail("  none found in the data")
    reachable = sum(len(bins) for bins in groups.values())
    holes = sum(count == 0 for bins in groups.values() for _, count in bins)
    print(f"  {reachable - holes} of {reachable} reachable bins hit")
    print("\nBins left out of the cover-point target")
    for bin_name, bin_type, count, reason, _ in left_out:
        print(f"  {bin_name} ({bin_type}, sampled {count} times): {reason or 'no reason given'}")
    if not left_out:
        print("  none")

    if holes:
        fail(f"coverage: {holes} reachable cover-point bins not hit")
    if not totals[1] or not totals[3]:
        fail("\ncoverage: no RTL points in the data")
    for label, hit, total in (("lines", totals[0], totals[1]), ("branches", totals[2], totals[3])):
        if total and 100.0 * hit / total < options.threshold:
            fail(f"coverage: RTL {label} {100.0 * hit / total:.1f}% is below {options.threshold}%")
    for name, first, last, reason, count in ranges:
        if count == 0:
            fail(f"coverage: exclusion {name}:{first}-{last} matches no point")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=("run", "report"))
    parser.add_argument("--top")
    parser.add_argument("--rules")
    parser.add_argument("--unit", action="append", default=[], help="NAME:MAKE_TARGET:BINARY[:PLUSARGS]")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1500)
    parser.add_argument("--known-fail", default="")
    parser.add_argument("--data", default="build/coverage/merged.dat")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--rtl", default="rtl/")
    parser.add_argument("--threshold", type=float, default=90.0)
    options = parser.parse_args()
    if options.command == "run" and not (options.top and options.rules):
        parser.error("run needs --top and --rules")
    sys.exit(command_run(options) if options.command == "run" else command_report(options))


if __name__ == "__main__":
    main()
