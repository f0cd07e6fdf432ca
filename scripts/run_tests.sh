#!/usr/bin/env bash
# Runs every test suite, a few at a time, checks each one's closing line and
# sums them up. A suite that fails to build, crashes or prints no closing line
# counts as failed. A failing test passes the run only when a line of
# dv/tests/known_failures.txt names its suite and a text its FAIL line contains.
set -uo pipefail
build=$(realpath -m "${1:-build}")
jobs=${2:-2}
parallel=$(( jobs / 2 > 0 ? jobs / 2 : 1 ))
# The LANES = 128 builds compile with half the cores each, long poles first
wide_jobs=$(( jobs / 2 > 2 ? jobs / 2 : 2 ))
mkdir -p "$build/logs"

# name, directory, make target
suites=(
  "top_wide dv/tb test-wide"
  "perf dv/perf test"
  "top dv/tb test"
  "regs dv/unit/regs test"
  "slip dv/unit/slip test"
  "stage2 dv/unit/stage2 test"
  "tracker dv/unit/tracker test"
  "window_sum dv/unit/window_sum test"
  "stage1 dv/unit/stage1 test"
  "unwrap dv/unit/unwrap test"
  "unwrap_formal dv/formal/unwrap formal"
  "model dv/model test"
)

known=dv/tests/known_failures.txt

run_suite() {
  local name=$1 dir=$2 target=$3
  local log="$build/logs/$name.log"
  local start=$SECONDS
  if [ ! -f "$dir/Makefile" ]; then
    echo "$name: no Makefile in $dir" >"$log"
    return
  fi
  case "$name" in
    top*) make -C "$dir" "$target" BUILD_ROOT="$build/$name" JOBS="$wide_jobs" >"$log" 2>&1 ;;
    perf) make -C "$dir" "$target" BUILD_DIR="$build/$name" JOBS="$wide_jobs" >"$log" 2>&1 ;;
    *) make -C "$dir" "$target" BUILD_DIR="$build/$name" JOBS=2 >"$log" 2>&1 ;;
  esac
  echo "exit status $? after $((SECONDS - start)) s" >>"$log"
}

# Launch up to $parallel suites at once
running=0
for entry in "${suites[@]}"; do
  # shellcheck disable=SC2086
  run_suite $entry &
  running=$((running + 1))
  if [ "$running" -ge "$parallel" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

passed=0
failed=0
unexpected=0
for entry in "${suites[@]}"; do
  read -r name dir target <<<"$entry"
  log="$build/logs/$name.log"
  closing=$(grep -E "^[A-Za-z0-9_]+: [0-9]+ passed, [0-9]+ failed" "$log" | tail -n 1)
  status=$(sed -n 's/^exit status \([0-9]*\) after \([0-9]*\) s$/\1/p' "$log" | tail -n 1)
  seconds=$(sed -n 's/^exit status [0-9]* after \([0-9]*\) s$/\1/p' "$log" | tail -n 1)
  if [ -z "$closing" ]; then
    echo "$name: no closing line (exit ${status:-none}); last lines of its log:"
    tail -n 15 "$log" | sed 's/^/  /'
    failed=$((failed + 1))
    unexpected=$((unexpected + 1))
    continue
  fi
  echo "$closing (${seconds:-?} s)"
  p=$(sed -E 's/^[^:]*: ([0-9]+) passed.*/\1/' <<<"$closing")
  f=$(sed -E 's/.* ([0-9]+) failed.*/\1/' <<<"$closing")
  passed=$((passed + p))
  failed=$((failed + f))

  # Every failing test must be a listed known failure
  named=0
  while IFS= read -r line; do
    named=$((named + 1))
    listed=0
    while read -r suite text; do
      case "$suite" in "" | \#*) continue ;; esac
      if [ "$suite" = "$name" ] && grep -qF -- "$text" <<<"$line"; then
        listed=1
      fi
    done <"$known"
    if [ "$listed" -eq 1 ]; then
      echo "  known failure: $line"
    else
      echo "  FAILED: $line"
      unexpected=$((unexpected + 1))
    fi
  done < <(grep -wE "FAIL" "$log" | grep -vE "^[[:space:]]" | sort -u | cut -c1-160)
  if [ "$f" -gt 0 ] && [ "$named" -eq 0 ]; then
    echo "  $name reports failures without naming them"
    unexpected=$((unexpected + 1))
  fi
  if [ "${status:-1}" -ne 0 ] && [ "$f" -eq 0 ]; then
    echo "  $name exited ${status:-without status} with no failing test"
    unexpected=$((unexpected + 1))
  fi
done

echo "tests: $passed passed, $failed failed"
if [ "$unexpected" -ne 0 ]; then
  echo "run_tests: $unexpected unexpected failure(s)"
  exit 1
fi
