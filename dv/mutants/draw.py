#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
import zlib
from pathlib import Path

# ENGINE UNITS
UNITS = ["regs", "cpl", "sqf", "tag", "tx", "rx", "dma", "rtt", "tm", "common"]

# Smallest test that runs each unit's lines, as "bench test seed"
UNIT_TESTS = {
    "regs": "top interrupts 1",
    "cpl": "top interrupts 1",
    "sqf": "top doorbell_race 1",
    "tag": "top tag_limit_one 1",
    "tx": "top write_64k 1",
    "rx": "top din_past_length 1",
    "dma": "dma dma_random 1",
    "rtt": "top rtt_back_to_back 1",
    "tm": "top late_traffic 1",
    "common": "common common 1",
}

# LINK UNITS
# The link block keeps its units in one folder, as rtl/link/mo_link_UNIT.sv with
# any parts beside it as mo_link_UNIT_*.sv.
LINK_UNITS = ["regs", "ctl", "framer", "sender", "receiver", "deliver"]

LINK_UNIT_TESTS = {
    "regs": "link-peer registers 1",
    "ctl": "link-pair pair_restart 1",
    "framer": "link-sender sender_basic 1",
    "sender": "link-sender sender_errors 1",
    "receiver": "link-receiver rx_unit_errors 1",
    "deliver": "link-receiver rx_unit_down_random 1",
}


def engine_files(root, unit):
    return sorted((root / "rtl" / unit).glob("mo_*.sv"))


def link_files(root, unit):
    folder = root / "rtl" / "link"
    return sorted(set(folder.glob(f"mo_link_{unit}.sv")) | set(folder.glob(f"mo_link_{unit}_*.sv")))


UNIT_SETS = {
    "engine": (UNITS, UNIT_TESTS, engine_files),
    "link": (LINK_UNITS, LINK_UNIT_TESTS, link_files),
}

COLUMNS = ["id", "file", "line", "class", "operator", "old", "new", "test"]
TABLE_NOTE = "# Deliberate one-line faults for mutation testing. None of them is a design change."


def read_operators(path):
    operators = []
    for raw in Path(path).read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        name, pattern, replacement = raw.split("\t")
        operators.append((name, re.compile(pattern), replacement))
    return operators


def code_part(line):
    return line.split("//", 1)[0]


CONDITION = re.compile(r"\b(if|case|unique|priority)\b|\?")
CONTROL_NAME = re.compile(
    r"valid|ready|fire|state|last|busy|full|empty|done|hit|match|live|halt|stall|pending|grant|enable|_en\b|"
    r"start|ok\b|err|is_|known|sel|pick|issue|run|stop|accept|drop|reject|push|pop|take|free|claim|retire|"
    r"abort|ack|req|irq|wait|hold|held|dead|answer")


# A line is control when it decides (a condition) or drives a handshake,
# state or decision signal, and data otherwise.
def classify(text):
    if CONDITION.search(text):
        return "control"
    target = re.split(r"<=|(?<![=!<>])=(?!=)", text, maxsplit=1)[0]
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^]]*\]", "", target))
    names = [n for n in names if n != "assign"]
    return "control" if names and CONTROL_NAME.search(names[-1]) else "data"


def candidates(root, operators, units, unit_files):
    rows = []
    for unit in units:
        for path in unit_files(root, unit):
            if path.name.endswith("_pkg.sv"):
                continue
            in_body = True
            for number, line in enumerate(path.read_text().splitlines(), 1):
                if "// ASSERTIONS" in line or line.startswith("`ifndef SYNTHESIS"):
                    in_body = False
                if line.startswith("`endif"):
                    in_body = True
                code = code_part(line)
                if not in_body or not code.strip():
                    continue
                if "rst_ni" in code or "for (" in code or ": gen_" in code or re.match(r"\s*(input|output|inout|logic|localparam|parameter|typedef|import|module|function|"
                            r"return|assert|assume|cover|\.|\)|`)", code):
                    continue
                if not re.search(r"\bassign\b|<=|\bif\b|=", code):
                    continue
                # Reset values and other constant loads carry no operator worth flipping.
                if re.search(r"<=\s*('0|'1|\d+'[bdh][0-9a-fA-F_]+|[A-Z]\w*)\s*;\s*$", code):
                    continue
                usable = [op for op in operators if op[1].search(code)]
                if usable:
                    rows.append((unit, path.relative_to(root).as_posix(), number, line, usable))
    return rows


def mutate(line, usable, key):
    name, pattern, replacement = usable[zlib.crc32(key.encode()) % len(usable)]
    code = code_part(line)
    new_code = pattern.sub(replacement, code, count=1)
    return name, line.replace(code, new_code, 1)


def shuffled(keys, seed_file):
    result = subprocess.run(["shuf", f"--random-source={seed_file}"], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the mutant table.")
    parser.add_argument("--root", default=".")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", default="dv/mutants/seed")
    parser.add_argument("--operators", default="dv/mutants/operators.tsv")
    parser.add_argument("--units", choices=sorted(UNIT_SETS), default="engine",
                        help="the unit set to draw from")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    args = parser.parse_args()

    root = Path(args.root)
    units, unit_tests, unit_files = UNIT_SETS[args.units]
    operators = read_operators(root / args.operators)
    table = root / args.table
    pool = candidates(root, operators, units, unit_files)
    by_key = {f"{file}:{number}": (unit, file, number, line, usable) for unit, file, number, line, usable in pool}
    if args.list:
        for key, (unit, _, _, line, usable) in by_key.items():
            print(f"{key}\t{unit}\t{classify(code_part(line))}\t{','.join(op[0] for op in usable)}")
        return

    # Later draws only add rows, and a line is never drawn twice.
    existing = []
    if table.exists():
        existing = [raw.split("\t") for raw in table.read_text().splitlines()
                    if raw.strip() and not raw.startswith("#") and not raw.startswith("id\t")]
    taken = {f"{row[1]}:{row[2]}" for row in existing}
    next_id = 1 + max([int(row[0][1:]) for row in existing], default=0)

    # Half control and half data, spread over the units in turn
    picked = []
    for kind, share in (("control", args.count // 2), ("data", args.count - args.count // 2)):
        keys = [k for k, v in by_key.items() if classify(code_part(v[3])) == kind and k not in taken]
        order = shuffled(keys, root / args.seed)
        per_unit = {}
        limit = -(-share // len(units))
        while len([p for p in picked if p[0] == kind]) < share and order:
            progress = False
            for key in list(order):
                unit = by_key[key][0]
                if per_unit.get(unit, 0) < limit:
                    picked.append((kind, key))
                    per_unit[unit] = per_unit.get(unit, 0) + 1
                    order.remove(key)
                    progress = True
                    if len([p for p in picked if p[0] == kind]) == share:
                        break
            if not progress:
                limit += 1
        if len([p for p in picked if p[0] == kind]) < share:
            sys.exit(f"error: only {len(keys)} {kind} lines to draw from")

    lines = []
    if not table.exists():
        lines.append(TABLE_NOTE)
        lines.append("\t".join(COLUMNS))
    for kind, key in picked:
        unit, file, number, line, usable = by_key[key]
        operator, new_line = mutate(line, usable, key)
        lines.append("\t".join([f"m{next_id:03d}", file, str(number), kind, operator, line.strip(), new_line.strip(),
                                unit_tests[unit]]))
        next_id += 1
    with open(table, "a") as out:
        out.write("\n".join(lines) + "\n")
    print(f"drew {len(picked)} lines into {table}")


if __name__ == "__main__":
    main()
