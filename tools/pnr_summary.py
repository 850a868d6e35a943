#!/usr/bin/env python3
import argparse
import json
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


def load(logdir, name):
    path = logdir / name
    if not path.is_file():
        raise KeyError(f"{name} is missing")
    return json.loads(path.read_text())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("logdir", type=Path)
    args = parser.parse_args()

    failed = False
    try:
        files = {name: load(args.logdir, name) for name in ("6_report.json", "5_1_grt.json", "5_2_route.json")}
        for name, key, label in INFO:
            print(f"{label}: {files[name][key]}")
        for name, key, label, good in CHECKS:
            value = files[name][key]
            verdict = "ok" if good(value) else "FAILED"
            failed |= not good(value)
            print(f"{label}: {value} {verdict}")

        # Every net that global routing saw must be routed in detail.
        design_nets = files["5_1_grt.json"]["globalroute__design__nets"]
        routed = (files["5_2_route.json"]["detailedroute__route__net"]
                  + files["5_2_route.json"]["detailedroute__route__net__special"])
        verdict = "ok" if routed == design_nets else "FAILED"
        failed |= routed != design_nets
        print(f"nets routed: {routed} of {design_nets} {verdict}")
    except (KeyError, ValueError) as error:
        print(f"error: layout metrics in {args.logdir}: {error}")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
