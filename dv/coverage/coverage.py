#!/usr/bin/env python3
"""Runs the Verilator tests with coverage and reports the RTL's lines, branches and cover points."""

import argparse
import fnmatch
import functools
import os
import re
import subprocess
import sys
import time
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor

SUMMARY = re.compile(r"^(\S+): (\d+) passed, (\d+) failed\s*$", re.M)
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


def read_suite(spec):
    """The runs of one test fragment: MACRO:RULES:BINARY[:PREFIX], each call MACRO(NAME,[TEST,]SEED,PLUSARGS).
    PREFIX names the targets of a fragment that calls a macro defined in another file."""
    macro, rules, binary, *given = spec.split(":")
    call = re.compile(r"^\$\(eval \$\(call " + re.escape(macro) + r",(.*)\)\)\s*$")
    target_name = re.compile(r"^(test-[\w-]*)\$\(1\)\s*:")
    prefix, runs = (given[0] if given else None), []
    for line in open(rules):
        match = target_name.match(line.strip())
        if match and not given:
            prefix = match.group(1)
        match = call.match(line.strip())
        if match:
            fields = [field.strip() for field in match.group(1).split(",")]
            if len(fields) == 4:
                name, test, seed, plusargs = fields
            elif len(fields) == 3:
                (name, seed, plusargs), test = fields, None
            else:
                sys.exit(f"coverage: cannot read this test of {rules}: {line.strip()}")
            runs.append([name, test, seed, plusargs])
        elif f"call {macro}," in line and not line.lstrip().startswith("#"):
            sys.exit(f"coverage: cannot read this test of {rules}: {line.strip()}")
    if not runs or prefix is None:
        sys.exit(f"coverage: no {macro} test or target found in {rules}")

    # Every run from random register values, as in the simulator's runs
    result = []
    for name, test, seed, plusargs in runs:
        target = f"{prefix}{name}"
        result.append((target[len("test-"):], target, binary,
                       ([f"+test={test}"] if test else []) +
                       [f"+name={target[len('test-'):]}", f"+seed={seed}", "+verilator+rand+reset+2",
                        f"+verilator+seed+{seed}"] + plusargs.split()))
    return result


def command_run(options):
    runs = [run for spec in options.suite for run in read_suite(spec)]
    skipped = [run for run in runs if run[1] in options.skip.split()]
    runs = [run for run in runs if run not in skipped]
    for name, target, _, _ in skipped:
        print(f"{name}: left out of the coverage runs")
    for target in set(options.skip.split()) - {run[1] for run in skipped}:
        fail(f"coverage: {target} is to be left out but no suite has it")
    for spec in options.unit:
        name, target, binary, *args = spec.split(":")
        runs.append((name, target, binary, " ".join(args).split()))
    for folder in ("data", "logs"):
        os.makedirs(os.path.join(options.out, folder), exist_ok=True)

    # Longest first, so that the campaign and the runs named as long do not start last
    start = time.time()
    runs.sort(key=lambda run: "campaign" not in run[0] and run[1] not in options.first.split())
    with ThreadPoolExecutor(max_workers=options.jobs) as pool:
        results = list(pool.map(lambda run: run_one(run[0], run[2], run[3], options.out, options.timeout), runs))
    counts = {"passed": 0, "failed": 0, "known": 0}
    for (name, target, _, _), (why, seconds) in sorted(zip(runs, results)):
        status = "passed" if not why else "known" if target in options.known_fail.split() else "failed"
        counts[status] += 1
        # Only a passing run's coverage is merged
        if why and os.path.exists(f"{options.out}/data/{name}.dat"):
            os.remove(f"{options.out}/data/{name}.dat")
        print(f"{name}: PASS ({seconds:.1f} s)" if status == "passed" else
              f"{name}: FAIL, a listed known issue, not counted ({why})" if status == "known" else
              f"{name}: FAIL ({why}), log in {options.out}/logs/{name}.log")
    print(f"coverage runs: {counts['passed']} passed, {counts['failed']} failed,"
          f" {counts['known']} known issues, in {time.time() - start:.0f} s")
    return 1 if counts["failed"] or failures else 0


def read_filelist(path):
    """The source files a Verilator file list names, nested lists included."""
    names = set()
    for line in open(path):
        words = line.split()
        if words[:1] == ["-f"]:
            names |= read_filelist(words[1])
        elif words and not words[0].startswith(("+", "-", "//")):
            names.add(words[0])
    return names


def read_blocks(specs):
    """Each block as NAME:HIERARCHY_GLOBS:FILE_LISTS:COVERGROUP_FILE_GLOBS, items separated by commas."""
    blocks = []
    for spec in specs:
        name, hierarchy, lists, groups = spec.split(":")
        files = set().union(*(read_filelist(path) for path in lists.split(",")))
        blocks.append((name, hierarchy.split(","), files, groups.split(",")))
    return blocks


