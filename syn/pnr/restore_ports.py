#!/usr/bin/env python3
"""Gives a routed netlist back the port list of its synthesized netlist.

The layout leaves out input bits that no cell reads (unused_inputs.tcl), so
the routed netlist lacks them. The equivalence check compares ports by name,
so the routed module gets the synthesized module's header and port
declarations again. Only declarations change, and every added input is left
unconnected.
"""

import argparse
import re
import sys

HEADER = re.compile(r"^module\s+(\S+)\s*\(.*?\);\s*$", re.M | re.S)
DECLARATION = re.compile(r"^\s*(input|output|inout)\b[^;]*;\s*$", re.M)


def split_module(text, path):
    header = HEADER.search(text)
    if not header:
        sys.exit(f"restore_ports: no module header in {path}")
    position = header.end()
    declarations = []
    # Port declarations follow the header, before the first wire or cell
    while True:
        match = DECLARATION.match(text, position + 1 if text[position:position + 1] == "\n" else position)
        if not match:
            break
        declarations.append(match.group(0).strip())
        position = match.end()
    if not declarations:
        sys.exit(f"restore_ports: no port declarations after the header in {path}")
    return header.group(1), header.group(0), declarations, text[:header.start()], text[position:]


def port_names(declarations):
    names = set()
    for declaration in declarations:
        words = declaration.rstrip(";").split()
        names.add(words[-1])
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("synthesized")
    parser.add_argument("routed")
    parser.add_argument("output")
    args = parser.parse_args()

    synthesized = open(args.synthesized).read()
    routed = open(args.routed).read()
    synth_name, synth_header, synth_ports, _, _ = split_module(synthesized, args.synthesized)
    routed_name, _, routed_ports, prefix, body = split_module(routed, args.routed)
    if synth_name != routed_name:
        sys.exit(f"restore_ports: module {routed_name} is not {synth_name}")
    missing = port_names(routed_ports) - port_names(synth_ports)
    if missing:
        sys.exit(f"restore_ports: ports of the routed netlist that synthesis lacks: {sorted(missing)}")

    with open(args.output, "w") as handle:
        handle.write(prefix + synth_header + "\n")
        handle.write("\n".join(" " + declaration for declaration in synth_ports))
        handle.write(body)
    return 0


if __name__ == "__main__":
    sys.exit(main())
