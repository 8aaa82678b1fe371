#!/usr/bin/env bash
# Build and run the tests listed in dv/tests.txt; print one closing line.
# Usage: run_tests.sh BUILD_DIR [NAME_PATTERN]
set -uo pipefail
build=$(realpath -m "${1:-build}")
pattern=${2:-.}
jobs=${JOBS:-2}
parallel=${PARALLEL:-4}
mkdir -p "$build/logs"

# Reference model library
model_dir="$build/model"
mkdir -p "$model_dir"
vltstd="$(verilator --getenv VERILATOR_ROOT)/include/vltstd"
objects=()
for source in dv/model/*.c dv/channel/*.c; do
  [[ -f "$source" ]] || continue
  object="$model_dir/$(basename "$source" .c).o"
  if ! gcc -std=c11 -O2 -Wall -Wextra -fPIC -I"$vltstd" -Idv/model -Idv/channel -c "$source" -o "$object"; then
    echo "model: $source does not compile"
    echo "0 passed, 1 failed"
    exit 1
  fi
  objects+=("$object")
done
rm -f "$model_dir/libfd_model.a"
ar rcs "$model_dir/libfd_model.a" "${objects[@]}"

# Tests selected by name
mapfile -t tests < <(grep -v '^\s*#' dv/tests.txt | awk -v p="$pattern" 'NF && $1 ~ p')

build_tb() {
  local tb=$1 lanes=$2 dir="$build/${1}_${2}"
  # Unit testbenches bind their unit's checkers, the top level binds them all
  local checkers=()
  if grep -q "checker" "dv/tb/$tb.f"; then
    checkers=()
  elif grep -q "fd_slice" "dv/tb/$tb.f"; then
    checkers=(-f rtl/checkers.f)
  else
    mapfile -t checkers < <(ls rtl/checkers/fd_"${tb#tb_}"*_checker.sv 2>/dev/null)
  fi
  if verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
    --top-module "$tb" +define+FD_LANES="$lanes" -f "dv/tb/$tb.f" "${checkers[@]}" \
    "$model_dir/libfd_model.a" -LDFLAGS -lm -Mdir "$dir" --build-jobs "$jobs" \
    >"$build/logs/build_${tb}_${lanes}.log" 2>&1; then
    touch "$dir/built"
  fi
}
export -f build_tb
export build model_dir jobs

# Build every testbench and size once, several at a time
printf '%s\n' "${tests[@]}" | awk '{print $2, $3}' | sort -u |
  xargs -P "$parallel" -n 2 bash -c 'rm -f "$build/${0}_${1}/built"; build_tb "$0" "$1"'

passed=0
failed=0
known=0
for line in "${tests[@]}"; do
  read -r name tb lanes status plusargs <<<"$line"
  key="${tb}_${lanes}"
  log="$build/logs/$name.log"
  if [[ ! -f "$build/$key/built" ]]; then
    result="FAIL (build, see logs/build_${key}.log)"
    rc=1
  else
    # shellcheck disable=SC2086
    timeout 900 "$build/$key/V$tb" +verilator+rand+reset+2 $plusargs >"$log" 2>&1
    rc=$?
    result=$([[ $rc -eq 0 ]] && echo pass || echo "FAIL (rc $rc)")
    result="$result, $(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)"
  fi
  if [[ "$status" == known ]]; then
    known=$((known + 1))
    echo "test $name: $result, known issue"
  elif [[ $rc -eq 0 ]]; then
    passed=$((passed + 1))
    echo "test $name: $result"
  else
    failed=$((failed + 1))
    echo "test $name: $result"
    tail -5 "$log" 2>/dev/null | sed 's/^/    /'
  fi
done

echo "known failing tests, listed in the known issues: $known"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && ${#tests[@]} -gt 0 ]]