def block_of(blocks, point):
    """The block of a point. A covergroup bin goes by its file. An RTL point or a cover
    property goes by its instance, or by its file where Verilator has merged the names of
    instances in both blocks. A shared file's point in such an instance belongs to none."""
    name = point.get("f", "")
    if point["point_kind"] == "v_covergroup":
        return next((block for block, _, _, globs in blocks if any(fnmatch.fnmatch(name, glob) for glob in globs)), "")
    by_instance = [block for block, hierarchy, _, _ in blocks
                   if any(fnmatch.fnmatch(point.get("h", ""), glob) for glob in hierarchy)]
    by_file = [block for block, _, files, _ in blocks if name in files]
    if len(by_instance) == 1:
        return by_instance[0]
    if len(by_file) == 1:
        return by_file[0]
    return "shared" if len(by_file) > 1 else ""


def read_points(path, blocks):
    """Every point summed over the instances of one block that share its source location."""
    points = {}
    for line in open(path, errors="replace"):
        match = re.match(r"C '(.*)' (\d+)\s*$", line)
        if line.startswith("C '") and not match:
            sys.exit(f"coverage: cannot read this line of {path}: {line.strip()[:120]}")
        if match:
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            fields["point_kind"] = fields.get("page", "").split("/")[0]
            fields["block"] = block_of(blocks, fields)
            key = (fields["point_kind"], fields["h"]) if fields["point_kind"] == "v_covergroup" else \
                (fields["point_kind"], fields["block"], fields.get("f"), int(fields.get("l", 0)),
                 fields.get("n"), fields.get("o"))
            points.setdefault(key, dict(fields, count=0))["count"] += int(match.group(2))
    return list(points.values())


