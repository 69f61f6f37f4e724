#!/usr/bin/env python3
"""Table of the layout runs, one row per unit or part, from their sign-off and proof files."""

import argparse
import os
import re
import sys

RESULT = re.compile(r"^(PASS|FAIL) (\S+) exit (\S+) (\d+) s reset (\S+)$")
FLOW = re.compile(r"^flow (\S+) (\d+) s$")
HEADER = ("Unit or part", "Depth", "Cells (macros)", "Setup WC", "Hold WC", "Setup BC",
          "Hold BC", "DRC",
          "Routed nets", "Proof", "Flow (s)")


def read_lines(path):
    try:
        with open(path) as text:
            return [line.rstrip("\n") for line in text]
    except OSError:
        return None


def signoff_row(path):
    """Figures of one signoff.txt, and why the layout fails or None."""
    lines = read_lines(path)
    if lines is None:
        return None, "no sign-off report"
    figures = {}
    failures = []
    verdict = None
    for line in lines:
        words = line.split(" ", 1)
        if len(words) != 2:
            return None, f"unparsed sign-off line '{line}'"
        name, value = words
        if name == "failed":
            failures.append(value)
        elif name == "verdict":
            verdict = value.split(" ")[0]
        else:
            figures[name] = value
    needed = ("cells", "macros", "setup_wns_WC", "hold_wns_WC", "setup_wns_BC", "hold_wns_BC",
              "drc_violations",
              "routed_nets", "unrouted_nets")
    missing = [name for name in needed if name not in figures]
    if missing:
        return figures, "sign-off report lacks " + ", ".join(missing)
    if verdict != "PASS":
        return figures, "; ".join(failures) or "no PASS verdict"
    return figures, None


def proof_cell(path):
    """Text of the proof column, and why the proof fails or None."""
    lines = read_lines(path)
    if not lines:
        return "not run", "no proof result"
    match = RESULT.match(lines[0])
    if len(lines) != 1 or not match:
        return "unreadable", f"unparsed proof result '{lines[0]}'"
    verdict, _, status, seconds, reset = match.groups()
    start = "no reset input" if reset == "none" else f"from reset {reset}"
    if verdict == "PASS" and status == "0":
        return f"proved, {start} ({seconds} s)", None
    return f"FAIL exit {status}, {start} ({seconds} s)", f"proof ended with exit {status}"


def flow_seconds(path):
    lines = read_lines(path)
    match = FLOW.match(lines[0]) if lines else None
    return match.group(2) if match else "-"


def number(text):
    return f"{int(text):,}" if text.isdigit() else text


def rst_rows(lines):
    """Start and end of the results table's rows in a document, and the rows by unit."""
    for index, line in enumerate(lines):
        if line.strip() == "* - Unit or part" and index > 0:
            break
    else:
        return None
    rows = {}
    start = end = None
    for index in range(index + 1, len(lines)):
        line = lines[index]
        if line.strip() and not line.startswith("   "):
            break
        if line.startswith("   * - "):
            start = index if start is None else start
            name = line.strip()[4:].strip("`")
            rows[name] = []
        if start is not None and line.strip():
            rows[name].append(line)
            end = index + 1
    return start, end, rows


def rst_row(row):
    name, depth = row[0], row[1]
    cells = [f"``{name}``", " ".join(f"``{word}``" for word in depth.split()) if depth != "full"
             else depth] + list(row[2:])
    return [f"   * - {cells[0]}"] + [f"     - {cell}".rstrip() for cell in cells[1:]]


def update_document(path, rows, kept):
    """Write the rows into the results table of a document, keeping the rows of units
    that have no run files here, and name those."""
    with open(path) as text:
        lines = text.read().split("\n")
    found = rst_rows(lines)
    if not found or found[0] is None:
        return f"no results table in {path}"
    start, end, old_rows = found
    missing = [name for name in kept if name not in old_rows]
    if missing:
        return f"{path} has no row of " + ", ".join(missing)
    body = []
    for row in rows:
        body += old_rows[row[0]] if row[0] in kept else rst_row(row)
    with open(path, "w") as text:
        text.write("\n".join(lines[:start] + body + lines[end:]))
    for row in rows:
        if row[0] in kept:
            print(f"kept {row[0]} from {path}")
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", nargs=5, action="append", default=[],
                        metavar=("NAME", "DEPTH", "SIGNOFF", "FLOW", "RESULT"))
    parser.add_argument("--proof", nargs=3, action="append", default=[],
                        metavar=("NAME", "DEPTH", "RESULT"))
    parser.add_argument("--rst", metavar="FILE",
                        help="also write the rows into the results table of FILE, where a unit "
                        "or proof without a build folder keeps its row")
    args = parser.parse_args()

    rows = []
    faults = []
    kept = set()
    for name, depth, signoff, flow, result in args.unit:
        # A unit counts as not run here only without a folder of its own, so a unit
        # whose synthesis failed still gets its failing row
        if args.rst and not os.path.isdir(os.path.dirname(flow)):
            kept.add(name)
            rows.append((name, depth))
            continue
        figures, fault = signoff_row(signoff)
        figures = figures or {}
        proof, proof_fault = proof_cell(result)
        rows.append((name, depth or "full",
                     f"{number(figures.get('cells', '-'))} ({figures.get('macros', '-')})",
                     figures.get("setup_wns_WC", "-"), figures.get("hold_wns_WC", "-"),
                     figures.get("setup_wns_BC", "-"), figures.get("hold_wns_BC", "-"),
                     figures.get("drc_violations", "-"), number(figures.get("routed_nets", "-")),
                     proof, flow_seconds(flow)))
        faults += [f"{name}: {text}" for text in (fault, proof_fault) if text]
    for name, depth, result in args.proof:
        if args.rst and not os.path.isdir(os.path.dirname(os.path.dirname(result))):
            kept.add(name)
            rows.append((name, depth))
            continue
        proof, proof_fault = proof_cell(result)
        rows.append((name, depth or "full", "not laid out", "-", "-", "-", "-", "-", "-", proof, "-"))
        if proof_fault:
            faults.append(f"{name}: {proof_fault}")

    measured = [row for row in rows if row[0] not in kept]
    widths = [max(len(row[column]) for row in measured + [HEADER]) for column in range(len(HEADER))]
    for row in [HEADER] + measured:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    if args.rst:
        fault = update_document(args.rst, rows, kept)
        if fault:
            faults.append(f"{args.rst}: {fault}")
    for fault in faults:
        print(f"failed {fault}")
    failing = {fault.split(":")[0] for fault in faults}
    passed = not failing and bool(measured)
    print(f"verdict {'PASS' if passed else 'FAIL'}, {len(measured) - len(failing & {row[0] for row in measured})}"
          f" of {len(measured)} pass")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
