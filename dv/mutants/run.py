#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "scripts"))
from jobslots import JobSlots  # noqa: E402

TREE = ["rtl", "dv", "Makefile"]
MAX_WAIVED = 2


def read_table(path):
    rows = []
    for raw in Path(path).read_text().splitlines():
        if not raw.strip() or raw.startswith("#") or raw.startswith("id\t"):
            continue
        fields = raw.split("\t")
        if len(fields) != 8:
            sys.exit(f"error: {path}: row '{raw[:40]}' has {len(fields)} fields, expected 8")
        rows.append(dict(zip(["id", "file", "line", "class", "operator", "old", "new", "test"], fields)))
    return rows


def read_waivers(path):
    waivers = {}
    if path and Path(path).exists():
        for raw in Path(path).read_text().splitlines():
            if not raw.strip() or raw.startswith("#"):
                continue
            ident, _, reason = raw.partition("\t")
            if not reason.strip():
                sys.exit(f"error: {path}: waiver of {ident} has no reason")
            waivers[ident.strip()] = reason.strip()
    if len(waivers) > MAX_WAIVED:
        sys.exit(f"error: {len(waivers)} waived mutants, at most {MAX_WAIVED} are allowed")
    return waivers


# Benches with a command of their own (the link benches) take it, "top" is the
# engine's top level, and any other bench is an engine unit bench.
def command_for(test, templates):
    bench, name, seed = test.split()
    if bench in templates["benches"]:
        template = templates["benches"][bench]
    elif bench.startswith("link-"):
        raise ValueError(f"no simulator command given for the {bench} bench")
    else:
        template = templates["top"] if bench == "top" else templates["unit"]
    plusargs = f"+TEST={name} +SEED={seed}"
    return template.replace("{bench}", bench).replace("{seed}", seed).replace("{plusargs}", plusargs)


SLOTS = JobSlots()


def run(command, cwd, log, timeout):
    token = SLOTS.take()
    try:
        return run_slot(command, cwd, log, timeout)
    finally:
        SLOTS.give(token)


def run_slot(command, cwd, log, timeout):
    with open(log, "w") as out:
        out.write(f"# {command}\n")
        out.flush()
        proc = subprocess.Popen(command, shell=True, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None


def passed(log, code):
    return code == 0 and "TEST PASSED" in Path(log).read_text(errors="replace")


def copy_tree(root, target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for item in TREE:
        source = root / item
        if source.is_dir():
            shutil.copytree(source, target / item)
        else:
            shutil.copy2(source, target / item)


def baseline(test, root, work, templates, timeout):
    log = work / "baseline" / (test.replace(" ", "_") + ".log")
    log.parent.mkdir(parents=True, exist_ok=True)
    code = run(command_for(test, templates), root, log, timeout)
    return passed(log, code)


def apply(row, tree):
    path = Path(tree) / row["file"]
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return True


def mutant(row, root, work, templates, timeout):
    target = work / row["id"]
    copy_tree(root, target / "tree")
    if not apply(row, target / "tree"):
        return "line gone", ""

    log = target / "run.log"
    code = run(command_for(row["test"], templates), target / "tree", log, timeout)
    text = log.read_text(errors="replace")
    if code is None:
        return "killed", "time-out"
    if passed(log, code):
        return "survived", ""
    # A mutant that does not compile or elaborate is not a kill.
    compile_error = re.search(r"^[\w./-]+\.(sv|svh|v):\d+: error:.*$", text, re.M)
    if compile_error:
        return "no build", compile_error.group(0)[:120]
    if "watchdog" in text:
        return "killed", "watchdog"
    errors = [line for line in text.splitlines() if "ERROR" in line or "FATAL" in line or "Assertion" in line]
    return "killed", errors[0][:120] if errors else f"exit {code}"


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy of the tree and run its test.")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--work", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--top-command", required=True)
    parser.add_argument("--unit-command", required=True)
    parser.add_argument("--bench-command", action="append", default=[], metavar="BENCH=COMMAND",
                        help="the command template of one named bench, such as link-pair")
    parser.add_argument("--under", help="run only the rows whose file lies in this folder")
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()

    if not args.top_command.strip() or not args.unit_command.strip():
        sys.exit("error: no simulator command given for the mutant runs")
    benches = {}
    for item in args.bench_command:
        bench, _, template = item.partition("=")
        if not template.strip():
            sys.exit(f"error: no simulator command given for the {bench} bench")
        benches[bench.strip()] = template
    root = Path.cwd()
    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    templates = {"top": args.top_command, "unit": args.unit_command, "benches": benches}
    if not Path(args.table).exists():
        sys.exit(f"error: {args.table} is missing; draw the mutants with dv/mutants/draw.py first")
    rows = read_table(args.table)
    if args.under:
        rows = [row for row in rows if row["file"].startswith(args.under.rstrip("/") + "/")]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        sys.exit(f"error: no mutants to run in {args.table}")
    for row in rows:
        try:
            command_for(row["test"], templates)
        except ValueError as error:
            sys.exit(f"error: {row['id']}: {error}")
    waivers = read_waivers(args.waivers)
    start = time.monotonic()

    # A kill means something only where the test passes on the real design. The
    # mutants start beside the unmutated runs and lose their result where that fails.
    tests = sorted({row["test"] for row in rows})
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = {test: pool.submit(baseline, test, root, work, templates, args.timeout) for test in tests}
        futures = {pool.submit(mutant, row, root, work, templates, args.timeout): row for row in rows}
        good = {test: future.result() for test, future in baselines.items()}
        for test, ok in good.items():
            if not ok:
                print(f"baseline  {test}: fails on the unmutated design, see {work}/baseline")
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            if not good[row["test"]]:
                results[row["id"]] = ("no baseline", row["test"])
                continue
            results[row["id"]] = future.result()
            status, detail = results[row["id"]]
            print(f"{row['id']}  {status:9s}  {row['file']}:{row['line']}  {row['operator']}  ({row['test']}) {detail}", flush=True)

    summary = {}
    for status, _ in results.values():
        summary[status] = summary.get(status, 0) + 1
    with open(work / "results.tsv", "w") as out:
        out.write("id\tfile\tline\tclass\ttest\tresult\tdetail\n")
        for row in rows:
            status, detail = results[row["id"]]
            out.write("\t".join([row["id"], row["file"], row["line"], row["class"], row["test"], status, detail]) + "\n")
    seconds = time.monotonic() - start
    print("mutants: " + ", ".join(f"{count} {status}" for status, count in sorted(summary.items()))
          + f" of {len(rows)} in {seconds:.0f} s")

    unwaived = [ident for ident, (status, _) in results.items() if status == "survived" and ident not in waivers]
    broken = [ident for ident, (status, _) in results.items() if status in ("no baseline", "line gone", "no build")]
    if unwaived:
        print("survivors without a new test or waiver: " + " ".join(sorted(unwaived)))
    if broken:
        print("not run to a result: " + " ".join(sorted(broken)))
    sys.exit(1 if unwaived or broken else 0)


if __name__ == "__main__":
    main()
