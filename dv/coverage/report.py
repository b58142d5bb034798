"""Merge the simulations' coverage files, then judge line, branch and functional coverage.

Usage: report.py [BUILD_DIR]   (default build/cov)
"""

import csv
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
EXCLUSIONS = Path(__file__).with_name("exclusions.tsv")
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


def load_exclusions():
    """Rows of (file glob, rule, reason).

    The rule is empty for the whole file, "function NAME" for the body of a function, or a
    regular expression that a line's text must match.
    """
    rows = []
    with EXCLUSIONS.open() as handle:
        for row in csv.DictReader((line for line in handle if not line.startswith("#")),
                                  delimiter="\t"):
            if not row["reason"].strip():
                raise SystemExit(f"exclusion without a reason: {row}")
            rule = row["rule"].strip()
            if rule.startswith("function "):
                rule = ("function", rule.split()[1])
            elif rule.startswith("cover "):
                rule = ("cover", rule.split()[1])
            elif rule:
                rule = ("line", re.compile(rule))
            else:
                rule = None
            rows.append((row["file"].strip(), rule, row["reason"].strip()))
    return rows


def function_lines(text, name):
    """Line numbers of a function's declaration through its endfunction."""
    numbers = set()
    inside = False
    for number, line in enumerate(text, start=1):
        if not inside and re.match(rf"\s*function\b.*\b{re.escape(name)}\s*\(", line):
            inside = True
        if inside:
            numbers.add(number)
            if re.match(r"\s*endfunction\b", line):
                return numbers
    if not numbers:
        raise SystemExit(f"exclusion names function {name}, which is not found")
    return numbers


def relative(path):
    try:
        return Path(path).resolve().relative_to(REPO).as_posix()
    except ValueError:
        return None


