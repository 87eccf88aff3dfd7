#!/usr/bin/env bash
# Runs the test manifest in parallel and prints one line per test and a summary.
set -u

manifest=${1:-dv/tests.list}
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
if [ ! -f "$manifest" ]; then
  echo "no test manifest $manifest"
  exit 2
fi
mkdir -p "$out"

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
  timeout "$limit" bash -c "$cmd" >"$log" 2>&1
  local rc=$?
  local verdict=FAIL
  if [ $rc -eq 0 ] && grep -q "^TEST PASSED" "$log"; then
    verdict=PASS
  elif [ $rc -eq 124 ]; then
    verdict=TIMEOUT
  fi
  printf '%s %s %ds\n' "$verdict" "$name" $((SECONDS - start)) >"$out/$name.result"
}
export -f run_one
export SIM_TEMPLATE SIM_RANDOM_INIT out limit cache

rm -f "$out"/*.result
grep -v '^\s*#' "$manifest" | grep -v '^\s*$' | grep -E "$filter" |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

passed=0
failed=0
known_failed=0
for result in "$out"/*.result; do
  [ -e "$result" ] || continue
  read -r verdict name secs <"$result"
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS    $name ($secs)"
  elif [ -f "$known" ] && grep -qE "^${name}([[:space:]]|$)" "$known"; then
    known_failed=$((known_failed + 1))
    echo "KNOWN   $name ($verdict, $secs) listed in $known"
  else
    failed=$((failed + 1))
    echo "$verdict    $name ($secs), log in $out/$name.log"
  fi
done

echo "known issues failing as listed: $known_failed"
echo "$passed passed, $failed failed"
if [ $((passed + failed + known_failed)) -eq 0 ]; then
  echo "no test ran"
  exit 1
fi
[ $failed -eq 0 ]
