#!/usr/bin/env bash
# usage: run.sh WORK_DIR JOB [TASK...]
set -euo pipefail
root=$(cd "$(dirname "$0")/../../../.." && pwd)
here=$root/dv/unit/pred/equiv
work=$(mkdir -p "$1" && cd "$1" && pwd)
job=$2
shift 2
src=$work/src
rm -rf "$src" "$work/$job"*
mkdir -p "$src"

# formal copies without concurrent assertions
for file in rtl/core/mcs_pkg.sv rtl/pred/mcs_pred_pkg.sv rtl/prim/mcs_fifo.sv rtl/pred/mcs_result_build.sv; do
  awk -f "$root/formal/strip_sva.awk" "$root/$file" > "$src/$(basename "$file")"
done

# the interval builder with the flush of mutant M07, under a name of its own
sed -e 's/^module mcs_result_build$/module mcs_result_build_mutant/' \
  -e 's/assign flush = abort_i || job_start_i;/assign flush = abort_i \&\& job_start_i;/' \
  "$src/mcs_result_build.sv" > "$src/mcs_result_build_mutant.sv"
grep -q 'assign flush = abort_i && job_start_i;' "$src/mcs_result_build_mutant.sv"

sed "s|@SRC@|$src|" "$here/$job.sby" > "$work/$job.sby"
cp "$here"/fv_*.sv "$work/"
cd "$work"
ulimit -f 200000
status=0
sby -f "$job.sby" "$@" > "$job.log" 2>&1 || status=$?
grep -h "DONE" "$job.log" || true
exit $status
