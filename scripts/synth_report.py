#!/usr/bin/env python3
"""Table of cells, area and setup slack of every synthesized module."""

import argparse
import json
import re
import sys
from pathlib import Path


def short_pin(name):
    """Register or port name without the flop pin and suffix."""
    name = re.sub(r"_reg/\w+$", "", name)
    match = re.match(r"(.*?)_[A-Z0-9]+x\d\w*?_ASAP7_75t_R_", name)
    return match.group(1) if match else name


def label(node, name):
    overrides = ", ".join(f"{key}={value}" for key, value in node["overrides"])
    if not overrides:
        return node["module"]
    if len(overrides) > 40:
        return name
    return f"{node['module']} ({overrides})"


def read_stat(path):
    text = path.read_text()
    cells = re.search(r"^\s*(\d+)\s+(?:\S+\s+)?cells$", text, flags=re.M)
    area = re.search(r"Chip area for module '\\\S+': ([0-9.]+)", text)
    children = sum(int(count) for count in re.findall(r"^\s*(\d+)\s+(?:\S+\s+)?fd_\w+$", text, flags=re.M))
    # A module that only connects its children (the FFT's stage chain) has
    # no cell of its own, and Yosys prints no area for it
    if cells and not area and int(cells.group(1)) == children:
        return 0, 0.0
    if not cells or not area:
        raise ValueError(f"no cell count or area in {path}")
    return int(cells.group(1)) - children, float(area.group(1))


def read_paths(path):
    paths = []
    endpoints = None
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields[:1] == ["path"] and len(fields) == 4:
            paths.append((float(fields[1]), short_pin(fields[2]), short_pin(fields[3])))
        elif fields[:1] == ["endpoints"] and len(fields) == 2:
            endpoints = int(fields[1])
        else:
            raise ValueError(f"unparsed line in {path}: {line}")
    if endpoints is None or endpoints != len(paths):
        raise ValueError(f"incomplete {path}")
    return paths


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", help="build folder of the run whose plan sets the rows and weights")
    parser.add_argument("reruns", nargs="*",
                        help="build folders of later runs, whose results replace the first run's")
    parser.add_argument("--output", help="markdown copy of the table")
    parser.add_argument("--failing", help="markdown list of the failing paths")
    args = parser.parse_args()

    plan = json.loads((Path(args.build) / "plan.json").read_text())
    nodes = plan["nodes"]
    # A rerun's result stands for the same module and parameter set, which
    # share one node name across runs
    source = {name: Path(args.build).name for name in nodes}
    for rerun in args.reruns:
        for name, node in json.loads((Path(rerun) / "plan.json").read_text())["nodes"].items():
            if name in nodes and nodes[name]["synthesized"] and (Path(node["folder"]) / "status").exists():
                nodes[name]["folder"] = node["folder"]
                source[name] = Path(rerun).name
    rows = []
    problems = []
    failing = []
    total_cells = 0
    total_area = 0.0
    worst = None
    for name, node in sorted(nodes.items(), key=lambda item: (item[1]["depth"], item[0])):
        if not node["synthesized"]:
            continue
        folder = Path(node["folder"])
        sets = len(node["represents"])
        instances = node["weight"]
        status_file = folder / "status"
        status = status_file.read_text().split("\n")[0] if status_file.exists() else "not run"
        if not status.startswith("ok"):
            problems.append(f"{name}: {status}")
            rows.append([label(node, name), str(instances), "-", "-", status, "-", "-", source[name]])
            continue
        try:
            cells, area = read_stat(folder / "stat.txt")
            paths = read_paths(folder / "paths.txt")
        except (OSError, ValueError) as error:
            problems.append(f"{name}: {error}")
            rows.append([label(node, name), str(instances), "-", "-", "unparsed", "-", "-", source[name]])
            continue
        total_cells += cells * instances
        total_area += area * instances
        if paths:
            slack, start, end = paths[0]
            worst = slack if worst is None else min(worst, slack)
            slack_text = f"{slack:.0f}"
        else:
            start = end = "-"
            slack_text = "no paths"
        text = label(node, name) + (f" [{sets} sets]" if sets > 1 else "")
        if status.startswith("ok unbuffered"):
            text += " (unbuffered)"
        # Timed without the load of some children's pins, so the fanout into
        # them is missing from the slack
        unloaded = re.search(r"without child loads \((.*)\)", status)
        if unloaded:
            text += f" (no load from {unloaded.group(1)})"
            problems.append(f"{name}: timed without the pin loads of {unloaded.group(1)}")
        rows.append([text, str(instances), str(cells), f"{area:.1f}", slack_text, start, end, source[name]])
        violations = [path for path in paths if path[0] < 0]
        if violations:
            failing.append((text, violations))

    header = ["Module", "Instances", "Cells", "Area (um2)", "Worst slack (ps)", "Start", "End", "Run"]
    lines = ["| " + " | ".join(header) + " |", "|" + "---|" * len(header)]
    lines += ["| " + " | ".join(row) + " |" for row in rows]
    lines.append("")
    lines.append(f"Instance-weighted total: {total_cells} cells, {total_area:.0f} um2 "
                 f"of cells and macros, worst setup slack {worst if worst is None else round(worst)} ps "
                 f"at LANES = {plan['lanes']}, 2.99 ns, slow corner.")
    table = "\n".join(lines)
    print(table)
    if args.output:
        Path(args.output).write_text(table + "\n")
    if args.failing:
        report = []
        for text, violations in failing:
            report.append(f"- {text}")
            report += [f"  - {slack:.0f} ps from {start} to {end}" for slack, start, end in violations]
        Path(args.failing).write_text("\n".join(report) + "\n")

    # A module of the file list that no parent reached has no result either
    reached = {node["module"] for node in nodes.values()}
    for module in plan["modules"]:
        if module not in reached:
            problems.append(f"{module}: not reached from {plan['top']}")

    for module in plan["unused"]:
        print(f"synth: {module} is not instantiated anywhere, so it is not synthesized", file=sys.stderr)

    for problem in problems:
        print(f"synth: {problem}", file=sys.stderr)
    if problems:
        sys.exit(f"synth: {len(problems)} of the modules have no timed result")
    if failing:
        sys.exit(f"synth: {len(failing)} modules miss 2.99 ns")


if __name__ == "__main__":
    main()
