#!/usr/bin/env bash
# usage: dv/run_tests.sh [--measure] BUILD_DIR
set -u

# --measure runs only the release measurements, on the eight-lane build
mode=test
if [ "${1:-}" = --measure ]; then
  mode=measure
  shift
fi
out=${1:-build/$mode}
cd "$(dirname "$0")/.."
mkdir -p "$out/logs"
logs="$out/logs"
results="$out/results.txt"
: > "$results"
jobs=$(nproc)
# no log may grow past 1 GiB, so a test that prints without end cannot fill the disk
ulimit -f 1048576
# Limits are seconds of processor time, so a loaded machine does not kill a slow test, and
# the wall clock stops a test that waits without computing after an hour. Both start once
# the run holds its processor slot.
per_test_limit=${TEST_TIME_LIMIT:-600}
measure_limit=${MEASURE_TIME_LIMIT:-1500}
wall_limit=3600
# CI runs the stages under make -j, whose job server the makes below must not share
unset MAKEFLAGS MFLAGS
slot=$PWD/dv/slot.sh
# the builds share their model and harness objects through a compiler cache where one is
# installed
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR="$(realpath -m "$out/ccache")"
fi

known_reason() {
  [ -f dv/known_issues.txt ] || return 1
  awk -v name="$1" '$1 == name { $1 = ""; sub(/^ /, ""); print; found = 1 } END { exit !found }' \
    dv/known_issues.txt
}

first_error() {
  local text
  text=$(grep -m1 -E '^error:|%Error|Assertion failed' "$1" 2>/dev/null | cut -c1-160)
  [ -n "$text" ] || text=$(tail -n 1 "$1" 2>/dev/null | cut -c1-160)
  echo "${text:-no output}"
}

report() {
  # name, exit status, log
  local name=$1 status=$2 log=$3 reason
  if [ "$status" -eq 0 ]; then
    echo "PASS $name" | tee -a "$results"
    return
  fi
  reason=$(first_error "$log")
  if known=$(known_reason "$name"); then
    echo "KNOWN $name ($reason; listed: $known)" | tee -a "$results"
  else
    echo "FAIL $name ($reason)" | tee -a "$results"
  fi
}

make_var() {
  make -s --no-print-directory BUILD="$out" "print-$1" 2>/dev/null
}

# waits for a build started below and returns its status
built() {
  while [ ! -s "$1" ]; do sleep 1; done
  return "$(cat "$1")"
}

build() {
  # status file, log, priority, make arguments
  local status=$1 log=$2 priority=$3
  shift 3
  "$slot" "$priority" timeout "$wall_limit" make --no-print-directory "$@" > "$log" 2>&1
  echo $? > "$status"
}

run_unit() {
  # name, testbench top, arguments
  local unit=$1 top=$2 args=$3 log="$logs/unit-$1.log"
  if built "$logs/unit-$unit-build.status"; then
    (ulimit -t "$per_test_limit"; exec "$slot" 60 timeout "$wall_limit" "$out/unit/$unit/V$top" \
      $run_opts +seed="$unit_seed" $args) >> "$log" 2>&1
    echo $? > "$log.status"
  else
    echo 1 > "$log.status"
  fi
}

