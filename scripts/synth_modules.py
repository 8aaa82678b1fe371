#!/usr/bin/env python3
"""Hierarchical synthesis and timing of the slice, one module per parameter set."""

import argparse
import gzip
import hashlib
import json
import os
import re
import resource
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PLATFORM = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7"
CELL_GROUPS = ["AO", "OA", "SIMPLE", "INVBUF"]
SEQ_LIB = "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
MACROS = ["fakeregfile_128x64", "fakeregfile_64x64", "fakeregfile_32x46",
          "fakeram7_256x256", "fakeram7_64x256", "fakeram7_128x64", "fakeram7_2048x39"]
DONT_USE = ["*x1p*_ASAP7*", "*xp*_ASAP7*", "SDF*", "ICG*"]
GIB = 1 << 30


def read_file_list(path):
    files = []
    tokens = Path(path).read_text().split()
    index = 0
    while index < len(tokens):
        if tokens[index] == "-f":
            files += read_file_list(ROOT / tokens[index + 1])
            index += 2
        else:
            files.append(ROOT / tokens[index])
            index += 1
    return files


def module_headers(files):
    """Module names and the parameters each one lets a parent override."""
    headers = {}
    for path in files:
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", path.read_text(), flags=re.S)
        for match in re.finditer(r"\bmodule\s+(\w+)(.*?)\);", text, flags=re.S):
            names = re.findall(r"\bparameter\b[^=;]*?\b(\w+)\s*(?:\[[^\]]*\]\s*)*=", match.group(2))
            headers[match.group(1)] = names
    return headers


def instantiated(files):
    """Module names that some file instantiates."""
    names = set()
    for path in files:
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", path.read_text(), flags=re.S)
        text = re.sub(r"\b(?:end)?module\s+\w+", "", text)
        names.update(re.findall(r"\b(fd_\w+)\s*(?:#\s*\(|\w+\s*\()", text))
    return names


def sv_value(value):
    """RTLIL parameter value as a SystemVerilog literal."""
    sized = re.fullmatch(r"(\d+)'([01xz]+)", value)
    if sized:
        return f"{sized.group(1)}'b{sized.group(2)}"
    return value


def read_children(path, headers):
    """Child instances of one module as (module, overrides) pairs."""
    children = []
    current = None
    for line in path.read_text().splitlines():
        line = line.strip()
        cell = re.match(r"cell \\(fd_\w+) (\S+)", line)
        if cell:
            current = [cell.group(1), {}]
            children.append(current)
            continue
        parameter = re.match(r"parameter (?:signed )?\\(\w+) (\S+)", line)
        if parameter and current is not None:
            if parameter.group(1) in headers.get(current[0], []):
                current[1][parameter.group(1)] = sv_value(parameter.group(2))
        elif line == "end":
            current = None
    return [(name, tuple(sorted(overrides.items()))) for name, overrides in children]


def group_memory(group):
    """Resident bytes of every process in one process group."""
    total = 0
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
            if int(fields[2]) == group:
                total += int(fields[21]) * resource.getpagesize()
        except (OSError, IndexError, ValueError):
            continue
    return total


def node_name(module, overrides):
    if not overrides:
        return module
    digest = hashlib.sha1(repr(overrides).encode()).hexdigest()[:8]
    return f"{module}__{digest}"


