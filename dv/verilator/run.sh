#!/bin/bash
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(realpath -m "${1:-$root/build/verilator}")
shift $(($# > 0 ? 1 : 0))
tests=("$@")
[ ${#tests[@]} -gt 0 ] || tests=(basic)
verilator=${VERILATOR:-verilator}
seed=1

# BUILD
# Lint and style warnings are left to the lint target, which runs -Wall on the RTL alone.
cd "$root" || exit 1
mkdir -p "$build/logs"
start=$(date +%s)
if ! "$verilator" --binary --timing --assert -Wno-lint -Wno-style \
    --top-module bslc_tb_rows64 -f dv/tb/bslc_tb_skewed.f \
    -Mdir "$build" -o vtb -j 0 > "$build/logs/build.log" 2>&1; then
  tail -n 40 "$build/logs/build.log"
  echo "verilator build failed, see $build/logs/build.log"
  exit 1
fi
echo "built $build/vtb in $(($(date +%s) - start)) s"

# RUNS
failed=0
for name in "${tests[@]}"; do
  log=$build/logs/$name.log
  timeout 3600 "$build/vtb" +verilator+seed+$seed +TEST="$name" > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -qx "TEST PASSED $name" "$log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (exit $rc), see $log"
    failed=1
  fi
done
exit $failed
