#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import signal
import subprocess
import sys
import time
from pathlib import Path

from jobslots import JobSlots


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
            sys.exit(f"error: {path}:{number}: expected 'name [seed [plusargs]] # reason'")
        known[" ".join(name.split())] = reason.strip()
    return known


def wait_for(proc, timeout):
    # Reap the shell here rather than in Popen.wait, because only os.wait4 gives
    # the CPU time of the shell and everything it waited for.
    deadline = time.monotonic() + timeout
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            proc.returncode = os.waitstatus_to_exitcode(status)
            return proc.returncode, usage.ru_utime + usage.ru_stime
        if time.monotonic() > deadline:
            return None, 0.0
        time.sleep(0.1)


def run_one(job, timeout, logdir, slots):
    token = slots.take()
    try:
        return run_slot(job, timeout, logdir)
    finally:
        slots.give(token)


def run_slot(job, timeout, logdir):
    suite, command, name, seed, plusargs = job
    args = " ".join([f"+TEST={name}", f"+SEED={seed}"] + [shlex.quote(p) for p in plusargs])
    line = command.replace("{plusargs}", args).replace("{seed}", str(seed))
    variant = "".join("_" + "".join(c for c in p if c.isalnum()) for p in plusargs)
    log = Path(logdir) / suite / f"{name}_{seed}{variant}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with open(log, "w") as out:
        out.write(f"# {line}\n")
        out.flush()
        proc = subprocess.Popen(line, shell=True, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        code, cpu = wait_for(proc, timeout)
        if code is None:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            reason = f"timed out after {timeout} s"
        else:
            reason = None if code == 0 else f"exit {code}"
    seconds = time.monotonic() - start
    if reason is None:
        passed = re.compile(rf"^TEST PASSED {re.escape(name)}\s*$", re.M)
        if not passed.search(log.read_text(errors="replace")):
            reason = "no 'TEST PASSED' line"
    return reason, seconds, cpu, log


def first_rank(job, patterns):
    suite, _, name, _, _ = job
    for rank, pattern in enumerate(patterns):
        if fnmatch.fnmatchcase(f"{suite}/{name}", pattern):
            return rank
    return len(patterns)


def main():
    parser = argparse.ArgumentParser(
        description="Run test lists against built testbenches and report each test.")
    parser.add_argument("--suite", nargs=4, action="append", default=[],
                        metavar=("LABEL", "LIST", "FIRST", "COMMAND"),
                        help="run the first FIRST tests of LIST (0 for all) with COMMAND, "
                             "in which {plusargs} and {seed} are replaced")
    parser.add_argument("--known", help="known issues, one 'name [seed [plusargs]] # reason' a line")
    parser.add_argument("--only", help="run only tests of this name")
    parser.add_argument("--first", action="append", default=[], metavar="SUITE/NAME",
                        help="start the tests that match this pattern ahead of the rest "
                             "(repeatable, earlier patterns start sooner)")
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

    # The longest tests start first so that none of them is left running alone at the end.
    jobs.sort(key=lambda job: first_rank(job, options.first))

    passed = failed = known_failed = 0
    slots = JobSlots()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = {pool.submit(run_one, job, options.timeout, options.logdir, slots): job for job in jobs}
        for future in concurrent.futures.as_completed(futures):
            suite, _, name, seed, plusargs = futures[future]
            reason, seconds, cpu, log = future.result()
            # A known issue names a test alone or one line of a test list.
            key = next((k for k in (" ".join([name, str(seed)] + list(plusargs)), name) if k in known), None)
            if reason is None:
                passed += 1
                status = "PASS"
            elif key is not None:
                known_failed += 1
                status = "KNOWN"
                reason += f" (known issue: {known[key]})"
            else:
                failed += 1
                status = "FAIL"
            detail = "" if reason is None else f"  {reason}, see {log}"
            print(f"{status:5} {suite:24} {name} seed {seed} ({seconds:.1f} s, {cpu:.1f} s CPU){detail}",
                  flush=True)

    if known_failed:
        print(f"{known_failed} known-issue failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
