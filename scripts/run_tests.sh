#!/usr/bin/env bash
# Runs every test suite, checks each one's closing line and sums them up.
# A suite that fails to build, crashes or prints no closing line counts as failed.
# Tests listed in dv/tests/known_failures.txt may fail without failing the run.
set -uo pipefail
build=$(realpath -m "${1:-build}")
jobs=${2:-2}
mkdir -p "$build/logs"

suites=(
  "model:dv/model"
  "window_sum:dv/unit/window_sum"
  "stage1:dv/unit/stage1"
  "unwrap:dv/unit/unwrap"
  "tracker:dv/unit/tracker"
  "regs:dv/unit/regs"
  "stage2:dv/unit/stage2"
  "slip:dv/unit/slip"
  "unwrap_formal:dv/formal/unwrap"
  "top:dv/tb"
)

known=dv/tests/known_failures.txt
passed=0
failed=0
unexpected=0

for entry in "${suites[@]}"; do
  name=${entry%%:*}
  dir=${entry#*:}
  log="$build/logs/$name.log"
  target=test
  [ "$name" = unwrap_formal ] && target=formal
  echo "== $name ($dir)"
  if [ ! -f "$dir/Makefile" ]; then
    echo "$name: no Makefile in $dir"
    failed=$((failed + 1))
    unexpected=$((unexpected + 1))
    continue
  fi
  make -C "$dir" "$target" BUILD_DIR="$build/$name" JOBS="$jobs" >"$log" 2>&1
  status=$?
  closing=$(grep -E "^[A-Za-z_]+: [0-9]+ passed, [0-9]+ failed" "$log" | tail -n 1)
  if [ -z "$closing" ]; then
    tail -n 20 "$log"
    echo "$name: no closing line, exit $status"
    failed=$((failed + 1))
    unexpected=$((unexpected + 1))
    continue
  fi
  echo "$closing"
  p=$(sed -E 's/.*: ([0-9]+) passed.*/\1/' <<<"$closing")
  f=$(sed -E 's/.* ([0-9]+) failed.*/\1/' <<<"$closing")
  passed=$((passed + p))
  failed=$((failed + f))

  # Every failing test must be a listed known failure
  while read -r test; do
    [ -z "$test" ] && continue
    if grep -qE "^$name[[:space:]]+$test([[:space:]]|$)" "$known" 2>/dev/null; then
      echo "  known failure: $name $test"
    else
      echo "  FAILED: $name $test"
      unexpected=$((unexpected + 1))
    fi
  done < <(grep -E "^FAIL[: ]" "$log" | sed -E 's/^FAIL:? +([^ ]+).*/\1/' | sort -u)
  if [ "$f" -gt 0 ] && ! grep -qE "^FAIL[: ]" "$log"; then
    echo "  $name reports failures without naming them"
    unexpected=$((unexpected + 1))
  fi
  if [ "$status" -ne 0 ] && [ "$f" -eq 0 ]; then
    echo "  $name exited $status with no failing test"
    unexpected=$((unexpected + 1))
  fi
done

echo "tests: $passed passed, $failed failed"
if [ "$unexpected" -ne 0 ]; then
  echo "run_tests: $unexpected unexpected failure(s)"
  exit 1
fi
