#!/usr/bin/env bash
# usage: dv/run_coverage.sh BUILD_DIR
set -u

out=${1:-build/cov}
cd "$(dirname "$0")/.."
mkdir -p "$out/data" "$out/logs"
jobs=$(nproc)
limit=${TEST_TIME_LIMIT:-600}

make_var() {
  make -s --no-print-directory BUILD="${out%/cov}" "print-$1" 2>/dev/null
}

build_root=${out%/cov}
status=0

# unit testbenches, each in a folder of its own because each writes coverage.dat there
for unit in $(make_var UNIT_TESTS); do
  if ! make --no-print-directory BUILD="$build_root" "cov-unit-$unit" > "$out/logs/unit-$unit-build.log" 2>&1; then
    echo "FAIL coverage build of unit-$unit"
    status=1
    continue
  fi
  top=$(make_var "${unit}_TOP")
  args=$(make_var "${unit}_ARGS")
  mkdir -p "$out/data/unit-$unit"
  (cd "$out/data/unit-$unit" && timeout "$limit" "$OLDPWD/$out/unit/$unit/V$top" \
    $(make_var SIM_RUN_OPTS) +seed=1 $args > "$OLDPWD/$out/logs/unit-$unit.log" 2>&1) \
    || { echo "FAIL unit-$unit under coverage"; status=1; }
done

# top-level tests
if make --no-print-directory BUILD="$build_root" cov-top > "$out/logs/top-build.log" 2>&1; then
  export out limit
  run_opts=$(make_var SIM_RUN_OPTS)
  export run_opts
  printf '%s\n' $(make_var TOP_TESTS) | xargs -P "$jobs" -I{} bash -c '
    entry={}
    name=${entry%%:*}
    seed=1
    [ "$entry" != "$name" ] && seed=${entry#*:}
    tag=${entry//:/_}
    timeout "$limit" "$out/top/Vmcs_tb" $run_opts +test="$name" +seed="$seed" \
      +coverage="$out/data/top-$tag.dat" > "$out/logs/top-$tag.log" 2>&1 \
      || echo "note: top-level test $entry did not pass under coverage"'
else
  echo "FAIL coverage build of the top level"
  status=1
fi

files=$(ls "$out"/data/top-*.dat "$out"/data/unit-*/coverage.dat 2>/dev/null)
if [ -z "$files" ]; then
  echo "FAIL no coverage data"
  exit 1
fi
python3 dv/coverage.py --report "$out/uncovered.txt" $files
result=$?
if [ $result -ne 0 ] && awk '$1 == "coverage"' dv/known_issues.txt | grep -q .; then
  echo "KNOWN coverage below target: $(awk '$1 == "coverage" { $1 = ""; print }' dv/known_issues.txt)"
  result=0
fi
[ $status -eq 0 ] && exit $result
exit $status
