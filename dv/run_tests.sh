#!/usr/bin/env bash
# usage: dv/run_tests.sh BUILD_DIR
set -u

out=${1:-build/test}
cd "$(dirname "$0")/.."
mkdir -p "$out/logs"
logs="$out/logs"
results="$out/results.txt"
: > "$results"
jobs=$(nproc)
# no log may grow past 1 GiB, so a test that prints without end cannot fill the disk
ulimit -f 1048576
# top-level limits are seconds of processor time, so a loaded machine does not kill a slow
# test, and the wall clock stops a test that waits without computing at four times the limit
per_test_limit=${TEST_TIME_LIMIT:-400}
measure_limit=${MEASURE_TIME_LIMIT:-900}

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

# model self-test
make --no-print-directory BUILD="$out" model-selftest > "$logs/model-selftest.log" 2>&1
report model-selftest $? "$logs/model-selftest.log"

# unit testbenches, one after another since each build uses every core
for unit in $(make_var UNIT_TESTS); do
  timeout "$per_test_limit" make --no-print-directory BUILD="$out" "unit-$unit" \
    > "$logs/unit-$unit.log" 2>&1
  report "unit-$unit" $? "$logs/unit-$unit.log"
done

# top-level tests, built once per lane count and run in parallel
run_top() {
  # prefix, build folder, lane count, tests, measurement runs (started first, longer limit),
  # further make settings of the build
  local prefix=$1 build=$2 lanes=$3 tests=$4 measures=${5:-} settings=${6:-} entry log status limit
  local bin="$build/top/Vmcs_tb"
  local file=${prefix//\//-}
  if make --no-print-directory BUILD="$build" TB_LANES="$lanes" $settings top \
    > "$logs/${file}top-build.log" 2>&1; then
    export bin run_opts logs per_test_limit measure_limit file measures
    printf '%s\n' $measures $tests | xargs -P "$jobs" -I{} bash -c '
      entry={}
      name=${entry%%:*}
      rest=${entry#"$name"}
      rest=${rest#:}
      seed=${rest%%:*}
      plusargs=
      [ "$rest" != "$seed" ] && plusargs=${rest#*:}
      limit=$per_test_limit
      case " $measures " in *" $entry "*) limit=$measure_limit ;; esac
      log="$logs/${file}top-${entry//:/_}.log"
      (ulimit -t "$limit"; exec timeout $((4 * limit)) "$bin" $run_opts +test="$name" \
        +seed="${seed:-1}" ${plusargs//:/ }) > "$log" 2>&1
      echo $? > "$log.status"'
    for entry in $measures $tests; do
      log="$logs/${file}top-${entry//:/_}.log"
      status=$(cat "$log.status" 2>/dev/null || echo 1)
      limit=$per_test_limit
      case " $measures " in *" $entry "*) limit=$measure_limit ;; esac
      case $status in
        124) echo "error: killed after $((4 * limit))s of wall time" >> "$log" ;;
        137 | 152) echo "error: killed after ${limit}s of processor time" >> "$log" ;;
      esac
      report "$prefix$entry" "$status" "$log"
    done
  else
    for entry in $measures $tests; do
      log="$logs/${file}top-${entry//:/_}.log"
      echo "error: top-level build failed, see $logs/${file}top-build.log" > "$log"
      report "$prefix$entry" 1 "$log"
    done
  fi
}

run_opts=$(make_var SIM_RUN_OPTS)
run_top "" "$out" 8 "$(make_var TOP_TESTS)" "$(make_var TOP_TESTS_MEASURE)"
run_top "lanes1/" "$out/lanes1" 1 "$(make_var TOP_TESTS_ONE_LANE)"
run_top "queue8/" "$out/queue8" 8 "$(make_var TOP_TESTS_SMALL_QUEUE)" "" "TB_QUEUE_DEPTH=8"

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
} | tee "$out/figures.txt"

# functional cover points summed over the top-level runs
if ls "$logs"/top-*.log > /dev/null 2>&1; then
  awk '$1 == "cover" { sum[$2] += $3 } END { for (p in sum) print p, sum[p] }' \
    "$logs"/top-*.log | sort > "$out/cover.txt"
  total=$(wc -l < "$out/cover.txt")
  hit=$(awk '$2 > 0' "$out/cover.txt" | wc -l)
  missed=$(awk '$2 == 0 { printf " %s", $1 }' "$out/cover.txt")
  echo "cover points hit: $hit of $total${missed:+, missed:$missed}"
fi

passed=$(grep -c '^PASS ' "$results")
failed=$(grep -c -E '^(FAIL|KNOWN) ' "$results")
blocking=$(grep -c '^FAIL ' "$results")
echo "$passed passed, $failed failed"
[ "$blocking" -eq 0 ]
