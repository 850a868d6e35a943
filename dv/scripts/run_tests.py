#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import time
from pathlib import Path


def read_list(path):
    tests = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) < 2 or not words[1].isdigit() or int(words[1]) == 0:
            sys.exit(f"error: {path}:{number}: expected 'name seed [plusargs]' with a positive seed")
        tests.append((words[0], int(words[1]), words[2:]))
    return tests


def read_known(path):
    known = {}
    if not path or not Path(path).exists():
        return known
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        name, _, reason = raw.partition("#")
        if not name.strip() or not reason.strip():
            sys.exit(f"error: {path}:{number}: expected 'name # reason'")
        known[name.strip()] = reason.strip()
    return known


def run_one(job, timeout, logdir):
    suite, command, name, seed, plusargs = job
    args = " ".join([f"+TEST={name}", f"+SEED={seed}"] + [shlex.quote(p) for p in plusargs])
    line = command.replace("{plusargs}", args).replace("{seed}", str(seed))
    log = Path(logdir) / suite / f"{name}_{seed}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with open(log, "w") as out:
        out.write(f"# {line}\n")
        out.flush()
        proc = subprocess.Popen(line, shell=True, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
            reason = None if code == 0 else f"exit {code}"
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            reason = f"timed out after {timeout} s"
    seconds = time.monotonic() - start
    if reason is None:
        passed = re.compile(rf"^TEST PASSED {re.escape(name)}\s*$", re.M)
        if not passed.search(log.read_text(errors="replace")):
            reason = "no 'TEST PASSED' line"
    return reason, seconds, log


def main():
    parser = argparse.ArgumentParser(
        description="Run test lists against built testbenches and report each test.")
    parser.add_argument("--suite", nargs=4, action="append", default=[],
                        metavar=("LABEL", "LIST", "FIRST", "COMMAND"),
                        help="run the first FIRST tests of LIST (0 for all) with COMMAND, "
                             "in which {plusargs} and {seed} are replaced")
    parser.add_argument("--known", help="known issues, one 'name # reason' a line")
    parser.add_argument("--only", help="run only tests of this name")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=float, default=900.0, help="seconds per test")
    parser.add_argument("--logdir", default="build/logs")
    options = parser.parse_args()

    known = read_known(options.known)
    jobs = []
    for label, listfile, first, command in options.suite:
        if not Path(listfile).exists():
            sys.exit(f"error: test list {listfile} is missing")
        tests = read_list(listfile)
        if int(first) > 0:
            tests = tests[:int(first)]
        if options.only:
            tests = [t for t in tests if t[0] == options.only]
        elif not tests:
            sys.exit(f"error: test list {listfile} holds no tests")
        jobs += [(label, command, name, seed, plusargs) for name, seed, plusargs in tests]
    if not jobs:
        sys.exit("error: no tests selected")

    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = [pool.submit(run_one, job, options.timeout, options.logdir) for job in jobs]
        for job, future in zip(jobs, futures):
            suite, _, name, seed, _ = job
            reason, seconds, log = future.result()
            if reason is None:
                passed += 1
                status = "PASS"
            elif name in known:
                known_failed += 1
                status = "KNOWN"
                reason += f" (known issue: {known[name]})"
            else:
                failed += 1
                status = "FAIL"
            detail = "" if reason is None else f"  {reason}, see {log}"
            print(f"{status:5} {suite:24} {name} seed {seed} ({seconds:.1f} s){detail}", flush=True)

    if known_failed:
        print(f"{known_failed} known-issue failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
