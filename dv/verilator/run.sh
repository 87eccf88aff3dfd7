#!/bin/bash
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(realpath -m "${1:-$root/build/verilator}")
shift $(($# > 0 ? 1 : 0))
names=("$@")
verilator=${VERILATOR:-verilator}
list=${TEST_LIST:-dv/tests.list}
known=${KNOWN_ISSUES:-dv/known_issues.list}
jobs=${VERILATOR_JOBS:-$(nproc)}
limit=${VERILATOR_TIME_LIMIT:-3600}
coverage=${VERILATOR_COVERAGE:-0}
opt=${VERILATOR_OPT:-}
reuse=${VERILATOR_REUSE:-0}
top_list=dv/tb/bslc_tb_skewed.f

cd "$root" || exit 1
mkdir -p "$build/logs" "$build/results"
rm -f "$build"/results/*

# TESTS
# Every top-level line of the test list, or the named ones. Random start
# state maps to the simulator's random reset of every variable.
lines=$(grep -v '^\s*#' "$list" | awk -v f="$top_list" '$2 == f')
if [ ${#names[@]} -gt 0 ]; then
  pattern="^($(IFS='|'; echo "${names[*]}")) "
  lines=$(grep -E "$pattern" <<<"$lines")
fi
if [ -z "$lines" ]; then
  echo "no top-level test selected from $list"
  exit 1
fi
tops=$(awk '{ print $3 }' <<<"$lines" | sort -u)

# BUILD
# Lint and style warnings are left to the lint target, which runs -Wall on the RTL alone.
flags=(--binary --timing --assert -Wno-lint -Wno-style --x-initial unique)
if [ "$coverage" = 1 ]; then
  flags+=(--coverage-line --coverage-user)
  mkdir -p "$build/coverage"
fi
# The generated C++ of the full top holds a few very large functions, which
# take most of the build at the compiler's default level; -O0 shortens it.
[ -n "$opt" ] && flags+=(-MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=$opt OPT_GLOBAL=$opt")
start=$(date +%s)
pids=()
for top in $tops; do
  [ "$reuse" = 1 ] && [ -x "$build/$top/vtb" ] && continue
  (
    "$verilator" "${flags[@]}" --top-module "$top" -f "$top_list" -Mdir "$build/$top" -o vtb \
      -j "$(((jobs + 1) / 2))" > "$build/logs/build_$top.log" 2>&1
  ) &
  pids+=($!)
done
failed_build=0
for pid in "${pids[@]}"; do wait "$pid" || failed_build=1; done
for top in $tops; do
  if [ ! -x "$build/$top/vtb" ] || [ $failed_build = 1 ]; then
    tail -n 40 "$build/logs/build_$top.log"
    echo "verilator build of $top failed, see $build/logs/build_$top.log"
    exit 1
  fi
done
built=$(($(date +%s) - start))
echo "built $(echo $tops) in $built s"

# RUNS
run_one() {
  local name=$1 top=$3 seed=$4
  shift 4
  local args=("$@")
  local cov=()
  args=("${args[@]//\{random_init\}/+verilator+rand+reset+2}")
  args=("${args[@]//\{seed\}/$seed}")
  [ "$coverage" = 1 ] && cov=(+verilator+coverage+file+"$build/coverage/$name.dat")
  local log=$build/logs/$name.log
  local begin=$SECONDS
  timeout "$limit" "$build/$top/vtb" +verilator+seed+"$seed" "${args[@]}" "${cov[@]}" \
    > "$log" 2>&1
  local rc=$?
  local verdict=FAIL
  if [ $rc -eq 0 ] && grep -qx "TEST PASSED $name" "$log"; then
    verdict=PASS
  elif [ $rc -eq 124 ]; then
    verdict=TIMEOUT
  fi
  echo "$verdict $name $((SECONDS - begin))s" > "$build/results/$name"
}
export -f run_one
export build coverage limit

start=$(date +%s)
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <<<"$lines"
ran=$(($(date +%s) - start))

passed=0
failed=0
known_failed=0
for result in "$build"/results/*; do
  read -r verdict name secs < "$result"
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS    $name ($secs)"
  elif [ -f "$known" ] && grep -qE "^${name}([[:space:]]|$)" "$known"; then
    known_failed=$((known_failed + 1))
    echo "KNOWN   $name ($verdict, $secs) listed in $known"
  else
    failed=$((failed + 1))
    echo "$verdict    $name ($secs), log in $build/logs/$name.log"
  fi
done
echo "build $built s, runs $ran s on $jobs jobs"
echo "known issues failing as listed: $known_failed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
