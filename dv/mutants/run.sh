#!/usr/bin/env bash
# Run the mutant rows of every unit in units.txt, each on its own copy of rtl/
set -u
cd "$(dirname "$0")/../.."

export OUT=build/mutants
# The verdict comes from the testbench: a FAIL line, an assertion or its cycle
# watchdog. The wall-clock limit only stops a run that hangs inside the
# simulator, and a run it stops is never a kill. It is far above the longest
# correct run (top:random 1 takes about 1.5 min at -O0 on two busy cores), so a
# slow or loaded machine does not trip it.
export LIMIT=${MUTANT_TIMEOUT:-3600}
jobs=${MUTANT_JOBS:-$(nproc)}
table=dv/mutants/table.tsv
units=dv/mutants/units.txt

# A mutant changes one line, so most of the C++ that Verilator writes for it is
# the same as for the unmodified build. With one file per split (no output
# groups) ccache compiles that C++ once and every row reuses it. The
# precompiled header is left out because it differs from build to build, and
# every file that includes it would miss the cache. The DFG optimizer is off as
# well, because it declares its temporaries in the model class header that
# every file includes, and a row that changed one of them recompiled the whole
# testbench. Without DFG, Verilator reports four word-level loops of the RTL as
# UNOPTFLAT, which is waived as in the coverage build (make elab finds no
# combinational loop in the RTL).
export OBJCACHE=
if command -v ccache >/dev/null 2>&1; then
  OBJCACHE=ccache
  export CCACHE_DIR=$PWD/build/ccache
else
  echo "ccache not found: every mutant build compiles all of its C++"
fi

