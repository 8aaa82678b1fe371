#!/usr/bin/env bash
# Lay out one unit or lane-level module at LANES = 8 with the OpenROAD flow.
# Usage: pnr_unit.sh UNIT MODULE BUILD_DIR [NAME=VALUE ...]
# The parameters override the module's own, for example TAP=3.
set -euo pipefail
unit=$1
module=$2
build=$3
shift 3
nickname=$module
params=()
for param in "$@"; do
  nickname="${nickname}_${param%%=*}${param#*=}"
  params+=("${param%%=*}" "${param#*=}")
done
nickname="${nickname,,}_l8"
work=$(realpath -m "$build/$nickname")
root=$(pwd)
# A failed stage leaves the later stages' reports of an earlier run in place,
# so they are removed before the flow starts
rm -rf "$work"/{logs,objects,reports,results} "$work/flow.log"
mkdir -p "$work"
files=$( (cat rtl/fd_common.f "rtl/$unit.f") | grep -v '^-f' | sed "s#^#$root/#" | tr '\n' ' ')
echo "pnr $nickname: flow log in $work/flow.log"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$module" \
  FD_NICKNAME="$nickname" FD_LANES=8 FD_ROOT="$root" FD_FILES="$files" \
  VERILOG_TOP_PARAMS="${params[*]}" NUM_CORES="${PNR_CORES:-2}" WORK_HOME="$work" \
  >"$work/flow.log" 2>&1 || { tail -n 30 "$work/flow.log"; echo "pnr $nickname: flow failed"; exit 1; }
echo "pnr $nickname: flow finished"
