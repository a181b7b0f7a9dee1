#!/usr/bin/env bash
# Build and run one unit testbench: dv/unit/run_unit.sh <unit>
set -euo pipefail
unit=$1
out=build/unit/$unit
mkdir -p "$out"
chk=()
[ -f dv/chk/ojv_chk.f ] && chk=(-f dv/chk/ojv_chk.f)
verilator --binary --timing --assert -j 0 -Wno-fatal \
  --x-initial unique --x-assign unique \
  -f rtl/ojv_lsu.f "${chk[@]}" "dv/unit/$unit/tb_ojv_$unit.sv" \
  --top-module "tb_ojv_$unit" -Mdir "$out" >"$out/build.log" 2>&1 ||
  { tail -40 "$out/build.log"; echo "FAIL unit $unit: build"; exit 1; }
log=$out/run.log
set +e
timeout 120 "$out/Vtb_ojv_$unit" +verilator+rand+reset+2 +verilator+seed+1 >"$log" 2>&1
status=$?
set -e
tail -5 "$log"
if [ $status -ne 0 ] || ! grep -Eq '^[0-9]+ passed, 0 failed$' "$log"; then
  echo "FAIL unit $unit (exit $status)"
  exit 1
fi
echo "PASS unit $unit"