# Same commands as the unit and top-level runs, at -O0 because compile time dominates
build() {
  local dir=$1 kind=$2
  local flags=(--binary --timing --assert -j "${BUILD_JOBS:-1}" --output-groups 0
    -fno-dfg -Wno-UNOPTFLAT
    --x-initial unique --x-assign unique -Mdir "$dir/obj"
    --MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 OBJCACHE=$OBJCACHE VK_PCH_I_FAST= VK_PCH_I_SLOW=")
  sed -e "s#^+incdir+rtl#+incdir+$dir/rtl#" -e "s#^rtl/#$dir/rtl/#" rtl/ojv_lsu.f >"$dir/rtl.f"

  # The product lint front end first, because Verilator accepts a loop that never ends
  slang -q -f "$dir/rtl.f" --top ojv_lsu >"$dir/build.log" 2>&1 || return 1
  if [ "$kind" = top ]; then
    verilator "${flags[@]}" --top-module ojv_tb_top -o tb \
      -f "$dir/rtl.f" -f dv/chk/ojv_chk.f -Idv/tb \
      dv/tb/ojv_ref_pkg.sv dv/tb/ojv_tb_tlb.sv dv/tb/ojv_tb_axi.sv dv/tb/ojv_tb_apb.sv \
      dv/tb/ojv_tb_top.sv
  else
    verilator "${flags[@]}" -Wno-fatal --top-module "tb_ojv_$kind" -o tb \
      -f "$dir/rtl.f" -f dv/chk/ojv_chk.f "dv/unit/$kind/tb_ojv_$kind.sv"
  fi >>"$dir/build.log" 2>&1
}

# Verdict of one test: PASS, FAIL <first failing line> or NOKILL <reason>
run() {
  local dir=$1 test=$2 kind name seed log rc bad
  kind=${test%%:*}
  read -r name seed <<<"${test#*:}"
  log=$dir/$name.log
  if [ "$kind" = top ]; then
    timeout "$LIMIT" "$dir/obj/tb" +test="$name" +seed="$seed" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" >"$log" 2>&1
  else
    timeout "$LIMIT" "$dir/obj/tb" +verilator+rand+reset+2 +verilator+seed+1 >"$log" 2>&1
  fi
  rc=$?
  bad=$(grep -m 1 -E '^FAIL|Assertion failed|%Fatal' "$log")
  if [ "$rc" -eq 124 ]; then
    echo "NOKILL wall-clock time-out after $LIMIT s"
  elif [ -n "$bad" ]; then
    echo "FAIL ${bad:0:160}"
  elif [ "$rc" -eq 0 ] && grep -Eq '^PASS |^[0-9]+ passed, 0 failed$' "$log"; then
    echo "PASS"
  else
    echo "NOKILL exit $rc without a verdict"
  fi
}

# Unmodified build of one testbench kind
base_build() {
  local kind=$1 dir=$OUT/base-$1
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  build "$dir" "$kind" || echo "build error" >"$dir/result"
  touch "$dir/built"
}

# One job: "build <kind>", "base-<kind> <kind> <test>..." on the unmodified build, or a table row
job() {
  local fields id dir kind test file line old new text
  shopt -u patsub_replacement 2>/dev/null
  IFS=$'\t' read -r -a fields <<<"$1"
  id=${fields[0]}
  dir=$OUT/$id
  if [ "$id" = build ]; then
    base_build "${fields[1]}"
    return
  fi

  if [[ $id == base-* ]]; then
    if [ ! -f "$dir/result" ]; then
      for test in "${fields[@]:2}"; do
        echo "$test	$(run "$dir" "$test")"
      done >"$dir/result"
    fi
    rm -rf "$dir/obj"
    return
  fi

  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"

  # Apply the row to the copy
  file=$dir/${fields[2]}
  line=${fields[3]}
  old=${fields[5]}
  new=${fields[6]}
  test=${fields[7]}
  kind=${test%%:*}
  [ "$kind" = unit ] && kind=${test#unit:}
  mapfile -t text <"$file"
  if [ "$line" -gt "${#text[@]}" ] || [[ ${text[line - 1]} != *"$old"* ]]; then
    echo "NOKILL line gone" >"$dir/result"
    return
  fi
  text[line - 1]=${text[line - 1]/"$old"/"$new"}
  printf '%s\n' "${text[@]}" >"$file"

  if build "$dir" "$kind"; then
    run "$dir" "$test" >"$dir/result"
  else
    echo "NOKILL build error: $(grep -m 1 -E '%Error|error:' "$dir/build.log" | cut -c1-160)" >"$dir/result"
  fi
  rm -rf "$dir/obj"

  # A survivor with an equivalence proof is rerun through eqy
  if [ "$(cat "$dir/result")" = PASS ] && [ -f "dv/mutants/eqy/$id.eqy" ]; then
    if eqy -f -j 2 -d "$dir/eqy" "dv/mutants/eqy/$id.eqy" >"$dir/eqy.log" 2>&1 &&
      grep -q 'Successfully proved designs equivalent' "$dir/eqy.log"; then
      echo "EQUIVALENT" >"$dir/result"
    fi
  fi
}

# Rows of the listed units, and one unmutated build per testbench they use
mapfile -t rows < <({ [ -n "${MUTANT_UNITS:-}" ] && echo "$MUTANT_UNITS" | tr ' ' '\n' ||
  grep -Ev '^\s*(#|$)' "$units"; } | awk -F '\t' 'NR == FNR { want[$1] = 1; next }
  FNR > 1 && want[$2]' - "$table")

# MUTANT_ROWS narrows the run to some rows of those units, by id
if [ -n "${MUTANT_ROWS:-}" ]; then
  mapfile -t rows < <(printf '%s\n' "${rows[@]}" | awk -F '\t' -v ids="$MUTANT_ROWS" '
    BEGIN { n = split(ids, list, " "); for (i = 1; i <= n; i++) want[list[i]] = 1 }
    want[$1]')
  for id in $MUTANT_ROWS; do
    if ! printf '%s\n' "${rows[@]}" | grep -q "^$id"$'\t'; then
      echo "NOT-A-KILL $id: no such row in the listed units"
      echo "0 passed, 1 failed"
      exit 1
    fi
  done
fi
declare -A base
for row in "${rows[@]}"; do
  IFS=$'\t' read -r -a fields <<<"$row"
  test=${fields[7]}
  kind=${test%%:*}
  [ "$kind" = unit ] && kind=${test#unit:}
  [[ "${base[$kind]:-}" == *"	$test	"* ]] || base[$kind]+="	$test	"
done

mkdir -p "$OUT"
rm -f "$OUT"/base-*/built
{
  # The top-level build is as large as the unit builds together, so it starts first
  for kind in top $(printf '%s\n' "${!base[@]}" | grep -vx top | sort); do
    [ -n "${base[$kind]:-}" ] && echo "build	$kind"
  done
  for kind in "${!base[@]}"; do
    echo "base-$kind	$kind$(tr -s '\t' <<<"${base[$kind]}" | sed 's/\t$//')"
  done

  # Rows with an equivalence proof run longest, so they start first
  for row in "${rows[@]}"; do
    [ -f "dv/mutants/eqy/${row%%	*}.eqy" ] && echo "$row"
  done
  for row in "${rows[@]}"; do
    [ -f "dv/mutants/eqy/${row%%	*}.eqy" ] || echo "$row"
  done
} >"$OUT/jobs.tsv"

# Kind of testbench that a job needs built first, none for a build
needs() {
  local fields test
  IFS=$'\t' read -r -a fields <<<"$1"
  case ${fields[0]} in
    build) ;;
    base-*) echo "${fields[1]}" ;;
    *)
      test=${fields[7]}
      if [[ $test == unit:* ]]; then echo "${test#unit:}"; else echo "${test%%:*}"; fi
      ;;
  esac
}

# Up to MUTANT_JOBS jobs at a time, each started in list order as soon as the
# unmodified build of its testbench has filled the cache. The top-level
# unmodified build gets half of the jobs for its compiler, because the
# top-level rows wait for it; every other build compiles with one.
mapfile -t queue <"$OUT/jobs.tsv"
running=0
while [ "${#queue[@]}" -gt 0 ] || [ "$running" -gt 0 ]; do
  waiting=()
  for entry in "${queue[@]}"; do
    kind=$(needs "$entry")
    if [ "$running" -lt "$jobs" ] && { [ -z "$kind" ] || [ -f "$OUT/base-$kind/built" ]; }; then
      build_jobs=1
      [ "$entry" = "build	top" ] && build_jobs=$(( jobs > 1 ? jobs / 2 : 1 ))
      BUILD_JOBS=$build_jobs job "$entry" &
      running=$((running + 1))
    else
      waiting+=("$entry")
    fi
  done
  queue=("${waiting[@]}")
  [ "$running" -eq 0 ] && break
  wait -n
  running=$((running - 1))
done

# Tests that fail without a mutant cannot kill one
declare -A broken
for kind in "${!base[@]}"; do
  result=$OUT/base-$kind/result
  if ! grep -q . "$result" 2>/dev/null || grep -qx 'build error' "$result"; then
    echo "BASELINE $kind does not build"
    IFS=$'\t' read -r -a fields <<<"${base[$kind]}"
    for test in "${fields[@]}"; do [ -n "$test" ] && broken[$test]=1; done
    continue
  fi
  while IFS=$'\t' read -r test verdict; do
    [ "$verdict" = PASS ] && continue
    echo "BASELINE $test: $verdict"
    broken[$test]=1
  done <"$result"
done

passed=0
failed=0
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id unit file line _ _ _ test waiver <<<"$row"
  verdict=$(cat "$OUT/$id/result" 2>/dev/null || echo "NOKILL no result")
  where="$unit $file:$line $test"
  if [ -n "${broken[$test]:-}" ]; then
    echo "UNCHECKED $id $where: the test fails without the mutant"
  elif [[ $verdict == FAIL* ]]; then
    echo "KILLED $id $where: ${verdict#FAIL }"
    passed=$((passed + 1))
    continue
  elif [ "$verdict" = EQUIVALENT ]; then
    echo "EQUIVALENT $id $where: dv/mutants/eqy/$id.eqy"
    passed=$((passed + 1))
    continue
  elif [ "$verdict" = PASS ] && [ -n "${waiver:-}" ]; then
    echo "WAIVED $id $where: $waiver"
    passed=$((passed + 1))
    continue
  elif [ "$verdict" = PASS ]; then
    echo "SURVIVED $id $where"
  else
    echo "NOT-A-KILL $id $where: ${verdict#NOKILL }"
  fi
  failed=$((failed + 1))
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
