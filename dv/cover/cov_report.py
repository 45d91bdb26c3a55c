#!/usr/bin/env python3
import argparse
import glob
import os
import re
import sys
from collections import defaultdict

FIELD = "\x01"
VALUE = "\x02"
KINDS = ("line", "branch")

# design instances of the unit benches and their instances in mdk_top
TOP_DUT = "tb_top.u_dut"
TOP_RTL = "rtl/mdk_top.v"
UNIT_INSTANCES = {
    "tb_mdk_act.dut": "u_act",
    "tb_mdk_adp.dut": "u_adp",
    "tb_mdk_csr.dut": "u_csr",
    "tb_bcm.u_dut": "u_bcm",
    "tb_pair.u_dut": "u_pair",
    "tb_ing.u_ing": "u_ing",
    "tb_ing.u_rbuf": "u_rbuf",
    "tb_prs.u_prs": "u_prs",
    "tb_ctx.u_ctx": "u_ctx",
    "tb_ctx.u_cnt": "u_cnt",
    "tb_cnt.u_dut": "u_cnt",
    "tb_axw.u_axw": "u_axw",
    "tb_axw.u_rng": "u_rng",
    "tb_rng.u_rng": "u_rng",
}


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rsplit("' ", 1)
            fields = {}
            for item in key.split(FIELD):
                if VALUE in item:
                    name, value = item.split(VALUE, 1)
                    fields[name] = value
            fields["count"] = int(count)
            points.append(fields)
    return points


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.split("\t")
            if len(columns) != 5 or columns[2] not in KINDS + ("all",) or not columns[4].strip():
                sys.exit(f"{path}:{number}: need file, lines, kind, anchor and reason, tab separated")
            source, lines, kind, anchor, reason = columns
            first, _, last = lines.partition("-")
            exclusions.append((source, int(first), int(last or first), kind, anchor, reason, number))
    return exclusions


def read_known(path):
    known = {}
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            name, _, reason = text.partition("\t")
            if not reason.strip():
                sys.exit(f"{path}:{number}: need a cover point and a reason, tab separated")
            known[name] = reason
    return known


def check_instances(path):
    with open(path, encoding="utf-8") as text:
        names = set(re.findall(r"^\s*mdk_\w+\s+(u_\w+)\s*\(", text.read(), re.MULTILINE))
    return [f"{bench} maps to {instance}, which {path} does not instantiate"
            for bench, instance in sorted(UNIT_INSTANCES.items()) if instance not in names]


def top_name(name):
    if name.startswith(TOP_DUT + "."):
        return name
    for bench, instance in UNIT_INSTANCES.items():
        if name.startswith(bench + "."):
            return f"{TOP_DUT}.{instance}{name[len(bench):]}"
    return None


def check_anchors(exclusions, path):
    stale = 0
    for source, first, last, _, anchor, _, number in exclusions:
        try:
            with open(source, encoding="utf-8") as text:
                lines = text.read().split("\n")
        except OSError:
            print(f"{path}:{number}: {source} does not exist")
            stale += 1
            continue
        if first > len(lines) or anchor not in lines[first - 1]:
            print(f"{path}:{number}: line {first} of {source} no longer holds '{anchor}'")
            stale += 1
    return stale


