#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

REPORTS = [
    "results.rpt",
    "cells.rpt",
    "area.rpt",
    "memories.rpt",
    "estimate.rpt",
    "timing.rpt",
    "endpoints.rpt",
    "failing.rpt",
    "timing_internal.rpt",
    "failing_internal.rpt",
    "timing_inputs.rpt",
    "timing_outputs.rpt",
    "design_rules.rpt",
    "self_check.rpt",
]

ENDPOINT_LINE = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
PATH_HEAD = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)$")
PATH_START = re.compile(r"^Startpoint (\S+),")
MODULE_HEAD = re.compile(r"^=== (.+) ===$")
MODULE_CELLS = re.compile(r"^\s*(\d+)\s+([0-9.]+) cells$")


HIERARCHY = "design hierarchy"
NO_PATH = "no path is found"


class ReportError(Exception):
    pass


def read(outdir, name):
    path = outdir / name
    if not path.is_file():
        raise ReportError(f"{name} is missing")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"{name} is empty")
    return text


def parse_results(text):
    fields = {}
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        match = re.search(rf"^{key} (\S+)$", text, re.MULTILINE)
        if not match:
            raise ReportError(f"results.rpt has no '{key}' line")
        fields[key] = match.group(1)
    if fields["worst slack"] == "none":
        raise ReportError("no path was timed")
    return fields


def parse_failing(text, name):
    count = 0
    for line in text.splitlines():
        if not line.strip() or line.startswith("# generated-by") or line == NO_PATH:
            continue
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"{name}: unparsed line: {line}")
        if float(match.group(2)) >= 0:
            raise ReportError(f"{name} lists a met endpoint: {line}")
        count += 1
    return count


# Each path lists one line per cell it passes, with "->" between the pins.
def parse_paths(text, name):
    paths = []
    current = None
    for line in text.splitlines():
        head = PATH_HEAD.match(line)
        if head:
            current = {"end": head.group(1), "slack": float(head.group(2)),
                       "start": None, "depth": 0}
            paths.append(current)
            continue
        if current is None:
            continue
        start = PATH_START.match(line)
        if start:
            current["start"] = start.group(1)
        elif "->" in line and "(" in line:
            current["depth"] += 1
    for path in paths:
        if path["start"] is None:
            raise ReportError(f"{name}: path to {path['end']} has no start point")
    return paths


def parse_modules(text):
    modules = {}
    name = None
    for line in text.splitlines():
        head = MODULE_HEAD.match(line)
        if head:
            name = head.group(1)
            continue
        cells = MODULE_CELLS.match(line)
        if cells and name is not None and name not in modules:
            modules[name] = (int(cells.group(1)), float(cells.group(2)))
    if not modules:
        raise ReportError("cells.rpt lists no module")
    return modules


# A constraint that the tool could not apply is only a warning there, so it is
# refused here to keep a dropped delay or clock from passing as met timing.
def parse_log(text):
    bad = [line for line in text.splitlines() if "[SDC-" in line or line.startswith("ERROR")]
    if bad:
        raise ReportError("synthesis log: " + bad[0])
    match = re.search(r"\[FLOW-040\] (.*)$", text, re.MULTILINE)
    if not match:
        raise ReportError("synthesis log has no result note")
    return match.group(1)


def summarize(outdir, top, path_count):
    estimate = parse_log(read(outdir, "synth.log"))
    texts = {name: read(outdir, name) for name in REPORTS}
    results = parse_results(texts["results.rpt"])
    failing = parse_failing(texts["failing.rpt"], "failing.rpt")
    failing_internal = parse_failing(texts["failing_internal.rpt"], "failing_internal.rpt")
    groups = {}
    for group in ("internal", "inputs", "outputs"):
        name = f"timing_{group}.rpt"
        groups[group] = parse_paths(texts[name], name)
    if not parse_paths(texts["timing.rpt"], "timing.rpt"):
        raise ReportError("timing.rpt lists no path")
    modules = parse_modules(texts["cells.rpt"])
    if not (outdir / "netlist.v").is_file():
        raise ReportError("netlist.v is missing")

    if len(modules) > 1:
        total = modules.get(HIERARCHY)
        if total is None or str(total[0]) != results["cells"]:
            raise ReportError("cells.rpt has no hierarchy total that matches results.rpt")

    worst = float(results["worst slack"])
    if (worst < 0) != (failing > 0):
        raise ReportError(f"worst slack {worst} disagrees with {failing} failing endpoints")

    lines = [
        f"top: {top}",
        f"cells: {results['cells']}",
        f"registers: {results['registers']}",
        f"area: {results['area']} um2",
        f"worst slack: {worst:.1f} ps",
        f"total negative slack: {results['total negative slack']} ps",
        f"failing endpoints: {failing}",
        f"failing endpoints between registers and macros: {failing_internal}",
        f"layout estimate: {estimate}",
        "units:",
    ]
    for name, (cells, area) in sorted(modules.items()):
        if name == HIERARCHY:
            continue
        label = "top-level glue" if name == top else name
        lines.append(f"  {label}: {cells} cells, {area:.1f} um2")
    counts = {"internal": path_count, "inputs": 3, "outputs": 3}
    for group, paths in groups.items():
        lines.append(f"worst {group} paths (slack ps, logic depth, start -> end):")
        if not paths:
            lines.append("  none")
        for path in paths[:counts[group]]:
            lines.append(f"  {path['slack']:9.1f} {path['depth']:3d}  {path['start']} -> {path['end']}")
    return lines, worst, failing


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir", type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--paths", type=int, default=10)
    parser.add_argument("--require-met", action="store_true",
                        help="fail unless every endpoint meets the clock")
    args = parser.parse_args()
    try:
        lines, worst, failing = summarize(args.outdir, args.top, args.paths)
    except ReportError as error:
        print(f"error: synthesis reports in {args.outdir}: {error}")
        return 1
    text = "\n".join(lines) + "\n"
    (args.outdir / "summary.txt").write_text(text)
    sys.stdout.write(text)
    if args.require_met and (failing > 0 or worst < 0):
        print(f"error: {args.top} misses the clock: worst slack {worst:.1f} ps, {failing} failing endpoints")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
