#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged coverage data file."""
import collections
import fnmatch
import re
import sys


def points(path):
    for line in open(path, encoding="utf-8", errors="replace"):
        match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
        if not match:
            continue
        fields = {}
        for part in match.group(1).split("\x01"):
            if "\x02" in part:
                key, value = part.split("\x02", 1)
                fields[key] = value
        yield fields, int(match.group(2))


def main():
    data, exclusions, threshold = sys.argv[1], sys.argv[2], float(sys.argv[3])
    rules = []
    for line in open(exclusions, encoding="utf-8"):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        pattern, reason = line.split(None, 1)
        rules.append(pattern)
    total = collections.Counter()
    covered = collections.Counter()
    seen = {}
    for fields, count in points(data):
        name = fields.get("f", "")
        kind = fields.get("t", "")
        if not name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        where = f"{name}:{fields.get('l')}:{fields.get('n')}:{kind}:{fields.get('o', '')}"
        if any(fnmatch.fnmatch(where, rule) for rule in rules):
            continue
        # One point per source place, hit when any instance hit it
        seen[where] = seen.get(where, 0) + count
    for where, count in seen.items():
        name, _, _, kind, _ = where.split(":", 4)
        total[kind] += 1
        covered[kind] += count > 0
    failed = False
    for kind in ("line", "branch"):
        percent = 100.0 * covered[kind] / total[kind] if total[kind] else 0.0
        print(f"coverage {kind}: {covered[kind]} of {total[kind]} points, {percent:.1f}%")
        failed |= total[kind] == 0 or percent < threshold
    by_file = collections.defaultdict(lambda: [0, 0])
    for where, count in seen.items():
        name = where.split(":", 1)[0]
        by_file[name][0] += count > 0
        by_file[name][1] += 1
    for name, (hit, all_points) in sorted(by_file.items()):
        print(f"  {100.0 * hit / all_points:5.1f}%  {hit:5d} / {all_points:5d}  {name}")
    sys.exit(1 if failed else 0)


main()
