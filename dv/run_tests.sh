#!/usr/bin/env bash
# Build the top-level testbench once, then run every test of dv/tests/list.txt;
# with --macros, the synthesis build with the register-file models runs the
# tests of dv/tests/list_macros.txt instead
set -u
cd "$(dirname "$0")/.."

build=build/tb
default_list=dv/tests/list.txt
design=(-f rtl/ojv_lsu.f)
checkers=()
if [ -f dv/chk/ojv_chk.f ]; then
  checkers=(-f dv/chk/ojv_chk.f)
fi

# The RTL build carries the coverage counters, so make coverage merges these
# runs instead of running the suite again. The counters split combinational
# blocks into loops that the plain build does not have (UNOPTFLAT); the
# synthesis build stays plain and still stops on that warning.
coverage=(--coverage-line --coverage-user -Wno-UNOPTFLAT)
if [ "${1:-}" = --macros ]; then
  build=build/tb_macros
  default_list=dv/tests/list_macros.txt
  design=(-f rtl/ojv_lsu_syn.f syn/fakeregfile_64x64.v syn/fakeregfile_128x64.v)
  coverage=()
fi
list=${TEST_LIST:-$default_list}
jobs=${JOBS:-$(nproc)}
known=dv/tests/known_issues.txt
expected=dv/tests/expected_failures.txt
# Logs, coverage data and results go to RUN_DIR (the build folder unless set),
# so a run of another list does not replace the logs that make coverage reads
runs=${RUN_DIR:-$build}
mkdir -p "$build" "$runs/logs" "$runs/dat"
rm -f "$runs"/logs/*.log "$runs"/logs/*.exit "$runs"/dat/*.dat

# The test tasks compile into one large coroutine that takes many minutes at
# the default -Os, so the C++ is built with light optimisation
if ! verilator --binary --timing --assert -j "$jobs" --x-initial unique --x-assign unique \
  "${coverage[@]}" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
  --top-module ojv_tb_top -Mdir "$build/obj" -o ojv_tb \
  "${design[@]}" "${checkers[@]}" -Idv/tb \
  dv/tb/ojv_ref_pkg.sv dv/tb/ojv_tb_tlb.sv dv/tb/ojv_tb_axi.sv dv/tb/ojv_tb_apb.sv \
  dv/tb/ojv_tb_top.sv >"$build/build.log" 2>&1; then
  tail -n 40 "$build/build.log"
  echo "build failed"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "testbench built in $SECONDS s"
built_at=$SECONDS

# A run without a final line failed: an assertion, a crash or the time limit.
# Words after the seed are passed on as plusargs.
run_one() {
  local name=$1 seed=$2
  shift 2
  local log="$RUNS/logs/${name}_${seed}.log"
  timeout "$TEST_TIMEOUT" "$BUILD_DIR/obj/ojv_tb" +test="$name" +seed="$seed" "$@" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$RUNS/dat/${name}_${seed}.dat" >"$log" 2>&1
  local status=$?
  echo "$status" >"${log%.log}.exit"
  local line
  line=$(grep -E "^(PASS|FAIL) " "$log" | tail -n 1)
  if [ -z "$line" ]; then
    local reason
    reason=$(grep -m 1 -E "%(Error|Fatal)" "$log")
    [ "$status" -eq 124 ] && reason="time limit"
    line="FAIL $name seed=$seed: no final line (${reason:-crash, exit $status})"
  fi

  # An expected failure passes only on the checker error that its list names
  local text
  text=$(awk -v n="$name" '$1 == n { $1 = ""; sub(/^ +/, ""); print; exit }' "$EXPECTED")
  if [ -n "$text" ]; then
    if ! grep -q "^PASS " "$log" && grep -E "%Error" "$log" | grep -qF "$text"; then
      line="PASS $name seed=$seed: checker error seen ($text)"
    else
      line="FAIL $name seed=$seed: expected a checker error ($text), got: $line"
    fi
  fi
  grep -E "^PERF " "$log"
  echo "$line"
}
export -f run_one
export BUILD_DIR="$build"
export RUNS="$runs"
export TEST_TIMEOUT=${TEST_TIMEOUT:-300}
export EXPECTED="$expected"

grep -Ev '^[[:space:]]*(#|$)' "$list" |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ >"$runs/results.txt"

# A known test name counts as fixed only when every run of it passed
declare -A is_known name_failed
if [ -f "$known" ]; then
  while read -r name _; do
    is_known[$name]=1
  done < <(grep -Ev '^[[:space:]]*(#|$)' "$known")
fi

passed=0
failed=0
known_failed=0
grep -E "^PERF " "$runs/results.txt"
while read -r line; do
  read -r verdict name _ <<<"$line"
  echo "$line"
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  elif [ -n "${is_known[$name]:-}" ]; then
    name_failed[$name]=1
    known_failed=$((known_failed + 1))
  else
    failed=$((failed + 1))
  fi
done < <(grep -E "^(PASS|FAIL) " "$runs/results.txt" | sort -k2,2 -s)

fixed=0
for name in "${!is_known[@]}"; do
  if ! grep -qE "^(PASS|FAIL) $name " "$runs/results.txt"; then
    continue
  fi
  if [ -n "${name_failed[$name]:-}" ]; then
    echo "KNOWN $name"
  else
    echo "FIXED $name"
    fixed=$((fixed + 1))
  fi
done

echo "tests ran in $((SECONDS - built_at)) s"
echo "$known_failed runs of known issues failed"
echo "$passed passed, $failed failed"
if [ "$failed" -ne 0 ] || [ "$fixed" -ne 0 ]; then
  exit 1
fi