def read_exclusions(path):
    """Each line: file | text of the first line | text of the last line, or - | reason. Where the
    first text is on several lines, ANCHOR ... TEXT takes the first line with TEXT from the one
    line with ANCHOR on."""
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
        anchor, _, first = first.rpartition(" ... ")
        anchors = [index for index, text in enumerate(source(name), 1) if anchor in text] if anchor else [1]
        if len(anchors) != 1:
            sys.exit(f"{where} '{anchor}' is on {len(anchors)} lines of {name}")
        starts = [index for index, text in enumerate(source(name), 1) if first in text and index >= anchors[0]]
        if not starts or (not anchor and len(starts) != 1):
            sys.exit(f"{where} '{first}' is on {len(starts)} lines of {name}")
        starts = starts[:1]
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
    blocks = read_blocks(options.block)
    points = read_points(options.data, blocks)
    ranges = read_exclusions(options.exclusions)

    # RTL lines and branches outside the exclusions, per block, and cover-point bins by group
    lines, branches, missed = defaultdict(dict), defaultdict(lambda: [0, 0]), set()
    groups, left_out, unplaced, shared = defaultdict(list), [], set(), defaultdict(int)
    for point in points:
        name, kind, count, block = point.get("f", ""), point["point_kind"], point["count"], point["block"]
        if kind in ("v_line", "v_branch", "v_user", "v_covergroup") and not block and \
                (name.startswith(options.rtl) or kind in ("v_user", "v_covergroup")):
            unplaced.add(f"{name} ({point.get('h', '')})")
        if block == "shared":
            shared[name, point.get("h", "")] += 1
        elif kind in ("v_line", "v_branch") and name.startswith(options.rtl):
            line = int(point["l"])
            if excluded(ranges, name, line):
                continue
            if kind == "v_branch":
                branches[block, name][0] += 1
                branches[block, name][1] += count > 0
            for low, _, high in (part.partition("-") for part in point.get("S", str(line)).split(",")
                                 if part and kind == "v_line"):
                for number in range(int(low), int(high or low) + 1):
                    if not excluded(ranges, name, number, tally=False):
                        lines[block, name][number] = lines[block, name].get(number, False) or count > 0
            if not count:
                missed.add((block, name, line, kind[2:], point.get("o", "")))
        elif kind == "v_covergroup" and point.get("bin_type"):
            # An ignored or illegal bin gives its reason in a comment on its line
            text, line = source(name), int(point.get("l", 0))
            reason = text[line - 1].split("//", 1)[1].strip() if 0 < line <= len(text) and "//" in text[line - 1] else ""
            left_out.append((block, point["h"], point["bin_type"], count, reason, f"{name}:{line}"))
        elif kind == "v_covergroup":
            groups[block, point["h"].rsplit(".", 1)[0]].append((point["h"].rsplit(".", 1)[1], count))
        elif kind == "v_user" and excluded(ranges, name, int(point.get("l", 0))):
            # A cover property in an exclusion range is left out with the range's reason
            reason = next(entry[3] for entry in ranges
                          if entry[0] == name and entry[1] <= int(point.get("l", 0)) <= entry[2])
            left_out.append((block, point.get("o", ""), "excluded", count, reason, f"{name}:{point.get('l')}"))
        elif kind == "v_user":
            groups[block, os.path.basename(name).replace(".sv", "")].append((point.get("o", ""), count))

    print(HEADER)
    totals = {}
    for block, *_ in blocks:
        print(f"Block {block}\n{'file':32} {'lines':>16} {'branches':>16}")
        total = [0, 0, 0, 0]
        for key in sorted(key for key in set(lines) | set(branches) if key[0] == block):
            figures = [sum(lines[key].values()), len(lines[key]), branches[key][1], branches[key][0]]
            total = [sum(pair) for pair in zip(total, figures)]
            print(f"{key[1]:32} {figures[0]:4}/{figures[1]:<4} {percent(figures[0], figures[1])}"
                  f" {figures[2]:4}/{figures[3]:<4} {percent(figures[2], figures[3])}")
        print(f"{'total':32} {total[0]:4}/{total[1]:<4} {percent(total[0], total[1])}"
              f" {total[2]:4}/{total[3]:<4} {percent(total[2], total[3])}\n")
        totals[block] = total
    print("Points of shared units in instances that Verilator merged across both blocks, which")
    print("no block can claim. The same units count in each block's own testbench.")
    for (name, hierarchy), count in sorted(shared.items()):
        print(f"  {name} ({hierarchy}): {count} points")
    if not shared:
        print("  none")
    print("\nExclusions")
    for name, first, last, reason, count in ranges:
        print(f"  {name}:{first}-{last} ({count} points): {reason}")
    print("\nPoints never reached")
    for block, name, line, kind, label in sorted(missed):
        print(f"  {block} {name}:{line} {kind} {label}: {source(name)[line - 1].strip()[:80]}")
    if not missed:
        print("  none")

    print("\nCover points of the testbenches")
    for _, bin_name, bin_type, count, reason, place in left_out:
        if not reason:
            fail(f"coverage: {bin_type} bin {bin_name} has no reason at {place}")
        if bin_type == "illegal" and count:
            fail(f"coverage: illegal bin {bin_name} was hit {count} times")
    holes = 0
    for block, *_ in blocks:
        bins_of = {group: bins for (owner, group), bins in groups.items() if owner == block}
        for group, bins in sorted(bins_of.items()):
            missing = sorted(name for name, count in bins if count == 0)
            print(f"  {block} {group}: {len(bins) - len(missing)} of {len(bins)} reachable bins hit")
            if missing:
                print(f"    not hit: {', '.join(missing)}")
        reachable = sum(len(bins) for bins in bins_of.values())
        missing = sum(count == 0 for bins in bins_of.values() for _, count in bins)
        ignored = sum(entry[0] == block for entry in left_out)
        print(f"  {block}: {reachable - missing} of {reachable} reachable bins hit, {ignored} bins left out\n")
        holes += missing
        if not bins_of:
            fail(f"coverage: no cover points of block {block} in the data")
    print("Bins left out of the cover-point target")
    for block, bin_name, bin_type, count, reason, _ in sorted(left_out):
        print(f"  {block} {bin_name} ({bin_type}, sampled {count} times): {reason or 'no reason given'}")
    if not left_out:
        print("  none")

    for where in sorted(unplaced):
        fail(f"coverage: point in no block: {where}")
    if holes:
        fail(f"coverage: {holes} reachable cover-point bins not hit")
    for block, total in totals.items():
        if not total[1] or not total[3]:
            fail(f"coverage: no RTL points of block {block} in the data")
        for label, hit, count in (("lines", total[0], total[1]), ("branches", total[2], total[3])):
            if count and 100.0 * hit / count < options.threshold:
                fail(f"coverage: {block} RTL {label} {100.0 * hit / count:.1f}% is below {options.threshold}%")
    for name, first, last, reason, count in ranges:
        if count == 0:
            fail(f"coverage: exclusion {name}:{first}-{last} matches no point")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=("run", "report"))
    parser.add_argument("--suite", action="append", default=[], help="MACRO:RULES:BINARY[:PREFIX]")
    parser.add_argument("--unit", action="append", default=[], help="NAME:MAKE_TARGET:BINARY[:PLUSARGS]")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1500)
    parser.add_argument("--known-fail", default="")
    parser.add_argument("--skip", default="", help="test targets of the suites that are not run")
    parser.add_argument("--first", default="", help="test targets to start first, the longest runs")
    parser.add_argument("--data", default="build/coverage/merged.dat")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--rtl", default="rtl/")
    parser.add_argument("--block", action="append", default=[],
                        help="NAME:HIERARCHY_GLOBS:FILE_LISTS:COVERGROUP_FILE_GLOBS, measured against the threshold alone")
    parser.add_argument("--threshold", type=float, default=90.0)
    options = parser.parse_args()
    if options.command == "run" and not options.suite:
        parser.error("run needs --suite")
    if options.command == "report" and not options.block:
        parser.error("report needs --block")
    sys.exit(command_run(options) if options.command == "run" else command_report(options))


if __name__ == "__main__":
    main()
