#!/usr/bin/env python3
import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

# Findings of the reference writer that call for golden_x: dont_care.
DONT_CARE_KINDS = {"x", "undriven", "full_case", "parallel_case"}
# Findings that mean the reference is not the design as simulated.
REFUSED_KINDS = {"stop", "latch", "z"}

VERDICTS = {
    0: "equivalent",
    1: "NOT equivalent",
    2: "no answer",
    3: "netlist refused",
    4: "job, library or reference refused",
    5: "checker could not run",
}


def read_sources(filelist):
    sources = []
    for line in Path(filelist).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("//") and not line.startswith("#"):
            sources.append(line)
    return sources


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--sources", required=True, help="RTL file list")
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--stages", required=True, type=Path)
    parser.add_argument("--workdir", required=True, type=Path)
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--macro", action="append", default=[])
    parser.add_argument("--ignore-cell", action="append", default=[])
    parser.add_argument("--budget", type=int, default=1800, help="wall seconds")
    parser.add_argument("--threads", type=int, default=4)
    parser.add_argument("--memory", type=int, default=8, help="resident GB")
    args = parser.parse_args()

    # The verdict is kept in result.txt for the layout table, so an old one goes first.
    (args.workdir / "result.txt").unlink(missing_ok=True)

    for path in [args.netlist, *map(Path, args.lib)]:
        if not path.is_file():
            print(f"error: {path} is missing")
            return 1
    if not (args.stages / "ladder.txt").is_file():
        print(f"error: no synthesis stages in {args.stages}; synthesize again")
        return 1

    # The checker refuses inputs in its own folder or behind a link, so they are
    # copied one folder below a real working folder.
    work = args.workdir.resolve()
    shutil.rmtree(work, ignore_errors=True)
    inputs = work / "in"
    inputs.mkdir(parents=True)
    shutil.copy(args.netlist, inputs / "netlist.v")
    shutil.copytree(args.stages, inputs / "stages")

    # REFERENCE
    ref_cmd = ["gatesyn", "ref", "--top", args.top, "--ignore-assertions",
               "-o", str(inputs / "ref.v"), "--findings", str(inputs / "findings.txt")]
    for lib in args.lib:
        ref_cmd += ["--lib", lib]
    for macro in args.macro:
        ref_cmd += ["--blackbox", macro]
    ref_cmd += read_sources(args.sources)
    with open(work / "ref.log", "w") as log:
        if subprocess.run(ref_cmd, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
            print(f"error: the reference of {args.top} was not written, see {work / 'ref.log'}")
            return 1

    kinds = {}
    for line in (inputs / "findings.txt").read_text().splitlines():
        if line.strip():
            kind = line.split()[0]
            kinds.setdefault(kind, []).append(line)
    refused = sorted(REFUSED_KINDS & kinds.keys())
    if refused:
        for kind in refused:
            print("\n".join(kinds[kind][:5]))
        print(f"error: the reference of {args.top} has findings that the check cannot take: {', '.join(refused)}")
        return 1
    dont_care = sorted(DONT_CARE_KINDS & kinds.keys())
    golden_x = "dont_care" if dont_care else "free"
    for kind in dont_care:
        print(f"reference: {len(kinds[kind])} finding(s) of kind {kind}, so golden_x is dont_care")

    # JOB
    job = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/netlist.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(args.lib)}",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        "clock: ['clk_i']",
        "hints: ['in/stages']",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
        f"budget_wall_s: {args.budget}",
        f"threads: {args.threads}",
        f"budget_rss_gb: {args.memory}",
    ]
    if args.ignore_cell:
        job.append(f"ignored_cells: {quoted(args.ignore_cell)}")
    (work / "job.yaml").write_text("\n".join(job) + "\n")

    # CHECK
    # The wall budget is the checker's own; the time-out only catches a hang.
    start = time.monotonic()
    try:
        with open(work / "run.log", "w") as log:
            result = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=work, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=args.budget + 300)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = None
    seconds = time.monotonic() - start

    verdict = "timed out" if code is None else VERDICTS.get(code, f"exit {code}")
    detail = ""
    for line in (work / "run.log").read_text(errors="replace").splitlines():
        match = re.search(r"Verdict: (.*)", line)
        if match:
            detail = match.group(1)
    line = f"equivalence {args.top}: {verdict} in {seconds:.0f} s ({detail or 'no verdict line'})"
    print(line)
    (work / "result.txt").write_text(line + "\n")
    return 0 if code == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
