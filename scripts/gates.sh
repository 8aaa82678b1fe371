#!/usr/bin/env bash
# Gate-level tests of the slice at LANES = 8 on the hierarchical ASAP7
# netlist: every unit's netlist and then the slice's leave reset in Icarus
# with their control outputs known, and the slice passes one top-level test
# against the C model in Verilator.
# Usage: gates.sh BUILD_DIR TEST
set -euo pipefail
build=$(realpath -m "$1")
test=$2
lanes=8
root=$(pwd)
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
cells=(SEQ_RVT_TT_220101 AO_RVT_TT_201020 OA_RVT_TT_201020 SIMPLE_RVT_TT_201020 INVBUF_RVT_TT_201020)
macros=(fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram7_256x256 fakeram7_64x256
  fakeram7_128x64 fakeram7_2048x39)
units=(fd_ctrl fd_framesync fd_freq fd_demapper fd_perfmon fd_frontend fd_timing fd_cdc fd_carrier
  fd_equalizer)
run=(nice -n 5 taskset -c "${GATES_CPUS:-2-5}")
mkdir -p "$build/lib/cells" "$build/lib/macros" "$build/models" "$build/model" "$build/parts" \
  "$build/reset"

# Slow-corner liberty for mapping, unpacked into the build folder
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

# Cell models: Icarus reads the PDK's, Verilator the same without the UDP flops
sources=()
for cell in "${cells[@]}"; do
  sources+=("$platform/verilog/stdcell/asap7sc7p5t_$cell.v")
done
python3 scripts/gates_cells.py "$build/models/cells_icarus.v" "${sources[@]}"
python3 scripts/gates_cells.py "$build/models/cells_verilator.v" --no-udp "${sources[@]}"
mapfile -t macro_models < <(sed "s#^#$root/#" rtl/fd_macros.f)

# One part of the netlist: a unit on its own, or the top level with the units
# as black boxes. A part is made again when the RTL or the script changed.
synthesize() {
  local part=$1
  shift
  local output="$build/parts/$part.v"
  if [[ -s "$output" && -z "$(find rtl syn/gates.tcl -newer "$output" -print -quit)" ]]; then
    return 0
  fi
  echo "gates: synthesizing $part at LANES = $lanes"
  rm -f "$output"
  if ! (
    ulimit -v "${GATES_MEMORY_KB:-7000000}"
    "${run[@]}" /usr/bin/time -f "$part: %e s, %M KB" -o "$build/parts/$part.time" \
      yosys -q -l "$build/parts/$part.log" -c syn/gates.tcl -- "$lanes" "$part" "$build/parts" \
      "$build/lib" "$@" >"$build/parts/$part.out" 2>&1
  ); then
    rm -f "$output"
    tail -n 20 "$build/parts/$part.log"
    echo "gates: synthesis of $part failed"
    return 1
  fi
  cat "$build/parts/$part.time"
}

# Reset from X in Icarus, a tool and log per check
reset_check() {
  local name=$1 testbench=$2
  shift 2
  "${run[@]}" iverilog -g2012 -DFD_LANES="$lanes" -o "$build/reset/$name.vvp" "$testbench" "$@" \
    "$build/models/cells_icarus.v" "${macro_models[@]}" >"$build/reset/$name.build.log" 2>&1 ||
    { tail -n 20 "$build/reset/$name.build.log"; echo "gates: Icarus cannot build $name"; return 1; }
  "${run[@]}" timeout 3600 vvp -n "$build/reset/$name.vvp" >"$build/reset/$name.log" 2>&1 ||
    { tail -n 10 "$build/reset/$name.log"; echo "gates: reset check of $name failed"; return 1; }
  grep -q '^gates reset: pass' "$build/reset/$name.log" || { tail -n 10 "$build/reset/$name.log"; return 1; }
  grep -h '^fd_\|^gates reset' "$build/reset/$name.log"
}