class Flow:
    def __init__(self, args):
        self.args = args
        self.build = Path(args.build).resolve()
        self.lanes = args.lanes
        self.files = read_file_list(ROOT / "rtl" / "fd_slice.f")
        self.headers = module_headers(self.files)
        self.libs = []
        self.macro_libs = []
        self.lefs = []

    def prepare(self):
        lib_dir = self.build / "lib"
        lib_dir.mkdir(parents=True, exist_ok=True)
        for group in CELL_GROUPS:
            source = next((PLATFORM / "lib" / "NLDM").glob(f"asap7sc7p5t_{group}_RVT_SS_nldm_*.lib.gz"))
            target = lib_dir / f"{group}_SS.lib"
            if not target.exists():
                with gzip.open(source, "rb") as packed, open(target, "wb") as plain:
                    shutil.copyfileobj(packed, plain)
            self.libs.append(target)
        self.libs.append(PLATFORM / "lib" / "NLDM" / SEQ_LIB)
        self.macro_libs = [PLATFORM / "lib" / "NLDM" / f"{macro}.lib" for macro in MACROS]
        self.lefs = [PLATFORM / "lef" / "asap7_tech_1x_201209.lef",
                     PLATFORM / "lef" / "asap7sc7p5t_28_R_1x_220121a.lef"]
        self.lefs += [PLATFORM / "lef" / f"{macro}.lef" for macro in MACROS]
        for path in self.libs + self.macro_libs + self.lefs:
            if not path.exists():
                sys.exit(f"synth: missing {path}")
        file_list = self.build / "slice.f"
        file_list.write_text("".join(f"{path}\n" for path in self.files))
        self.file_list = file_list

    def settings(self, folder, module, overrides):
        slang_args = [f"-G {name}={value}" for name, value in overrides]
        slang_args += [f"--blackboxed-module {other}" for other in sorted(self.headers) if other != module]
        text = (f"set slang_args {{{' '.join(slang_args)}}}\n"
                f"set cell_libs {{{' '.join(map(str, self.libs))}}}\n"
                f"set macro_libs {{{' '.join(map(str, self.macro_libs))}}}\n"
                f"set dont_use {{{' '.join(DONT_USE)}}}\n")
        (folder / "settings.tcl").write_text(text)

    def run(self, command, log, memory_gb, timeout, env=None):
        """Run one tool in its own process group, stopped past its memory or time."""
        environment = dict(os.environ, TMPDIR="/tmp", TERM=os.environ.get("TERM") or "xterm")
        environment.update(env or {})
        started = time.time()
        with open(log, "w") as output:
            process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT,
                                       cwd=ROOT, env=environment, start_new_session=True)
            while True:
                try:
                    return process.wait(timeout=5)
                except subprocess.TimeoutExpired:
                    pass
                if time.time() - started > timeout:
                    verdict = "timeout"
                elif group_memory(process.pid) > memory_gb * GIB:
                    verdict = f"over {memory_gb:g} GB"
                else:
                    continue
                os.killpg(process.pid, 9)
                process.wait()
                return verdict

    def yosys(self, folder, module, children_only, memory_gb, timeout):
        command = [self.args.yosys, "-q", "-l", str(folder / "yosys.log"), "-c",
                   str(ROOT / "syn" / "synth_module.tcl"), "--", str(self.lanes),
                   str(self.file_list), module, str(folder), str(folder / "settings.tcl")]
        if children_only:
            command.append("children")
        return self.run(command, folder / "yosys.out", memory_gb, timeout)

    def node(self, name):
        return json.loads((self.build / "modules" / name / "node.json").read_text())

    def read_module(self, name, module, overrides):
        folder = self.build / "modules" / name
        folder.mkdir(parents=True, exist_ok=True)
        self.settings(folder, module, overrides)
        (folder / "node.json").write_text(json.dumps({"module": module, "overrides": overrides,
                                                       "folder": str(folder)}))
        if not (folder / "children.il").exists():
            status = self.yosys(folder, module, True, self.args.read_memory, self.args.timeout)
            if status != 0:
                # The module and everything below it stay without a result,
                # which the report counts as a failure
                (folder / "children.il").unlink(missing_ok=True)
                (folder / "status").write_text(f"read failed ({status})\n0\n")
                print(f"synth: cannot read {name} ({status}), see {folder}/yosys.log", flush=True)
                return None
        return read_children(folder / "children.il", self.headers)

    def discover(self, top):
        """Every distinct module and parameter set under top, with its instance count."""
        nodes = {node_name(top, ()): None}
        edges = {}
        unread = set()
        wave = {node_name(top, ()): (top, ())}
        with ThreadPoolExecutor(max_workers=self.args.jobs) as pool:
            while wave:
                futures = {pool.submit(self.read_module, name, *key): name for name, key in wave.items()}
                wave = {}
                for future in as_completed(futures):
                    name = futures[future]
                    children = future.result()
                    edges[name] = {}
                    if children is None:
                        unread.add(name)
                        children = []
                    for child in children:
                        child_name = node_name(*child)
                        edges[name][child_name] = edges[name].get(child_name, 0) + 1
                        if child_name not in nodes and child_name not in wave:
                            wave[child_name] = child
                    print(f"synth: read {name}, {len(children)} children", flush=True)
                for child_name, child in wave.items():
                    nodes[child_name] = None
            nodes = {name: self.node(name) for name in edges}
        order = []
        seen = set()

        def visit(name):
            if name in seen:
                return
            seen.add(name)
            for child in edges[name]:
                visit(child)
            order.append(name)
        visit(node_name(top, ()))
        counts = {name: 0 for name in nodes}
        counts[node_name(top, ())] = 1
        for name in reversed(order):
            for child, number in edges[name].items():
                counts[child] += counts[name] * number
        depth = {}
        for name in order:
            depth[name] = 1 + max((depth[child] for child in edges[name]), default=0)
        for name, node in nodes.items():
            node.update(instances=counts[name], depth=depth[name], children=edges[name],
                        unread=name in unread)
        return nodes

    def choose(self, nodes):
        """Past max_sets parameter sets (constant twiddles), the sets with the
        most instances are synthesized and the rest are sampled."""
        families = {}
        for name, node in nodes.items():
            families.setdefault(node["module"], []).append(name)
        for module, names in families.items():
            names.sort(key=lambda name: (-nodes[name]["instances"], name))
            exact = names[:self.args.max_sets]
            rest = names[self.args.max_sets:]
            for name in exact:
                nodes[name]["represents"] = [name]
            if not rest:
                continue
            step = len(rest) / self.args.samples
            chosen = [rest[int(index * step)] for index in range(self.args.samples)]
            for name in chosen:
                nodes[name]["represents"] = []
            for index, name in enumerate(rest):
                nodes[chosen[min(int(index / step), len(chosen) - 1)]]["represents"].append(name)
        for node in nodes.values():
            node["synthesized"] = "represents" in node
            node["weight"] = sum(nodes[name]["instances"] for name in node.get("represents", []))

    def synthesize(self, name, node, memory_gb, timeout):
        folder = Path(node["folder"])
        started = time.time()
        stale_files = ["status", "paths.txt", "timing.rpt"]
        if not self.args.sta_only:
            stale_files.append("stat.txt")
        for stale in stale_files:
            (folder / stale).unlink(missing_ok=True)
        if self.args.sta_only and (folder / "timing.v").exists():
            status = 0
        else:
            status = self.yosys(folder, node["module"], False, memory_gb, timeout)
        if status == 0:
            env = {"DESIGN_NAME": node["module"], "SYNTH_NETLIST": str(folder / "timing.v"),
                   "SYNTH_LIBS": " ".join(map(str, self.libs + self.macro_libs)),
                   "SYNTH_LEFS": " ".join(map(str, self.lefs)), "SYNTH_OUT": str(folder)}
            command = [self.args.openroad, "-no_splash", "-exit", str(ROOT / "syn" / "sta_module.tcl")]
            status = self.run(command, folder / "sta.log", memory_gb, min(timeout, self.args.buffer_timeout),
                              dict(env, SYNTH_BUFFER="1"))
            buffered = status == 0
            if status == "timeout":
                status = self.run(command, folder / "sta.log", memory_gb, timeout, dict(env, SYNTH_BUFFER="0"))
            step = "sta"
        else:
            step = "yosys"
            buffered = False
        result = ("ok" if buffered else "ok unbuffered") if status == 0 else f"{step} failed ({status})"
        (folder / "status").write_text(f"{result}\n{time.time() - started:.0f}\n")
        return result

    def synthesize_all(self, nodes):
        todo = [name for name, node in nodes.items() if node["synthesized"] and not node["unread"]
                and not (self.args.resume and (Path(node["folder"]) / "status").read_text(errors="replace").startswith("ok")
                         if (Path(node["folder"]) / "status").exists() else False)]
        todo.sort(key=lambda name: (nodes[name]["depth"], name))
        if self.args.only:
            only = self.args.only.split(",")
            todo = [name for name in todo if nodes[name]["module"] in only]
            todo.sort(key=lambda name: only.index(nodes[name]["module"]))
        retry = []
        with ThreadPoolExecutor(max_workers=self.args.jobs) as pool:
            futures = {pool.submit(self.synthesize, name, nodes[name], self.args.memory,
                                   self.args.first_timeout): name for name in todo}
            for future in as_completed(futures):
                name = futures[future]
                result = future.result()
                print(f"synth: {name} {result}", flush=True)
                if not result.startswith("ok"):
                    retry.append(name)
        for name in sorted(retry, key=lambda name: (nodes[name]["depth"], name)):
            result = self.synthesize(name, nodes[name], self.args.big_memory, self.args.timeout)
            print(f"synth: {name} {result} (alone)", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=128)
    parser.add_argument("--top", default="fd_slice")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--memory", type=float, default=3.0, help="GiB per parallel job")
    parser.add_argument("--big-memory", type=float, default=10.0, help="GiB for a module run alone")
    parser.add_argument("--read-memory", type=float, default=4.0, help="GiB per module read")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per step")
    parser.add_argument("--max-sets", type=int, default=24, help="parameter sets synthesized exactly")
    parser.add_argument("--samples", type=int, default=8, help="samples of the remaining sets")
    parser.add_argument("--buffer-timeout", type=int, default=600, help="seconds for gain buffering")
    parser.add_argument("--first-timeout", type=int, default=900, help="seconds per step in parallel")
    parser.add_argument("--only", default="", help="comma-separated modules to synthesize, in this order")
    parser.add_argument("--sta-only", action="store_true", help="time the netlists already written")
    parser.add_argument("--resume", action="store_true", help="skip modules already timed")
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--openroad", default="openroad")
    args = parser.parse_args()

    flow = Flow(args)
    flow.prepare()
    plan = flow.build / "plan.json"
    nodes = flow.discover(args.top)
    flow.choose(nodes)
    used = instantiated(flow.files) | {args.top}
    plan.write_text(json.dumps({"lanes": args.lanes, "top": args.top,
                                "modules": sorted(name for name in flow.headers if name in used),
                                "unused": sorted(name for name in flow.headers if name not in used),
                                "nodes": nodes}, indent=1))
    flow.synthesize_all(nodes)


if __name__ == "__main__":
    main()
