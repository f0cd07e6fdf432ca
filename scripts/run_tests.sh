#!/usr/bin/env bash
# Runs every test suite on a pool of cores, checks each one's closing line and
# sums them up. A suite that fails to build, crashes or prints no closing line
# counts as failed, and so does one whose closing line reports more failures
# than it names FAIL lines. A failing test passes the run only when a line of
# a block's dv/*/tests/known_failures.txt names its suite and a text its FAIL line contains,
# and a listed test that ran and passed fails the run until its line is removed.
# POOL_CHECKS names top-level lint and elaboration targets to run in the pool as
# well, one core each, and each one that ends clean is listed in
# BUILD_DIR/checks.txt.
# Usage: scripts/run_tests.sh BUILD_DIR JOBS
set -uo pipefail
build=$(realpath -m "${1:-build}")
jobs=${2:-2}
# Each LANES = 128 build compiles with half the cores. WIDE_BUILDS of them
# may run at once, because each needs a few GB while it verilates. The pool
# books a build at half its compile jobs, because its first minutes in
# Verilator run on one core and the small suites fill the rest.
wide_jobs=$(( jobs / 2 > 2 ? jobs / 2 : 2 ))
wide_share=$(( wide_jobs / 2 ))
wide_builds=${WIDE_BUILDS:-4}
# The pool books half again as many jobs as cores. Most suites spend part of
# their time in one-core steps (Verilator, linking, model set-up), and with
# exactly one job a core the full-width builds kept the short suites waiting.
slots=${POOL_SLOTS:-$(( jobs * 3 / 2 ))}
wide=$build/wide
mkdir -p "$build/logs"
rm -f "$build/checks.txt"

# A list line with a misspelt suite or test would hide the failure it stands
# for, so the list is checked before anything runs
if ! "$(dirname "$0")/known_failures.py" --check; then
  echo "run_tests: the known-failure list does not check, so nothing was run"
  exit 1
fi

# name, job it waits for (- for none), cores it takes, directory, make target
# and arguments. The name before a colon is the suite that known failures
# name. Long poles come first: the full-width builds, then the runs on their
# binaries, which start as soon as their build is done. Each tracking row of
# the equalizer takes about 10 CPU minutes at LANES = 128, so the three run
# side by side instead of in one job.
entries=(
  "build:l128 - $wide_share dv/cpr/tb build VARIANT=l128"
  "build:eq_l128 - $wide_share dv/eq/tb build VARIANT=l128"
  "eq_fft - 2 dv/eq/unit/fft test"
  "build:l128_noml - $wide_share dv/cpr/tb build VARIANT=l128_noml"
  "build:eq_perf - $wide_share dv/eq/tb build-perf"
  "build:l128_nocross - $wide_share dv/cpr/tb build VARIANT=l128_nocross"
  "build:l128_notrk - $wide_share dv/cpr/tb build VARIANT=l128_notrk"
  "perf:ber build:l128 1 dv/cpr/perf test BUILDS=default TESTS=^(ber|slips)_"
  "perf:evm build:l128 1 dv/cpr/perf test BUILDS=default EXCLUDE=^(ber|slips)_"
  "top_wide:l128 build:l128 1 dv/cpr/tb test-wide VARIANTS=l128"
  "perf:noml build:l128_noml 1 dv/cpr/perf test BUILDS=noml"
  "perf:nocross build:l128_nocross 1 dv/cpr/perf test BUILDS=nocross"
  "perf:notrk_ber build:l128_notrk 1 dv/cpr/perf test BUILDS=notrk TESTS=^(ber|slips)_"
  "perf:notrk_evm build:l128_notrk 1 dv/cpr/perf test BUILDS=notrk EXCLUDE=^(ber|slips)_"
  "top_wide:l128_noml build:l128_noml 1 dv/cpr/tb test-wide VARIANTS=l128_noml"
  "top_wide:l128_nocross build:l128_nocross 1 dv/cpr/tb test-wide VARIANTS=l128_nocross"
  "top_wide:l128_notrk build:l128_notrk 1 dv/cpr/tb test-wide VARIANTS=l128_notrk"
  "eq_top_wide:l128 build:eq_l128 1 dv/eq/tb test-wide VARIANTS=l128"
  "eq_perf:track_ahead_50k build:eq_l128 1 dv/eq/tb test-perf VARIANTS=l128 TESTS=^track_ahead_50k TIMEOUT=3600"
  "eq_perf:track_ahead_500k build:eq_l128 1 dv/eq/tb test-perf VARIANTS=l128 TESTS=^track_ahead_500k TIMEOUT=3600"
  "eq_perf:track_behind_50k build:eq_l128 1 dv/eq/tb test-perf VARIANTS=l128 TESTS=^track_behind_50k TIMEOUT=3600"
  "eq_perf:static build:eq_perf 1 dv/eq/tb test-perf VARIANTS=l16 TESTS=^(static|narrow|offset)_"
  "eq_perf:acq_16qam_a build:eq_perf 1 dv/eq/tb test-perf VARIANTS=l16 TESTS=^acquisition_16qam SEEDS=^[1-5]$"
  "eq_perf:acq_16qam_b build:eq_perf 1 dv/eq/tb test-perf VARIANTS=l16 TESTS=^acquisition_16qam SEEDS=^([6-9]|10)$"
  "eq_perf:acq_64qam_a build:eq_perf 1 dv/eq/tb test-perf VARIANTS=l16 TESTS=^acquisition_64qam SEEDS=^1[1-5]$"
  "eq_perf:acq_64qam_b build:eq_perf 1 dv/eq/tb test-perf VARIANTS=l16 TESTS=^acquisition_64qam SEEDS=^(1[6-9]|20)$"
  "eq_tracker - 2 dv/eq/unit/tracker test"
  "eq_adapt - 2 dv/eq/unit/adapt test"
  "eq_top:l16 - 2 dv/eq/tb test VARIANTS=l16"
  "eq_top:l8 - 2 dv/eq/tb test VARIANTS=l8"
  "top:l16 - 2 dv/cpr/tb test VARIANTS=l16"
  "tracker - 2 dv/cpr/unit/tracker test"
  "stage2 - 2 dv/cpr/unit/stage2 test"
  "slip - 2 dv/cpr/unit/slip test"
  "top:l4 - 2 dv/cpr/tb test VARIANTS=l4_noml,l4_nocross,l4_notrk"
  "window_sum - 2 dv/cpr/unit/window_sum test"
  "stage1 - 2 dv/cpr/unit/stage1 test"
  "regs - 2 dv/cpr/unit/regs test"
  "unwrap - 2 dv/cpr/unit/unwrap test"
  "model - 1 dv/cpr/model test"
  "eq_filter - 2 dv/eq/unit/filter test"
  "eq_ingress - 2 dv/eq/unit/ingress test"
  "eq_regs - 2 dv/eq/unit/regs test"
  "eq_model - 1 dv/eq/model test"
)

