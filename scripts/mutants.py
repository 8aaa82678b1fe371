#!/usr/bin/env python3
"""Deliberate test bugs: draw one-line RTL faults once, then run each on a copy.

draw  appends rows to dv/mutants.tsv (lines picked with shuf, fault from OPERATORS)
run   applies each row of the enabled units to a copy of the tree and runs its test
"""
import argparse
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants.tsv"
WAIVERS = "dv/mutant_waivers.tsv"
MAX_WAIVED = 2
HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault applied to a copy of the RTL,",
    "# never to the product, and run against the test named in its last column.",
    "# id\tunit\tclass\tfile\tline\told\tnew\ttest",
]
UNITS = ["ctrl", "frontend", "cdc", "timing", "equalizer", "freq", "framesync", "carrier", "demapper"]
SKIP_FILES = ("fd_twiddle_rom.sv", "fd_trig_rom.sv")
CONTROL_WORDS = re.compile(
    r"valid|state|count|commit|lock|epoch|busy|pending|armed|drop|flag|mark|seq|index|"
    r"enable|freeze|mode|hit|miss|overflow|flush|irq|status|\bif\b|case"
)
SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|localparam|parameter|typedef|input|output|logic|module|import|"
    r"function|endfunction|task|genvar|for\b|\.|assert|cover|bind)"
)

# Fixed fault operators, tried in this order; the first that applies is used
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">>>", ">>"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" >= ", " > "),
    (r" <= (?=[^;]*\?)", " < "),
    (r" > ", " >= "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r"'1\b", "'0"),
    (r"'0\b", "'1"),
]


def unit_files(unit):
    with open(f"rtl/fd_{unit}.f", encoding="utf-8") as handle:
        return [line.strip() for line in handle if line.strip().endswith(".sv")]


def fault(text):
    for pattern, replacement in OPERATORS:
        if pattern == r" <= (?=[^;]*\?)" and not text.lstrip().startswith("assign"):
            continue
        new, count = re.subn(pattern, replacement, text, count=1)
        if count:
            return new
    return None


def candidates():
    rows = {"control": [], "data": []}
    for unit in UNITS:
        for path in unit_files(unit):
            if path.endswith(SKIP_FILES) or "_pkg" in path:
                continue
            with open(path, encoding="utf-8") as handle:
                for number, text in enumerate(handle, start=1):
                    body = text.rstrip("\n")
                    if not body.strip() or SKIP_LINE.match(body) or fault(body) is None:
                        continue
                    kind = "control" if unit == "ctrl" or CONTROL_WORDS.search(body) else "data"
                    rows[kind].append(f"{unit}\t{path}\t{number}")
    return rows


def shuf(lines, count, seed):
    source = f"/tmp/fd_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def read_waivers():
    """Survivors accepted without a test or proof, each with its reason, at most MAX_WAIVED."""
    waivers = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS, encoding="utf-8") as handle:
            for text in handle:
                if text.strip() and not text.startswith("#"):
                    ident, reason = text.rstrip("\n").split("\t", 1)
                    waivers[ident] = reason
    return waivers


def read_table(table=TABLE):
    if not os.path.exists(table):
        return []
    with open(table, encoding="utf-8") as handle:
        return [line.rstrip("\n").split("\t") for line in handle if not line.startswith("#")]


