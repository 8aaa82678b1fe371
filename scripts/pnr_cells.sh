#!/usr/bin/env bash
# Cell count of one module at LANES = 8 by the gate-level synthesis, for
# choosing what make pnr lays out. Modules named after the top are left as
# black boxes (one cell each), and NAME=VALUE arguments override the top's
# parameters. With --slice, every module of the slice is counted with its fd_
# children as black boxes, and the table puts the runs (PNR_RUNS of the
# Makefile unless given) against the slice and lists the cells in no run.
# Usage: pnr_cells.sh BUILD_DIR MODULE [BLACK_BOX | NAME=VALUE ...]
#        pnr_cells.sh BUILD_DIR --slice [UNIT:MODULE[:NAME=VALUE,...] ...]
set -euo pipefail
build=$(realpath -m "$1")
module=$2
shift 2
lanes=8
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
macros=(fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram7_256x256 fakeram7_64x256
  fakeram7_128x64 fakeram7_2048x39)
mkdir -p "$build/lib/cells" "$build/lib/macros"

# Slow-corner liberty, as the gate-level script unpacks it
for group in AO OA SIMPLE INVBUF; do
  target="$build/lib/cells/${group}_SS.lib"
  if [[ ! -s "$target" ]]; then
    source=$(ls "$platform"/lib/NLDM/asap7sc7p5t_"${group}"_RVT_SS_nldm_*.lib.gz | head -n 1)
    zcat "$source" >"$target"
  fi
done
cp "$platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$build/lib/cells/"
for macro in "${macros[@]}"; do
  cp "$platform/lib/NLDM/$macro.lib" "$build/lib/macros/"
done

if [[ $module == --slice ]]; then
  runs=("$@")
  if ((${#runs[@]} == 0)); then
    read -r -a runs <<<"$(make --no-print-directory -pn pnr | sed -n 's/^PNR_RUNS = //p')"
  fi
  python3 scripts/pnr_coverage.py "$build" "$build/lib" "${runs[@]}" --jobs "${JOBS:-2}" \
    --memory-kb "${CELLS_MEMORY_KB:-4000000}" | tee "$build/coverage.md"
  exit "${PIPESTATUS[0]}"
fi

name=$module
for arg in "$@"; do
  [[ $arg == *=* ]] && name="${name}_${arg/=/}"
done
(
  ulimit -v "${CELLS_MEMORY_KB:-4000000}"
  /usr/bin/time -f "%e s, %M KB" -o "$build/$name.time" \
    yosys -q -l "$build/$name.log" -c syn/gates.tcl -- "$lanes" "$module" "$build" "$build/lib" "$@" \
    >"$build/$name.out" 2>&1
) || { tail -n 20 "$build/$name.log"; echo "cells $name: synthesis failed"; exit 1; }
python3 - "$build/$name.stat.json" "$name" "$(cat "$build/$name.time")" <<'EOF'
import json
import sys

path, name, took = sys.argv[1:]
design = json.load(open(path))["design"]
print(f"cells {name}: {design['num_cells']} cells, {design['area']:.0f} um2 ({took})")
EOF
