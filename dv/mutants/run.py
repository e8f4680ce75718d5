#!/usr/bin/env python3
"""Run the mutation table: each deliberate fault on a copy of rtl/, against its test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

TABLE = "dv/mutants/mutants.tsv"
ADDED_TESTS = "dv/mutants/added_tests.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
EQUIV_DIR = "dv/mutants/equiv"
WORK = "build/mutants"
RESULTS = WORK + "/results.tsv"
BUILD_FILELIST = "rtl/mms_rx.f"
BUILD_TOP = "mms_rx"
MAX_WAIVED = 2

# A test may take this many times its run on the unchanged copy, plus a margin,
# before it is stopped. A stopped run is a time-out and never a kill.
TIME_FACTOR = 10
TIME_MARGIN = 60


def read_table(path):
    rows = []
    columns = None
    with open(path) as handle:
        for text in handle.read().split("\n"):
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if columns is None:
                columns = fields
                continue
            if len(fields) != len(columns):
                sys.exit("run: %s row %r has %d fields, expected %d" %
                         (path, fields[0], len(fields), len(columns)))
            rows.append(dict(zip(columns, fields)))
    return rows


def read_pairs(path):
    """Rows of id and text from a two-column file, comments skipped."""
    pairs = {}
    if os.path.exists(path):
        with open(path) as handle:
            for text in handle.read().split("\n"):
                if text and not text.startswith("#"):
                    key, _, value = text.partition("\t")
                    pairs[key] = value
    return pairs


def make_tree(root, name):
    """A tree of links to the repository with a private copy of rtl/ and its own build/."""
    tree = os.path.join(root, WORK, name)
    if os.path.isdir(tree):
        shutil.rmtree(tree)
    os.makedirs(tree)
    for entry in os.listdir(root):
        if entry in ("rtl", "build", ".git"):
            continue
        os.symlink(os.path.join(root, entry), os.path.join(tree, entry))
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(tree, "rtl"))
    return tree


def make_command(root):
    """make with this fragment included, also before the Makefile includes it."""
    command = ["make", "--no-print-directory"]
    with open(os.path.join(root, "Makefile")) as handle:
        if "dv/mutants/rules.mk" not in handle.read():
            command += ["-f", "Makefile", "-f", "dv/mutants/rules.mk"]
    return command


def sub_make_env():
    # Each sub-make runs alone, outside the caller's job server
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKEOVERRIDES"):
        env.pop(name, None)
    return env


def elaborates(tree):
    """The copy builds when the open front end reads it without an error."""
    result = subprocess.run(["slang", "-f", BUILD_FILELIST, "--top", BUILD_TOP, "-q"], cwd=tree,
                            capture_output=True, text=True)
    return result.returncode == 0, result.stdout + result.stderr


def run_test(tree, test, limit, log_name="test.log"):
    log_path = os.path.join(tree, log_name)
    start = time.monotonic()
    with open(log_path, "w") as log:
        try:
            status = subprocess.run(make_command(tree) + [test], cwd=tree,
                                    env=sub_make_env(), stdout=log, stderr=subprocess.STDOUT,
                                    timeout=limit, start_new_session=True).returncode
        except subprocess.TimeoutExpired:
            status = None
    return status, time.monotonic() - start, log_path


def first_failure(log_path):
    """The first line of the log that reports a failed check, for the results file."""
    with open(log_path, errors="replace") as handle:
        # Skip the echoed command lines, which name test files and plusargs
        lines = [text for text in handle
                 if not (" -f " in text or "+test=" in text or "make" in text)]
    for pattern, flags in ((r"mismatch|FAIL|ERROR|watchdog", 0), (r"fail|error", re.IGNORECASE)):
        for text in lines:
            if re.search(pattern, text, flags):
                return " ".join(text.split())[:160]
    return ""


def apply_fault(tree, row):
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        # Edits above the line move it. A line whose text now stands exactly
        # once elsewhere in the file is the same line, moved; anything else is gone.
        places = [number for number, text in enumerate(lines) if text == row["old"]]
        if len(places) != 1:
            return False
        index = places[0]
    lines[index] = row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def equivalence(root, tree, row):
    """Prove the changed module equal to the original with eqy, from its own config."""
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    proof = os.path.join(tree, "equiv")
    config = proof + ".eqy"
    include = os.path.join(root, "rtl", "include")
    with open(os.path.join(root, EQUIV_DIR, row["id"] + ".match")) as handle:
        match = handle.read()
    with open(config, "w") as handle:
        handle.write("[gold]\nread_verilog -sv -I%s %s\nprep -top %s\n\n" %
                     (include, os.path.join(root, row["file"]), module))
        handle.write("[gate]\nread_verilog -sv -I%s %s\nprep -top %s\n\n" %
                     (include, os.path.join(tree, row["file"]), module))
        handle.write("[match %s]\n%s\n" % (module, match.strip()))
        handle.write("[strategy sby]\nuse sby\ndepth 10\nengine smtbmc bitwuzla\n")
    result = subprocess.run(["eqy", "-f", "-j", "4", "-d", proof, config], cwd=tree,
                            capture_output=True, text=True)
    with open(proof + ".log", "w") as handle:
        handle.write(result.stdout + result.stderr)
    return result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout


def judge(root, row, limits, added):
    """Outcome of one row: KILLED, EQUIVALENT, SURVIVED, NOBUILD, TIMEOUT, LINE GONE or NO BASELINE."""
    test = row["test"]
    if limits.get(test) is None:
        return "NO BASELINE", 0.0, "%s fails on the unchanged RTL" % test
    tree = make_tree(root, row["id"])
    if not apply_fault(tree, row):
        return "LINE GONE", 0.0, "%s:%s no longer holds the old text" % (row["file"], row["line"])
    built, message = elaborates(tree)
    if not built:
        return "NOBUILD", 0.0, " ".join(message.split())[:160]
    status, seconds, log_path = run_test(tree, test, limits[test])
    if status is None:
        return "TIMEOUT", seconds, "stopped after %d s" % limits[test]
    if status != 0:
        return "KILLED", seconds, first_failure(log_path)

    # A survivor of its own test meets the test added for it, or its proof
    extra = added.get(row["id"])
    if extra:
        if limits.get(extra) is None:
            return "NO BASELINE", seconds, "%s fails on the unchanged RTL" % extra
        status, more, log_path = run_test(tree, extra, limits[extra], "added.log")
        seconds += more
        if status is None:
            return "TIMEOUT", seconds, "%s stopped after %d s" % (extra, limits[extra])
        if status != 0:
            return "KILLED", seconds, "by %s: %s" % (extra, first_failure(log_path))
    if os.path.exists(os.path.join(root, EQUIV_DIR, row["id"] + ".match")):
        if equivalence(root, tree, row):
            return "EQUIVALENT", seconds, "eqy proof in %s/equiv" % tree
        return "SURVIVED", seconds, "eqy did not prove %s/equiv" % tree
    return "SURVIVED", seconds, ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--units", default="", help="units to run, separated by spaces")
    parser.add_argument("--ids", default="", help="row ids to run, separated by spaces")
    parser.add_argument("--record", action="store_true",
                        help="write each outcome into the result column of the table")
    args = parser.parse_args()
    root = subprocess.run(["git", "rev-parse", "--show-toplevel"], capture_output=True, text=True,
                          check=True).stdout.strip()
    os.chdir(root)
    os.makedirs(WORK, exist_ok=True)

    rows = read_table(TABLE)
    added = read_pairs(ADDED_TESTS)
    waivers = read_pairs(WAIVERS)
    if args.units.split():
        rows = [row for row in rows if row["unit"] in args.units.split()]
    if args.ids.split():
        rows = [row for row in rows if row["id"] in args.ids.split()]
    if not rows:
        sys.exit("run: no row selected")

    # Every test once on the unchanged copy, which also sets its time limit
    baseline = make_tree(root, "baseline")
    built, message = elaborates(baseline)
    if not built:
        sys.exit("run: the unchanged RTL does not build:\n" + message)
    prereqs = subprocess.run(make_command(root) + ["-s", "--eval",
                              "print-test-prereqs: ; @echo $(TEST_PREREQS)", "print-test-prereqs"],
                             cwd=baseline, env=sub_make_env(), capture_output=True, text=True)
    if prereqs.returncode != 0 or (prereqs.stdout.split() and subprocess.run(
            make_command(root) + prereqs.stdout.split(), cwd=baseline,
            env=sub_make_env(), capture_output=True).returncode != 0):
        sys.exit("run: the shared test prerequisites do not build")
    limits = {}
    tests = sorted({row["test"] for row in rows} | {added[row["id"]] for row in rows
                                                     if row["id"] in added})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = {test: pool.submit(run_test, baseline, test, None, test + ".log") for test in tests}
        for test in tests:
            status, seconds, log_path = runs[test].result()
            if status == 0:
                limits[test] = TIME_FACTOR * max(seconds, 1.0) + TIME_MARGIN
                print("run: %s passes on the unchanged RTL in %.0f s" % (test, seconds))
            else:
                print("run: %s fails on the unchanged RTL, its rows cannot be judged (%s)" %
                      (test, log_path))
                limits[test] = None

    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {row["id"]: pool.submit(judge, root, row, limits, added) for row in rows}
        for row in rows:
            outcome, seconds, detail = futures[row["id"]].result()
            outcomes[row["id"]] = (outcome, seconds, detail)
            print("%3s %-9s %-8s %-24s %-11s %s" %
                  (row["id"], row["unit"], row["kind"], row["test"], outcome, detail))

    waived = [row for row in rows if row["id"] in waivers]
    with open(RESULTS, "w") as handle:
        handle.write("id\tunit\tkind\ttest\toutcome\tseconds\tdetail\n")
        for row in rows:
            outcome, seconds, detail = outcomes[row["id"]]
            handle.write("%s\t%s\t%s\t%s\t%s\t%.1f\t%s\n" %
                         (row["id"], row["unit"], row["kind"], row["test"], outcome, seconds, detail))

    killed = sum(1 for value in outcomes.values() if value[0] == "KILLED")
    equivalent = sum(1 for value in outcomes.values() if value[0] == "EQUIVALENT")
    survived = sum(1 for value in outcomes.values() if value[0] == "SURVIVED")
    other = len(rows) - killed - survived
    print("mutants: %d killed, %d survived, %d other (%d proved equivalent; %d rows waived)" %
          (killed, survived, other, equivalent, len(waived)))

    if args.record:
        record(outcomes, added, waivers)

    failed = False
    if len(waived) > MAX_WAIVED:
        print("run: %d rows waived, at most %d may be" % (len(waived), MAX_WAIVED))
        failed = True
    for row in rows:
        outcome = outcomes[row["id"]][0]
        if outcome in ("KILLED", "EQUIVALENT"):
            continue
        if row["id"] in waivers and outcome == "SURVIVED":
            print("run: row %s survives, waived: %s" % (row["id"], waivers[row["id"]]))
            continue
        print("run: row %s is %s" % (row["id"], outcome))
        failed = True
    return 1 if failed else 0


def record(outcomes, added, waivers):
    with open(TABLE) as handle:
        lines = handle.read().split("\n")
    columns = None
    for index, text in enumerate(lines):
        if not text or text.startswith("#"):
            continue
        fields = text.split("\t")
        if columns is None:
            columns = fields
            continue
        row = dict(zip(columns, fields))
        if row["id"] not in outcomes:
            continue
        outcome, _, detail = outcomes[row["id"]]
        if outcome == "KILLED" and detail.startswith("by "):
            outcome = "KILLED by added test %s" % added[row["id"]]
        elif outcome == "EQUIVALENT":
            outcome = "EQUIVALENT, eqy proof with %s/%s.match" % (EQUIV_DIR, row["id"])
        elif outcome == "SURVIVED" and row["id"] in waivers:
            outcome = "SURVIVED, WAIVED: " + waivers[row["id"]]
        fields[columns.index("result")] = outcome
        lines[index] = "\t".join(fields)
    with open(TABLE, "w") as handle:
        handle.write("\n".join(lines))


if __name__ == "__main__":
    sys.exit(main())
