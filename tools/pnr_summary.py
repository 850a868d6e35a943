#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

# Setup slack is the worst over both corners, and hold is timed at both too.
CHECKS = [
    ("6_report.json", "finish__timing__setup__ws", "setup worst slack (ps)", lambda v: v >= 0),
    ("6_report.json", "finish__timing__setup__tns", "setup total negative slack (ps)", lambda v: v >= 0),
    ("6_report.json", "finish__timing__hold__ws", "hold worst slack (ps)", lambda v: v >= 0),
    ("6_report.json", "finish__timing__hold__tns", "hold total negative slack (ps)", lambda v: v >= 0),
    ("6_report.json", "finish__timing__drv__setup_violation_count", "setup violations", lambda v: v == 0),
    ("6_report.json", "finish__timing__drv__hold_violation_count", "hold violations", lambda v: v == 0),
    ("5_2_route.json", "detailedroute__route__drc_errors", "router DRC violations", lambda v: v == 0),
    ("5_2_route.json", "detailedroute__antenna__violating__nets", "antenna violations", lambda v: v == 0),
]

INFO = [
    ("6_report.json", "finish__design__instance__count__stdcell", "standard cells"),
    ("6_report.json", "finish__design__instance__area__stdcell", "standard cell area (um2)"),
    ("6_report.json", "finish__design__instance__count__macros", "macros"),
    ("6_report.json", "finish__design__die__area", "die area (um2)"),
    ("6_report.json", "finish__timing__fmax__clock:clk", "fmax (Hz)"),
]

METRIC_FILES = ("6_report.json", "5_1_grt.json", "5_2_route.json")
CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(r"^(\S+) (setup|hold) (-?[0-9.]+)$")
CELLS_LINE = re.compile(r"^cells (\d+)$", re.MULTILINE)
EQUIV_LINE = re.compile(r"^equivalence \S+: (.+) in \d+ s ")

TABLE_HEAD = ["Unit", "Cells", "Cells placed", "Macros", "Setup WC (ps)", "Setup BC (ps)",
              "Hold WC (ps)", "Hold BC (ps)", "DRC", "Antenna", "Unrouted nets",
              "Routed netlist", "Layout (s)", "Result"]


class ReportError(Exception):
    pass


def load(logdir, name):
    path = logdir / name
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    try:
        return json.loads(path.read_text())
    except ValueError as error:
        raise ReportError(f"{path} does not parse: {error}")


def metric(files, name, key):
    value = files[name].get(key)
    if not isinstance(value, (int, float)):
        raise ReportError(f"{name} has no number for {key}")
    return value


def unrouted_nets(files):
    # Every net that global routing saw must be routed in detail.
    routed = (metric(files, "5_2_route.json", "detailedroute__route__net")
              + metric(files, "5_2_route.json", "detailedroute__route__net__special"))
    return metric(files, "5_1_grt.json", "globalroute__design__nets") - routed


def check(logdir):
    failed = False
    try:
        files = {name: load(logdir, name) for name in METRIC_FILES}
        for name, key, label in INFO:
            print(f"{label}: {metric(files, name, key)}")
        for name, key, label, good in CHECKS:
            value = metric(files, name, key)
            verdict = "ok" if good(value) else "FAILED"
            failed |= not good(value)
            print(f"{label}: {value} {verdict}")
        unrouted = unrouted_nets(files)
        verdict = "ok" if unrouted == 0 else "FAILED"
        failed |= unrouted != 0
        print(f"unrouted nets: {unrouted} {verdict}")
    except ReportError as error:
        print(f"error: layout metrics in {logdir}: {error}")
        return 1
    return 1 if failed else 0


# TABLE
def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def corner_slacks(path):
    slacks = {}
    for line in read_text(path).splitlines():
        match = CORNER_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: line '{line}' does not parse")
        slacks[(match.group(1), match.group(2))] = float(match.group(3))
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if (corner, kind) not in slacks:
                raise ReportError(f"{path} has no {kind} slack at {corner}")
    return slacks


