#!/usr/bin/env bash
# Runs the soak test over a range of seeds on the LANES 16 and 4 builds
# Usage: scripts/soak_campaign.sh BUILD_DIR FIRST_SEED LAST_SEED [JOBS] [VARIANTS]
# VARIANTS is a comma-separated list, by default l16,l4_noml,l4_nocross,l4_notrk.
# Extra run options go in PLUSARGS, for example PLUSARGS=+SOAK_BEATS=6000.
# STOP_AT, a time that date -d reads, stops new runs from starting after it.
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
campaign_start=$SECONDS
stop_at=$(date -d "${STOP_AT:-2100-01-01}" +%s) || exit 1

# builds
for v in ${variants//,/ }; do
  if ! make -C "$repo/dv/cpr/tb" --no-print-directory -s build VARIANT="$v" BUILD_ROOT="$build/tb" \
    JOBS="$jobs"; then
    echo "$v soak - FAIL build"
    exit 1
  fi
done

# A run passes only with its own PASS line, its soak totals, a zero exit
# status and no assertion failure or other error. A crash, a time-out or a
# missing line is a failure. With a raised +verilator+error+limit a run goes
# on after an assertion, so that its data checks still count, and the
# assertion is listed beside the verdict.
run_one() {
  local v=$1 seed=$2
  local log=$logs/$v.soak.$seed.log
  local start=$SECONDS
  local verdict=PASS status note errors totals
  if [ "$(date +%s)" -ge "$stop_at" ]; then
    echo "$v soak $seed NOT-RUN after the stop time"
    return 0
  fi
  timeout 900 "$build/tb/$v/Vlth_tb_top" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +TEST=soak +SEED="$seed" ${PLUSARGS:-} >"$log" 2>&1
  status=$?
  grep -q "^TEST soak seed $seed: PASS" "$log" || verdict=FAIL
  [ "$status" -eq 0 ] || verdict=FAIL
  errors=$(grep -c "%Error\|%Fatal\|Assertion failed" "$log")
  [ "$errors" -eq 0 ] || verdict=FAIL

  # beats driven and commits taken, from the test's own totals line
  totals=$(sed -n 's/^soak: \([0-9]*\) beats, .* \([0-9]*\) commits taken, \([0-9]*\) resets, \([0-9]*\) slips, .* \([0-9]*\) counter reads, .*/\1 beats \2 commits \3 resets \4 slips \5 reads/p' "$log")
  [ -n "$totals" ] || { verdict=FAIL; totals="no totals"; }

  note=$(grep -m1 "^FAIL\|%Error\|%Fatal\|Assertion" "$log" | cut -c1-200)
  [ "$status" -ne 124 ] || note="timeout after 900 s; $note"
  echo "$v soak $seed $verdict $((SECONDS - start)) s, exit $status, $errors errors, $totals: $note"
}
export -f run_one
export build logs stop_at

for seed in $(seq "$first" "$last"); do
  for v in ${variants//,/ }; do
    echo "$v $seed"
  done
done | xargs -P "$jobs" -n 2 bash -c 'run_one "$0" "$1"' | tee "$summary"

# Every planned run must have its verdict line
planned=$(($(wc -w <<<"${variants//,/ }") * (last - first + 1)))
passed=$(grep -c "^[^ ]* soak [0-9]* PASS " "$summary")
failed=$(grep -c "^[^ ]* soak [0-9]* FAIL " "$summary")
not_run=$(grep -c "^[^ ]* soak [0-9]* NOT-RUN " "$summary")
missing=$((planned - passed - failed - not_run))
[ "$missing" -ge 0 ] || missing=0
awk '$4 == "PASS" || $4 == "FAIL" {
       for (i = 5; i < NF; i++) {
         if ($i ~ /:$/) break
         if ($(i + 1) == "beats") beats += $i
         if ($(i + 1) == "commits") commits += $i
         if ($(i + 1) == "resets") resets += $i
         if ($(i + 1) == "slips") slips += $i
         if ($(i + 1) == "reads:") reads += $i
       }
     }
     END { printf "soak totals: %d beats, %d commits taken, %d resets, %d slips, %d counter reads\n",
           beats, commits, resets, slips, reads }' "$summary"
echo "soak: $planned planned, $passed passed, $failed failed, $not_run not run, $missing missing," \
  "$((SECONDS - campaign_start)) s"
test "$passed" -eq "$planned"