# Lint and elaboration fill the cores that the pool leaves idle, so they come
# last. Yosys needs about 14 GB for the equalizer at LANES = 128, so that run
# starts only when at most one full-width build and no other lint or
# elaboration is running, and holds those back until it ends.
for target in ${POOL_CHECKS:-}; do
  entries+=("${target%%-*}:${target#*-} - 1 . $target")
done

run_suite() {
  local name=$1 dir=$4 target=$5
  shift 5
  local args=("$@")
  local tag=${name//:/_}
  local log="$build/logs/$tag.log"
  local start=$SECONDS
  if [ ! -f "$dir/Makefile" ]; then
    echo "$name: no Makefile in $dir" >"$log"
    return
  fi

  # Both blocks name their full-width variant l128, so the equalizer's
  # binaries go one folder down
  local wide_root=$wide
  [[ "$dir" == dv/eq/* ]] && wide_root=$wide/eq
  case "$name" in
    lint:* | elab:*) make -C "$dir" "$target" BUILD_DIR="$build" >"$log" 2>&1 ;;
    build:*) make -C "$dir" "$target" "${args[@]}" BUILD_ROOT="$wide_root" JOBS="$wide_jobs" >"$log" 2>&1 ;;
    top_wide:* | eq_top_wide:* | eq_perf:*)
      make -C "$dir" "$target" "${args[@]}" BUILD_ROOT="$wide_root" LOG_DIR="$build/$tag" PREBUILT=1 >"$log" 2>&1
      ;;
    perf:*)
      make -C "$dir" "$target" "${args[@]}" BUILD_DIR="$build/$tag" TB_BUILD_ROOT="$wide" PREBUILT=1 >"$log" 2>&1
      ;;
    top:* | eq_top:*) make -C "$dir" "$target" "${args[@]}" BUILD_ROOT="$build/$tag" JOBS=2 >"$log" 2>&1 ;;
    *) make -C "$dir" "$target" "${args[@]}" BUILD_DIR="$build/$tag" JOBS=2 >"$log" 2>&1 ;;
  esac
  echo "exit status $? after $((SECONDS - start)) s" >>"$log"
}

# ONLY names some jobs to run, for work on one suite. Every other job is
# listed as left out, and a job that waits on a left-out build takes that
# build's binaries as they stand.
only=${ONLY:-}
declare -A state=() cores=() job_of=()
used=0
wide_running=0
heavy_running=0
checks_running=0
for entry in "${entries[@]}"; do
  read -r name _ <<<"$entry"
  state[$name]=waiting
  if [ -n "$only" ] && [[ " $only " != *" $name "* ]]; then
    state[$name]=left_out
  fi
done

# Pool: start every job whose dependency has ended while its cores fit, the
# first in the list first, and always start one when nothing runs
while :; do
  for entry in "${entries[@]}"; do
    read -r name after need _ <<<"$entry"
    [ "${state[$name]}" = waiting ] || continue
    if [ "$after" != - ] && [ "${state[$after]}" != ended ] && [ "${state[$after]}" != left_out ]; then
      continue
    fi
    if [ "$used" -gt 0 ] && [ $((used + need)) -gt "$slots" ]; then
      continue
    fi
    if [[ "$name" == build:*l128* ]]; then
      [ "$wide_running" -ge "$wide_builds" ] && continue
      [ "$heavy_running" -gt 0 ] && [ "$wide_running" -ge 1 ] && continue
    fi
    if [[ "$name" == lint:* || "$name" == elab:* ]]; then
      [ "$heavy_running" -gt 0 ] && continue
      [ "$name" = elab:eq-128 ] && { [ "$wide_running" -gt 1 ] || [ "$checks_running" -gt 0 ]; } && continue
    fi
    # shellcheck disable=SC2086
    run_suite $entry &
    job_of[$!]=$name
    cores[$name]=$need
    state[$name]=running
    used=$((used + need))
    [[ "$name" == build:*l128* ]] && wide_running=$((wide_running + 1))
    [ "$name" = elab:eq-128 ] && heavy_running=1
    [[ "$name" == lint:* || "$name" == elab:* ]] && checks_running=$((checks_running + 1))
    echo "start $name at $SECONDS s"
  done
  [ "$used" -gt 0 ] || break
  wait -n -p finished
  name=${job_of[$finished]}
  state[$name]=ended
  used=$((used - cores[$name]))
  [[ "$name" == build:*l128* ]] && wide_running=$((wide_running - 1))
  [ "$name" = elab:eq-128 ] && heavy_running=0
  [[ "$name" == lint:* || "$name" == elab:* ]] && checks_running=$((checks_running - 1))
  echo "end $name at $SECONDS s"
done

passed=0
failed=0
unexpected=0
left_out=0
for entry in "${entries[@]}"; do
  read -r name _ <<<"$entry"
  suite=${name%%:*}
  log="$build/logs/${name//:/_}.log"
  if [ "${state[$name]}" = left_out ]; then
    echo "$name: left out (ONLY)"
    left_out=$((left_out + 1))
    continue
  fi
  if [ "${state[$name]}" != ended ] || [ ! -f "$log" ]; then
    echo "$name: never ran"
    failed=$((failed + 1))
    unexpected=$((unexpected + 1))
    continue
  fi
  status=$(sed -n 's/^exit status \([0-9]*\) after \([0-9]*\) s$/\1/p' "$log" | tail -n 1)
  seconds=$(sed -n 's/^exit status [0-9]* after \([0-9]*\) s$/\1/p' "$log" | tail -n 1)

  # A build has no tests of its own, and its runs fail if it does
  if [ "$suite" = build ]; then
    if [ "${status:-1}" -eq 0 ]; then
      echo "$name: built (${seconds:-?} s)"
    else
      echo "$name: build failed (exit ${status:-none}); last lines of its log:"
      tail -n 15 "$log" | sed 's/^/  /'
      failed=$((failed + 1))
      unexpected=$((unexpected + 1))
    fi
    continue
  fi

  # Lint and elaboration pass on their exit status alone
  if [ "$suite" = lint ] || [ "$suite" = elab ]; then
    if [ "${status:-1}" -eq 0 ]; then
      echo "$name: clean (${seconds:-?} s)"
      echo "$suite-${name#*:}" >>"$build/checks.txt"
    else
      echo "$name: failed (exit ${status:-none}); last lines of its log:"
      tail -n 15 "$log" | sed 's/^/  /'
      failed=$((failed + 1))
      unexpected=$((unexpected + 1))
    fi
    continue
  fi

  # Closing line and known failures. The checker exits with 1 for unexpected
  # failures alone, which its counts already carry.
  verdict=$("$(dirname "$0")/known_failures.py" "$name" "$log" "$status" "${seconds:-?}")
  check=$?
  if [ "$check" -gt 1 ] || ! [[ "$verdict" =~ ^[0-9]+\ [0-9]+\ [0-9]+ ]]; then
    echo "$name: known-failure check did not run"
    failed=$((failed + 1))
    unexpected=$((unexpected + 1))
    continue
  fi
  read -r p f u <<<"$verdict"
  tail -n +2 <<<"$verdict"
  passed=$((passed + p))
  failed=$((failed + f))
  unexpected=$((unexpected + u))
done

if [ "$left_out" -gt 0 ]; then
  echo "run_tests: partial run, $left_out of ${#entries[@]} jobs left out"
fi
echo "tests: $passed passed, $failed failed" | tee "$build/closing.txt"
if [ "$unexpected" -ne 0 ]; then
  echo "run_tests: $unexpected unexpected failure(s)"
  exit 1
fi
