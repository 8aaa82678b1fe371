#!/usr/bin/env python3
"""Cells of the slice at LANES = 8 against the layout runs that hold them."""

import argparse
import json
import re
import resource
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from synth_modules import ROOT, Flow

TOP = "fd_slice"


def literal(text):
    """Integer and width of a parameter value, width None when unsized."""
    text = text.strip().replace("_", "")
    sized = re.fullmatch(r"(\d+)'(s?)([bdh])([0-9a-fA-F]+)", text)
    if sized:
        base = {"b": 2, "d": 10, "h": 16}[sized.group(3)]
        return int(sized.group(4), base), int(sized.group(1))
    if re.fullmatch(r"-?\d+", text):
        return int(text), None
    return None


def same(first, second):
    if first is None or second is None:
        return False
    width = first[1] or second[1]
    if width is None:
        return first[0] == second[0]
    return first[0] % (1 << width) == second[0] % (1 << width)


def defaults(files):
    """Literal default of every module parameter, None for an expression."""
    values = {}
    for path in files:
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", path.read_text(), flags=re.S)
        for match in re.finditer(r"\bmodule\s+(\w+)\s*(?:import[^;]*;\s*)*#\s*\((.*?)\)\s*\(", text, flags=re.S):
            module = values.setdefault(match.group(1), {})
            for name, value in re.findall(r"\bparameter\b[^=,;]*?\b(\w+)\s*=\s*([^,]+)", match.group(2)):
                module[name] = literal(value)
    return values


def matches(run, node, module_defaults):
    """A run lays out a node when the module and every parameter agree."""
    if run["module"] != node["module"]:
        return False
    given = dict(node["overrides"])
    for name in set(given) | set(run["params"]):
        mine = literal(run["params"][name]) if name in run["params"] else module_defaults.get(name)
        theirs = literal(given[name]) if name in given else module_defaults.get(name)
        if not same(mine, theirs):
            return False
    return True


def own_cells(build, lib_dir, name, node, headers, memory_kb):
    """Cells of one module with its fd_ children as black boxes."""
    folder = build / "cells" / name
    folder.mkdir(parents=True, exist_ok=True)
    result = folder / "own.json"
    if result.exists():
        return json.loads(result.read_text())
    black_boxes = sorted(other for other in headers if other != node["module"])
    overrides = [f"{key}={value}" for key, value in node["overrides"]]
    command = ["yosys", "-q", "-l", str(folder / "yosys.log"), "-c", str(ROOT / "syn" / "gates.tcl"), "--",
               "8", node["module"], str(folder), str(lib_dir)] + black_boxes + overrides

    def limit():
        resource.setrlimit(resource.RLIMIT_AS, (memory_kb * 1024, memory_kb * 1024))
    with open(folder / "yosys.out", "w") as output:
        status = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT, cwd=ROOT,
                                preexec_fn=limit).returncode
    stats = list(folder.glob("*.stat.json"))
    if status != 0 or len(stats) != 1:
        raise RuntimeError(f"synthesis of {name} failed, see {folder}/yosys.log")
    design = json.loads(stats[0].read_text())["design"]
    types = design["num_cells_by_type"]
    children = sum(count for cell, count in types.items() if cell.lstrip("\\").startswith("fd_"))
    # A child whose outputs reach nothing is removed from the netlist but
    # still counted in the hierarchy, so the table names the difference
    cells = {"cells": design["num_cells"] - children, "area": design.get("area", 0.0),
             "removed": sum(node["children"].values()) - children}
    result.write_text(json.dumps(cells))
    return cells


