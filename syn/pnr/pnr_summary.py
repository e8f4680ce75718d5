#!/usr/bin/env python3
"""Sign-off summary of make pnr: figures of each step and one verdict."""

import argparse
import pathlib
import sys

CORNERS = ("WC", "BC")


def read_status(folder, name):
    path = folder / f"{name}.status"
    if not path.is_file():
        return None
    text = path.read_text().strip()
    return int(text) if text.lstrip("-").isdigit() else None


def read_figures(path):
    figures = {}
    if not path.is_file():
        return figures
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            figures[words[0]] = words[1]
    return figures


def read_synth(path):
    figures = {}
    if not path.is_file():
        return figures
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) >= 2 and words[0] in ("cells", "registers", "area"):
            figures[words[0]] = words[1]
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--signoff", required=True, type=pathlib.Path)
    parser.add_argument("--synth-summary", required=True, type=pathlib.Path)
    parser.add_argument("--summary", required=True, type=pathlib.Path)
    args = parser.parse_args()

    rows = []
    failures = []

    def row(name, value, passed=None):
        rows.append((name, value, "" if passed is None else ("pass" if passed else "FAIL")))
        if passed is False:
            failures.append(name)

    row("block", args.top)

    # Synthesis
    synth_status = read_status(args.out, "synth")
    row("synthesis netlist", "written" if synth_status == 0 else "missing", synth_status == 0)
    # Figures of a step that did not complete may be left from an earlier run
    synth = read_synth(args.synth_summary) if synth_status == 0 else {}
    row("synthesis cells", synth.get("cells", "n/a"))
    row("synthesis area um2", synth.get("area", "n/a"))
    timing_status = read_status(args.out, "synth_timing")
    # The ideal-clock check belongs to make synth and is shown, not judged, here
    row("make synth verdict", {0: "pass", None: "not run"}.get(timing_status, "fail"))

    # Layout
    layout_status = read_status(args.out, "layout")
    row("layout flow", {0: "completed", None: "not run"}.get(layout_status, "failed"), layout_status == 0)
    figures = read_figures(args.signoff) if layout_status == 0 else {}

    def number(key):
        try:
            return float(figures[key])
        except (KeyError, ValueError):
            return None

    for key in ("cells", "registers", "cell_area_um2", "core_area_um2", "utilisation_pct", "clock_period"):
        value = figures.get(key)
        row(key.replace("_", " "), value if value is not None else "missing", True if value is not None else False)
    for corner in CORNERS:
        for check in ("setup", "hold"):
            worst = number(f"{check}_ws_{corner}")
            total = number(f"{check}_tns_{corner}")
            row(f"{check} WNS {corner} ps", "missing" if worst is None else f"{worst:.1f}", worst is not None and worst >= 0)
            row(f"{check} TNS {corner} ps", "missing" if total is None else f"{total:.1f}", total is not None and total == 0)
        for check in ("recovery", "removal"):
            worst = number(f"{check}_ws_{corner}")
            row(f"{check} WNS {corner} ps", "missing" if worst is None else f"{worst:.1f}", worst is not None and worst >= 0)
    nets = number("signal_nets")
    unrouted = number("unrouted_nets")
    row("signal nets", "missing" if nets is None else int(nets), nets is not None and nets > 0)
    row("unrouted nets", "missing" if unrouted is None else int(unrouted), unrouted == 0)
    for key, label in (("router_drc_lines", "router DRC report lines"), ("drc_lines", "DRC lines on the final layout")):
        value = number(key)
        row(label, "missing" if value is None else int(value), value == 0)

    # Equivalence and gate-level simulation
    eq_status = read_status(args.out, "equivalence")
    row("equivalence, routed netlist vs RTL", {0: "proved", None: "not run"}.get(eq_status, f"not proved (exit {eq_status})"), eq_status == 0)
    # The job leaves glitches on the clock and reset nets unchecked
    row("equivalence of clock and reset pulses", "not checked")
    gls_status = read_status(args.out, "gate_sim")
    row("gate-level test from X", {0: "passed", None: "not run"}.get(gls_status, "failed"), gls_status == 0)

    seconds = read_status(args.out, "seconds")
    row("run time s", "n/a" if seconds is None else seconds)

    width = max(len(name) for name, _, _ in rows)
    lines = [f"{name:<{width}}  {value!s:>12}  {verdict}".rstrip() for name, value, verdict in rows]
    lines.append("pnr: PASS" if not failures else "pnr: FAIL (" + ", ".join(failures) + ")")
    text = "\n".join(lines) + "\n"
    args.summary.write_text(text)
    sys.stdout.write(text)
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
