#!/usr/bin/env bash
# Build and run the tests listed in dv/tests.txt; print one closing line.
# Usage: run_tests.sh BUILD_DIR [NAME_PATTERN]
set -uo pipefail

# Compiler front for Verilator's makefile. Verilator splits its C++ into
# files of about 3 MB but cannot split one function, and the top-level
# testbench's initial process, with every task inlined, has been a single
# function of tens of MB. gcc takes many minutes to optimize that, so a file
# over 8 MB is compiled at -O0 and without the precompiled header (which is
# built at the other level).
if [[ "${1:-}" == --compile ]]; then
  shift
  arguments=()
  large=0
  for argument in "$@"; do
    if [[ "$argument" == *.cpp && -f "$argument" ]] && (($(stat -c %s "$argument") > 8000000)); then
      large=1
    fi
  done
  for argument in "$@"; do
    if ((large)); then
      case $argument in
        -O*) argument=-O0 ;;
        *__pch.h.fast) argument=${argument%.fast} ;;
      esac
    fi
    arguments+=("$argument")
  done
  if command -v ccache >/dev/null; then
    exec ccache "${arguments[@]}"
  fi
  exec "${arguments[@]}"
fi

# The object cache hashes the locale variables, and Python sets LC_CTYPE for
# its children when it starts in the C locale, so the mutant copies (run from
# Python) would miss every object of the main build without one fixed locale
unset LANG LC_CTYPE LC_MESSAGES
export LC_ALL=C

# Steps called back from the generated makefile
if [[ "${1:-}" == --step ]]; then
  step=$2
  item=$3
  case $step in
    verilate)
      [[ -f "$build/stop" ]] && exit 0
      tb=${item%_*}
      lanes=${item##*_}
      dir="$build/$item"
      log="$build/logs/build_$item.log"
      rm -f "$dir/verilated" "$dir/built"
      # Unit testbenches bind their unit's checkers, the top level binds them all
      checkers=()
      if grep -q "checker" "dv/tb/$tb.f"; then
        checkers=()
      elif grep -q "fd_slice" "dv/tb/$tb.f"; then
        checkers=(-f rtl/checkers.f)
      else
        mapfile -t checkers < <(ls rtl/checkers/fd_"${tb#tb_}"*_checker.sv 2>/dev/null)
      fi
      # The DFG optimizer numbers its temporaries across modules, so a fault
      # in one module renames them in the others and the object cache misses
      # on nearly every file. Without it a mutant copy compiles only the
      # files of the changed module, for about a quarter more C++ in a cold
      # build. Grouped files would defeat the cache as well.
      # Deduplication of identical logic took about two thirds of
      # Verilator's time on the top level and merged fewer than a hundred
      # signals there, so it is off as well.
      # Line, branch and cover-point coverage come from the builds that run
      # the tests, so no second build is made for them
      coverage=()
      if [[ "${COVERAGE:-1}" != 0 ]]; then
        # Files waived whole are not instrumented at all
        {
          echo '`verilator_config'
          sed -n 's#^\([^#][^:]*\):\*.*#coverage_off -file "\1"#p' dv/coverage_waivers.txt
        } >"$build/coverage_off.vlt"
        coverage=(--coverage-line --coverage-user "$build/coverage_off.vlt")
      fi
      if verilator --cc --exe --main --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
        "${coverage[@]}" --top-module "$tb" +define+FD_LANES="$lanes" dv/verilator.vlt -f "dv/tb/$tb.f" "${checkers[@]}" \
        "$build/model/libfd_model.a" -LDFLAGS -lm -fno-dfg -fno-dedup --output-groups 0 -Mdir "$dir" \
        >"$log" 2>&1; then
        touch "$dir/verilated"
      fi
      ;;
    compile)
      [[ -f "$build/stop" ]] && exit 0
      dir="$build/$item"
      # Most unit testbenches run for seconds but hold a third of the C++,
      # so they compile at -O0, in half the time of -O1. Their code runs six
      # to nine times slower there, which only the top level and carrier
      # recovery would feel.
      level=$opt_unit
      [[ " $opt_tbs " == *" ${item%_*} "* ]] && level=$opt_fast
      if [[ -f "$dir/verilated" ]] &&
        make -C "$dir" -f "V${item%_*}.mk" OPT_FAST="$level" >>"$build/logs/build_$item.log" 2>&1; then
        touch "$dir/built"
        # The object cache keeps the objects, so a rebuild relinks from it
        find "$dir" -name '*.o' -delete
      fi
      ;;
    run)
      read -r name tb lanes _ plusargs < <(awk -v n="$item" '$1 == n' dv/tests.txt)
      binary="$build/${tb}_$lanes/V$tb"
      start=$SECONDS
      rc=125
      rm -f "$build/coverage/$name.dat"
      if [[ -f "$build/stop" ]]; then
        rc=200
        echo "not run: an earlier test of this run failed" >"$build/logs/$name.log"
      elif [[ -f "$build/${tb}_$lanes/built" ]]; then
        # A deliberate test bug is killed by its first failed check, so its
        # test stops there
        [[ -n "${STOP_ON_FAIL:-}" ]] && plusargs="$plusargs +stop_on_fail"
        # shellcheck disable=SC2086
        timeout 900 "$binary" +verilator+rand+reset+2 +verilator+coverage+file+"$build/coverage/$name.dat" \
          $plusargs >"$build/logs/$name.log" 2>&1
        rc=$?
        if [[ $rc -ne 0 && -n "${STOP_ON_FAIL:-}" ]]; then
          touch "$build/stop"
        fi
      fi
      echo "$rc $((SECONDS - start))" >"$build/results/$name"
      ;;
  esac
  exit 0
fi

