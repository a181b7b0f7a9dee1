#!/usr/bin/env bash
# Random top-level tests on fresh seeds, outside CI
set -u
cd "$(dirname "$0")/.."

# The tests of dv/tests/list.txt whose ops come from the testbench's random op
# generators (random_op and random_list_op), so that the seed chooses the ops
# themselves. Directed tests that take only a base, a length or a delay from
# the seed are left out, and so are the performance tests.
tests=(random random_faults random_kills random_quick random_gather random_scatter random_ecc
  reset_traffic reset_outputs reset_in_flight reset_errors reset_ecc_state apb_during_traffic)
first=${SOAK_SEED:-1000}
count=${SOAK_COUNT:-100}
if ! [[ $first =~ ^[0-9]+$ && $count =~ ^[1-9][0-9]*$ ]]; then
  echo "soak: SOAK_SEED and SOAK_COUNT must be whole numbers"
  exit 1
fi
last=$((first + count - 1))
out=build/soak

# Every name must be a test of the testbench and of the CI list
bad=0
for name in "${tests[@]}"; do
  if ! grep -qE "^ *\"$name\":" dv/tb/ojv_tb_tests.svh; then
    echo "soak: $name is not a test of the top-level testbench"
    bad=1
  elif ! grep -qE "^$name [0-9]+" dv/tests/list.txt; then
    echo "soak: $name is not in dv/tests/list.txt"
    bad=1
  fi
done

# A seed that CI runs for the same test is not fresh. The mutant table names
# its top-level tests as top:NAME SEED.
lists=(dv/tests/list.txt dv/tests/list_macros.txt)
for file in "${lists[@]}" dv/mutants/table.tsv; do
  if [ ! -f "$file" ]; then
    echo "soak: $file is missing"
    exit 1
  fi
done
for name in "${tests[@]}"; do
  seeds=$( (cat "${lists[@]}"
    cut -f 8 dv/mutants/table.tsv | sed -n 's/^top://p') |
    awk -v n="$name" '$1 == n { print $2 }')
  for seed in $seeds; do
    if [ "$seed" -ge "$first" ] && [ "$seed" -le "$last" ]; then
      echo "soak: $name seed $seed is run by CI; choose another SOAK_SEED"
      bad=1
    fi
  done
done
if [ "$bad" -ne 0 ]; then
  exit 1
fi

# Seed by seed, so a run stopped early has covered every test equally
mkdir -p "$out"
for ((seed = first; seed <= last; seed++)); do
  for name in "${tests[@]}"; do
    echo "$name $seed"
  done
done >"$out/list.txt"
echo "soak: ${#tests[@]} tests on seeds $first to $last"

# Known issues count as in make test: their failing runs do not fail the soak,
# but a listed test that passes on every seed does
TEST_LIST="$out/list.txt" RUN_DIR="$out" bash dv/run_tests.sh
status=$?

# Only the logs of failing runs are kept, and no coverage data
if [ -f "$out/results.txt" ]; then
  grep -E "^PASS " "$out/results.txt" | while read -r _ name seed _; do
    seed=${seed#seed=}
    rm -f "$out/logs/${name}_${seed%:}".{log,exit}
  done
fi
rm -f "$out"/dat/*.dat
exit "$status"
