#!/usr/bin/env python3
"""Give a netlist's top module every input port of its reference, at full width."""

import argparse
import re
import sys

NAME = r"(\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*)"
DECLARATION = re.compile(r"^\s*(input|output|inout|wire)\s*(\[\s*-?\d+\s*:\s*-?\d+\s*\])?\s*" + NAME + r"\s*;\s*$")
MODULE = re.compile(r"^\s*module\s+" + NAME)


def clean(name):
    return name.strip()


def read_inputs(path, top):
    """Input names of module top in order, each with its range or None."""
    inputs = {}
    in_top = False
    with open(path) as text:
        for line in text:
            module = MODULE.match(line)
            if module:
                in_top = clean(module.group(1)) == top
                continue
            if in_top and line.lstrip().startswith("endmodule"):
                break
            match = DECLARATION.match(line) if in_top else None
            if match and match.group(1) == "input":
                inputs[clean(match.group(3))] = match.group(2)
    if not inputs:
        sys.exit(f"restore_ports: no input of module {top} in {path}")
    return inputs


def restore(netlist, output, top, reference):
    with open(netlist) as source:
        lines = source.readlines()

    # Header of the top module
    first = next((index for index, line in enumerate(lines)
                  if (module := MODULE.match(line)) and clean(module.group(1)) == top), None)
    if first is None:
        sys.exit(f"restore_ports: module {top} not found in {netlist}")
    last = next(index for index in range(first, len(lines)) if ");" in lines[index])

    # Declarations up to the first instance
    declared = {}
    widened = 0
    index = last + 1
    while index < len(lines):
        line = lines[index]
        match = DECLARATION.match(line)
        if match is None and line.strip() and not line.lstrip().startswith("//"):
            break
        if match:
            kind, width, name = match.group(1), match.group(2), clean(match.group(3))
            declared.setdefault(name, set()).add(kind)
            if name in reference and kind in ("input", "wire") and width != reference[name]:
                widened += kind == "input"
                lines[index] = f"  {kind} {reference[name] or ''} {name} ;\n"
        index += 1

    # Layout takes off input bits that no cell reads, and the equivalence
    # checker refuses unequal ports. A restored bit stays unconnected, so an
    # RTL that reads it still fails the proof.
    missing = [name for name in reference if "input" not in declared.get(name, set())]
    if missing:
        closing = lines[last].rindex(");")
        names = "".join(f",\n    {name} " for name in missing)
        lines[last] = lines[last][:closing] + names + lines[last][closing:]
        lines[last + 1:last + 1] = [f"  input {reference[name] or ''} {name} ;\n" for name in missing]

    with open(output, "w") as target:
        target.writelines(lines)
    return len(missing), widened


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--top", required=True)
    parser.add_argument("--reference", required=True, help="reference netlist with the full ports")
    parser.add_argument("netlist")
    parser.add_argument("output")
    arguments = parser.parse_args()
    reference = read_inputs(arguments.reference, arguments.top)
    restored, widened = restore(arguments.netlist, arguments.output, arguments.top, reference)
    print(f"restore_ports: {arguments.top}: {restored} input ports added, {widened} widened")


if __name__ == "__main__":
    main()
