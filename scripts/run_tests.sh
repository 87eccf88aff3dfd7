#!/usr/bin/env bash
# Runs test manifests in parallel and prints one line per test and a summary.
set -u

if [ $# -eq 0 ]; then
  set -- dv/tests.list
fi
known=${KNOWN_ISSUES:-dv/known_issues.list}
out=${TEST_OUT:-build/test}
jobs=${TEST_JOBS:-$(nproc)}
# The wall-clock limit only stops a run that hangs; the testbench's cycle
# watchdog is the check. The longest runs took over 1,200 s with every core busy.
limit=${TEST_TIME_LIMIT:-3600}
filter=${TEST_FILTER:-.}
cache=${TEST_CACHE:-$out/cache}

if [ -z "${SIM_TEMPLATE:-}" ]; then
  echo "SIM_TEMPLATE is not set"
  exit 2
fi
for manifest in "$@"; do
  if [ ! -f "$manifest" ]; then
    echo "no test manifest $manifest"
    exit 2
  fi
done
mkdir -p "$out"

# The CPU time of a test is the user plus system time of the simulator and
# its children, read by the shell's time keyword, so the first run of each
# model also carries its compile.
run_one() {
  local name=$1 list=$2 top=$3 seed=$4
  shift 4
  local args="$*"
  args=${args//\{random_init\}/${SIM_RANDOM_INIT:-}}
  args=${args//\{seed\}/$seed}
  local cmd=${SIM_TEMPLATE//\{list\}/$list}
  cmd=${cmd//\{cache\}/$cache}
  cmd=${cmd//\{top\}/$top}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{args\}/$args}
  local log="$out/$name.log"
  local start=$SECONDS
  local rc
  local TIMEFORMAT='%3U %3S'
  # One core a run: the simulator's helper threads then share it instead of
  # spreading over idle cores, which costs CPU time and gains no throughput
  # when every core has a run of its own.
  local pin=()
  if [ -n "${TEST_CPUS:-}" ]; then
    local cpus=($TEST_CPUS)
    pin=(taskset -c "${cpus[$(((${TEST_SLOT:-0} + ${TEST_CPU_BASE:-0}) % ${#cpus[@]}))]}")
  fi
  { time "${pin[@]}" timeout "$limit" bash -c "$cmd" >"$log" 2>&1; } 2>"$out/$name.cpu"
  rc=$?
  local user sys
  read -r user sys <"$out/$name.cpu" || { user=0; sys=0; }
  local cpu
  cpu=$(awk -v u="$user" -v s="$sys" 'BEGIN { printf "%.1f", u + s }')
  local verdict=FAIL
  if [ $rc -eq 0 ] && grep -q "^TEST PASSED" "$log"; then
    verdict=PASS
  elif [ $rc -eq 124 ]; then
    verdict=TIMEOUT
  fi
  printf '%s %s %d %s\n' "$verdict" "$name" $((SECONDS - start)) "$cpu" >"$out/$name.result"
}
export -f run_one
export SIM_TEMPLATE SIM_RANDOM_INIT out limit cache

# CORES
# TEST_PIN=0 leaves the runs unpinned.
TEST_CPUS=
if [ "${TEST_PIN:-1}" = 1 ]; then
  if ! command -v taskset >/dev/null 2>&1; then
    echo "taskset is missing (util-linux); set TEST_PIN=0 to run unpinned"
    exit 2
  fi
  TEST_CPUS=$(python3 -c 'import os; print(" ".join(str(c) for c in sorted(os.sched_getaffinity(0))))')
fi
export TEST_CPUS

# SELECTED LINES
selected="$out/selected.list"
cat "$@" | grep -v '^\s*#' | grep -v '^\s*$' | grep -E "$filter" >"$selected"
duplicate=$(awk '{ print $1 }' "$selected" | sort | uniq -d | head -n 1)
if [ -n "$duplicate" ]; then
  echo "test $duplicate is listed twice"
  exit 2
fi

# RUN
rm -f "$out"/*.result "$out"/*.cpu
start=$SECONDS
xargs -P "$jobs" --process-slot-var=TEST_SLOT -L 1 bash -c 'run_one "$@"' _ <"$selected"
wall=$((SECONDS - start))

# SUMMARY
# A line without a result (a crashed runner, for example) is a failure.
passed=0
failed=0
known_failed=0
cpu_total=0
while read -r name _; do
  result="$out/$name.result"
  if [ -f "$result" ]; then
    read -r verdict _ secs cpu <"$result"
  else
    verdict=NORESULT
    secs=0
    cpu=0
  fi
  cpu_total=$(awk -v a="$cpu_total" -v b="$cpu" 'BEGIN { printf "%.1f", a + b }')
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS     $name (${secs}s, ${cpu}s CPU)"
  elif [ -f "$known" ] && grep -qE "^${name}([[:space:]]|$)" "$known"; then
    known_failed=$((known_failed + 1))
    echo "KNOWN    $name ($verdict, ${secs}s, ${cpu}s CPU) listed in $known"
  else
    failed=$((failed + 1))
    echo "$verdict $name (${secs}s, ${cpu}s CPU), log in $out/$name.log"
  fi
done <"$selected"

echo "$passed passed, $failed failed, $known_failed known failing as listed in $known"
echo "CPU time (user plus system) of the tests: ${cpu_total}s, wall time ${wall}s with $jobs jobs"
if [ $((passed + failed + known_failed)) -eq 0 ]; then
  echo "no test ran"
  exit 1
fi
[ $failed -eq 0 ]
