#!/usr/bin/env python3
"""Checks the sign-off figures of one routed unit and writes its summary."""

import argparse
import os
import sys

REQUIRED = [
    "setup_wns_WC", "setup_tns_WC", "hold_wns_WC", "hold_tns_WC",
    "setup_wns_BC", "setup_tns_BC", "hold_wns_BC", "hold_tns_BC",
    "cells", "macros", "cell_area_um2", "utilization_percent", "die_um",
    "routed_nets", "unrouted_nets", "drc_violations",
]
TEXT_FIGURES = {"die_um"}


def read_figures(path, failures):
    figures = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            if len(words) != 2:
                failures.append(f"{path}:{number}: cannot parse '{line.rstrip()}'")
                continue
            name, value = words
            if name not in TEXT_FIGURES:
                try:
                    value = float(value)
                except ValueError:
                    failures.append(f"{path}:{number}: {name} has no number ('{value}')")
                    continue
            figures[name] = value
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--signoff", required=True)
    parser.add_argument("--drc-report", required=True)
    parser.add_argument("--run-time", required=True)
    parser.add_argument("--summary", required=True)
    args = parser.parse_args()

    failures = []
    for path in (args.signoff, args.drc_report, args.run_time):
        if not os.path.isfile(path):
            failures.append(f"{path} is missing")
    if failures:
        print(f"pnr {args.unit}: FAILED")
        for failure in failures:
            print(f"  {failure}")
        return 1

    figures = read_figures(args.signoff, failures)
    figures.update(read_figures(args.run_time, failures))
    for name in REQUIRED + ["run_time_s"]:
        if name not in figures:
            failures.append(f"{name} is not reported")

    # Sign-off rules
    def need(name, test, rule):
        if name in figures and not test(figures[name]):
            failures.append(f"{name} is {figures[name]}, must be {rule}")

    need("setup_wns_WC", lambda value: value >= 0, "0 or more")
    need("hold_wns_BC", lambda value: value >= 0, "0 or more")
    need("unrouted_nets", lambda value: value == 0, "0")
    need("drc_violations", lambda value: value == 0, "0")
    need("routed_nets", lambda value: value > 0, "more than 0")
    need("cells", lambda value: value > 0, "more than 0")

    lines = [f"pnr {args.unit}: {'FAILED' if failures else 'passed'}"]
    for name in REQUIRED + ["run_time_s"]:
        if name in figures:
            value = figures[name]
            if isinstance(value, float) and value.is_integer():
                value = int(value)
            lines.append(f"  {name} {value}")
    lines += [f"  failed: {failure}" for failure in failures]
    with open(args.summary, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
