#!/usr/bin/env python3
"""Run a mutation table: each deliberate fault on a copy of rtl/, against its test."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

EQUIV_DIR = "dv/mutants/equiv"
WORK = "build/mutants"
MAX_WAIVED = 2

# A test may take ten times its run on the unchanged copy plus 60 s. A stopped
# run is a time-out and never a kill.
TIME_FACTOR = 10
TIME_MARGIN = 60

# A faulty copy can report an error on every cycle up to its watchdog, so only
# the head of each log is kept
LOG_LIMIT = 4 << 20


def read_table(path):
    """The table's lines, its columns and each row with its line index."""
    lines = open(path).read().split("\n")
    body = [(index, text.split("\t")) for index, text in enumerate(lines) if text and not text.startswith("#")]
    columns = body[0][1] if body else []
    for _, fields in body[1:]:
        if len(fields) != len(columns):
            sys.exit("run: %s row %r has %d fields, expected %d" % (path, fields[0], len(fields), len(columns)))
    return lines, columns, [(index, dict(zip(columns, fields))) for index, fields in body[1:]]


def read_pairs(path):
    if not os.path.exists(path):
        return {}
    return dict(text.partition("\t")[::2] for text in open(path).read().split("\n")
                if text and not text.startswith("#"))


def make_tree(work, name):
    """Links to the repository with a private copy of rtl/ and its own build/."""
    tree = os.path.abspath(os.path.join(work, name))
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for entry in set(os.listdir(".")) - {"rtl", "build", ".git"}:
        os.symlink(os.path.abspath(entry), os.path.join(tree, entry))
    shutil.copytree("rtl", os.path.join(tree, "rtl"))
    return tree


def make(tree, targets, log_path, limit=None):
    """Exit status of make in the tree, None on a time-out. Each runs outside the caller's jobs."""
    env = {name: value for name, value in os.environ.items() if name not in ("MAKEFLAGS", "MFLAGS", "MAKEOVERRIDES")}
    process = subprocess.Popen(["make", "--no-print-directory"] + targets, cwd=tree, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, start_new_session=True)
    stopped = threading.Event()

    def stop():
        stopped.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(limit, stop) if limit else None
    if timer:
        timer.start()
    kept = dropped = 0
    with open(log_path, "wb") as log:
        for chunk in iter(lambda: process.stdout.read(1 << 16), b""):
            part = chunk[:max(LOG_LIMIT - kept, 0)]
            log.write(part)
            kept += len(part)
            dropped += len(chunk) - len(part)
        status = process.wait()
        if timer:
            timer.cancel()
        if dropped:
            log.write(b"\nrun: %d further bytes of output not kept\n" % dropped)
    return None if stopped.is_set() else status


def elaborates(tree, options):
    # Macro simulation models stand outside rtl/, so the block's file list names none of them
    models = [argument for path in options.macro_models for argument in ("-v", path)]
    result = subprocess.run(["slang", "-f", "rtl/%s.f" % options.top] + models + ["--top", options.top, "-q"],
                            cwd=tree, capture_output=True, text=True)
    return result.returncode == 0, " ".join((result.stdout + result.stderr).split())[:160]


def first_failure(log_path):
    """The first line that reports a failed check, skipping echoed commands."""
    lines = [text for text in open(log_path, errors="replace")
             if not (" -f " in text or "+test=" in text or "make" in text)]
    for pattern in (re.compile(r"mismatch|FAIL|ERROR|watchdog"), re.compile(r"fail|error", re.IGNORECASE)):
        found = next((text for text in lines if pattern.search(text)), None)
        if found:
            return " ".join(found.split())[:160]
    return ""