def excluded_by(source, line, kind, exclusions):
    for index, (path, first, last, which, _, _, _) in enumerate(exclusions):
        if path == source and first <= line <= last and which in (kind, "all"):
            return index
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of the runs' data files")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--known", help="cover points known not to be hit, with reasons")
    parser.add_argument("names", nargs="*", help="runs that must have left a data file")
    args = parser.parse_args()
    failures = []

    # inputs
    for name in args.names:
        if not glob.glob(os.path.join(args.data, name + "*.dat")):
            failures.append(f"no coverage data for {name}")
    files = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not files:
        sys.exit(f"coverage: no data files in {args.data}")
    print(f"runs merged: {len(files)}")
    for path in files:
        print(f"  {os.path.basename(path)[:-len('.dat')]}")
    exclusions = read_exclusions(args.exclude)
    if check_anchors(exclusions, args.exclude):
        failures.append("exclusions that no longer match the source")

    # Each run's file is read on its own, because verilator_coverage merges
    # points of different instances into one with a wildcard hierarchy.
    # A unit run's cover point is renamed to its top-level instance, and one
    # that the top-level bench lacks fails the report instead of adding a point.
    hits = defaultdict(int)
    covers = defaultdict(int)
    unit_covers = defaultdict(int)
    unit_sources = defaultdict(set)
    failures += check_instances(TOP_RTL)
    for path in files:
        for point in read_points(path):
            source = point.get("f", "")
            kind = point.get("t", "")
            if kind in KINDS and source.startswith("rtl/"):
                place = (source, int(point["l"]), kind, point.get("o", ""), point.get("S", ""))
                hits[place] += point["count"]
            elif kind == "user" and source.startswith("dv/cover/"):
                name = top_name(point["h"])
                if name is None:
                    failures.append(f"cover point {point['h']} of {os.path.basename(path)} "
                                    "is in a unit bench instance without a top-level counterpart")
                elif name == point["h"]:
                    covers[name] += point["count"]
                else:
                    unit_covers[name] += point["count"]
                    unit_sources[name].add(point["h"])
    for name in sorted(set(unit_covers) - set(covers)):
        for origin in sorted(unit_sources[name]):
            failures.append(f"cover point {origin} of a unit run has no top-level counterpart {name}")
    for name in set(unit_covers) & set(covers):
        covers[name] += unit_covers[name]

    counted = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    dropped = defaultdict(lambda: defaultdict(int))
    used = set()
    missed = []
    for (source, line, kind, what, span), count in hits.items():
        index = excluded_by(source, line, kind, exclusions)
        if index is not None:
            dropped[source][kind] += 1
            used.add(index)
            continue
        counted[source][kind][0] += count > 0
        counted[source][kind][1] += 1
        if not count:
            missed.append(f"  {source}:{line} {kind} {what}")

    # A file of plain assignments and instances has no points, but it must
    # still be part of the build.
    with open(args.file_list, encoding="utf-8") as listing:
        built = {text.strip() for text in listing}
    for source in sorted(glob.glob("rtl/*.v") + glob.glob("rtl/lib/*.v")):
        if source in counted or source in dropped:
            continue
        if source in built:
            print(f"{source}: no procedural code, no points")
        else:
            failures.append(f"{source} is in no build and has no points")

    # per file
    print(f"{'file':32} {'lines':>15} {'branches':>15} {'excluded':>9}")
    totals = {kind: [0, 0] for kind in KINDS}
    skipped = {kind: 0 for kind in KINDS}
    for source in sorted(set(counted) | set(dropped)):
        row = []
        for kind in KINDS:
            hit, total = counted[source][kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            skipped[kind] += dropped[source][kind]
            row.append(f"{hit:5}/{total:5} {percent(hit, total):5.1f}%")
        gone = dropped[source]["line"] + dropped[source]["branch"]
        print(f"{source:32} {row[0]:>15} {row[1]:>15} {gone:9}")
    line_figure = percent(*totals["line"])
    branch_figure = percent(*totals["branch"])
    print(f"{'total':32} {totals['line'][0]:5}/{totals['line'][1]:5} {line_figure:5.1f}% "
          f"{totals['branch'][0]:5}/{totals['branch'][1]:5} {branch_figure:5.1f}% "
          f"{skipped['line'] + skipped['branch']:9}")
    print(f"excluded: {skipped['line']} line and {skipped['branch']} branch points")
    for index, (source, first, last, kind, _, reason, _) in enumerate(exclusions):
        state = "" if index in used else " (excludes nothing)"
        print(f"  {source}:{first}-{last} {kind}: {reason}{state}")
    if missed:
        print("not reached:")
        print("\n".join(sorted(missed)))

    # cover points
    known = read_known(args.known) if args.known else {}
    print(f"cover points: {sum(1 for count in covers.values() if count)} of {len(covers)} hit, "
          f"{sum(1 for name in covers if unit_covers.get(name))} of them by unit runs")
    print(f"  {'all runs':>9} {'units':>9} point")
    for name in sorted(covers):
        print(f"  {covers[name]:9} {unit_covers.get(name, 0):9} {name}")
        if covers[name] and name in known:
            print(f"  known issue, now hit: {name}")
        elif not covers[name] and name in known:
            print(f"  known issue, not hit: {name}: {known[name]}")
        elif not covers[name]:
            failures.append(f"cover point not hit: {name}")
    for name in sorted(set(known) - set(covers)):
        failures.append(f"known unhit point {name} is not in the data")
    if not covers:
        failures.append("no cover points in the data")

    if line_figure < args.target:
        failures.append(f"line coverage {line_figure:.1f}% below {args.target:g}%")
    if branch_figure < args.target:
        failures.append(f"branch coverage {branch_figure:.1f}% below {args.target:g}%")
    for failure in failures:
        print(f"coverage: {failure}")
    print("coverage: FAIL" if failures else "coverage: PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