build=$(realpath -m "${1:-build}")
pattern=${2:-.}
mkdir -p "$build/logs" "$build/results" "$build/coverage"
rm -f "$build/stop"

# Compiles and simulations at once: one per core, and no more than fit in
# memory at about 1.5 GB each (Verilator on the top-level testbench).
if [[ -z "${JOBS:-}" ]]; then
  available=$(awk '/^MemAvailable:/ {print int($2 / 1572864)}' /proc/meminfo)
  JOBS=$(nproc)
  ((available < JOBS)) && JOBS=$available
  ((JOBS < 1)) && JOBS=1
fi

# The top level compiles at -O1 rather than Verilator's -Os, for about 15%
# less compile time and tests that still run at full speed
opt_fast=${OPT_FAST:--O1}
opt_unit=${OPT_UNIT:--O0}
opt_tbs=${OPT_TBS:-tb_top tb_carrier}

# Object cache shared with the mutant copies. Paths below the tree are made
# relative, so a copy elsewhere hits the same entries.
export OBJCACHE="bash $(realpath "$0") --compile"
cache=
if command -v ccache >/dev/null; then
  cache=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
  export CCACHE_BASEDIR=$PWD
  export CCACHE_NOHASHDIR=true
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi
export build opt_fast opt_unit opt_tbs

# Reference model library
model_dir="$build/model"
mkdir -p "$model_dir"
vltstd="$(verilator --getenv VERILATOR_ROOT)/include/vltstd"
objects=()
for source in dv/model/*.c dv/channel/*.c; do
  [[ -f "$source" ]] || continue
  object="$model_dir/$(basename "$source" .c).o"
  if ! $cache gcc -std=c11 -O2 -Wall -Wextra -fPIC -I"$vltstd" -Idv/model -Idv/channel -c "$source" -o "$object"; then
    echo "model: $source does not compile"
    echo "0 passed, 1 failed"
    exit 1
  fi
  objects+=("$object")
done
rm -f "$model_dir/libfd_model.a"
ar rcs "$model_dir/libfd_model.a" "${objects[@]}"

# Tests selected by name
# EXCLUDE, a pattern of names, leaves tests out, and SIZES, a list of LANES
# values, keeps only the tests at those sizes
mapfile -t tests < <(grep -v '^\s*#' dv/tests.txt |
  awk -v p="$pattern" -v x="${EXCLUDE:-}" -v s=" ${SIZES:-} " \
    'NF && $1 ~ p && (x == "" || $1 !~ x) && (s == "  " || index(s, " " $3 " "))')

# Every testbench and size is built once. The top level goes first because it
# takes longest, and each test starts as soon as its testbench is built.
mapfile -t builds < <(printf '%s\n' "${tests[@]}" | awk 'NF {print $2 "_" $3}' |
  awk '!seen[$0]++' | awk '{print ($1 ~ /^tb_top_/ ? 0 : 1), $1}' | sort -s -k1,1n | cut -d' ' -f2)
rules="$build/tests.mk"
runner=$(realpath "$0")
{
  # Make starts the goals in the order listed, so the tests are listed by
  # testbench in build order. In list order the unit testbenches would take
  # the first slots and the top level would start last.
  echo ".PHONY: all"
  printf 'all:'
  for item in "${builds[@]}"; do
    for line in "${tests[@]}"; do
      read -r name tb lanes _ <<<"$line"
      [[ "${tb}_$lanes" == "$item" ]] && printf ' test-%s' "$name"
    done
  done
  echo
  # With STOP_ON_FAIL (the deliberate test bugs) the tests run one after
  # another in build order, a testbench is built only once the tests before
  # it have passed, and the rest are skipped after the first failure
  previous=
  for item in "${builds[@]}"; do
    printf '.PHONY: verilate-%s compile-%s\n' "$item" "$item"
    printf 'verilate-%s: %s\n\t@bash %s --step verilate %s\n' "$item" "$previous" "$runner" "$item"
    printf 'compile-%s: verilate-%s\n\t+@bash %s --step compile %s\n' "$item" "$item" "$runner" "$item"
    for line in "${tests[@]}"; do
      read -r name tb lanes _ <<<"$line"
      [[ "${tb}_$lanes" == "$item" ]] || continue
      printf '.PHONY: test-%s\ntest-%s: compile-%s %s\n\t@bash %s --step run %s\n' \
        "$name" "$name" "$item" "$previous" "$runner" "$name"
      [[ -n "${STOP_ON_FAIL:-}" ]] && previous="test-$name"
    done
  done
} >"$rules"
for line in "${tests[@]}"; do rm -f "$build/results/$(awk '{print $1}' <<<"$line")"; done
# Under a parent make, its job pool is shared
parallel=(-j "$JOBS")
[[ "${MAKEFLAGS:-}" == *jobserver-auth* ]] && parallel=()
make --no-print-directory "${parallel[@]}" -f "$rules" all

# Results in the order of the test list
passed=0
failed=0
known=0
for line in "${tests[@]}"; do
  read -r name tb lanes status _ <<<"$line"
  key="${tb}_${lanes}"
  log="$build/logs/$name.log"
  rc=1
  if [[ -f "$build/results/$name" ]] && read -r rc _ <"$build/results/$name" && ((rc == 200)); then
    result="FAIL (not run after an earlier failure)"
  elif [[ ! -f "$build/$key/built" ]]; then
    rc=1
    result="FAIL (build, see logs/build_${key}.log)"
  elif [[ ! -f "$build/results/$name" ]]; then
    rc=1
    result="FAIL (no result)"
  else
    read -r rc seconds <"$build/results/$name"
    result=$([[ $rc -eq 0 ]] && echo pass || echo "FAIL (rc $rc)")
    [[ $rc -eq 124 ]] && result="FAIL (wall-clock time-out)"
    result="$result, $(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1), $seconds s"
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
