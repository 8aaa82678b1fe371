#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL from the test runs' data files."""
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

UNITS = ["ctrl", "frontend", "cdc", "timing", "equalizer", "freq", "framesync", "carrier", "demapper",
         "perfmon"]
LIMIT = 90.0


def unit_of_files():
    """Each RTL file belongs to the unit whose file list names it; shared files to 'shared'."""
    owners = collections.defaultdict(set)
    for unit in UNITS:
        with open(f"rtl/fd_{unit}.f", encoding="utf-8") as handle:
            for line in handle:
                path = line.strip()
                if path.endswith(".sv"):
                    owners[path].add(unit)
    for list_name, unit in (("fd_common", "shared"), ("fd_slice", "slice")):
        with open(f"rtl/{list_name}.f", encoding="utf-8") as handle:
            for line in handle:
                path = line.strip()
                if path.endswith(".sv") and path not in owners:
                    owners[path].add(unit)
    return {path: (next(iter(units)) if len(units) == 1 else "shared") for path, units in owners.items()}


def read_waivers(path):
    """Waived lines as {file: [(first, last, reason)]}; every line must parse."""
    waivers = collections.defaultdict(list)
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^(\S+):(?:(\d+)(?:-(\d+))?|(\*))\s+(\S.*)$", text)
            if not match:
                sys.exit(f"coverage: {path}:{number} does not parse: {text}")
            if match.group(4):
                first, last = 1, 10**9
            else:
                first = int(match.group(2))
                last = int(match.group(3) or first)
            waivers[match.group(1)].append((first, last, match.group(5)))
    return waivers


def waived(waivers, path, line):
    return any(first <= line <= last for first, last, _ in waivers.get(path, []))


def read_info(path):
    """Lines and branches per source file from verilator_coverage's lcov output."""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    source = None
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("SF:"):
                source = os.path.relpath(text[3:]) if os.path.isabs(text[3:]) else text[3:]
            elif text.startswith("DA:"):
                line, count = text[3:].split(",")[:2]
                lines[source][int(line)] = lines[source].get(int(line), 0) + int(count)
            elif text.startswith("BRDA:"):
                line, block, branch, count = text[5:].split(",", 3)
                key = (int(line), block, branch)
                value = 0 if count == "-" else int(count)
                branches[source][key] = branches[source].get(key, 0) + value
    return lines, branches


def read_cover_points(path):
    """User cover points (cover property and covergroup bins) with their hit counts."""
    points = collections.Counter()
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            match = pattern.match(text.strip())
            if not match:
                continue
            fields = dict(re.findall(r"\x01([a-z]+)\x02([^\x01]*)", match.group(1)))
            if fields.get("t") != "user" or "checkers/" not in fields.get("f", ""):
                continue
            name = fields.get("o", "?")
            points[name] += int(match.group(2))
    return points


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", help="test build folder with coverage/*.dat")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--known", default="", help="units whose shortfall is a listed known issue")
    parser.add_argument("--known-points", default="", help="cover points whose miss is a listed known issue")
    args = parser.parse_args()

    data = sorted(glob.glob(os.path.join(args.build, "coverage", "*.dat")))
    if not data:
        sys.exit("coverage: no coverage data, so nothing was measured")
    work = os.path.join(args.build, "coverage_report")
    os.makedirs(work, exist_ok=True)
    merged = os.path.join(work, "merged.dat")
    info = os.path.join(work, "merged.info")
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", info, merged], check=True, stdout=subprocess.DEVNULL)

    owners = unit_of_files()
    waivers = read_waivers(args.waivers)
    lines, branches = read_info(info)
    for path in waivers:
        if path not in owners:
            sys.exit(f"coverage: waiver names {path}, which no unit's file list holds")

    totals = {unit: [0, 0, 0, 0, 0] for unit in UNITS + ["shared", "slice"]}
    missed = collections.defaultdict(list)
    for path, unit in owners.items():
        if path not in lines:
            if waived(waivers, path, 1) and any(last == 10**9 for _, last, _ in waivers[path]):
                totals[unit][4] += 1
                continue
            with open(path, encoding="utf-8") as handle:
                has_logic = re.search(r"\b(always_ff|always_comb)\b", handle.read())
            if has_logic:
                sys.exit(f"coverage: {path} has no coverage data, so it was never built into a test")
            continue
        for line, count in lines[path].items():
            if waived(waivers, path, line):
                totals[unit][4] += 1
                continue
            totals[unit][0] += 1
            totals[unit][1] += count > 0
            if count == 0:
                missed[path].append(line)
        for (line, _, _), count in branches[path].items():
            if waived(waivers, path, line):
                continue
            totals[unit][2] += 1
            totals[unit][3] += count > 0

    known = set(args.known.split())
    failures = []
    rows = ["| Unit | Lines hit | Lines | Branches hit | Branches | Waived lines | Status |",
            "|---|---|---|---|---|---|---|"]
    grand = [0, 0, 0, 0, 0]
    for unit, (line_total, line_hit, branch_total, branch_hit, skipped) in totals.items():
        if line_total == 0:
            continue
        grand = [a + b for a, b in zip(grand, (line_total, line_hit, branch_total, branch_hit, skipped))]
        line_share = 100.0 * line_hit / line_total
        branch_share = 100.0 * branch_hit / branch_total if branch_total else 100.0
        status = "pass"
        if min(line_share, branch_share) < LIMIT:
            status = "known shortfall" if unit in known else "FAIL"
            if unit not in known:
                failures.append(unit)
        rows.append(f"| {unit} | {line_hit} | {line_total} ({line_share:.1f}%) | {branch_hit} | "
                    f"{branch_total} ({branch_share:.1f}%) | {skipped} | {status} |")
    rows.append(f"| total | {grand[1]} | {grand[0]} ({100.0 * grand[1] / grand[0]:.1f}%) | {grand[3]} | "
                f"{grand[2]} ({100.0 * grand[3] / max(grand[2], 1):.1f}%) | {grand[4]} | |")

    known_points = set(args.known_points.split())
    points = read_cover_points(merged)
    if not points:
        failures.append("cover points (none found)")
    rows += ["", "| Cover point | Hits | Note |", "|---|---|---|"]
    for name, count in sorted(points.items()):
        status = "known miss" if count == 0 and name in known_points else ""
        rows.append(f"| {name} | {count} | {status} |")
        if count == 0 and name not in known_points:
            failures.append(f"cover point {name}")

    rows += ["", "Lines never run, by file:"]
    for path in sorted(missed):
        rows.append(f"- {path}: {', '.join(str(line) for line in sorted(missed[path]))}")
    report = os.path.join(args.build, "coverage_report", "report.md")
    with open(report, "w", encoding="utf-8") as handle:
        handle.write("\n".join(rows) + "\n")
    print("\n".join(row for row in rows if not row.startswith("- ")))
    print(f"coverage: {len(data)} test runs merged, report in {report}")
    if failures:
        print("coverage: FAIL: " + ", ".join(failures))
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
