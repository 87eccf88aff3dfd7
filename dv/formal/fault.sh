#!/usr/bin/env bash
# Applies a one-line fault to a copy of the design and runs one proof and,
# if named, one test-list line on that copy.
#   dv/formal/fault.sh FILE 'OLD TEXT' 'NEW TEXT' PROOF|- [TEST]
# The copy is made in a new folder under build/fault (FAULT_DIR), never over
# the sources. A test runs through SIM_TEMPLATE, as the test runner does
# (make formal-fault sets it).
set -u

if [ $# -lt 4 ]; then
  echo "usage: $0 FILE OLD NEW PROOF [TEST]"
  exit 2
fi
file=$1 old=$2 new=$3 proof=$4 test=${5:-}
root=$(pwd)

mkdir -p "${FAULT_DIR:-build/fault}"
copy=$(mktemp -d "${FAULT_DIR:-build/fault}"/copy.XXXXXX)
copy=$(cd "$copy" && pwd)
cp -r rtl dv scripts "$copy"/
cd "$copy" || exit 2

# The old text must name exactly one line.
hits=$(grep -cF -- "$old" "$file")
if [ "$hits" != 1 ]; then
  echo "fault: '$old' found on $hits lines of $file"
  exit 2
fi
OLD="$old" NEW="$new" python3 - "$file" <<'EOF'
import os, sys
path = sys.argv[1]
text = open(path).read()
open(path, "w").write(text.replace(os.environ["OLD"], os.environ["NEW"], 1))
EOF
diff <(cd "$root" && cat "$file") "$file"

# PROOF ON THE COPY, unless the proof is given as -
proof_rc=0
if [ "$proof" != - ]; then
  # A fault text with a quote reaches MAKEFLAGS through make, where the job
  # server code of the proof tool fails to parse it, so the flags are dropped.
  MAKEFLAGS= MFLAGS= ${SBY:-sby} -f dv/formal/$proof.sby -d proof > proof.log 2>&1
  proof_rc=$?
  grep -E "summary: (Elapsed clock|  failed|counterexample)|DONE" proof.log
fi

# TEST ON THE COPY
test_rc=0
if [ -n "$test" ]; then
  line=$(grep -E "^$test " dv/tests.list)
  if [ -z "$line" ]; then
    echo "fault: no test-list line $test"
    exit 2
  fi
  if [ -z "${SIM_TEMPLATE:-}" ]; then
    echo "fault: SIM_TEMPLATE is not set"
    exit 2
  fi
  read -r _ list top seed args <<<"$line"
  cmd=${SIM_TEMPLATE//\{list\}/$list}
  cmd=${cmd//\{top\}/$top}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{args\}/$args}
  cmd=${cmd//\{cache\}/$copy/cache}
  bash -c "$cmd" > test.log 2>&1
  test_rc=$?
  grep -m 3 -E "Error|error|FAILED|PASSED" test.log
fi

echo "fault: proof exit $proof_rc, test exit $test_rc, copy in $copy"
