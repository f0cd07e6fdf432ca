#!/usr/bin/env bash
# Runs the soak test over a range of seeds on the LANES 16 and 4 builds
# Usage: scripts/soak_campaign.sh BUILD_DIR FIRST_SEED LAST_SEED [JOBS] [VARIANTS]
# VARIANTS is a comma-separated list, by default l16,l4_noml,l4_nocross,l4_notrk.
# Extra run options go in PLUSARGS, for example PLUSARGS=+SOAK_BEATS=6000.
set -uo pipefail
build=$(realpath -m "${1:?build folder}")
first=${2:?first seed}
last=${3:?last seed}
jobs=${4:-2}
variants=${5:-l16,l4_noml,l4_nocross,l4_notrk}
repo=$(cd "$(dirname "$0")/.." && pwd)
logs=$build/soak_logs
summary=$logs/summary.$first-$last.txt
mkdir -p "$logs"

# builds
for v in ${variants//,/ }; do
  if ! make -C "$repo/dv/tb" --no-print-directory -s build VARIANT="$v" BUILD_ROOT="$build/tb" \
    JOBS="$jobs"; then
    echo "$v soak - FAIL build"
    exit 1
  fi
done

# A run passes only with its own PASS line and no assertion failure. A crash,
# a time-out or a missing line is a failure. With a raised
# +verilator+error+limit a run goes on after an assertion, so that its data
# checks still count, and the assertion is listed beside the verdict.
run_one() {
  local v=$1 seed=$2
  local log=$logs/$v.soak.$seed.log
  local start=$SECONDS
  local verdict=PASS first asserts
  timeout 900 "$build/tb/$v/Vlth_tb_top" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +TEST=soak +SEED="$seed" ${PLUSARGS:-} >"$log" 2>&1
  grep -q "^TEST soak seed $seed: PASS" "$log" || verdict=FAIL
  asserts=$(grep -c "Assertion failed" "$log")
  [ "$asserts" -eq 0 ] || verdict=FAIL
  first=$(grep -m1 "^FAIL\|%Error\|Assertion" "$log" | cut -c1-200)
  echo "$v soak $seed $verdict $((SECONDS - start)) s, $asserts assertion failures: $first"
}
export -f run_one
export build logs

for seed in $(seq "$first" "$last"); do
  for v in ${variants//,/ }; do
    echo "$v $seed"
  done
done | xargs -P "$jobs" -n 2 bash -c 'run_one "$0" "$1"' | tee "$summary"

passed=$(grep -c " PASS " "$summary")
failed=$(grep -c " FAIL " "$summary")
echo "soak: $passed passed, $failed failed"
test "$failed" -eq 0
