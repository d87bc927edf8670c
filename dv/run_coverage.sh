#!/usr/bin/env bash
# usage: dv/run_coverage.sh BUILD_DIR
set -u

out=${1:-build/cov}
cd "$(dirname "$0")/.."
# the sum is taken over every data file in the folder, so those of an earlier run go
rm -rf "$out/data" "$out/logs"
mkdir -p "$out/data" "$out/logs"
jobs=$(nproc)
# limits as in dv/run_tests.sh: processor seconds per run, and an hour of wall time, both
# from the moment the run holds its processor slot
limit=${TEST_TIME_LIMIT:-900}
wall_limit=3600
# CI runs the stages under make -j, whose job server the makes below must not share
unset MAKEFLAGS MFLAGS
slot=$PWD/dv/slot.sh
# Every build compiles the simulator's run-time library and most compile the model, so
# they share those objects through a compiler cache where one is installed.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR="$(realpath -m "$out/ccache")"
fi

make_var() {
  make -s --no-print-directory BUILD="${out%/cov}" "print-$1" 2>/dev/null
}

build_root=${out%/cov}

# unit builds, each in a slot with two compiles as in dv/run_tests.sh
unit_lines=$(make_var units)
units=$(printf '%s\n' "$unit_lines" | cut -d ' ' -f 1)
export build_root out slot
printf '%s\n' $units | xargs -P "$jobs" -I{} bash -c '
  "$slot" 30 make --no-print-directory BUILD="$build_root" JOBS=2 cov-unit-{} \
    > "$out/logs/unit-{}-build.log" 2>&1
  echo $? > "$out/logs/unit-{}-build.status"' &

run_unit() {
  # name, testbench top, arguments; each runs in a folder of its own because each writes
  # coverage.dat there
  local unit=$1 top=$2 args=${*:3} binary
  while [ ! -s "$out/logs/unit-$unit-build.status" ]; do sleep 1; done
  [ "$(cat "$out/logs/unit-$unit-build.status")" -eq 0 ] || return
  binary=$(realpath "$out/unit/$unit/V$top")
  mkdir -p "$out/data/unit-$unit"
  (cd "$out/data/unit-$unit" && ulimit -t "$limit" \
    && exec "$slot" 60 timeout "$wall_limit" "$binary" $run_opts +seed=1 $args) \
    > "$out/logs/unit-$unit.log" 2>&1
  echo $? > "$out/logs/unit-$unit.status"
}

run_item() {
  run_unit "${@:2}"
}

run_opts=$(make_var SIM_RUN_OPTS)
export -f run_unit run_item
export out limit wall_limit run_opts

# one seed of each unit test
[ -z "$unit_lines" ] || printf '%s\n' "$unit_lines" | sed 's/^/unit /' \
  | xargs -r -P "$jobs" -L 1 bash -c 'run_item "$@"' run_item
wait

status=0
for unit in $units; do
  if [ "$(cat "$out/logs/unit-$unit-build.status" 2>/dev/null)" != 0 ]; then
    echo "FAIL coverage build of unit-$unit"
    status=1
  elif [ "$(cat "$out/logs/unit-$unit.status" 2>/dev/null)" != 0 ]; then
    echo "FAIL unit-$unit under coverage"
    status=1
  fi
done
# the counts of every eight-lane top-level run of make test, which must all be there
counts=$build_root/test/coverage
for entry in $(make_var TOP_TESTS_MEASURE) $(make_var TOP_TESTS); do
  if [ ! -s "$counts/top-${entry//:/_}.dat" ]; then
    echo "FAIL no coverage counts from top-level run $entry"
    status=1
  fi
done

files=$(ls "$counts"/top-*.dat "$out"/data/unit-*/coverage.dat 2>/dev/null)
if [ -z "$files" ]; then
  echo "FAIL no coverage data"
  exit 1
fi
python3 dv/coverage.py --report "$out/uncovered.txt" $files
result=$?
times > "$out/times.txt"
echo "make coverage took $((SECONDS / 60)) min $((SECONDS % 60)) s, with $(tail -n 1 "$out/times.txt" \
  | awk '{ split($1, user, "m"); split($2, kernel, "m")
           printf "%.0f", (user[1] + kernel[1]) + (user[2] + kernel[2]) / 60 }') min of processor time"
if [ $result -ne 0 ] && awk '$1 == "coverage"' dv/known_issues.txt | grep -q .; then
  echo "KNOWN coverage below target: $(awk '$1 == "coverage" { $1 = ""; print }' dv/known_issues.txt)"
  result=0
fi
[ $status -eq 0 ] && exit $result
exit $status
