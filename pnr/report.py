#!/usr/bin/env python3
import json
import math
import re
import sys
from pathlib import Path

LAYOUT_DIR = Path(sys.argv[1] if len(sys.argv) > 1 else "build/pnr")
BLOCKS = sys.argv[2:]
CORNERS = ("WC", "BC")

# The timer gives a corner with no timed path a slack of 1e30 or more, which would pass as a
# large positive figure, so any slack beyond a microsecond counts as not timed.
UNTIMED_SLACK = 1e6


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return json.loads(path.read_text())


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return float(metrics[key])


def timed_slack(text, kind, corner, path):
    value = float(text)
    if not math.isfinite(value) or abs(value) >= UNTIMED_SLACK:
        raise ReportError(f"no {kind} path timed at {corner} in {path}: {text}")
    return value


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slack = {}
    unrouted = None
    for line in path.read_text().splitlines():
        corner = re.fullmatch(r"corner (\w+) setup (\S+) hold (\S+)", line)
        nets = re.fullmatch(r"unrouted_nets (\d+)", line)
        if corner and corner[1] not in slack:
            slack[corner[1]] = (timed_slack(corner[2], "setup", corner[1], path),
                                timed_slack(corner[3], "hold", corner[1], path))
        elif nets and unrouted is None:
            unrouted = int(nets[1])
        else:
            raise ReportError(f"unparsed or repeated line in {path}: {line!r}")
    missing = [corner for corner in CORNERS if corner not in slack]
    if missing or unrouted is None:
        raise ReportError(f"{path} lacks {' '.join(missing) or 'unrouted_nets'}")
    return slack, unrouted


def read_block(block_dir):
    block = block_dir.name
    logs = block_dir / "logs/asap7" / block / "base"
    reports = block_dir / "reports/asap7" / block / "base"
    final = read_json(logs / "6_report.json")
    route = read_json(logs / "5_2_route.json")
    slack, unrouted = read_signoff(reports / "6_signoff.rpt")

    # A final report or slack file left from an earlier run of the folder must not pass for this one.
    routed = (logs / "5_2_route.json").stat().st_mtime
    for path in (logs / "6_report.json", reports / "6_signoff.rpt"):
        if path.stat().st_mtime < routed:
            raise ReportError(f"{path} is older than the route of {block}")
    return {
        "cells": int(metric(final, "finish__design__instance__count__stdcell", logs)),
        "macros": int(metric(final, "finish__design__instance__count__macros", logs)),
        "area": metric(final, "finish__design__instance__area", logs),
        "utilization": 100 * metric(final, "finish__design__instance__utilization", logs),
        "slack": slack,
        "drc": int(metric(route, "detailedroute__route__drc_errors", logs)),
        "unrouted": unrouted,
    }


def misses(figures):
    found = []
    for corner in CORNERS:
        setup, hold = figures["slack"][corner]
        if setup < 0:
            found.append(f"setup {corner}")
        if hold < 0:
            found.append(f"hold {corner}")
    if figures["drc"]:
        found.append("DRC")
    if figures["unrouted"]:
        found.append("unrouted")
    return found


def main():
    if BLOCKS:
        blocks = [LAYOUT_DIR / block for block in BLOCKS]
    else:
        blocks = sorted(path for path in LAYOUT_DIR.glob("*") if (path / "logs").is_dir())
    if not blocks:
        print(f"no laid-out blocks in {LAYOUT_DIR}")
        return 1
    header = ("block", "cells", "macros", "area um2", "util %", "setup WC", "hold WC",
              "setup BC", "hold BC", "DRC", "unrouted", "result")
    print("{:<24} {:>8} {:>6} {:>10} {:>6} {:>9} {:>8} {:>9} {:>8} {:>5} {:>8}  {}".format(*header))
    failed = 0
    for block_dir in blocks:
        try:
            figures = read_block(block_dir)
        except (ReportError, ValueError, TypeError, OSError) as error:
            print(f"{block_dir.name:<24} FAIL: {error}")
            failed += 1
            continue
        found = misses(figures)
        failed += bool(found)
        wc, bc = figures["slack"]["WC"], figures["slack"]["BC"]
        print("{:<24} {:>8,} {:>6} {:>10,.1f} {:>6.1f} {:>9.1f} {:>8.1f} {:>9.1f} {:>8.1f} {:>5} {:>8}  {}".format(
            block_dir.name, figures["cells"], figures["macros"], figures["area"],
            figures["utilization"], wc[0], wc[1], bc[0], bc[1], figures["drc"],
            figures["unrouted"], "FAIL: " + ", ".join(found) if found else "pass"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