run_top() {
  # prefix, build folder, priority, processor time limit, entry (name, name:seed or
  # name:seed:plusargs)
  local prefix=${1#-} build=$2 priority=$3 limit=$4 entry=$5 name rest seed plusargs= file log
  file=${prefix//\//-}
  log="$logs/${file}top-${entry//:/_}.log"
  name=${entry%%:*}
  rest=${entry#"$name"}
  rest=${rest#:}
  seed=${rest%%:*}
  [ "$rest" != "$seed" ] && plusargs=${rest#*:}
  if ! built "$logs/${file}top-build.status"; then
    echo "error: top-level build failed, see $logs/${file}top-build.log" > "$log"
    echo 1 > "$log.status"
    return
  fi
  # the eight-lane runs of make test write their coverage counts for make coverage
  [ "$mode" = test ] && [ -z "$file" ] && plusargs+=" +coverage=$counts/top-${entry//:/_}.dat"
  (ulimit -t "$limit"; exec "$slot" "$priority" timeout "$wall_limit" "$build/top/Vmcs_tb" \
    $run_opts +test="$name" +seed="${seed:-1}" ${plusargs//:/ }) > "$log" 2>&1
  echo $? > "$log.status"
}

run_item() {
  case $1 in
    unit) run_unit "$2" "$3" "${*:4}" ;;
    top) run_top "$2" "$3" 50 "$per_test_limit" "$4" ;;
  esac
}

report_run() {
  # name, log, processor time limit
  local status
  status=$(cat "$2.status" 2>/dev/null || echo 1)
  case $status in
    124) echo "error: killed after ${wall_limit}s of wall time" >> "$2" ;;
    137 | 152) echo "error: killed after $3s of processor time" >> "$2" ;;
  esac
  report "$1" "$status" "$2"
}

if [ "$mode" = measure ]; then
  unit_lines=
  measures=$(make_var TOP_TESTS_RELEASE)
  tests=
  slow=
  tests_one_lane=
  tests_small_queue=
else
  unit_lines=$(make_var units)
  measures=$(make_var TOP_TESTS_MEASURE)
  tests=$(make_var TOP_TESTS)
  slow=$(make_var TOP_TESTS_SLOW)
  tests_one_lane=$(make_var TOP_TESTS_ONE_LANE)
  tests_small_queue=$(make_var TOP_TESTS_SMALL_QUEUE)
fi
units=$(printf '%s\n' "$unit_lines" | cut -d ' ' -f 1)
run_opts=$(make_var SIM_RUN_OPTS)
unit_seed=$(make_var SEED)
# the figures, cover points, processor times and coverage counts are read from every file in
# their folders, so those of an earlier run go
rm -f "$logs"/*.log "$logs"/*.status
counts="$out/coverage"
rm -rf "$counts"
mkdir -p "$counts"

build_unit() {
  build "$logs/unit-$1-build.status" "$logs/unit-$1.log" 30 BUILD="$out" JOBS=2 "build-unit-$1"
}

# The small-queue harness differs from the one-lane one only in its RTL, so it is built
# after it and takes every harness object from the cache.
build_rest() {
  build "$logs/lanes1-top-build.status" "$logs/lanes1-top-build.log" 30 BUILD="$out/lanes1" \
    JOBS=2 TB_LANES=1 top &
  {
    built "$logs/lanes1-top-build.status"
    build "$logs/queue8-top-build.status" "$logs/queue8-top-build.log" 30 BUILD="$out/queue8" \
      JOBS=2 TB_LANES=8 TB_QUEUE_DEPTH=8 top
  } &
  printf '%s\n' $units | xargs -P "$jobs" -n 1 bash -c 'build_unit "$0"' &
  "$slot" 30 make --no-print-directory BUILD="$out" model-selftest > "$logs/model-selftest.log" 2>&1
  echo $? > "$logs/model-selftest.log.status"
  wait
}

export -f built build build_unit build_rest run_unit run_top run_item
export mode out logs counts slot jobs per_test_limit measure_limit wall_limit run_opts unit_seed units

# A build holds one slot and runs two compiles at a time. Its code generation and link are
# serial, so it keeps between one and two cores busy, and the eight-lane harness, which
# most runs wait for and which starts first, is not held to a single compiler. In make
# test it is the coverage build (see the tools' notes on simulation speed).
coverage_build=
[ "$mode" = test ] && coverage_build=TOP_COVERAGE=1
build "$logs/top-build.status" "$logs/top-build.log" 10 BUILD="$out" JOBS=2 TB_LANES=8 \
  $coverage_build top &
if [ "$mode" = test ]; then
  bash -c build_rest &
fi

# The measurements, the eight-lane tests that they repeat and the slow tests are the
# longest runs, so they take the first free slots, longest first: the measurements in list
# order, each repeated test after the last measurement of its name, then the slow tests.
# The other top-level tests and then the unit tests take the slots they leave, so the tail
# is short on any number of cores.
repeated=
short=
for entry in $tests; do
  case " $measures " in
    *" ${entry%%:*}:"* | *" ${entry%%:*} "*)
      repeated+=" $entry"
      continue
      ;;
  esac
  case " $slow " in *" $entry "*) continue ;; esac
  short+=" $entry"
done
queue=
set -- $measures
while [ $# -gt 0 ]; do
  entry=$1
  shift
  queue+=" 20 $measure_limit $entry"
  case " $* " in *" ${entry%%:*} "* | *" ${entry%%:*}:"*) continue ;; esac
  for test in $repeated; do
    [ "${test%%:*}" = "${entry%%:*}" ] && queue+=" 20 $measure_limit $test"
  done
done
for entry in $slow; do
  case " $tests " in *" $entry "*) queue+=" 40 $per_test_limit $entry" ;; esac
done
printf '%s %s %s\n' $queue | xargs -r -P "$jobs" -L 1 bash -c 'run_top - "$out" "$0" "$1" "$2"' &
{
  for entry in $short; do echo "top - $out $entry"; done
  for entry in $tests_one_lane; do echo "top lanes1/ $out/lanes1 $entry"; done
  for entry in $tests_small_queue; do echo "top queue8/ $out/queue8 $entry"; done
  [ -z "$unit_lines" ] || printf '%s\n' "$unit_lines" | sed 's/^/unit /'
} | xargs -r -P "$jobs" -L 1 bash -c 'run_item "$@"' run_item
wait

# results in the order of the lists
if [ "$mode" = test ]; then
  report model-selftest "$(cat "$logs/model-selftest.log.status" 2>/dev/null || echo 1)" \
    "$logs/model-selftest.log"
fi
for unit in $units; do
  report_run "unit-$unit" "$logs/unit-$unit.log" "$per_test_limit"
done
for entry in $measures $tests; do
  limit=$per_test_limit
  case " $measures $repeated " in *" $entry "*) limit=$measure_limit ;; esac
  report_run "$entry" "$logs/top-${entry//:/_}.log" "$limit"
done
for entry in $tests_one_lane; do
  report_run "lanes1/$entry" "$logs/lanes1-top-${entry//:/_}.log" "$per_test_limit"
done
for entry in $tests_small_queue; do
  report_run "queue8/$entry" "$logs/queue8-top-${entry//:/_}.log" "$per_test_limit"
done

# measured figures, with the run that gave each, also kept in figures.txt
{
  rates=
  for log in "$logs"/top-throughput.log "$logs"/top-throughput_*.log; do
    [ -f "$log" ] || continue
    entry=$(basename "$log" .log)
    seed=${entry#top-throughput}
    seed=${seed#_}
    rate=$(grep -m1 -o '[0-9.]* GB/s at 360 MHz' "$log" | cut -d' ' -f1)
    if [ -z "$rate" ]; then
      echo "throughput seed ${seed:-1}: no figure"
      continue
    fi
    rates+="$rate ${seed:-1}"$'\n'
  done
  if [ -n "$rates" ]; then
    rates=$(printf '%s' "$rates" | sort -n)
    lowest=$(echo "$rates" | head -n 1)
    highest=$(echo "$rates" | tail -n 1)
    echo "throughput over $(echo "$rates" | wc -l) seeds: lowest ${lowest% *} GB/s (seed" \
      "${lowest#* }), highest ${highest% *} GB/s (seed ${highest#* })"
  fi
  for log in "$logs"/top-fuzz_corpus*.log; do
    [ -f "$log" ] || continue
    run=$(basename "$log" .log)
    detection=$(grep -m1 '^structural detection' "$log")
    echo "${run#top-}: ${detection:-no detection figure}"
    linear=$(grep -m1 '^structural detection, blocks with linear' "$log")
    echo "${run#top-}: ${linear:-no detection figure for linear blocks}"
    grep '^miss:' "$log" | sed 's/^/  /'
  done
  # the corpora of 5,000 blocks summed into the figure of 20,000
  shards=$(ls "$logs"/top-fuzz_corpus_*_+blocks=5000.log 2>/dev/null)
  if [ -n "$shards" ]; then
    for kind in "structural detection:" "structural detection, blocks with XOR groups:" \
      "structural detection, blocks with linear segments:"; do
      awk -v kind="$kind" -v runs="$(echo "$shards" | wc -l)" '
        index($0, kind) == 1 { rest = substr($0, length(kind) + 1); split(rest, f, " ")
          found++; detected += f[1]; faulty += f[3] }
        END {
          if (found < runs) { printf "fuzz corpus, %s figure missing from %d of %d runs\n", kind, runs - found, runs; exit }
          printf "fuzz corpus of %d runs of 5,000 blocks, %s %d of %d faulty blocks (%.2f%%)\n",
            runs, kind, detected, faulty, faulty ? 100 * detected / faulty : 0 }' $shards
    done
  fi
  for run in linear_throughput linear_dense; do
    log="$logs/top-$run.log"
    [ -f "$log" ] || continue
    rate=$(grep -m1 -o '[0-9.]* GB/s at 360 MHz' "$log" | cut -d' ' -f1)
    pieces=$(grep -m1 -o '[0-9.]* pieces per cycle' "$log" | cut -d' ' -f1)
    share=$(grep -m1 -o '([0-9.]*, one in [0-9.]*)' "$log")
    echo "$run: ${rate:-no} GB/s, ${pieces:-no} pieces per cycle, segments with an edge" \
      "inside ${share:-not measured}"
    grep -m1 ' lanes: busy fraction' "$log" | sed 's/^/  /'
  done
  log="$logs/top-bucket_throughput.log"
  if [ -f "$log" ]; then
    rate=$(grep -m1 -o '[0-9.]* GB/s at 360 MHz' "$log" | cut -d' ' -f1)
    echo "bucket_throughput: ${rate:-no} GB/s"
  fi
  log="$logs/top-xor_rate.log"
  if [ -f "$log" ]; then
    rate=$(grep -m1 -o '[0-9.]* samples per cycle' "$log" | cut -d' ' -f1)
    echo "xor_rate: ${rate:-no} samples per cycle"
  fi
} | tee "$out/figures.txt"

# functional cover points summed over the top-level runs
if [ "$mode" = test ] && ls "$logs"/top-*.log > /dev/null 2>&1; then
  awk '$1 == "cover" { sum[$2] += $3 } END { for (p in sum) print p, sum[p] }' \
    "$logs"/top-*.log | sort > "$out/cover.txt"
  total=$(wc -l < "$out/cover.txt")
  hit=$(awk '$2 > 0' "$out/cover.txt" | wc -l)
  missed=$(awk '$2 == 0 { printf " %s", $1 }' "$out/cover.txt")
  echo "cover points hit: $hit of $total${missed:+, missed:$missed}"
fi

# processor time of the top-level runs, which sets how long CI takes
awk '$1 == "processor" && $2 == "time" { name = FILENAME; sub(/.*\//, "", name);
  sub(/\.log$/, "", name); print $3, name }' "$logs"/*top-*.log 2>/dev/null | sort -rn \
  > "$out/processor_time.txt"
if [ -s "$out/processor_time.txt" ]; then
  awk '{ total += $1 } END { printf "processor time of %d top-level runs: %.0f s, longest:", NR, total }' \
    "$out/processor_time.txt"
  head -n 5 "$out/processor_time.txt" | awk '{ printf " %s %.0f s", $2, $1 }'
  echo
fi

passed=$(grep -c '^PASS ' "$results")
failed=$(grep -c -E '^(FAIL|KNOWN) ' "$results")
blocking=$(grep -c '^FAIL ' "$results")
echo "$passed passed, $failed failed"
times > "$out/times.txt"
echo "make $mode took $((SECONDS / 60)) min $((SECONDS % 60)) s, with $(tail -n 1 "$out/times.txt" \
  | awk '{ split($1, user, "m"); split($2, kernel, "m")
           printf "%.0f", (user[1] + kernel[1]) + (user[2] + kernel[2]) / 60 }') min of processor time"
[ "$blocking" -eq 0 ]
