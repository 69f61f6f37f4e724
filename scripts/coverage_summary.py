#!/usr/bin/env python3
"""Line, branch and cover point summary of a merged coverage data file, unit by unit."""
import collections
import fnmatch
import glob
import re
import sys

COVER_FILES = "dv/cover/*.sv"
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*\n\s*cover\s+property\b", re.MULTILINE)

# RTL files of each unit, named by its top module. A file goes to the first unit that
# matches it, so the packages come first and the rest of the table memory last.
UNITS = [
    ("packages", ["rtl/*/*_pkg.sv", "rtl/if/*"]),
    ("ar_top", ["rtl/top/*"]),
    ("ar_csr", ["rtl/csr/*"]),
    ("ar_update_engine", ["rtl/update/*"]),
    ("ar_lane_ctrl", ["rtl/lane/ar_lane_ctrl.sv", "rtl/lane/ar_lane_fifo.sv"]),
    ("ar_live_map", ["rtl/lane/ar_live_map.sv", "rtl/lane/ar_fo_log.sv"]),
    ("ar_key_builder", ["rtl/search/ar_key_builder.sv", "rtl/search/ar_byte_select.sv",
                        "rtl/search/ar_crc16.sv"]),
    ("ar_lpm_pipe", ["rtl/search/*"]),
    ("ar_result_builder", ["rtl/result/ar_result_builder.sv"]),
    ("ar_fib_resolver", ["rtl/result/ar_fib_resolver.sv"]),
    ("ar_frr_selector", ["rtl/result/ar_frr_selector.sv"]),
    ("ar_rpf_check", ["rtl/rpf/*"]),
    ("ar_acl_count", ["rtl/acl/ar_acl_count.sv", "rtl/acl/ar_acl_increment.sv"]),
    ("ar_acl_pipe", ["rtl/acl/*"]),
    ("ar_em_engine", ["rtl/em/ar_em_engine.sv"]),
    ("ar_em_stash", ["rtl/em/ar_em_stash.sv"]),
    ("ar_emq_merge", ["rtl/em/ar_emq_merge.sv"]),
    ("ar_cuckoo_insert", ["rtl/em/ar_cuckoo_*"]),
    ("ar_tmem_scrub", ["rtl/mem/ar_tmem_scrub.sv"]),
    ("ar_tmem_quad", ["rtl/mem/ar_tmem_quad.sv"]),
    ("RAM models", ["rtl/mem/ar_fakeram*", "rtl/mem/ar_fakeregfile*", "rtl/mem/ar_ram_*"]),
    ("ar_table_mem", ["rtl/mem/*"]),
]
KINDS = ("line", "branch")


def unit_of(name):
    for unit, patterns in UNITS:
        if any(fnmatch.fnmatch(name, pattern) for pattern in patterns):
            return unit
    return name.rsplit("/", 1)[0]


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


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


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
        if not name.startswith("rtl/") or kind not in KINDS:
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

    # Totals, then each unit against the threshold
    total = collections.Counter()
    covered = collections.Counter()
    by_unit = collections.defaultdict(collections.Counter)
    by_file = collections.defaultdict(collections.Counter)
    for where, count in seen.items():
        name, kind = where.split(":", 1)[0], where.split(":", 4)[3]
        unit = unit_of(name)
        for counter in (total, by_unit[unit], by_file[name]):
            counter[kind] += 1
            counter[kind + " hit"] += count > 0
        covered[kind] += count > 0
    for kind in KINDS:
        print(f"coverage {kind}: {covered[kind]} of {total[kind]} points, "
              f"{percent(covered[kind], total[kind]):.1f}%")
        failed |= total[kind] == 0

    print(f"{'unit':<18} {'lines':>17} {'branches':>17}")
    for unit in sorted(by_unit):
        counts = by_unit[unit]
        cells = []
        short = False
        for kind in KINDS:
            hit, all_points = counts[kind + " hit"], counts[kind]
            if all_points:
                cells.append(f"{hit:5d}/{all_points:<5d} {percent(hit, all_points):5.1f}%")
            else:
                cells.append(f"{'-':>17}")
            short |= percent(hit, all_points) < threshold
        failed |= short
        print(f"{unit:<18} {cells[0]} {cells[1]}{'  BELOW ' + str(threshold) + '%' if short else ''}")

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

    print("files (lines, branches):")
    for name in sorted(by_file):
        counts = by_file[name]
        cells = [f"{counts[kind + ' hit']:4d}/{counts[kind]:<4d}" for kind in KINDS]
        print(f"  {unit_of(name):<18} {cells[0]} {cells[1]}  {name}")

    # Points never hit, for the reader who must judge them
    missed = sorted(where for where, count in seen.items() if count == 0)
    print(f"points never hit: {len(missed)}")
    for where in missed:
        print(f"  {where}")
    sys.exit(1 if failed else 0)


main()
