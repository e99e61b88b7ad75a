#!/usr/bin/env python3
"""Fail unless a routed layout meets the sign-off limits."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", type=Path, help="report folder of the layout")
    parser.add_argument("route_log", type=Path, help="log of the detailed route")
    parser.add_argument("--period", type=float, required=True, help="clock period in ps")
    parser.add_argument("--clock", default="clk")
    args = parser.parse_args()

    faults = []
    figures = {}

    # SIGN-OFF REPORT
    signoff = args.reports / "signoff.rpt"
    if not signoff.is_file():
        print(f"FAIL no sign-off report {signoff}")
        return 1
    for number, line in enumerate(signoff.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            if words[0] == "clock" and len(words) == 4 and words[2] == "period":
                figures[("period", words[1])] = float(words[3])
            elif words[0] == "corner" and len(words) == 4:
                figures[(words[1], words[2])] = float(words[3])
            elif words[0] == "die_um" and len(words) == 3:
                figures["die_um"] = f"{float(words[1])} x {float(words[2])}"
            elif len(words) == 2:
                figures[words[0]] = float(words[1])
            else:
                raise ValueError
        except ValueError:
            faults.append(f"line {number} of {signoff} not understood: {line}")

    # ROUTER VIOLATIONS
    drc_report = args.reports / "5_route_drc.rpt"
    if drc_report.is_file():
        figures["drc_report"] = len(re.findall(r"^violation type", drc_report.read_text(), re.M))
    else:
        faults.append(f"no router violation report {drc_report}")
    if args.route_log.is_file():
        counts = re.findall(r"Number of violations = (\d+)", args.route_log.read_text())
        if counts:
            figures["drc_log"] = int(counts[-1])
        else:
            faults.append(f"no violation count in {args.route_log}")
    else:
        faults.append(f"no route log {args.route_log}")

    # LIMITS
    def need(key, test, text):
        if key not in figures:
            faults.append(f"missing: {key}")
        elif not test(figures[key]):
            faults.append(f"{text}: {figures[key]}")

    need(("period", args.clock), lambda v: abs(v - args.period) < 0.05,
         f"clock {args.clock} period is not {args.period:g} ps")
    for corner in CORNERS:
        for check in CHECKS:
            need((corner, f"{check}_worst_slack"), lambda v: v >= 0, f"{corner} {check} slack negative")
            need((corner, f"{check}_wns"), lambda v: v >= 0, f"{corner} {check} WNS negative")
            need((corner, f"{check}_tns"), lambda v: v >= 0, f"{corner} {check} TNS negative")
    need("nets_unrouted", lambda v: v == 0, "unrouted nets")
    need("nets_routed", lambda v: v > 0, "no routed nets")
    need("wiring_faults", lambda v: v == 0, "wiring faults")
    need("supply_nets_open", lambda v: v == 0, "supply nets with parts cut off")
    need("ports_without_delay", lambda v: v == 0, "ports without a minimum and a maximum delay")
    need("inputs", lambda v: v > 0, "no input ports")
    need("outputs", lambda v: v > 0, "no output ports")
    need("cells", lambda v: v > 0, "no cells")
    need("drc_report", lambda v: v == 0, "router violations in the report")
    need("drc_log", lambda v: v == 0, "router violations in the log")
    need("drc_final", lambda v: v == 0, "violations in the final check")

    # SUMMARY
    for corner in CORNERS:
        for check in CHECKS:
            worst = figures.get((corner, f"{check}_worst_slack"), "?")
            total = figures.get((corner, f"{check}_tns"), "?")
            print(f"{corner} {check}: worst slack {worst:g} ps, TNS {total:g} ps")
    for key in ("cells", "macros", "area_um2", "die_um", "nets_routed", "nets_unrouted",
                "wiring_faults", "supply_nets_open", "ports_without_delay", "drc_log", "drc_final"):
        value = figures.get(key, "?")
        print(f"{key}: {value:g}" if isinstance(value, float) else f"{key}: {value}")
    for fault in faults:
        print(f"FAIL {fault}")
    if faults:
        return 1
    print("PASS layout sign-off")
    return 0


if __name__ == "__main__":
    sys.exit(main())
