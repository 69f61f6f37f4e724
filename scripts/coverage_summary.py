#!/usr/bin/env python3
"""Line, branch and cover point summary from a merged coverage data file."""
import collections
import fnmatch
import glob
import re
import sys

COVER_FILES = "dv/cover/*.sv"
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*\n\s*cover\s+property\b", re.MULTILINE)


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


def exclusion_rules(path):
    rules = []
    for number, line in enumerate(open(path, encoding="utf-8"), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            sys.exit(f"{path}:{number}: exclusion without a reason")
        rules.append(parts[0])
    return rules


def planned_covers():
    """Every cover property label in the cover modules, by file."""
    planned = {}
    for name in sorted(glob.glob(COVER_FILES)):
        text = open(name, encoding="utf-8").read()
        for label in COVER_LABEL.findall(text):
            planned[(name, label)] = 0
    return planned


def main():
    data, exclusions, threshold = sys.argv[1], sys.argv[2], float(sys.argv[3])
    rules = exclusion_rules(exclusions)
    excluded = {rule: {} for rule in rules}
    seen = {}
    covers = planned_covers()
    for fields, count in points(data):
        name = fields.get("f", "")
        kind = fields.get("t", "")
        if kind == "user" and name.startswith("dv/cover/"):
            key = (name, fields.get("o", ""))
            if key not in covers:
                sys.exit(f"coverage: cover point {key[1]} in {name} is not a planned label")
            covers[key] += count
            continue
        if not name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        where = f"{name}:{fields.get('l')}:{fields.get('n')}:{kind}:{fields.get('o', '')}"
        matched = [rule for rule in rules if fnmatch.fnmatch(where, rule)]
        if matched:
            points_of_rule = excluded[matched[0]]
            points_of_rule[where] = points_of_rule.get(where, 0) + count
            continue
        # One point per source place, hit when any instance hit it
        seen[where] = seen.get(where, 0) + count

    failed = False
    total = collections.Counter()
    covered = collections.Counter()
    for where, count in seen.items():
        kind = where.split(":", 4)[3]
        total[kind] += 1
        covered[kind] += count > 0
    for kind in ("line", "branch"):
        percent = 100.0 * covered[kind] / total[kind] if total[kind] else 0.0
        print(f"coverage {kind}: {covered[kind]} of {total[kind]} points, {percent:.1f}%")
        failed |= total[kind] == 0 or percent < threshold
    # Excluded points are still counted, so that an exclusion can be judged
    for rule, points_of_rule in excluded.items():
        hit = sum(count > 0 for count in points_of_rule.values())
        print(f"excluded {rule}: {len(points_of_rule)} points, {hit} hit")

    # A planned cover point missing from the data counts as zero
    if not covers:
        print(f"coverage: no cover point found in {COVER_FILES}")
        failed = True
    for (name, label), count in sorted(covers.items()):
        verdict = "hit" if count else "NOT HIT"
        print(f"cover {label}: {count} {verdict}")
        failed |= count == 0

    by_file = collections.defaultdict(lambda: [0, 0])
    for where, count in seen.items():
        name = where.split(":", 1)[0]
        by_file[name][0] += count > 0
        by_file[name][1] += 1
    missed = sorted(by_file.items(), key=lambda item: item[1][0] - item[1][1])
    print("most points missed: " + ", ".join(
        f"{name} {all_points - hit}" for name, (hit, all_points) in missed[:8] if hit < all_points))
    for name, (hit, all_points) in sorted(by_file.items()):
        print(f"  {100.0 * hit / all_points:5.1f}%  {hit:5d} / {all_points:5d}  {name}")
    sys.exit(1 if failed else 0)


main()
