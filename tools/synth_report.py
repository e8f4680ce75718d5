#!/usr/bin/env python3
"""Figures and worst paths from a synthesis log written by tools/synth.tcl."""

import argparse
import re
import sys

# Messages that mean the constraints did not hold as written
FATAL_CODES = {
    "FLOW-042": "the clock was relaxed to fit a failing path",
    "SDC-002": "a constraint line was not applied",
    "SDC-003": "registers without a clock were not timed",
    "SDC-006": "a port delay without a clock was not timed",
}

SECTIONS = ("worst_slack", "tns", "paths", "core_paths", "endpoints", "cells", "area")


class ReportError(Exception):
    pass


def split_sections(lines):
    sections = {}
    current = None
    for line in lines:
        begin = re.match(r"^=== begin (\w+)$", line)
        end = re.match(r"^=== end (\w+)$", line)
        if begin:
            current = begin.group(1)
            sections[current] = []
        elif end:
            if end.group(1) != current:
                raise ReportError(f"section {end.group(1)} ends inside {current}")
            current = None
        elif current:
            sections[current].append(line)
    if current:
        raise ReportError(f"section {current} has no end")
    for name in SECTIONS:
        if name not in sections:
            raise ReportError(f"section {name} is missing")
    return sections


def single_number(section, label):
    for line in section:
        match = re.match(rf"^{label} (-?[0-9.]+)$", line.strip())
        if match:
            return float(match.group(1))
    raise ReportError(f"no '{label}' figure")


def unit_of(name, top):
    # Flattened names start with the instance of the unit, such as u_crc.
    match = re.match(r"^\\?(u_\w+?)[./]", name)
    return match.group(1) if match else top


def read_paths(section, top):
    paths = []
    path = None
    for line in section:
        head = re.match(r"^Endpoint (\S+), slack (-?[0-9.]+)$", line)
        if head:
            path = {"end": head.group(1), "slack": float(head.group(2)),
                    "start": None, "units": [], "cells": 0, "arrival": None}
            paths.append(path)
            continue
        if path is None:
            continue
        start = re.match(r"^Startpoint (\S+),", line)
        if start:
            path["start"] = start.group(1)
            path["units"].append(unit_of(path["start"], top))
            continue
        cell = re.match(r"^\s+[0-9.]+\s+[0-9.]+\s+[v^]\s+\d+\s+\S+\s+\S+\s+(\S+) -> \S+ \((\S+)\) (\S+)$", line)
        if cell:
            path["cells"] += 1
            for name in (cell.group(1), cell.group(3)):
                unit = unit_of(name, top)
                if unit != top and unit not in path["units"]:
                    path["units"].append(unit)
            continue
        arrival = re.match(r"^\s+(-?[0-9.]+)\s+arrival at (\S+)", line)
        if arrival:
            path["arrival"] = float(arrival.group(1))
            unit = unit_of(arrival.group(2), top)
            if unit not in path["units"]:
                path["units"].append(unit)
    if not paths:
        raise ReportError("no path in the path report")
    for path in paths:
        if path["start"] is None or path["arrival"] is None or path["cells"] == 0:
            raise ReportError(f"path to {path['end']} was not read whole")
    return paths


def read_cells(section, top):
    for line in section:
        match = re.match(r"^\s*(\d+)\s+([0-9.]+)\s+cells$", line)
        if match:
            cells = int(match.group(1))
            break
    else:
        raise ReportError("no cell count")
    registers = 0
    for line in section:
        match = re.match(r"^\s*(\d+)\s+[0-9.]+\s+(DFF|SDF|DHL|DLL|ASYNC_DFF)\w*$", line)
        if match:
            registers += int(match.group(1))
    sequential = None
    for line in section:
        match = re.search(r"of which used for sequential elements: ([0-9.]+)", line)
        if match:
            sequential = float(match.group(1))
    if sequential is None:
        raise ReportError("no sequential area")
    return cells, registers, sequential


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--summary")
    args = parser.parse_args()

    out = []
    failures = []
    try:
        with open(args.log, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
        for line in lines:
            for code, meaning in FATAL_CODES.items():
                if f"[{code}]" in line:
                    failures.append(f"{meaning}: {line.strip()}")
        sections = split_sections(lines)
        slack = single_number(sections["worst_slack"], "worst slack")
        tns = single_number(sections["tns"], "tns")
        area = single_number(sections["area"], "area")
        paths = read_paths(sections["paths"], args.top)
        core_paths = read_paths(sections["core_paths"], args.top)
        endpoints = [line for line in sections["endpoints"] if line.startswith("Endpoint ")]
        if not endpoints:
            raise ReportError("no endpoint in the endpoint report")
        cells, registers, sequential = read_cells(sections["cells"], args.top)
    except (OSError, ReportError) as error:
        print(f"synth: cannot read the report: {error}")
        return 1

    estimate = [line.strip() for line in lines if "[FLOW-040]" in line]
    if len(estimate) != 1:
        print("synth: cannot read the report: no single layout estimate")
        return 1
    met = re.search(r"is met with (-?[0-9.]+) ps to spare", estimate[0])
    if met is None:
        failures.append(f"the layout estimate misses the clock: {estimate[0]}")

    out.append(f"top                  {args.top}")
    out.append(f"worst setup slack    {slack:.1f} ps")
    out.append(f"total negative slack {tns:.1f} ps")
    out.append(f"cells                {cells}")
    out.append(f"registers            {registers}")
    out.append(f"area                 {area:.1f} um2 ({sequential:.1f} um2 sequential)")
    if met:
        out.append(f"estimated slack      {float(met.group(1)):.1f} ps with wires, clock tree and port buffers")
    for title, group in (("worst paths", paths), ("worst register to register paths", core_paths)):
        out.append(f"{title} (slack ps, cells, units crossed, start -> end):")
        for path in group:
            units = " -> ".join(path["units"])
            out.append(f"  {path['slack']:8.1f} {path['cells']:3d}  {units}  {path['start']} -> {path['end']}")
    if slack < 0:
        failures.append(f"negative setup slack {slack:.1f} ps")
    for failure in failures:
        out.append(f"FAIL: {failure}")
    out.append("synth: " + ("FAILED" if failures else "passed"))

    text = "\n".join(out)
    print(text)
    if args.summary:
        with open(args.summary, "w", encoding="utf-8") as handle:
            handle.write(text + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
