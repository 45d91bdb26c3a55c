#!/usr/bin/env python3
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIELDS = ("design", "cells", "macros", "utilization", "signal_nets", "unrouted_nets", "untimed")

# OpenSTA gives a slack far above this where no constrained path ends
NO_PATH = 1e29


class ReportError(Exception):
    pass


def read_summary(path):
    values = {}
    slacks = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            if words[0] in ("setup_slack", "hold_slack") and len(words) == 3:
                slacks[(words[0], words[1])] = float(words[2])
            elif words[0] == "design" and len(words) == 2:
                values["design"] = words[1]
            elif words[0] in FIELDS and len(words) == 2:
                values[words[0]] = float(words[1])
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    for field in FIELDS:
        if field not in values:
            raise ReportError(f"{path}: no {field} line")
    for corner in CORNERS:
        for check in ("setup_slack", "hold_slack"):
            if (check, corner) not in slacks:
                raise ReportError(f"{path}: no {check} at {corner}")
    return values, slacks


# TritonRoute writes one "violation type" line per violation and leaves the
# file empty when the route is clean.
def count_violations(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


def read_time(path):
    if not path.is_file():
        return "-", "-"
    text = path.read_text()
    elapsed = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
    memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    return (elapsed.group(1) if elapsed else "-",
            f"{int(memory.group(1)) / 1048576:.1f}G" if memory else "-")


def main(paths):
    header = ("unit", "cells", "macros", "util", "nets", "unrouted", "drc", "untimed",
              "setup_WC", "hold_WC", "setup_BC", "hold_BC", "time", "memory", "")
    print("{:<9} {:>7} {:>6} {:>5} {:>7} {:>8} {:>5} {:>7} {:>9} {:>8} {:>9} {:>8} {:>9} {:>6} {}".format(*header))
    status = 0
    for name in paths:
        path = Path(name)
        unit = path.parents[4].name if len(path.parents) > 4 else name
        try:
            if not path.is_file():
                raise ReportError(f"{path}: missing")
            values, slacks = read_summary(path)
            violations = count_violations(path.with_name("5_route_drc.rpt"))
        except ReportError as error:
            print(f"{unit:<9} FAIL {error}")
            status = 1
            continue
        elapsed, memory = read_time(path.parents[4] / "time.txt")
        misses = []
        if values["unrouted_nets"] > 0:
            misses.append("unrouted")
        if violations > 0:
            misses.append("drc")
        if values["untimed"] > 0:
            misses.append("untimed")
        for (check, corner), slack in sorted(slacks.items()):
            if not math.isfinite(slack) or abs(slack) >= NO_PATH:
                misses.append(f"{check.split('_')[0]} {corner} no path")
            elif slack < 0:
                misses.append(f"{check.split('_')[0]} {corner}")
        if misses:
            status = 1
        print("{:<9} {:>7.0f} {:>6.0f} {:>5.1f} {:>7.0f} {:>8.0f} {:>5} {:>7.0f} {:>9.1f} {:>8.1f} {:>9.1f} {:>8.1f} {:>9} {:>6} {}".format(
            values["design"], values["cells"], values["macros"], values["utilization"],
            values["signal_nets"], values["unrouted_nets"], violations, values["untimed"],
            slacks[("setup_slack", "WC")], slacks[("hold_slack", "WC")],
            slacks[("setup_slack", "BC")], slacks[("hold_slack", "BC")],
            elapsed, memory, "FAIL " + ", ".join(misses) if misses else "pass"))
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