def draw(args):
    rows = read_table()
    taken = {(row[3], row[4]) for row in rows}
    pool = candidates()
    new_rows = []
    for kind in ("control", "data"):
        fresh = [line for line in pool[kind] if tuple(line.split("\t")[1:]) not in taken]
        for line in shuf(fresh, args.count // 2, args.seed):
            unit, path, number = line.split("\t")
            with open(path, encoding="utf-8") as handle:
                text = handle.read().splitlines()[int(number) - 1]
            new_rows.append([unit, kind, path, number, text.strip(), fault(text).strip(), args.tests[unit]])
    with open(TABLE, "w", encoding="utf-8") as handle:
        handle.write("\n".join(HEADER) + "\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
        # Ids of removed rows are never reused
        first = max((int(row[0][1:]) for row in rows), default=0) + 1
        for index, row in enumerate(new_rows, start=first):
            handle.write("\t".join([f"M{index:02d}"] + row) + "\n")


def read_tests():
    """The tests of dv/tests.txt as (name, testbench, lanes), in list order."""
    with open("dv/tests.txt", encoding="utf-8") as handle:
        return [(fields[0], fields[1], int(fields[2])) for fields in (line.split() for line in handle)
                if fields and not fields[0].startswith("#")]


def selected_tests(column):
    """The tests that a fault's test column names, in list order.

    A name selects the test of that name and the tests named name_word, but
    only those on the testbench and size of the first match, so that
    equalizer_16 does not pull in the build of equalizer_16_lagged.
    """
    tests = read_tests()
    chosen = set()
    for name in column.split(","):
        family = re.compile("^" + re.escape(name) + "(_[a-z]+)?$")
        matches = [test for test in tests if family.match(test[0])]
        exact = [test for test in matches if test[0] == name]
        first = (exact or matches)[:1]
        chosen |= {test for test in matches if first and test[1:] == first[0][1:]}
    return [test for test in tests if test in chosen]


def tests_of(column):
    """Name pattern for the runner: exactly the selected tests."""
    names = [test[0] for test in selected_tests(column)]
    return "^(" + "|".join(re.escape(name) for name in names) + ")$"


def prepare(row, build):
    """Copy the tree and apply the fault; return an error verdict or None."""
    ident, _, _, path, number, old, new, _ = row
    copy = os.path.join(build, ident)
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in ("rtl", "dv", "scripts"):
        shutil.copytree(item, os.path.join(copy, item))
    target = os.path.join(copy, path)
    with open(target, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    # Edits above the drawn line move it, so the nearest line with the drawn text is taken
    matches = [index for index, text in enumerate(lines) if text.strip() == old]
    if not matches:
        return "ERROR (line is gone)"
    index = min(matches, key=lambda candidate: abs(candidate - (int(number) - 1)))
    lines[index] = lines[index].replace(old, new)
    with open(target, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return None


def verdict_of(row, build):
    ident, test = row[0], row[7]
    if test.startswith("eqy:"):
        status_file = os.path.join(build, ident + "_eqy.status")
        if not os.path.exists(status_file):
            return "ERROR (eqy did not run)"
        with open(status_file, encoding="utf-8") as handle:
            status = handle.read().strip()
        return "equivalent (eqy proof passes)" if status == "0" else "ERROR (eqy proof fails)"
    log = os.path.join(build, ident, "mutant.log")
    if not os.path.exists(log):
        return "ERROR (no log)"
    with open(log, encoding="utf-8") as handle:
        text = handle.read()
    closing = re.findall(r"^(\d+) passed, (\d+) failed$", text, re.MULTILINE)
    passed, failed = (int(value) for value in closing[-1]) if closing else (0, 0)
    if "FAIL (build" in text:
        return "ERROR (does not build)"
    if passed + failed == 0:
        return "ERROR (no test ran)"
    exits = re.findall(r"^runner exit (\d+)$", text, re.MULTILINE)
    # Only a test's own failure kills: a wall-clock time-out or a test left
    # out after an earlier failure does not
    kills = [line for line in re.findall(r"^test \S+: FAIL \((.*?)\)", text, re.MULTILINE)
             if line.startswith("rc ")]
    if kills and exits and int(exits[-1]) != 0:
        return "killed"
    if re.search(r"^test \S+: FAIL \(wall-clock time-out\)", text, re.MULTILINE):
        return "ERROR (wall-clock time-out)"
    return "SURVIVED"


def compiled(ident, build):
    """How many objects the copy compiled rather than took from the cache."""
    log = os.path.join(build, ident, "ccache.log")
    if not os.path.exists(log):
        return ""
    with open(log, encoding="utf-8") as handle:
        blocks = handle.read().split("# ")[1:]
    misses = sum(1 for block in blocks if "\ncache_miss\n" in block + "\n")
    return f", {misses} of {len(blocks)} objects compiled"


def cpu_seconds(row, build):
    """User and system CPU seconds of a fault's copy or proof, or None if not measured."""
    ident = row[0]
    name = ident + "_eqy.cpu" if row[7].startswith("eqy:") else os.path.join(ident, "cpu.txt")
    path = os.path.join(build, name)
    if not os.path.exists(path):
        return None
    with open(path, encoding="utf-8") as handle:
        fields = handle.read().split()
    try:
        return float(fields[-2]) + float(fields[-1])
    except (IndexError, ValueError):
        return None


def builds_of(row):
    """The testbenches and sizes that a fault's tests need, as (testbench, lanes)."""
    if row[7].startswith("eqy:"):
        return set()
    return {test[1:] for test in selected_tests(row[7])}


# CPU seconds of one copy by testbench and size, measured with the object
# cache of the main build: verilating the whole testbench again, the cache
# lookups, the compile of the changed classes, the link and the test up to
# its first failed check. Verilator is most of it, about 150 s of the top
# level's 175 s at LANES = 16 and 60 s less at 8. An eqy proof costs about
# a minute.
COPY_COST = {("tb_top", 16): 180, ("tb_top", 8): 120}
UNIT_COPY_COST = 90
EQY_COST = 60


def expected_cost(row):
    """Rough CPU seconds of a fault's copy, to start the longest first."""
    if row[7].startswith("eqy:"):
        return EQY_COST
    return sum(COPY_COST.get(build, UNIT_COPY_COST) for build in builds_of(row))


def rules(rows, build):
    """Makefile with one target per fault, run under one job pool."""
    # Make starts the targets in the order listed, so the longest copies go
    # first and the pool does not end on one long copy
    order = sorted(rows, key=lambda row: -expected_cost(row))
    lines = [".PHONY: all " + " ".join(row[0] for row in rows), "all: " + " ".join(row[0] for row in order)]
    for row in rows:
        ident, test = row[0], row[7]
        if test.startswith("eqy:"):
            config = test[len("eqy:"):]
            work = os.path.abspath(os.path.join(build, ident + "_eqy"))
            status = os.path.abspath(os.path.join(build, ident + "_eqy.status"))
            cpu = os.path.abspath(os.path.join(build, ident + "_eqy.cpu"))
            recipe = (f"rm -rf {work}; cd {os.path.dirname(config)} && "
                      f"{{ /usr/bin/time -o {cpu} -f '%U %S' eqy -f {os.path.basename(config)} -d {work} "
                      f">/dev/null 2>&1; echo $$? > {status}; }}")
        else:
            copy = os.path.abspath(os.path.join(build, ident))
            # The test list and runner of the copy are used, with the
            # object cache of the main build. The copy's build is removed
            # once its test has run, because the copies together need more
            # disk than a CI machine may have free, and only its logs are kept.
            recipe = (f"+cd {copy} && CCACHE_STATSLOG={copy}/ccache.log STOP_ON_FAIL=1 SIZES= EXCLUDE= "
                      f"/usr/bin/time -o cpu.txt -f '%U %S' "
                      f"bash scripts/run_tests.sh build '{tests_of(test).replace('$', '$$')}' "
                      f"> mutant.log 2>&1; echo \"runner exit $$?\" >> mutant.log; "
                      f"find build -mindepth 1 -maxdepth 1 ! -name logs -exec rm -rf {{}} +")
        lines += [f"{ident}:", f"\t@{recipe}"]
    return "\n".join(lines) + "\n"


def run(args):
    enabled = set(args.units.split())
    rows = [row for row in read_table(args.table) if row[1] in enabled]
    os.makedirs(args.build, exist_ok=True)
    if "CCACHE_DIR" not in os.environ:
        os.environ["CCACHE_DIR"] = os.path.abspath(os.path.join(args.build, "ccache"))
    errors = {}
    for row in rows:
        if not row[7].startswith("eqy:"):
            error = None if selected_tests(row[7]) else "ERROR (names no test of the list)"
            error = error or prepare(row, args.build)
            if error:
                errors[row[0]] = error
    runnable = [row for row in rows if row[0] not in errors]
    # A proof that does not start must not leave an earlier run's verdict
    for row in runnable:
        for suffix in ("_eqy.status", "_eqy.cpu"):
            path = os.path.join(args.build, row[0] + suffix)
            if os.path.exists(path):
                os.remove(path)
    makefile = os.path.join(args.build, "mutants.mk")
    with open(makefile, "w", encoding="utf-8") as handle:
        handle.write(rules(runnable, args.build))
    command = ["make", "--no-print-directory", "-k", "-f", makefile, "all"]
    if "jobserver-auth" not in os.environ.get("MAKEFLAGS", ""):
        command[1:1] = ["-j", str(args.jobs)]
    subprocess.run(command, check=False)
    counts = {"killed": 0, "equivalent": 0, "waived": 0, "SURVIVED": 0, "ERROR": 0}
    waivers = read_waivers()
    total_cpu = 0.0
    for row in rows:
        ident, unit, _, path, number, _, _, test = row
        verdict = errors.get(ident) or verdict_of(row, args.build)
        if verdict == "SURVIVED" and ident in waivers:
            verdict = f"waived (survived: {waivers[ident]})"
        counts[verdict.split()[0]] += 1
        cpu = cpu_seconds(row, args.build)
        total_cpu += cpu or 0.0
        cost = "" if cpu is None else f", {cpu:.0f} s of CPU time"
        print(f"mutant {ident} ({unit}, {path}:{number}) against {test}: {verdict}"
              f"{compiled(ident, args.build)}{cost}", flush=True)
    print(f"mutants: {len(rows)} run for units {' '.join(sorted(enabled))}: "
          f"{counts['killed']} killed, {counts['equivalent']} proved equivalent, "
          f"{counts['waived']} survived and waived, {counts['SURVIVED']} survived, {counts['ERROR']} errors, "
          f"{total_cpu:.0f} s of CPU time")
    ok = counts["SURVIVED"] == 0 and counts["ERROR"] == 0 and counts["waived"] <= MAX_WAIVED
    return 0 if rows and ok else 1


def default_jobs():
    """One job per core, and no more than fit in memory at about 1.5 GB each."""
    with open("/proc/meminfo", encoding="utf-8") as handle:
        available = next(int(line.split()[1]) for line in handle if line.startswith("MemAvailable:"))
    return max(1, min(len(os.sched_getaffinity(0)), available // (1536 * 1024)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="fulton")
    draw_parser.add_argument("--test", action="append", default=[], help="unit=test")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", required=True)
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--table", default=TABLE, help="rows to run, in the format of the table")
    run_parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "0")) or default_jobs())
    args = parser.parse_args()
    if args.command == "draw":
        args.tests = dict(item.split("=", 1) for item in args.test)
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
