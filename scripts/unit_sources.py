#!/usr/bin/env python3
"""Make rules that tie each layout synthesis to the RTL files of its own module tree."""

import argparse
import re
import sys

DEFINITION = re.compile(r"^\s*(module|package|interface)\s+(?:automatic\s+|static\s+)?(\w+)", re.M)
IDENTIFIER = re.compile(r"[A-Za-z_]\w*")
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.S)
STRING = re.compile(r'"(?:\\.|[^"\\])*"')


def read_list(path):
    files = []
    with open(path) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if line and not line.startswith(("+", "-")):
                files.append(line)
    return files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True, help="file list of the design")
    parser.add_argument("--dir", required=True, help="folder of the layouts")
    parser.add_argument("units", nargs="+", help="UNIT=TOP pairs")
    args = parser.parse_args()

    # Packages and interfaces are shared by every unit. A module file depends on
    # every module whose name appears in it as a word, which can only add files.
    shared = []
    module_file = {}
    words = {}
    for path in read_list(args.list):
        with open(path) as handle:
            text = STRING.sub('""', COMMENT.sub(" ", handle.read()))
        kinds = {kind for kind, _ in DEFINITION.findall(text)}
        for kind, name in DEFINITION.findall(text):
            if kind == "module":
                module_file[name] = path
        if kinds & {"package", "interface"}:
            shared.append(path)
        words[path] = set(IDENTIFIER.findall(text))

    for pair in args.units:
        unit, _, top = pair.partition("=")
        if top not in module_file:
            sys.exit(f"unit_sources: no module {top} in {args.list}")
        files = []
        pending = [module_file[top]]
        while pending:
            path = pending.pop()
            if path in files:
                continue
            files.append(path)
            pending += [module_file[name] for name in words[path] & module_file.keys()]
        sources = sorted(set(files) | set(shared))
        print(f"{args.dir}/{unit}/netlist.v: {' '.join(sources)}")


if __name__ == "__main__":
    main()
