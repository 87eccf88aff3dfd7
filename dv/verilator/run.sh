#!/bin/bash
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(realpath -m "${1:-$root/build/verilator}")
shift $(($# > 0 ? 1 : 0))
names=("$@")
verilator=${VERILATOR:-verilator}
list=${TEST_LIST:-dv/tests.list}
known=${KNOWN_ISSUES:-dv/known_issues.list}
jobs=${VERILATOR_JOBS:-4}
limit=${VERILATOR_TIME_LIMIT:-3600}
coverage=${VERILATOR_COVERAGE:-0}
opt=${VERILATOR_OPT:-}
reuse=${VERILATOR_REUSE:-0}
threads=${VERILATOR_THREADS:-1}
builds=${VERILATOR_BUILDS:-skewed decoupled}
units=${VERILATOR_UNITS:-0}
tops=${VERILATOR_TOPS:-}
run=${VERILATOR_RUN:-1}

cd "$root" || exit 1
mkdir -p "$out/logs" "$out/results" "$out/models"
rm -f "$out"/results/*

# TESTS
# Every top-level line of the test list for each build, or the named ones, and
# the unit lines with VERILATOR_UNITS=1. Random start state maps to
# Verilator's random reset of every variable.
top_lists=()
for b in $builds; do
  if [ ! -f "dv/tb/bslc_tb_$b.f" ]; then
    echo "no testbench file list for build $b"
    exit 1
  fi
  top_lists+=("dv/tb/bslc_tb_$b.f")
done
lines=$(grep -v '^\s*#' "$list" | grep -v '^\s*$' |
  awk -v lists="${top_lists[*]}" -v units="$units" '
    BEGIN { n = split(lists, l, " "); for (i = 1; i <= n; i++) want[l[i]] = 1 }
    ($2 in want) || (units == 1 && $2 ~ /^dv\/unit\//)')
if [ ${#names[@]} -gt 0 ]; then
  pattern="^($(IFS='|'; echo "${names[*]}")) "
  lines=$(grep -E "$pattern" <<<"$lines")
fi
if [ -n "$tops" ]; then
  lines=$(awk -v tops="$tops" 'BEGIN { n = split(tops, t, " "); for (i = 1; i <= n; i++) want[t[i]] = 1 }
    $3 in want' <<<"$lines")
fi
if [ -z "$lines" ]; then
  echo "no test selected from $list"
  exit 1
fi

# one model per file list and top, named after both
models=$(awk '{ f = $2; sub(/^.*\//, "", f); sub(/\.f$/, "", f); print f "/" $3, $2, $3 }' \
  <<<"$lines" | sort -u)
model_count=$(wc -l <<<"$models")

# BUILD
# Lint and style warnings are left to the lint target, which runs -Wall on the
# RTL alone. Without Verilator's own optimizations (-O0) circular
# combinational signals stay whole and each gives a warning.
flags=(--binary --timing --assert -Wno-lint -Wno-style -Wno-UNOPTFLAT --x-initial unique)
if [ "$coverage" = 1 ]; then
  flags+=(--coverage-line --coverage-user "${VERILATOR_COVERAGE_CONFIG:-dv/coverage/coverage.vlt}")
fi
[ "$threads" -gt 1 ] && flags+=(--threads "$threads")
read -r -a extra <<<"${VERILATOR_FLAGS:-}"
flags+=("${extra[@]}")
# The generated C++ of the full top holds a few very large functions, which
# take most of the build at the compiler's default level.
if [ -n "$opt" ]; then
  flags+=(-MAKEFLAGS "OPT_FAST=$opt" -MAKEFLAGS "OPT_SLOW=$opt" -MAKEFLAGS "OPT_GLOBAL=$opt")
fi

# Builds share the job budget. One at a time by default, because the C++ of
# one top took about 10 GB to compile. Verilator skips a model whose sources
# and options are unchanged (--skip-identical), and make then recompiles
# nothing.
parallel=${VERILATOR_PARALLEL_BUILDS:-1}
[ "$parallel" -gt "$jobs" ] && parallel=$jobs
[ "$parallel" -gt "$model_count" ] && parallel=$model_count
per_build=$((jobs / parallel > 0 ? jobs / parallel : 1))
printf '%s\n' "${flags[@]}" > "$out/logs/flags"

build_one() {
  local key=$1 file_list=$2 top=$3
  local dir=$out/models/$key stem=$out/logs/build_${key//\//_}
  local flags=()
  mapfile -t flags < "$out/logs/flags"
  if [ "$reuse" = 1 ] && [ -x "$dir/vtb" ]; then
    echo "reused" > "$stem.log"
    echo "0" > "$stem.time"
    return 0
  fi
  local begin=$SECONDS
  mkdir -p "$dir"
  "$verilator" "${flags[@]}" --top-module "$top" -f "$file_list" -Mdir "$dir" -o vtb \
    -j "$per_build" > "$stem.log" 2>&1
  echo "$? $((SECONDS - begin))" > "$stem.time"
}
export -f build_one
export out reuse per_build verilator

start=$(date +%s)
rm -f "$out"/logs/build_*.time
awk '{ print $1, $2, $3 }' <<<"$models" | xargs -P "$parallel" -L 1 bash -c 'build_one "$@"' _
built=$(($(date +%s) - start))
build_failed=0
while read -r key file_list top; do
  stem=$out/logs/build_${key//\//_}
  rc=1
  secs=0
  [ -f "$stem.time" ] && read -r rc secs < "$stem.time"
  if [ "$rc" = 0 ] && [ -x "$out/models/$key/vtb" ]; then
    echo "built $key in $secs s"
  else
    build_failed=$((build_failed + 1))
    tail -n 20 "$stem.log"
    echo "verilator build of $key failed, see $stem.log"
  fi
done <<<"$models"
echo "built $model_count models in $built s, $parallel at a time with $per_build jobs each"
if [ "$run" = 0 ]; then
  [ $build_failed -eq 0 ]
  exit
fi

# RUNS
run_one() {
  local name=$1 file_list=$2 top=$3 seed=$4
  shift 4
  local args=("$@")
  local key=${file_list##*/}
  key=${key%.f}
  local model=$out/models/$key/$top/vtb
  local cov=()
  args=("${args[@]//\{random_init\}/+verilator+rand+reset+2}")
  args=("${args[@]//\{seed\}/$seed}")
  if [ "$coverage" = 1 ]; then
    mkdir -p "$out/coverage/$key"
    rm -f "$out/coverage/$key/$name.dat"
    cov=(+verilator+coverage+file+"$out/coverage/$key/$name.dat")
  fi
  local log=$out/logs/$name.log
  local begin=$SECONDS
  local status=1
  [ -f "$out/logs/build_${key}_$top.time" ] && read -r status _ < "$out/logs/build_${key}_$top.time"
  if [ "$status" != 0 ] || [ ! -x "$model" ]; then
    echo "no model $model" > "$log"
    echo "FAIL $name 0s" > "$out/results/$name"
    return
  fi
  timeout "$limit" "$model" +verilator+seed+"$seed" "${args[@]}" "${cov[@]}" > "$log" 2>&1
  local rc=$?
  local verdict=FAIL
  # a top-level run must name its own line, a unit bench may print its own name
  local passed_line="^TEST PASSED $name\$"
  [[ $file_list == dv/unit/* ]] && passed_line='^TEST PASSED'
  if [ $rc -eq 0 ] && grep -q "$passed_line" "$log" && ! grep -q '^TEST FAILED' "$log"; then
    verdict=PASS
  elif [ $rc -eq 124 ]; then
    verdict=TIMEOUT
  fi
  echo "$verdict $name $((SECONDS - begin))s $key" > "$out/results/$name"
}
export -f run_one
export coverage limit

start=$(date +%s)
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <<<"$lines"
ran=$(($(date +%s) - start))

# RESULTS
# A line that fails in Verilator alone is listed as verilator:NAME, so that
# the simulator's own run of the line is still checked.
passed=0
failed=0
known_failed=0
for result in "$out"/results/*; do
  read -r verdict name secs _ < "$result"
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS    $name ($secs)"
  elif [ -f "$known" ] && grep -qE "^(verilator:)?${name}([[:space:]]|$)" "$known"; then
    known_failed=$((known_failed + 1))
    echo "KNOWN   $name ($verdict, $secs) listed in $known"
  else
    failed=$((failed + 1))
    echo "$verdict    $name ($secs), log in $out/logs/$name.log"
  fi
done
echo "build $built s, runs $ran s on $jobs jobs"
echo "known issues failing as listed: $known_failed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $build_failed -eq 0 ]
