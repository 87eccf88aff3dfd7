#!/usr/bin/env bash
set -euo pipefail

candidates=${1:-dv/mutants/candidates.tsv}
seed=${MUTANT_SEED:-balcony-slc-mutants}
quota_control="ports=2 crossbar=1 idf=1 slice-control=5 data-pipeline=2 registers=2 top=1 common=1"
quota_datapath="ports=3 crossbar=1 idf=1 slice-control=5 data-pipeline=2 registers=1 top=1 common=1"

# same byte stream for every draw, from the seed phrase
random_source() {
  openssl enc -aes-256-ctr -pass pass:"$seed" -pbkdf2 -nosalt </dev/zero 2>/dev/null
}

for class in control datapath; do
  quota_var=quota_$class
  for entry in ${!quota_var}; do
    unit=${entry%=*}
    count=${entry#*=}
    grep -v '^#' "$candidates" |
      awk -F'\t' -v unit="$unit" -v class="$class" '$1 == unit && $2 == class' |
      shuf -n "$count" --random-source=<(random_source)
  done
done
