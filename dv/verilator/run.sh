#!/bin/bash
set -u

# The whole script is one function, so that bash has read all of it before it
# starts, and a long run is not upset when the file changes under it.
main() {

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
# With VERILATOR_NEW=1 only the lines that have no result in the folder yet
# are taken, with the named ones.
if [ "${VERILATOR_NEW:-0}" = 1 ]; then
  pattern="^($(IFS='|'; echo "${names[*]:-}")) "
  lines=$(while read -r line; do
    name=${line%% *}
    if [ ! -f "$out/results/$name" ] || { [ ${#names[@]} -gt 0 ] && grep -qE "$pattern" <<<"$line"; }; then
      echo "$line"
    fi
  done <<<"$lines")
elif [ ${#names[@]} -gt 0 ]; then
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

# GROUPS
# A top-level model holds one group of tests, the cases of one run_test_NAME
# task of dv/tests, so that its test dispatch stays small enough to compile.
# A unit bench is one model per file list and top.
groups=$(awk '
  /^task automatic run_test_[a-z0-9_]+\(string name, output bit found\)/ {
    group = $3; sub(/^run_test_/, "", group); sub(/\(.*$/, "", group); next }
  /^endtask/ { group = "" }
  group != "" && match($0, /^ *"[A-Za-z0-9_]+":/) {
    name = substr($0, RSTART, RLENGTH); gsub(/[ ":]/, "", name); print name, group }
  ' dv/tests/*.svh)
if [ -z "$groups" ]; then
  echo "no test group found in dv/tests"
  exit 1
fi
# A unit bench may split its dispatch the same way, into blocks of case items
# under `ifdef BSLC_TB_RUN_NAME, which give its +test= names the group name.
groups+=$'\n'$(awk '
  FNR == 1 { bench = "" }
  /^module [A-Za-z0-9_]+/ && bench == "" { bench = $2; sub(/[;(#].*$/, "", bench) }
  /^`ifdef BSLC_TB_RUN_[A-Z0-9_]+$/ { group = tolower(substr($2, 13)); next }
  /^`endif/ { group = "" }
  group != "" && match($0, /^ *"[A-Za-z0-9_]+":/) {
    name = substr($0, RSTART, RLENGTH); gsub(/[ ":]/, "", name); print bench ":" name, group }
  ' dv/unit/*/*.sv)
lines=$(awk -v map="$groups" '
  BEGIN { n = split(map, m, "\n"); for (i = 1; i <= n; i++) { split(m[i], pair, " "); group[pair[1]] = pair[2] } }
  {
    f = $2; sub(/^.*\//, "", f); sub(/\.f$/, "", f); key = f "/" $3
    if ($2 !~ /^dv\/unit\//) {
      test = "basic"
      for (i = 5; i <= NF; i++) if ($i ~ /^\+TEST=/) test = substr($i, 7)
      if (!(test in group)) { print "no group has test " test " of line " $1 > "/dev/stderr"; bad = 1 }
      key = key "/" group[test]
    } else {
      for (i = 5; i <= NF; i++) if ($i ~ /^\+test=/ && ($3 ":" substr($i, 7)) in group) key = key "/" group[$3 ":" substr($i, 7)]
    }
    print key, $0
  }
  END { exit bad }' <<<"$lines") || exit 1

# A run of some lines keeps the results and data of the others, so that a
# later run can add lines to the same folder.
awk '{ print $2 }' <<<"$lines" | while read -r name; do rm -f "$out/results/$name"; done

# The revision of the tree each line runs on goes into its result, with the
# hash of rtl/, so that the report can tell which data may be merged.
revision=$(git rev-parse --short HEAD 2>/dev/null || echo none)
[ -n "$(git status --porcelain -- dv rtl 2>/dev/null)" ] && revision=$revision+changes
rtl_tree=$(git rev-parse --short HEAD:rtl 2>/dev/null || echo none)
[ -n "$(git status --porcelain -- rtl 2>/dev/null)" ] && rtl_tree=$rtl_tree+changes

# ORDER
# One model per file list, top and group. The top-level models of both
# builds come first, the one with the most lines first and the builds taking
# turns, so that runs start early in both, and the unit benches follow.
models=$(awk '{ print $1, $3, $4 }' <<<"$lines" | sort | uniq -c | sort -k1,1nr -k2,2 |
  awk '{ kind = ($3 ~ /^dv\/unit\//) ? "unit" : $3; rank[kind]++
         print (kind == "unit") ? 1 : 0, rank[kind], $2, $3, $4 }' |
  sort -k1,1n -k2,2n -s | awk '{ print $3, $4, $5 }')
# with VERILATOR_REUSE=1 the models already built go first
if [ "$reuse" = 1 ]; then
  models=$(while read -r key rest; do
    [ -x "$out/models/$key/vtb" ] && echo "0 $key $rest" || echo "1 $key $rest"
  done <<<"$models" | sort -k1,1n -s | cut -d' ' -f2-)
fi
model_count=$(wc -l <<<"$models")

# BUILD
# Lint and style warnings are left to the lint target, which runs -Wall on the
# RTL alone. Without Verilator's own optimizations (-O0) circular
# combinational signals stay whole and each gives a warning.
# Verilator writes the C++ and ends before make compiles it, because with
# --binary it keeps the 2 to 3 GB of a top-level design while the compiler
# runs, and two such builds beside other jobs ran the machine out of memory.
flags=(--main --exe --timing --assert -Wno-lint -Wno-style -Wno-UNOPTFLAT --x-initial unique)
if [ "$coverage" = 1 ]; then
  flags+=(--coverage-line --coverage-user "${VERILATOR_COVERAGE_CONFIG:-dv/coverage/coverage.vlt}")
fi
[ "$threads" -gt 1 ] && flags+=(--threads "$threads")
read -r -a extra <<<"${VERILATOR_FLAGS:-}"
flags+=("${extra[@]}")
# The generated C++ of the full top holds a few very large functions, which
# take most of the build at the compiler's default level.
make_opts=()
if [ -n "$opt" ]; then
  make_opts=("OPT_FAST=$opt" "OPT_SLOW=$opt" "OPT_GLOBAL=$opt")
fi

# Up to VERILATOR_BUILD_SLOTS models build at once, each with VERILATOR_JOBS
# compile jobs, and up to VERILATOR_RUNS runs go on beside them. With
# VERILATOR_CORES set, builds and runs together take no more cores than that,
# a build counting as its compile jobs and a run as one. Waiting runs take a
# free core before a waiting build does, but leave VERILATOR_BUILD_CORES (the
# jobs of one build by default) to the builds while models are left to build. A build waits until
# VERILATOR_MIN_FREE_GB of memory are available, and a build starts at least
# VERILATOR_BUILD_GAP seconds after one that is still going, because a build
# reaches its peak only minutes after it starts. Verilator skips a model whose sources and
# options are unchanged (--skip-identical), and make then recompiles nothing.
min_free=${VERILATOR_MIN_FREE_GB:-0}
per_build=$jobs
run_slots=${VERILATOR_RUNS:-$jobs}
build_slots=${VERILATOR_BUILD_SLOTS:-1}
build_gap=${VERILATOR_BUILD_GAP:-60}
cores=${VERILATOR_CORES:-$((build_slots * per_build + run_slots))}
build_cores=${VERILATOR_BUILD_CORES:-$per_build}
unit_slots=${VERILATOR_UNIT_SLOTS:-$build_slots}
if [ "$per_build" -gt "$cores" ] || [ "$build_slots" -lt 1 ] || [ "$run_slots" -lt 1 ]; then
  echo "VERILATOR_CORES=$cores leaves no room for a build of $per_build jobs, or no slot is left"
  exit 1
fi
printf '%s\n' "${flags[@]}" > "$out/logs/flags"

build_one() {
  local key=$1 file_list=$2 top=$3
  local dir=$out/models/$key stem=$out/logs/build_${key//\//_}
  local flags=()
  local group=${key#*/*/}
  mapfile -t flags < "$out/logs/flags"
  [ "$group" != "$key" ] && flags+=(+define+BSLC_TB_GROUP_"${group^^}")
  # A built model keeps its compile jobs, because Verilator counts them among
  # the options that --skip-identical compares.
  local build_jobs=$per_build recorded
  recorded=$(sed -n '2s/.* -j \([0-9][0-9]*\)"$/\1/p' "$dir"/V*__verFiles.dat 2>/dev/null | head -n 1)
  [ -n "$recorded" ] && build_jobs=$recorded
  local begin=$SECONDS
  mkdir -p "$dir"
  # the peak is that of the largest process, Verilator or one compile
  MAKE_OPTS="${make_opts[*]}" /usr/bin/time -v -o "$stem.usage" bash -c '
    "$1" "${@:6}" --top-module "$2" -f "$3" -Mdir "$4" -o vtb -j "$5" &&
      make -C "$4" -f "V$2.mk" -j "$5" ${MAKE_OPTS:-}' _ \
    "$verilator" "$top" "$file_list" "$dir" "$build_jobs" "${flags[@]}" > "$stem.log" 2>&1
  local rc=$?
  echo "$rc $((SECONDS - begin)) $(awk '/Maximum resident/ { print $NF }' "$stem.usage")" \
    > "$stem.time.part"
  mv "$stem.time.part" "$stem.time"
}

available_gb() {
  awk '/^MemAvailable:/ { print int($2 / 1048576) }' /proc/meminfo
}

# RUNS
run_one() {
  local key=$1 name=$2 file_list=$3 top=$4 seed=$5
  shift 5
  local args=("$@")
  local data=${key%%/*}
  local model=$out/models/$key/vtb
  local cov=()
  args=("${args[@]//\{random_init\}/+verilator+rand+reset+2}")
  args=("${args[@]//\{seed\}/$seed}")
  if [ "$coverage" = 1 ]; then
    mkdir -p "$out/coverage/$data"
    rm -f "$out/coverage/$data/$name.dat"
    cov=(+verilator+coverage+file+"$out/coverage/$data/$name.dat")
  fi
  local log=$out/logs/$name.log
  local begin=$SECONDS
  local status=1
  [ -f "$out/logs/build_${key//\//_}.time" ] && read -r status _ < "$out/logs/build_${key//\//_}.time"
  if [ "$status" != 0 ] || [ ! -x "$model" ]; then
    echo "no model $model" > "$log"
    echo "FAIL $name 0s $key $revision $rtl_tree" > "$out/results/$name"
    return
  fi
  # in the script's own process group, so that stopping the script stops its runs
  timeout --foreground "$limit" "$model" +verilator+seed+"$seed" "${args[@]}" "${cov[@]}" > "$log" 2>&1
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
  echo "$verdict $name $((SECONDS - begin))s $key $revision $rtl_tree" > "$out/results/$name.part"
  mv "$out/results/$name.part" "$out/results/$name"
}

# BUILDS AND RUNS
# One loop starts the builds in their order and the runs of each model as
# soon as its build has ended, and reaps both.
start=$(date +%s)
while read -r key _; do rm -f "$out/logs/build_${key//\//_}.time"; done <<<"$models"
mapfile -t build_queue <<<"$models"
run_queue=()
declare -A build_pids=() run_pids=()
build_failed=0
build_secs=0
last_build=-$build_gap
stamp() { date -u +%H:%M:%S; }

build_done() {
  local key=$1 stem=$out/logs/build_${1//\//_} rc=1 secs=0 peak=0
  [ -f "$stem.time" ] && read -r rc secs peak < "$stem.time"
  build_secs=$((build_secs + secs))
  if [ "$rc" = 0 ] && [ -x "$out/models/$key/vtb" ]; then
    echo "$(stamp) built $key in $secs s, peak ${peak:-0} kB"
  else
    build_failed=$((build_failed + 1))
    tail -n 20 "$stem.log"
    echo "$(stamp) verilator build of $key failed, see $stem.log"
  fi
  # the new model's lines take turns with those still waiting, so that the
  # data of every built model grows from the start
  if [ "$run" != 0 ]; then
    local added=() merged=() i
    mapfile -t added < <(awk -v key="$key" '$1 == key' <<<"$lines")
    for ((i = 0; i < ${#run_queue[@]} || i < ${#added[@]}; i++)); do
      [ $i -lt ${#run_queue[@]} ] && merged+=("${run_queue[$i]}")
      [ $i -lt ${#added[@]} ] && merged+=("${added[$i]}")
    done
    run_queue=("${merged[@]}")
  fi
}

# A file knobs in the folder changes the slots and cores while the run goes
# on, one NAME=NUMBER a line (BUILD_SLOTS, UNIT_SLOTS, RUNS, CORES,
# BUILD_CORES), and STOP=1 starts nothing new, so that the run ends once the
# builds and runs under way have ended. The lines left have no result.
read_knobs() {
  local name value
  [ -f "$out/knobs" ] || return 0
  while IFS='=' read -r name value; do
    [[ $value =~ ^[0-9]+$ ]] || continue
    case $name in
      BUILD_SLOTS) build_slots=$value ;;
      UNIT_SLOTS) unit_slots=$value ;;
      RUNS) run_slots=$value ;;
      CORES) cores=$value ;;
      BUILD_CORES) build_cores=$value ;;
      STOP) [ "$value" = 1 ] && { build_queue=(); run_queue=(); } ;;
    esac
  done < "$out/knobs"
}

while [ ${#build_queue[@]} -gt 0 ] || [ ${#run_queue[@]} -gt 0 ] ||
      [ ${#build_pids[@]} -gt 0 ] || [ ${#run_pids[@]} -gt 0 ]; do
  read_knobs
  running=" $(jobs -rp | tr '\n' ' ') "
  for pid in "${!build_pids[@]}"; do
    if [[ $running != *" $pid "* ]]; then
      wait "$pid"
      key=${build_pids[$pid]}
      unset "build_pids[$pid]"
      build_done "$key"
    fi
  done
  for pid in "${!run_pids[@]}"; do
    if [[ $running != *" $pid "* ]]; then
      wait "$pid"
      name=${run_pids[$pid]}
      unset "run_pids[$pid]"
      echo "$(stamp) $(cat "$out/results/$name" 2>/dev/null || echo "FAIL $name no result")"
    fi
  done

  # Runs first, then a build if cores and memory allow. While models are
  # left to build, runs keep VERILATOR_BUILD_CORES free for them. Once only
  # unit benches are left, which are small, VERILATOR_UNIT_SLOTS of them
  # build at once without a gap, and the runs keep their cores free.
  used=$(( ${#build_pids[@]} * per_build + ${#run_pids[@]} ))
  slots=$build_slots
  keep=$build_cores
  gap=$build_gap
  if [ ${#build_queue[@]} -gt 0 ] && [[ ${build_queue[0]} == *" dv/unit/"* ]]; then
    slots=$unit_slots
    keep=$((unit_slots * per_build > build_cores ? unit_slots * per_build : build_cores))
    gap=0
  fi
  run_cores=$cores
  if [ ${#build_queue[@]} -gt 0 ] || [ ${#build_pids[@]} -gt 0 ]; then
    run_cores=$((cores > keep ? cores - keep : 1))
  fi
  while [ ${#run_queue[@]} -gt 0 ] && [ ${#run_pids[@]} -lt "$run_slots" ] &&
        [ $((used + 1)) -le "$cores" ] && [ $((${#run_pids[@]} + 1)) -le "$run_cores" ]; do
    line=${run_queue[0]}
    run_queue=("${run_queue[@]:1}")
    [ -z "$line" ] && continue
    # shellcheck disable=SC2086
    run_one $line &
    set -- $line
    run_pids[$!]=$2
    used=$((used + 1))
  done
  if [ ${#build_queue[@]} -gt 0 ] && [ ${#build_pids[@]} -lt "$slots" ] &&
     [ $((used + per_build)) -le "$cores" ] &&
     { [ ${#build_pids[@]} -eq 0 ] || [ $((SECONDS - last_build)) -ge "$gap" ]; }; then
    read -r key file_list top <<<"${build_queue[0]}"
    if [ "$reuse" = 1 ] && [ -x "$out/models/$key/vtb" ]; then
      build_queue=("${build_queue[@]:1}")
      stem=$out/logs/build_${key//\//_}
      echo "reused" > "$stem.log"
      echo "0 0 0" > "$stem.time"
      build_done "$key"
      continue
    fi
    if [ "$(available_gb)" -ge "$min_free" ]; then
      build_queue=("${build_queue[@]:1}")
      build_one "$key" "$file_list" "$top" &
      build_pids[$!]=$key
      last_build=$SECONDS
      echo "$(stamp) building $key"
      continue
    fi
  fi
  sleep 1
done
ran=$(($(date +%s) - start))
echo "built $model_count models in $build_secs s of build time, up to $build_slots at a time with $per_build jobs each"
if [ "$run" = 0 ]; then
  [ $build_failed -eq 0 ]
  exit
fi

# RESULTS
# A line that fails in Verilator alone is listed as verilator:NAME, so that
# the simulator's own run of the line is still checked.
passed=0
failed=0
known_failed=0
while read -r name; do
  result=$out/results/$name
  verdict=FAIL
  secs=0s
  [ -f "$result" ] && read -r verdict _ secs _ < "$result"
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
done < <(awk '{ print $2 }' <<<"$lines")
echo "builds and runs $ran s, up to $run_slots runs at a time"
echo "known issues failing as listed: $known_failed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $build_failed -eq 0 ]
}

main "$@"
exit
