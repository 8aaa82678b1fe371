#!/usr/bin/env python3
"""Layout table from the OpenROAD flow's reports, one row per laid-out module.

Usage: pnr_report.py BUILD_DIR RUN [RUN ...] [--unlaid RUN ...]
Each RUN is UNIT:MODULE[:NAME=VALUE,...] as in the Makefile's PNR_RUNS.
Runs after --unlaid are modules that must be laid out but are too large for
one run, and each gives a failing row.
Exits non-zero when a report, section or line is missing or cannot be read,
or when a row misses sign-off (unrouted nets, router DRC, negative setup,
hold, recovery or removal slack). The worst path of every missed check is
listed below the table.
"""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
NUMBER = r"-?[\d.]+(?:e[-+]?\d+)?"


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
    """Slack per corner and check, worst paths, asynchronous pins and unrouted nets."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slack = {}
    worst = {}
    async_pins = None
    unrouted = None
    corner_line = re.compile(r"corner (\w+)" + "".join(rf" {check} ({NUMBER}|none)" for check in CHECKS))
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        corner = corner_line.fullmatch(line)
        worst_path = re.fullmatch(rf"path (\w+) (\w+) ({NUMBER}) (\S+) (\S+)", line)
        pins = re.fullmatch(r"asynchronous pins (\d+)", line)
        nets = re.fullmatch(r"unrouted nets (\d+)", line)
        if corner:
            slack[corner.group(1)] = {check: None if value == "none" else float(value)
                                      for check, value in zip(CHECKS, corner.groups()[1:])}
        elif worst_path:
            worst[(worst_path.group(1), worst_path.group(2))] = (
                float(worst_path.group(3)), worst_path.group(4), worst_path.group(5))
        elif pins:
            async_pins = int(pins.group(1))
        elif nets:
            unrouted = int(nets.group(1))
        else:
            raise ReportError(f"cannot parse line in {path}: {line!r}")
    if async_pins is None:
        raise ReportError(f"no asynchronous pin count in {path}")
    for corner in CORNERS:
        if corner not in slack:
            raise ReportError(f"no corner {corner} in {path}")
        for check, value in slack[corner].items():
            # A module without a timed asynchronous pin has no recovery or
            # removal check, and any other figure must be there
            if value is None:
                if check in ("recovery", "removal") and async_pins == 0:
                    continue
                raise ReportError(f"no {check} figure at corner {corner} in {path}")
            # OpenSTA gives a slack of about 1e30 when no path is constrained
            if abs(value) > 1e9:
                raise ReportError(f"no timed {check} path at corner {corner} in {path}")
    if unrouted is None:
        raise ReportError(f"no unrouted net count in {path}")
    return slack, worst, unrouted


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
    slack, worst, unrouted = read_corners(reports / "6_corners.rpt")
    missed = [(corner, check) for corner in CORNERS for check in CHECKS
              if slack[corner][check] is not None and slack[corner][check] < 0]
    passed = unrouted == 0 and drc == 0 and not missed
    cells_text = f"{cells:,}" + (f" + {macros} macros" if macros else "")
    slack_text = " | ".join("none" if slack[corner][check] is None else f"{slack[corner][check]:+.0f}"
                            for corner in CORNERS for check in CHECKS)
    line = (f"| `{name}` | {cells_text} | {area:,.0f} | {100 * utilization:.1f}% | {slack_text} "
            f"| {unrouted} | {drc} | {'pass' if passed else 'fail'} |")
    misses = []
    for corner, check in missed:
        if (corner, check) not in worst:
            raise ReportError(f"no worst {check} path at corner {corner} in {reports / '6_corners.rpt'}")
        figure, start, end = worst[(corner, check)]
        misses.append(f"{name}: {corner} {check} {figure:+.0f} ps from {start} to {end}")
    return line, passed, misses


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
    slack_header = " | ".join(f"{corner} {check} (ps)" for corner in CORNERS for check in CHECKS)
    header = (f"| Module | Cells | Area (um2) | Utilization | {slack_header} "
              "| Unrouted nets | Router DRC | Result |")
    print(header)
    print("|---" * (header.count("|") - 1) + "|")
    failed = []
    misses = []
    for run in runs:
        name = run
        try:
            name = nickname(run)
            line, passed, row_misses = row(build, name)
            misses += row_misses
        except ReportError as error:
            line, passed = f"| `{name}` | report error: {error} |", False
        print(line)
        if not passed:
            failed.append(name)
    for run in unlaid:
        name = run.split(":")[1] if ":" in run else run
        print(f"| `{name}` | not laid out: over 40,000 cells, to be split |")
        failed.append(name)
    if misses:
        print()
        print("Worst path of each missed check:")
        print()
        for miss in misses:
            print(f"- {miss}")
        print()
    total = len(runs) + len(unlaid)
    if failed:
        print(f"pnr: {len(failed)} of {total} failed: {' '.join(failed)}")
        sys.exit(1)
    print(f"pnr: {total} passed")


if __name__ == "__main__":
    main()
