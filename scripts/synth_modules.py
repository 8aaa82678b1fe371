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
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, as_completed, wait
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PLATFORM = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7"
CELL_GROUPS = ["AO", "OA", "SIMPLE", "INVBUF"]
# Cell-less nets timed per module, the most loaded first
WIRE_PATHS = 64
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


def read_instances(path, headers):
    """Child instances of one module as instance name to node name."""
    instances = {}
    current = None
    for line in path.read_text().splitlines():
        line = line.strip()
        cell = re.match(r"cell \\(fd_\w+) \\?(\S+)", line)
        if cell:
            current = [cell.group(1), {}, cell.group(2)]
            continue
        parameter = re.match(r"parameter (?:signed )?\\(\w+) (\S+)", line)
        if parameter and current is not None:
            if parameter.group(1) in headers.get(current[0], []):
                current[1][parameter.group(1)] = sv_value(parameter.group(2))
        elif line == "end" and current is not None:
            instances[current[2]] = node_name(current[0], tuple(sorted(current[1].items())))
            current = None
    return instances


def read_loads(path):
    """Pin loads of one module as port name to capacitance."""
    loads = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[0] == "load":
            loads[fields[1]] = float(fields[2])
        elif fields:
            raise ValueError(f"unparsed line in {path}: {line}")
    return loads