def apply_fault(tree, row):
    path = os.path.join(tree, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        # A line whose text stands exactly once elsewhere is the same line, moved
        places = [number for number, text in enumerate(lines) if text == row["old"]]
        if len(places) != 1:
            return False
        index = places[0]
    lines[index] = row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def equivalent(tree, row):
    """eqy proves the changed module equal to the original, with the row's match rules."""
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    proof = os.path.join(tree, "equiv")
    with open(proof + ".eqy", "w") as handle:
        for side, path in (("gold", os.path.abspath(row["file"])), ("gate", os.path.join(tree, row["file"]))):
            handle.write("[%s]\nread_verilog -sv -I%s %s\nprep -top %s\n\n" %
                         (side, os.path.abspath("rtl/include"), path, module))
        handle.write("[match %s]\n%s\n[strategy sby]\nuse sby\ndepth 10\nengine smtbmc bitwuzla\n" %
                     (module, open(os.path.join(EQUIV_DIR, row["id"] + ".match")).read().strip()))
    result = subprocess.run(["eqy", "-f", "-j", "4", "-d", proof, proof + ".eqy"], cwd=tree,
                            capture_output=True, text=True)
    with open(proof + ".log", "w") as handle:
        handle.write(result.stdout + result.stderr)
    return result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout


def judge(row, limits, added, options):
    """Outcome, seconds and detail of one row."""
    if limits.get(row["test"]) is None:
        return "NO BASELINE", 0.0, "%s fails on the unchanged RTL" % row["test"]
    tree = make_tree(options.work, row["id"])
    if not apply_fault(tree, row):
        return "LINE GONE", 0.0, "%s:%s no longer holds the old text" % (row["file"], row["line"])
    built, message = elaborates(tree, options)
    if not built:
        return "NOBUILD", 0.0, message

    # A survivor of its own test meets the test added for it, then its proof
    start = time.monotonic()
    for test in [row["test"]] + ([added[row["id"]]] if row["id"] in added else []):
        if limits.get(test) is None:
            return "NO BASELINE", time.monotonic() - start, "%s fails on the unchanged RTL" % test
        status = make(tree, [test], os.path.join(tree, test + ".log"), limits[test])
        if status is None:
            return "TIMEOUT", time.monotonic() - start, "%s stopped after %d s" % (test, limits[test])
        if status != 0:
            detail = first_failure(os.path.join(tree, test + ".log"))
            return "KILLED", time.monotonic() - start, detail if test == row["test"] else "by %s: %s" % (test, detail)
    seconds = time.monotonic() - start
    if not os.path.exists(os.path.join(EQUIV_DIR, row["id"] + ".match")):
        return "SURVIVED", seconds, ""
    if equivalent(tree, row):
        return "EQUIVALENT", seconds, "eqy proof in %s/equiv" % tree
    return "SURVIVED", seconds, "eqy did not prove %s/equiv" % tree


def baseline(tests, options):
    """Every test once on the unchanged copy, which sets its time limit; None where it fails."""
    tree = make_tree(options.work, "baseline")
    built, message = elaborates(tree, options)
    if not built:
        sys.exit("run: the unchanged RTL does not build: " + message)
    prereqs = subprocess.run(["make", "-s", "--no-print-directory", "--eval",
                              "print-test-prereqs: ; @echo $(TEST_PREREQS)", "print-test-prereqs"],
                             cwd=tree, capture_output=True, text=True)
    if prereqs.returncode != 0 or (prereqs.stdout.split() and make(
            tree, prereqs.stdout.split(), os.path.join(tree, "prereqs.log")) != 0):
        sys.exit("run: the shared test prerequisites do not build")

    def timed(test):
        start = time.monotonic()
        return make(tree, [test], os.path.join(tree, test + ".log")), time.monotonic() - start

    limits = {}
    with ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for test, (status, seconds) in zip(tests, pool.map(timed, tests)):
            limits[test] = TIME_FACTOR * max(seconds, 1.0) + TIME_MARGIN if status == 0 else None
            print("run: %s %s on the unchanged RTL in %.0f s" %
                  (test, "passes" if status == 0 else "fails, its rows cannot be judged,", seconds))
    return limits


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--units", default="", help="units to run, separated by spaces")
    parser.add_argument("--ids", default="", help="row ids to run, separated by spaces")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv",
                        help="mutants.tsv or mutants_<block>.tsv")
    parser.add_argument("--top", default="mms_rx", help="top module, whose rtl/ file list a copy must build")
    parser.add_argument("--record", action="store_true", help="write each outcome into the table's result column")
    options = parser.parse_args()
    os.chdir(subprocess.run(["git", "rev-parse", "--show-toplevel"], capture_output=True, text=True,
                            check=True).stdout.strip())
    # Added tests and waivers sit beside a table and results go to a folder of their own, named like it
    folder, name = os.path.split(options.table)
    block = re.fullmatch(r"mutants(_\w+)?\.tsv", name)
    if not block:
        sys.exit("run: a table is named mutants.tsv or mutants_<block>.tsv")
    options.work = os.path.join(WORK, (block.group(1) or "_")[1:])
    # The Makefile's list of macro models, which lint reads as library files too
    models = subprocess.run(["make", "-s", "--no-print-directory", "--eval",
                             "print-macro-models: ; @echo $(MACRO_MODELS)", "print-macro-models"],
                            capture_output=True, text=True)
    if models.returncode != 0:
        sys.exit("run: the Makefile does not give its macro models")
    options.macro_models = models.stdout.split()
    lines, columns, rows = read_table(options.table)
    added, waivers = (read_pairs(os.path.join(folder, name.replace("mutants", kind))) for kind in ("added_tests", "waivers"))
    rows = [(index, row) for index, row in rows if (not options.units.split() or row["unit"] in options.units.split())
            and (not options.ids.split() or row["id"] in options.ids.split())]
    if not rows:
        sys.exit("run: no row selected")

    tests = {row["test"] for _, row in rows} | {added[row["id"]] for _, row in rows if row["id"] in added}
    limits = baseline(sorted(tests), options)
    outcomes = {}
    with ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for (_, row), result in zip(rows, pool.map(lambda item: judge(item[1], limits, added, options), rows)):
            outcomes[row["id"]] = result
            print("%3s %-9s %-8s %-24s %-11s %s" % (row["id"], row["unit"], row["kind"], row["test"], result[0], result[2]))

    # Results, and the table's result column when asked
    with open(os.path.join(options.work, "results.tsv"), "w") as handle:
        handle.write("id\tunit\tkind\ttest\toutcome\tseconds\tdetail\n")
        for _, row in rows:
            outcome, seconds, detail = outcomes[row["id"]]
            handle.write("%s\t%s\t%s\t%s\t%s\t%.1f\t%s\n" %
                         (row["id"], row["unit"], row["kind"], row["test"], outcome, seconds, detail))
    count = {name: sum(value[0] == name for value in outcomes.values()) for name in ("KILLED", "SURVIVED", "EQUIVALENT")}
    waived = [row["id"] for _, row in rows if row["id"] in waivers]
    print("mutants: %d killed, %d survived, %d other (%d proved equivalent; %d rows waived)" %
          (count["KILLED"], count["SURVIVED"], len(rows) - count["KILLED"] - count["SURVIVED"],
           count["EQUIVALENT"], len(waived)))
    if options.record:
        for index, row in rows:
            outcome, _, detail = outcomes[row["id"]]
            outcome = ("KILLED by added test %s" % added.get(row["id"]) if outcome == "KILLED" and detail.startswith("by ")
                       else "EQUIVALENT, eqy proof with %s/%s.match" % (EQUIV_DIR, row["id"]) if outcome == "EQUIVALENT"
                       else "SURVIVED, WAIVED: " + waivers[row["id"]] if outcome == "SURVIVED" and row["id"] in waived
                       else outcome)
            lines[index] = "\t".join(outcome if column == "result" else row[column] for column in columns)
        with open(options.table, "w") as handle:
            handle.write("\n".join(lines))

    failed = len(waived) > MAX_WAIVED
    if failed:
        print("run: %d rows waived, at most %d may be" % (len(waived), MAX_WAIVED))
    for _, row in rows:
        outcome = outcomes[row["id"]][0]
        if outcome == "SURVIVED" and row["id"] in waived:
            print("run: row %s survives, waived: %s" % (row["id"], waivers[row["id"]]))
        elif outcome not in ("KILLED", "EQUIVALENT"):
            print("run: row %s is %s" % (row["id"], outcome))
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