# Units one by one
failed=()
for unit in "${units[@]}"; do
  if ! synthesize "$unit"; then
    failed+=("$unit")
    continue
  fi
  python3 scripts/gates_reset_tb.py "$build/parts/$unit.v" "$unit" "$build/reset/tb_$unit.v"
  reset_check "$unit" "$build/reset/tb_$unit.v" "$build/parts/$unit.v" || failed+=("$unit")
done
if ((${#failed[@]})); then
  echo "gates: units that failed synthesis or the reset check: ${failed[*]}"
  exit 1
fi

# The slice: top level, then the parts joined in one file
synthesize fd_slice "${units[@]}"
netlist="$build/fd_slice_gates.v"
{
  for part in "${units[@]}"; do
    cat "$build/parts/$part.v"
  done
  sed 's/^module fd_slice(/module fd_slice_netlist(/' "$build/parts/fd_slice.v"
} >"$netlist"
duplicates=$(grep -o '^module [^ (]*' "$netlist" | sort | uniq -d)
[[ -z "$duplicates" ]] || { echo "gates: modules made twice: $duplicates"; exit 1; }
grep -q '^module fd_slice_netlist(' "$netlist" || { echo "gates: no slice top in $netlist"; exit 1; }
reset_check fd_slice dv/gates/tb_gates_reset.sv -DFD_GATES_TOP=fd_slice_netlist -s tb_gates_reset \
  "$netlist"

# Reference model library, as the test runner builds it
vltstd="$(verilator --getenv VERILATOR_ROOT)/include/vltstd"
objects=()
for source in dv/model/*.c dv/channel/*.c; do
  object="$build/model/$(basename "$source" .c).o"
  gcc -std=c11 -O2 -fPIC -I"$vltstd" -Idv/model -Idv/channel -c "$source" -o "$object"
  objects+=("$object")
done
rm -f "$build/model/libfd_model.a"
ar rcs "$build/model/libfd_model.a" "${objects[@]}"

# Top-level testbench with the netlist in place of the RTL. It reads the
# packages of the RTL for its types and nothing else of it.
mapfile -t packages < <(python3 -c '
def files(path):
    for token in open(path).read().split("\n"):
        token = token.strip()
        if token.startswith("-f "):
            yield from files(token[3:])
        elif token:
            yield token
print("\n".join(f for f in files("rtl/fd_slice.f") if f.endswith("_pkg.sv")))')
echo "gates: building tb_top on the netlist"
"${run[@]}" verilator --cc --exe --main --timing --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps --top-module tb_top +define+FD_LANES="$lanes" \
  +define+FD_GATES \
  +incdir+dv/tb/top "${packages[@]}" dv/gates/fd_slice.sv "$netlist" "$build/models/cells_verilator.v" \
  dv/gates/asap7_flops.sv "${macro_models[@]}" dv/tb/top/tb_top.sv "$build/model/libfd_model.a" \
  -LDFLAGS -lm --output-split 20000 -Mdir "$build/tb_top" >"$build/verilate.log" 2>&1 ||
  { tail -n 20 "$build/verilate.log"; echo "gates: Verilator failed"; exit 1; }
"${run[@]}" make -s -j "${GATES_JOBS:-2}" -C "$build/tb_top" -f Vtb_top.mk OPT_FAST=-O1 \
  >"$build/compile.log" 2>&1 || { tail -n 20 "$build/compile.log"; echo "gates: compile failed"; exit 1; }

echo "gates: running $test"
"${run[@]}" timeout "${GATES_TIMEOUT:-5400}" "$build/tb_top/Vtb_top" +verilator+rand+reset+2 \
  +test="$test" +seed=1 >"$build/$test.log" 2>&1 ||
  { tail -n 20 "$build/$test.log"; echo "gates: $test failed"; exit 1; }
tail -n 3 "$build/$test.log"
echo "gates: the units, the slice's reset and $test pass on the netlist at LANES = $lanes"