def netlist_ports(path):
    """Port names of a flat Verilog netlist."""
    ports = []
    for match in re.finditer(r"^\s*(?:input|output)\s+(?:\[[^\]]*\]\s*)?\\?(\S+?)\s*;", path.read_text(), flags=re.M):
        ports.append(match.group(1))
    return ports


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
        self.nodes = {}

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

    def source_stamp(self, module):
        """Hash of the file that defines a module and of the packages it names."""
        if not hasattr(self, "texts"):
            self.texts = {path.stem: path.read_text() for path in self.files}
        texts = self.texts
        own = next((stem for stem, text in texts.items()
                    if re.search(rf"^\s*module\s+{module}\b", text, flags=re.M)), None)
        if own is None:
            return ""
        digest = hashlib.sha1(texts[own].encode())
        for package in sorted(set(re.findall(r"\b(\w+_pkg)::", texts[own]))):
            digest.update(texts.get(package, "").encode())
        return digest.hexdigest()

    def read_module(self, name, module, overrides):
        folder = self.build / "modules" / name
        folder.mkdir(parents=True, exist_ok=True)
        self.settings(folder, module, overrides)
        (folder / "node.json").write_text(json.dumps({"module": module, "overrides": overrides,
                                                       "folder": str(folder)}))
        # The hierarchy read is kept for a restart only while the module's
        # own file and the packages are unchanged
        stamp = self.source_stamp(module)
        if not (folder / "read.stamp").exists() or (folder / "read.stamp").read_text() != stamp:
            (folder / "children.il").unlink(missing_ok=True)
        if not (folder / "children.il").exists():
            status = self.yosys(folder, module, True, self.args.read_memory, self.args.timeout)
            (folder / "read.stamp").write_text(stamp)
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
        # A timed result stands for a restart only while the sources of the
        # module and of every module below it, and the timing scripts, are
        # unchanged
        flow_text = "".join((ROOT / "syn" / name).read_text()
                            for name in ("synth_module.tcl", "sta_module.tcl", "constraint.sdc"))
        for name in order:
            digest = hashlib.sha1((flow_text + self.source_stamp(nodes[name]["module"])
                                   + json.dumps(nodes[name]["overrides"])).encode())
            for child in sorted(edges[name]):
                digest.update(nodes[child]["tree_stamp"].encode())
            nodes[name]["tree_stamp"] = digest.hexdigest()
        return nodes

    def timed(self, node):
        """Whether a restart can keep the module's earlier result."""
        folder = Path(node["folder"])
        return ((folder / "status").exists() and (folder / "timed.stamp").exists()
                and (folder / "status").read_text(errors="replace").startswith("ok")
                and (folder / "timed.stamp").read_text() == node["tree_stamp"])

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
        for name, node in nodes.items():
            for other in node.get("represents", []):
                nodes[other]["representative"] = name
        for node in nodes.values():
            node["synthesized"] = "represents" in node
            node["weight"] = sum(nodes[name]["instances"] for name in node.get("represents", []))

    def synthesize(self, name, node, memory_gb, timeout):
        folder = Path(node["folder"])
        started = time.time()
        stale_files = ["status", "timed.stamp", "paths.txt", "timing.rpt", "pin_loads.txt", "cell_loads.txt", "loads.txt"]
        if not self.args.sta_only:
            stale_files.append("stat.txt")
        for stale in stale_files:
            (folder / stale).unlink(missing_ok=True)
        if self.args.sta_only and (folder / "timing.v").exists():
            status = 0
        else:
            status = self.yosys(folder, node["module"], False, memory_gb, timeout)
        unloaded = []
        if status == 0 and not (folder / "children.json").exists():
            unloaded = ["no child map"]
            shutil.copyfile(folder / "timing.v", folder / "timing_loaded.v")
            (folder / "pin_loads.txt").write_text("")
        elif status == 0:
            unloaded = self.pin_loads(folder, node)
        if status == 0:
            env = {"DESIGN_NAME": node["module"], "SYNTH_NETLIST": str(folder / "timing_loaded.v"),
                   "SYNTH_PIN_LOADS": str(folder / "pin_loads.txt"),
                   "SYNTH_LIBS": " ".join(map(str, self.libs + self.macro_libs)),
                   "SYNTH_LEFS": " ".join(map(str, self.lefs)), "SYNTH_OUT": str(folder)}
            command = [self.args.openroad, "-no_splash", "-exit", str(ROOT / "syn" / "sta_module.tcl")]
            status = self.run(command, folder / "sta.log", memory_gb, min(timeout, self.args.buffer_timeout),
                              dict(env, SYNTH_BUFFER="1"))
            buffered = status == 0
            if status == "timeout":
                status = self.run(command, folder / "sta.log", memory_gb, timeout, dict(env, SYNTH_BUFFER="0"))
            step = "sta"
            if status == 0:
                self.name_pins(folder)
            if status == 0 and (folder / "children.json").exists():
                unfound = self.write_loads(folder, node)
                if unfound:
                    unloaded.append(f"{unfound} inputs unfound")
        else:
            step = "yosys"
            buffered = False
        result = ("ok" if buffered else "ok unbuffered") if status == 0 else f"{step} failed ({status})"
        if status == 0 and unloaded:
            result += " without child loads (" + ", ".join(sorted(unloaded)) + ")"
        (folder / "status").write_text(f"{result}\n{time.time() - started:.0f}\n")
        (folder / "timed.stamp").write_text(node["tree_stamp"])
        return result

    def child_pins(self, folder, module):
        """Every child input pin bit of one module with its net bit and load,
        the module's own port bits, and the children without a load file."""
        data = json.loads((folder / "children.json").read_text())["modules"][module]
        instances = read_instances(folder / "children.il", self.headers)
        own = {}
        for name, port in data["ports"].items():
            offset = data["netnames"].get(name, {}).get("offset", 0)
            for index, bit in enumerate(port["bits"]):
                if isinstance(bit, int):
                    text = name if len(port["bits"]) == 1 else f"{name}[{index + offset}]"
                    own.setdefault(bit, []).append((text, port["direction"]))
        pins = {}
        unloaded = set()
        load_files = {}
        for cell_name, cell in data["cells"].items():
            node = self.nodes.get(instances.get(cell_name, ""))
            if node is None:
                unloaded.add(cell_name)
                continue
            node = self.nodes[node.get("representative", instances[cell_name])]
            loads_file = Path(node["folder"]) / "loads.txt"
            if not loads_file.exists():
                unloaded.add(node["module"])
                continue
            if loads_file not in load_files:
                load_files[loads_file] = read_loads(loads_file)
            loads = load_files[loads_file]
            for port, bits in cell["connections"].items():
                if cell.get("port_directions", {}).get(port) != "input":
                    continue
                for index, bit in enumerate(bits):
                    pin = port if len(bits) == 1 else f"{port}[{index}]"
                    if isinstance(bit, int) and pin in loads:
                        pins.setdefault(bit, []).append((f"{cell_name}.{pin}", loads[pin]))
        return own, pins, unloaded

    def pin_loads(self, folder, node):
        """One output port per child input pin, buffered from the net that
        drives the pin in the timing netlist and loaded by the child's own
        cells on that pin, so every pin is an endpoint behind its own load."""
        own, pins, unloaded = self.child_pins(folder, node["module"])
        kept = set(netlist_ports(folder / "timing.v"))
        drivers = self.child_outputs(folder, node["module"])
        for bit, names in own.items():
            for name, direction in names:
                if direction == "input" and name not in ("clk", "rst_n"):
                    drivers.setdefault(bit, name)
        names = []
        declarations = []
        loads = []
        wires = []
        for bit, bit_pins in sorted(pins.items()):
            candidates = [name for name, _ in bit_pins] + [name for name, _ in own.get(bit, [])]
            target = next((name for name in candidates if name in kept), None)
            if target is None:
                if bit in drivers:
                    wires += [(load, pin, drivers[bit]) for pin, load in bit_pins]
                continue
            for pin, load in bit_pins:
                number = len(loads)
                names.append(f"synth_pin_{number}")
                declarations.append(f"  output synth_pin_{number};\n"
                                    f"  BUFx2_ASAP7_75t_R synth_pin_buffer_{number} "
                                    f"(.A(\\{target} ), .Y(synth_pin_{number}));\n")
                loads.append(f"port synth_pin_{number} {load:.4f} {pin}\n")
        # A net that only joins a child output or a module input to child
        # pins has no cell, so the timing netlist drops it. Its path is the
        # same on every such bit (an input port, the pin buffer and the pin's
        # load), and its slack falls as the load grows, so the most loaded
        # bits stand for all of them behind an input port of their own.
        wires.sort(key=lambda wire: (-wire[0], wire[1]))
        for count, (load, pin, driver) in enumerate(wires[:WIRE_PATHS]):
            number = len(loads)
            names += [f"synth_wire_{count}", f"synth_pin_{number}"]
            declarations.append(f"  input synth_wire_{count};\n"
                                f"  output synth_pin_{number};\n"
                                f"  BUFx2_ASAP7_75t_R synth_pin_buffer_{number} "
                                f"(.A(synth_wire_{count}), .Y(synth_pin_{number}));\n")
            loads.append(f"port synth_pin_{number} {load:.4f} {pin}\n"
                         f"wire synth_wire_{count} 0 {driver}\n")
        text = (folder / "timing.v").read_text()
        header = text.index(");", text.index("module "))
        end = text.rindex("endmodule")
        separator = "" if text[:header].rstrip().endswith("(") or not names else ", "
        text = (text[:header] + separator + ", ".join(names) + text[header:end]
                + "".join(declarations) + text[end:])
        (folder / "timing_loaded.v").write_text(text)
        (folder / "pin_loads.txt").write_text("".join(loads))
        return sorted(unloaded)

    def child_outputs(self, folder, module):
        """Net bits driven by a child output pin, with the pin's name."""
        data = json.loads((folder / "children.json").read_text())["modules"][module]
        drivers = {}
        for cell_name, cell in data["cells"].items():
            for port, bits in cell["connections"].items():
                if cell.get("port_directions", {}).get(port) != "output":
                    continue
                for index, bit in enumerate(bits):
                    if isinstance(bit, int):
                        drivers.setdefault(bit, f"{cell_name}.{port}" if len(bits) == 1 else f"{cell_name}.{port}[{index}]")
        return drivers

    def name_pins(self, folder):
        """Child pin names for the added ports in the path summary."""
        names = {}
        for line in (folder / "pin_loads.txt").read_text().splitlines():
            fields = line.split()
            names[fields[1]] = fields[3]
        paths = folder / "paths.txt"
        lines = []
        for line in paths.read_text().splitlines():
            fields = line.split()
            if fields[:1] == ["path"] and len(fields) == 4:
                fields = fields[:2] + [names.get(field, field) for field in fields[2:]]
            lines.append(" ".join(fields))
        paths.write_text("".join(f"{line}\n" for line in lines))

    def write_loads(self, folder, node):
        """Input loads of one module for its parents: its own cells plus the
        children's pins on the same net."""
        own, pins, _ = self.child_pins(folder, node["module"])
        cell_loads = {}
        for line in (folder / "cell_loads.txt").read_text().splitlines():
            fields = line.split()
            if len(fields) == 3 and fields[0] == "load":
                cell_loads[fields[1]] = float(fields[2])
        lines = []
        for bit, names in own.items():
            for name, direction in names:
                if direction == "input" and name not in ("clk", "rst_n"):
                    load = cell_loads.get(name, 0.0) + sum(load for _, load in pins.get(bit, []))
                    lines.append(f"load {name} {load:.4f}")
        (folder / "loads.txt").write_text("".join(f"{line}\n" for line in lines))
        return (folder / "cell_loads.txt").read_text().count("unfound ")

    def synthesize_all(self, nodes):
        todo = [name for name, node in nodes.items() if node["synthesized"] and not node["unread"]
                and not (self.args.resume and self.timed(node))]
        todo.sort(key=lambda name: (nodes[name]["depth"], name))
        if self.args.only:
            only = self.args.only.split(",")
            todo = [name for name in todo if nodes[name]["module"] in only]
            todo.sort(key=lambda name: only.index(nodes[name]["module"]))
        # A parent starts once its children in the list are done, because its
        # timing run reads their pin loads.
        retry = []
        pending = list(todo)
        running = {}
        with ThreadPoolExecutor(max_workers=self.args.jobs) as pool:
            while pending or running:
                busy = set(pending) | set(running.values())
                for name in list(pending):
                    if len(running) >= self.args.jobs:
                        break
                    children = {nodes[child].get("representative", child) for child in nodes[name]["children"]}
                    if children & busy:
                        continue
                    pending.remove(name)
                    future = pool.submit(self.synthesize, name, nodes[name], self.args.memory,
                                         self.args.first_timeout)
                    running[future] = name
                if not running:
                    sys.exit("synth: no module is ready, the hierarchy has a loop")
                finished, _ = wait(running, return_when=FIRST_COMPLETED)
                for future in finished:
                    name = running.pop(future)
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
    parser.add_argument("--memory", type=float, default=5.0, help="GiB per parallel job")
    parser.add_argument("--big-memory", type=float, default=10.0, help="GiB for a module run alone")
    parser.add_argument("--read-memory", type=float, default=8.0, help="GiB per module read")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per step")
    parser.add_argument("--max-sets", type=int, default=24, help="parameter sets synthesized exactly")
    parser.add_argument("--samples", type=int, default=8, help="samples of the remaining sets")
    parser.add_argument("--buffer-timeout", type=int, default=600, help="seconds for gain buffering")
    parser.add_argument("--first-timeout", type=int, default=900, help="seconds per step in parallel")
    parser.add_argument("--only", default="", help="comma-separated modules to synthesize, in this order")
    parser.add_argument("--sta-only", action="store_true", help="time the netlists already written")
    parser.add_argument("--resume", action="store_true", help="skip modules already timed on unchanged sources")
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--openroad", default="openroad")
    args = parser.parse_args()

    flow = Flow(args)
    flow.prepare()
    plan = flow.build / "plan.json"
    nodes = flow.discover(args.top)
    flow.choose(nodes)
    flow.nodes = nodes
    used = instantiated(flow.files) | {args.top}
    plan.write_text(json.dumps({"lanes": args.lanes, "top": args.top,
                                "modules": sorted(name for name in flow.headers if name in used),
                                "unused": sorted(name for name in flow.headers if name not in used),
                                "nodes": nodes}, indent=1))
    flow.synthesize_all(nodes)


if __name__ == "__main__":
    main()