def parse_info(info):
    """Per source file, its line hits and branch hits from an lcov file."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for text in info.read_text().splitlines():
        tag, _, value = text.partition(":")
        if tag == "SF":
            source = relative(value)
        elif tag == "DA":
            number, count = value.split(",")[:2]
            if source:
                lines[source][int(number)] = max(lines[source].get(int(number), 0), int(count))
        elif tag == "BRDA":
            number, block, branch, count = value.split(",")
            key = (int(number), block, branch)
            hits = 0 if count == "-" else int(count)
            if source:
                branches[source][key] = max(branches[source].get(key, 0), hits)
        elif tag in ("TN", "end_of_record", "BRF", "BRH", "LF", "LH", "FN", "FNDA", "FNF", "FNH", ""):
            continue
        else:
            raise SystemExit(f"unparsed line in {info}: {text}")
    return lines, branches


def parse_points(merged):
    """Functional points (cover properties and covergroup bins) of the checkers."""
    points = {}
    for text in merged.read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        body, _, count = text.rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in body[3:].split("\x01") if "\x02" in item)
        if fields.get("t") not in ("user", "covergroup"):
            continue
        source = relative(fields["f"])
        if source is None or not source.startswith("dv/checkers/"):
            continue
        name = fields.get("h", "").removeprefix("TOP.")
        key = (source, fields.get("t"), name if fields.get("t") == "covergroup"
               else f"{fields.get('l')}:{fields.get('o')}")
        points[key] = points.get(key, 0) + int(count)
    return points


def exclusions_of(source, text, rules):
    """Reason of every excluded line of a source file, by line number."""
    reasons = {}
    for pattern, rule, reason in rules:
        if not fnmatch.fnmatch(source, pattern):
            continue
        if rule is None:
            numbers = range(1, len(text) + 1)
        elif rule[0] == "cover":
            continue
        elif rule[0] == "function":
            numbers = function_lines(text, rule[1])
        else:
            numbers = [n for n, line in enumerate(text, start=1) if rule[1].search(line)]
        for number in numbers:
            reasons.setdefault(number, reason)
    return reasons


def main():
    build = Path(sys.argv[1]) if len(sys.argv) > 1 else REPO / "build" / "cov"
    files = sorted(build.rglob("coverage.*.dat"))
    if not files:
        print(f"coverage: no coverage files under {build}")
        return 1
    merged = build / "merged.dat"
    info = build / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)

    rules = load_exclusions()
    lines, branches = parse_info(info)
    per_file = {}
    skipped = defaultdict(set)
    for source in sorted(set(lines) | set(branches)):
        if not source.startswith("rtl/"):
            continue
        text = (REPO / source).read_text().splitlines()
        reasons = exclusions_of(source, text, rules)
        kept_lines = {}
        for number, hits in lines[source].items():
            reason = reasons.get(number)
            if reason:
                skipped[reason].add((source, number))
            else:
                kept_lines[number] = hits
        kept_branches = {}
        for key, hits in branches[source].items():
            reason = reasons.get(key[0])
            if reason:
                skipped[reason].add((source, key[0]))
            else:
                kept_branches[key] = hits
        if kept_lines or kept_branches:
            per_file[source] = (kept_lines, kept_branches)

    # Per-file table, worst first
    rows = []
    for source, (kept_lines, kept_branches) in per_file.items():
        line_hit = sum(1 for hits in kept_lines.values() if hits)
        branch_hit = sum(1 for hits in kept_branches.values() if hits)
        rows.append((source, line_hit, len(kept_lines), branch_hit, len(kept_branches)))
    rows.sort(key=lambda row: (row[1] / row[2] if row[2] else 1.0))
    report = [f"{'file':60} {'lines':>13} {'branches':>13}"]
    for source, line_hit, line_all, branch_hit, branch_all in rows:
        report.append(f"{source:60} {line_hit:>6}/{line_all:<6} {branch_hit:>6}/{branch_all:<6}")
    line_hit = sum(row[1] for row in rows)
    line_all = sum(row[2] for row in rows)
    branch_hit = sum(row[3] for row in rows)
    branch_all = sum(row[4] for row in rows)
    line_pct = 100.0 * line_hit / line_all if line_all else 0.0
    branch_pct = 100.0 * branch_hit / branch_all if branch_all else 0.0

    # Missed lines, for the tests that are still to be written
    missed = []
    for source, (kept_lines, _) in sorted(per_file.items()):
        numbers = sorted(number for number, hits in kept_lines.items() if not hits)
        if numbers:
            missed.append(f"{source}: {' '.join(map(str, numbers))}")
    for source, (_, kept_branches) in sorted(per_file.items()):
        keys = sorted(key for key, hits in kept_branches.items() if not hits)
        if keys:
            missed.append(f"{source} branches: " + " ".join(f"{n}:{b}" for n, _, b in keys))

    points = parse_points(merged)
    waived = {}
    for key in list(points):
        for pattern, rule, reason in rules:
            if (rule and rule[0] == "cover" and fnmatch.fnmatch(key[0], pattern)
                    and key[2].split(":", 1)[-1] == rule[1]):
                waived[key] = (points.pop(key), reason)
    never = sorted(key for key, hits in points.items() if not hits)

    report.append("")
    for reason, places in sorted(skipped.items()):
        report.append(f"excluded: {len(places)} lines, {reason}")
    report.append(f"coverage files merged: {len(files)}")
    report.append(f"line coverage: {line_hit} of {line_all} ({line_pct:.1f} %), target {LINE_TARGET} %")
    report.append(f"branch coverage: {branch_hit} of {branch_all} ({branch_pct:.1f} %), "
                  f"target {BRANCH_TARGET} %")
    report.append(f"functional points: {len(points) - len(never)} of {len(points)} hit")
    for (source, _, name), (hits, reason) in sorted(waived.items()):
        report.append(f"functional point not judged: {source} {name} ({hits} hits), {reason}")
    points_text = [f"{hits:>10} {source} {kind} {name}"
                   for (source, kind, name), hits in sorted(points.items())]
    (build / "points.txt").write_text("\n".join(points_text) + "\n")
    (build / "missed.txt").write_text("\n".join(missed) + "\n")
    (build / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    for source, kind, name in never:
        print(f"never hit: {source} {name}")

    failed = []
    if not points:
        failed.append("no functional points found")
    if line_pct < LINE_TARGET:
        failed.append("line coverage below target")
    if branch_pct < BRANCH_TARGET:
        failed.append("branch coverage below target")
    if never:
        failed.append(f"{len(never)} functional points never hit")
    for reason in failed:
        print(f"coverage: FAIL, {reason}")
    if not failed:
        print("coverage: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
