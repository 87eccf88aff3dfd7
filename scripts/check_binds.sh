#!/usr/bin/env bash
# Checks that every checker and cover bind of dv/checkers reads nets that exist.
set -u

cd "$(dirname "$0")/.." || exit 2
slang=${SLANG:-slang}
out=${BIND_CHECK_OUT:-build/bind_check}
lists=${BIND_CHECK_LISTS:-dv/tests.list dv/regress.list dv/perf.list}
mkdir -p "$out"
status=0

# NETTYPE
# A name that the bound unit lacks becomes an undriven implicit net unless
# implicit nets are off, so every bind must sit after `default_nettype none.
binds=0
for file in dv/checkers/*.sv; do
  count=$(awk -v file="$file" '
    /^[[:space:]]*`default_nettype[[:space:]]+none/ { none = 1; next }
    /^[[:space:]]*`default_nettype/ { none = 0; next }
    /^[[:space:]]*bind[[:space:]]/ {
      n++
      if (!none) { printf "%s:%d: bind with implicit nets on\n", file, NR > "/dev/stderr"; bad = 1 }
    }
    END { print n + 0; exit bad }' "$file") || status=1
  binds=$((binds + count))
done
if [ "$binds" -eq 0 ]; then
  echo "no bind found in dv/checkers"
  exit 1
fi

# FILE LISTS
# The files a list names, with the lists it includes.
expand_list() {
  local line
  while read -r line; do
    case $line in
      -f\ *) expand_list "${line#-f }" ;;
      '' | '#'* | +*) ;;
      *) echo "$line" ;;
    esac
  done < "$1"
}

# ELABORATION
# Every file list and top of the test lists that reads a checker file is
# elaborated. Any error fails, and so do an implicit net anywhere and a
# warning in a checker file. slang makes an implicit net of a missing name in
# a bind even under `default_nettype none, where the simulators stop, so the
# implicit-net warning is turned on. Some benches set no time scale or use a
# name above its declaration, which the simulators accept, so the same is
# allowed here.
flags=(--timescale 1ns/1ps --allow-use-before-declare --error-limit 50 -Wunused-implicit-net)
pairs=$(cat $lists | grep -v '^\s*#' | awk 'NF >= 3 { print $2, $3 }' | sort -u)
checked=0
while read -r list top; do
  [ -f "$list" ] || { echo "missing file list $list"; status=1; continue; }
  expand_list "$list" | grep -q '^dv/checkers/' || continue
  log=$out/$(basename "$list" .f)_$top.log
  if ! "$slang" "${flags[@]}" -f "$list" --top "$top" > "$log" 2>&1; then
    echo "FAIL $list $top, see $log"
    grep -m 5 'error:' "$log"
    status=1
  elif grep -qE 'warning: implicit net|^dv/checkers/[^:]*:[0-9]+:[0-9]+: warning:' "$log"; then
    echo "FAIL $list $top: implicit nets or warnings in checker files, see $log"
    grep -m 5 -E 'warning: implicit net|^dv/checkers/.*warning:' "$log"
    status=1
  elif ! grep -q '^Build succeeded' "$log"; then
    echo "FAIL $list $top: no build result in $log"
    status=1
  else
    echo "PASS $list $top"
  fi
  checked=$((checked + 1))
done <<<"$pairs"

echo "$binds binds in dv/checkers, $checked file lists and tops elaborated"
if [ "$checked" -eq 0 ]; then
  echo "no file list reads dv/checkers"
  exit 1
fi
exit $status
