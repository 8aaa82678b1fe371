#!/usr/bin/env python3
"""Layout table from the OpenROAD flow's reports, one row per laid-out module.

Usage: pnr_report.py BUILD_DIR RUN [RUN ...] [--unlaid RUN ...]
Each RUN is UNIT:MODULE[:NAME=VALUE,...] as in the Makefile's PNR_RUNS.
Runs after --unlaid are modules that must be laid out but are too large for
one run, and each gives a failing row.
Exits non-zero when a report, section or line is missing or cannot be read,
or when a row misses sign-off (unrouted nets, router DRC, negative slack).
"""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot parse {path}: {error}") from error


def metric(data, key, path):
    if key not in data:
        raise ReportError(f"no {key} in {path}")
    value = data[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{key} in {path} is not a number: {value!r}")
    return value


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slack = {}
    unrouted = None
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        corner = re.fullmatch(r"corner (\w+) setup (-?[\d.]+(?:e[-+]?\d+)?) hold (-?[\d.]+(?:e[-+]?\d+)?)", line)
        nets = re.fullmatch(r"unrouted nets (\d+)", line)
        if corner:
            slack[corner.group(1)] = (float(corner.group(2)), float(corner.group(3)))
        elif nets:
            unrouted = int(nets.group(1))
        else:
            raise ReportError(f"cannot parse line in {path}: {line!r}")
    for corner in CORNERS:
        if corner not in slack:
            raise ReportError(f"no corner {corner} in {path}")
        # OpenSTA gives a slack of about 1e30 when no path is constrained
        if max(abs(value) for value in slack[corner]) > 1e9:
            raise ReportError(f"no timed path at corner {corner} in {path}")
    if unrouted is None:
        raise ReportError(f"no unrouted net count in {path}")
    return slack, unrouted


def row(build, name):
    logs = build / name / "logs" / "asap7" / name / "base"
    reports = build / name / "reports" / "asap7" / name / "base"
    final = read_json(logs / "6_report.json")
    route = read_json(logs / "5_2_route.json")
    path = logs / "6_report.json"
    cells = metric(final, "finish__design__instance__count__stdcell", path)
    macros = metric(final, "finish__design__instance__count__macros", path)
    area = metric(final, "finish__design__instance__area", path)
    utilization = metric(final, "finish__design__instance__utilization", path)
    drc = metric(route, "detailedroute__route__drc_errors", logs / "5_2_route.json")
    slack, unrouted = read_corners(reports / "6_corners.rpt")
    passed = unrouted == 0 and drc == 0 and all(min(pair) >= 0 for pair in slack.values())
    cells_text = f"{cells:,}" + (f" + {macros} macros" if macros else "")
    slack_text = " | ".join(f"{slack[corner][0]:+.0f} | {slack[corner][1]:+.0f}" for corner in CORNERS)
    line = (f"| `{name}` | {cells_text} | {area:,.0f} | {100 * utilization:.1f}% | {slack_text} "
            f"| {unrouted} | {drc} | {'pass' if passed else 'fail'} |")
    return line, passed


def nickname(run):
    """The flow's design name for a run, as the layout script forms it."""
    parts = run.split(":")
    if len(parts) < 2 or not parts[1]:
        raise ReportError(f"cannot parse run {run!r}")
    name = parts[1]
    if len(parts) > 2 and parts[2]:
        for param in parts[2].split(","):
            key, _, value = param.partition("=")
            name += f"_{key}{value}"
    return f"{name.lower()}_l8"


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    build = Path(sys.argv[1])
    runs = sys.argv[2:]
    unlaid = []
    if "--unlaid" in runs:
        split = runs.index("--unlaid")
        runs, unlaid = runs[:split], runs[split + 1:]
    header = ("| Module | Cells | Area (um2) | Utilization | WC setup (ps) | WC hold (ps) "
              "| BC setup (ps) | BC hold (ps) | Unrouted nets | Router DRC | Result |")
    print(header)
    print("|---" * (header.count("|") - 1) + "|")
    failed = []
    for run in runs:
        name = run
        try:
            name = nickname(run)
            line, passed = row(build, name)
        except ReportError as error:
            line, passed = f"| `{name}` | report error: {error} |", False
        print(line)
        if not passed:
            failed.append(name)
    for run in unlaid:
        name = run.split(":")[1] if ":" in run else run
        print(f"| `{name}` | not laid out: over 40,000 cells, to be split |")
        failed.append(name)
    total = len(runs) + len(unlaid)
    if failed:
        print(f"pnr: {len(failed)} of {total} failed: {' '.join(failed)}")
        sys.exit(1)
    print(f"pnr: {total} passed")


if __name__ == "__main__":
    main()