def unit_row(build, top, errors):
    base = Path("asap7") / top / "base"
    layout = build / "pnr" / top

    # A figure that cannot be read is shown as missing and its reason kept.
    def figure(read):
        try:
            return read()
        except ReportError as error:
            errors.append(f"error: {top}: {error}")
            return None

    def cells():
        match = CELLS_LINE.search(read_text(build / "synth" / top / "results.rpt"))
        if not match:
            raise ReportError(f"results.rpt of {top} has no cells line")
        return int(match.group(1))

    def equivalence():
        path = build / "equiv" / f"{top}_routed" / "result.txt"
        match = EQUIV_LINE.match(read_text(path))
        if not match:
            raise ReportError(f"{path} does not parse")
        return match.group(1)

    def seconds():
        text = read_text(layout / "layout_seconds.txt").strip()
        if not text.isdigit():
            raise ReportError(f"layout_seconds.txt of {top} holds '{text}'")
        return int(text)

    files = {name: figure(lambda: load(layout / "logs" / base, name)) for name in METRIC_FILES}

    def from_metrics(read):
        if None in files.values():
            return None
        return figure(lambda: read(files))

    slacks = figure(lambda: corner_slacks(layout / "reports" / base / "6_corner_slack.rpt"))
    values = {
        "cells": figure(cells),
        "placed": from_metrics(lambda f: metric(f, "6_report.json", "finish__design__instance__count__stdcell")),
        "macros": from_metrics(lambda f: metric(f, "6_report.json", "finish__design__instance__count__macros")),
        "drc": from_metrics(lambda f: metric(f, "5_2_route.json", "detailedroute__route__drc_errors")),
        "antenna": from_metrics(lambda f: metric(f, "5_2_route.json", "detailedroute__antenna__violating__nets")),
        "unrouted": from_metrics(unrouted_nets),
        "equivalence": figure(equivalence),
        "seconds": figure(seconds),
    }
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            values[f"{kind} {corner}"] = slacks[(corner, kind)] if slacks else None

    passed = (None not in values.values() and values["drc"] == 0 and values["antenna"] == 0
              and values["unrouted"] == 0 and values["equivalence"] == "equivalent"
              and min(slacks.values()) >= 0)

    def show(key, form="{}"):
        return "missing" if values[key] is None else form.format(values[key])

    return [
        f"`{top}`", show("cells", "{:,}"), show("placed", "{:,}"), show("macros"),
        show("setup WC", "{:.1f}"), show("setup BC", "{:.1f}"),
        show("hold WC", "{:.1f}"), show("hold BC", "{:.1f}"),
        show("drc"), show("antenna"), show("unrouted"), show("equivalence"),
        show("seconds", "{:,}"), "pass" if passed else "FAIL",
    ]


def table(build, tops):
    rows, errors = [], []
    for top in tops:
        rows.append(unit_row(build, top, errors))
    print("| " + " | ".join(TABLE_HEAD) + " |")
    print("|" + "|".join(" --- " for _ in TABLE_HEAD) + "|")
    for row in rows:
        print("| " + " | ".join(row) + " |")
    for error in errors:
        print(error)
    failing = [top for top, row in zip(tops, rows) if row[-1] != "pass"]
    if failing:
        print(f"error: {len(failing)} of {len(rows)} units do not pass: {', '.join(failing)}")
    return 1 if failing or errors else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", action="store_true", help="one row per unit named")
    parser.add_argument("--build", type=Path, default=Path("build"))
    parser.add_argument("targets", nargs="+", help="a flow log folder, or units with --table")
    args = parser.parse_args()

    if args.table:
        return table(args.build, args.targets)
    return max(check(Path(target)) for target in args.targets)


if __name__ == "__main__":
    sys.exit(main())