def label(node):
    params = ",".join(f"{key}={literal(value)[0] if literal(value) else value}" for key, value in node["overrides"])
    return f"{node['module']}:{params}" if params else node["module"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build")
    parser.add_argument("lib_dir")
    parser.add_argument("runs", nargs="+", help="UNIT:MODULE[:NAME=VALUE,...], as in PNR_RUNS")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--memory-kb", type=int, default=4000000)
    args = parser.parse_args()

    build = Path(args.build).resolve()
    flow = Flow(argparse.Namespace(build=str(build / "hierarchy"), lanes=8, jobs=args.jobs, read_memory=3.0,
                                   timeout=1800, yosys="yosys"))
    flow.prepare()
    nodes = flow.discover(TOP)
    unread = sorted(name for name, node in nodes.items() if node["unread"])
    if unread:
        sys.exit(f"cells: cannot read {', '.join(unread)}")
    module_defaults = defaults(flow.files)

    runs = []
    for text in args.runs:
        fields = text.split(":")
        params = dict(item.split("=", 1) for item in fields[2].split(",")) if len(fields) > 2 else {}
        runs.append({"text": text, "unit": fields[0], "module": fields[1], "params": params})

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {name: pool.submit(own_cells, build, Path(args.lib_dir), name, node, flow.headers,
                                     args.memory_kb) for name, node in nodes.items()}
        for name, node in nodes.items():
            node.update(futures[name].result())

    # Instances outside every run, per unit, from the top down
    order = sorted(nodes, key=lambda name: -nodes[name]["depth"])
    laid = {name: [run["text"] for run in runs if matches(run, node, module_defaults.get(node["module"], {}))]
            for name, node in nodes.items()}
    # A run of the same module at other parameters stands for a node that no
    # run lays out as it is, when the run is
    # of its own unit, and is listed apart
    def standing(name, unit):
        return not laid[name] and any(run["module"] == nodes[name]["module"] and run["unit"] == unit
                                      for run in runs)

    unlaid = {name: {} for name in nodes}
    unlaid[TOP] = {} if laid[TOP] else {TOP: 1}
    for name in order:
        for child, number in nodes[name]["children"].items():
            if laid[child]:
                continue
            for unit, count in unlaid[name].items():
                if standing(name, unit):
                    continue
                unit = child if name == TOP else unit
                unlaid[child][unit] = unlaid[child].get(unit, 0) + count * number

    subtree = {}
    for name in sorted(nodes, key=lambda name: nodes[name]["depth"]):
        subtree[name] = nodes[name]["cells"] + sum(subtree[child] * number
                                                   for child, number in nodes[name]["children"].items())
    total = subtree[TOP]

    print("# Cells at LANES = 8 in layout runs\n")
    print("| Run | Instances | Cells each | Cells |")
    print("|---|---:|---:|---:|")
    in_runs = 0
    for run in runs:
        found = [name for name in nodes if run["text"] in laid[name]]
        if not found:
            print(f"| {run['text']} | 0 | no such module in the slice | 0 |")
            continue
        for name in found:
            cells = subtree[name] * nodes[name]["instances"]
            in_runs += cells
            print(f"| {run['text']} | {nodes[name]['instances']} | {subtree[name]:,} | {cells:,} |")
    print(f"\nRuns: {in_runs:,} of the slice's {total:,} cells ({100 * in_runs / total:.1f}%), "
          "counted once per run.\n")

    rows = []
    stand_ins = []
    for name, node in nodes.items():
        for unit, count in unlaid[name].items():
            if standing(name, unit) and count:
                stand_ins.append((unit, -subtree[name] * count, label(node), subtree[name], count))
            elif node["cells"] and count:
                rows.append((unit, -node["cells"] * count, label(node), node["cells"], count))
    rows.sort()
    stand_ins.sort()
    represented = -sum(row[1] for row in stand_ins)
    print("## Modules laid out only at other parameters (cells with children)\n")
    print("| Unit | Module | Cells each | Instances | Cells |")
    print("|---|---|---:|---:|---:|")
    for unit, cells, text, each, count in stand_ins:
        print(f"| {unit} | {text} | {each:,} | {count} | {-cells:,} |")
    print(f"\nLaid out only at other parameters: {represented:,} cells ({100 * represented / total:.1f}%).\n")
    for name, node in sorted(nodes.items()):
        if node.get("removed"):
            print(f"Note: {label(node)} has {node['removed']} child instances that synthesis removed, "
                  "counted here as in the hierarchy.\n")
    outside = -sum(row[1] for row in rows)
    print("## Modules in no run (own cells, fd_ children excluded)\n")
    print("| Unit | Module | Own cells | Instances | Cells |")
    print("|---|---|---:|---:|---:|")
    for unit, cells, text, own, count in rows:
        print(f"| {unit} | {text} | {own:,} | {count} | {-cells:,} |")
    print(f"\nIn no run: {outside:,} cells ({100 * outside / total:.1f}%). In runs as they are: "
          f"{total - outside - represented:,} of {total:,}.")
    return 1 if outside or represented else 0


if __name__ == "__main__":
    sys.exit(main())
