#!/bin/bash
# Usage: dv/coverage/merge.sh OUT DIR...
set -u

if [ $# -lt 2 ]; then
  echo "usage: $0 OUT DIR..."
  exit 2
fi
out=$1
shift
mkdir -p "$out/results" "$out/logs" "$out/coverage"

# LINES
# Every line with a result in a pass folder is copied with its log and data.
# A line found in more than one folder is taken from the last one named, so a
# rerun of a few lines is given after the pass it repairs.
copied=0
for dir in "$@"; do
  if [ ! -d "$dir/results" ]; then
    echo "no results in $dir"
    exit 1
  fi
  for result in "$dir"/results/*; do
    [ -f "$result" ] || continue
    name=$(basename "$result")
    [[ $name == *.part ]] && continue
    if [ -f "$out/results/$name" ] && ! cmp -s "$result" "$out/results/$name"; then
      echo "$name: taken from $dir"
    fi
    cp "$result" "$out/results/$name"
    [ -f "$dir/logs/$name.log" ] && cp "$dir/logs/$name.log" "$out/logs/"
    for data in "$dir"/coverage/*/"$name.dat"; do
      [ -f "$data" ] || continue
      set_dir=$(basename "$(dirname "$data")")
      mkdir -p "$out/coverage/$set_dir"
      cp "$data" "$out/coverage/$set_dir/"
    done
    copied=$((copied + 1))
  done
  # build logs and times, for the figures of each model
  cp "$dir"/logs/build_* "$out/logs/" 2>/dev/null
  [ -f "$dir/seconds" ] && cat "$dir/seconds" >> "$out/seconds"
done
echo "$copied results copied into $out"
[ $copied -gt 0 ]
