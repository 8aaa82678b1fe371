#!/usr/bin/env bash
# Lay out one unit at LANES = 8 with the OpenROAD flow and print its sign-off figures.
# Usage: pnr_unit.sh UNIT BUILD_DIR
set -euo pipefail
unit=$1
work=$(realpath -m "$2/$unit")
root=$(pwd)
mkdir -p "$work"
files=$( (cat rtl/fd_common.f "rtl/$unit.f") | grep -v '^-f' | sed "s#^#$root/#" | tr '\n' ' ')
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$unit" \
  FD_LANES=8 FD_ROOT="$root" FD_FILES="$files" NUM_CORES="$(nproc)" WORK_HOME="$work" \
  >"$work/flow.log" 2>&1
python3 - "$work" "$unit" <<'PY'
import json, sys
work, unit = sys.argv[1:]
base = f"{work}/logs/asap7/{unit}_l8/base"
report = json.load(open(f"{base}/6_report.json"))
route = json.load(open(f"{base}/5_2_route.json"))
cells = report["finish__design__instance__count__stdcell"]
drc = route["detailedroute__route__drc_errors"]
setup = report["finish__timing__setup__ws"]
hold = report["finish__timing__hold__ws"]
tns = report["finish__timing__setup__tns"] + report["finish__timing__hold__tns"]
print(f"pnr {unit}: {cells} cells, {drc} router DRC, setup slack {setup:.1f} ps, hold slack {hold:.1f} ps (WC and BC)")
sys.exit(0 if drc == 0 and tns == 0 and setup >= 0 and hold >= 0 else 1)
PY
