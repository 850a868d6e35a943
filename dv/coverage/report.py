#!/usr/bin/env python3
import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}


def read_points(path):
    points = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for raw in Path(path).read_text(errors="replace").splitlines():
        match = pattern.match(raw)
        if not match:
            continue
        fields = dict(item.split("\002", 1) for item in match.group(1).split("\001") if "\002" in item)
        # Instances of one module share their points.
        key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""), fields.get("t", ""),
               fields.get("o", ""), fields.get("S", fields.get("l", "")))
        points[key] += int(match.group(2))
    return points


def read_exclusions(path):
    rules = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            sys.exit(f"error: {path}:{number}: expected 'file<TAB>lines<TAB>reason'")
        rules.append((fields[0], fields[1], fields[2]))
    return rules


def assertion_lines(path):
    lines = set()
    inside = False
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if line.startswith("`ifndef SYNTHESIS"):
            inside = True
        if inside:
            lines.add(number)
        if line.startswith("`endif"):
            inside = False
    return lines


def excluded(file, line, rules, cache):
    for pattern, spec, _ in rules:
        if not fnmatch.fnmatch(file, pattern):
            continue
        if spec == "all":
            return True
        if spec.startswith("re:"):
            # Lines picked by their text keep their exclusion when the file moves.
            key = (file, spec)
            if key not in cache:
                pattern = re.compile(spec[3:])
                text = Path(file).read_text().splitlines() if Path(file).exists() else []
                cache[key] = {n for n, t in enumerate(text, 1) if pattern.search(t)}
            if line in cache[key]:
                return True
            continue
        if spec == "synthesis-off":
            if file not in cache:
                cache[file] = assertion_lines(file) if Path(file).exists() else set()
            if line in cache[file]:
                return True
            continue
        for part in spec.split(","):
            low, _, high = part.partition("-")
            if int(low) <= line <= int(high or low):
                return True
    return False


def span(text):
    lines = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        if low.isdigit():
            lines.update(range(int(low), int(high or low) + 1))
    return lines


def main():
    parser = argparse.ArgumentParser(description="Score merged line, branch and cover points of the RTL.")
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--files", help="score only the RTL files that match this pattern")
    parser.add_argument("--known", help="cover points known to be missed, one 'name # reason' a line")
    parser.add_argument("--out")
    args = parser.parse_args()

    points = read_points(args.data)
    rules = read_exclusions(args.exclusions)
    cache = {}
    lines = defaultdict(lambda: defaultdict(bool))
    branches = defaultdict(lambda: [0, 0])
    missed_branches = defaultdict(list)
    users = {}
    for (file, line, column, kind, comment, source), count in points.items():
        if kind == "user":
            users[comment] = users.get(comment, 0) + count
        if not file.startswith("rtl/") or file.startswith("rtl/models/"):
            continue
        if args.files and not fnmatch.fnmatch(file, args.files):
            continue
        if excluded(file, line, rules, cache):
            continue
        if kind == "line":
            for number in span(source):
                if not excluded(file, number, rules, cache):
                    lines[file][number] |= count > 0
        if (kind == "line" and comment in BRANCH_KINDS) or kind == "branch":
            branches[file][1] += 1
            if count > 0:
                branches[file][0] += 1
            else:
                missed_branches[file].append(f"{line}:{comment}")

    if not lines:
        sys.exit(f"error: {args.data} holds no line points of the RTL, so coverage was not measured")

    report = [f"{'file':36} {'lines':>19} {'branches':>19}"]
    total_lines = [0, 0]
    total_branches = [0, 0]
    for file in sorted(lines):
        hit = sum(lines[file].values())
        count = len(lines[file])
        total_lines[0] += hit
        total_lines[1] += count
        total_branches[0] += branches[file][0]
        total_branches[1] += branches[file][1]
        report.append(f"{file:36} {hit:6}/{count:<6}{100.0 * hit / count:5.1f}% "
                      f"{branches[file][0]:6}/{branches[file][1]:<6}"
                      f"{100.0 * branches[file][0] / max(1, branches[file][1]):5.1f}%")
    line_pct = 100.0 * total_lines[0] / total_lines[1]
    branch_pct = 100.0 * total_branches[0] / max(1, total_branches[1])
    report.append(f"{'total':36} {total_lines[0]:6}/{total_lines[1]:<6}{line_pct:5.1f}% "
                  f"{total_branches[0]:6}/{total_branches[1]:<6}{branch_pct:5.1f}%")

    report.append("")
    report.append("missed lines")
    for file in sorted(lines):
        missed = sorted(number for number, hit in lines[file].items() if not hit)
        if missed:
            report.append(f"  {file}: {' '.join(map(str, missed))}")
    report.append("missed branches")
    for file in sorted(missed_branches):
        report.append(f"  {file}: {' '.join(missed_branches[file])}")

    known = {}
    if args.known and Path(args.known).exists():
        for raw in Path(args.known).read_text().splitlines():
            name, _, reason = raw.partition("#")
            if name.strip() and reason.strip():
                known[name.strip()] = reason.strip()

    failures = []
    notes = []
    cover_total = 0
    cover_hit = 0
    report.append("")
    report.append("cover points")
    for raw in Path(args.points).read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        name, _, case = raw.partition("\t")
        count = users.get(name)
        cover_total += 1
        cover_hit += 1 if count else 0
        report.append(f"  {name:32} {'absent' if count is None else count:>8}  {case}")
        if not count and name in known:
            notes.append(f"known miss: cover point {name} never hit ({known[name]})")
        elif not count:
            failures.append(f"cover point {name} {'was not built' if count is None else 'never hit'}")

    if line_pct < args.min:
        failures.append(f"line coverage {line_pct:.1f}% is below {args.min:.0f}%")
    if branch_pct < args.min:
        failures.append(f"branch coverage {branch_pct:.1f}% is below {args.min:.0f}%")
    if args.out:
        Path(args.out).write_text("\n".join(report) + "\n")
    print("\n".join(report[: len(lines) + 2]))
    print(f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, cover points {cover_hit} of {cover_total} hit"
          + (f", full report in {args.out}" if args.out else ""))
    for note in notes:
        print(note)
    for failure in failures:
        print(f"error: {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
