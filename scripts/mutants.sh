#!/usr/bin/env bash
# Plants each enabled mutant of the mutant table in its own copy of the
# repository and runs the row's test there. Usage: scripts/mutants.sh OUT_DIR
#
# A row is killed only when its test runs and fails; the testbench watchdogs
# count, but a build error or a wall-clock time-out does not. Every test is
# also run once unmutated, and a row whose test fails there is not run at all.
set -uo pipefail

# Puts the new text on the row's line, or on the one line that still holds the
# old text if it has moved
plant() {
  python3 - "$@" <<'EOF'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
try:
    lines = open(path).read().split("\n")
except OSError:
    sys.exit("file gone")
hits = [n for n, text in enumerate(lines, start=1) if text.strip() == old]
if line in hits:
    target = line
elif len(hits) == 1:
    target = hits[0]
    print(f"moved to line {target}")
else:
    sys.exit("line gone")
text = lines[target - 1]
lines[target - 1] = text[: len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
EOF
}

# One job: copy, plant, run and leave a verdict beside the logs
run_one() {
  local name file line old new test dir status start
  IFS=$'\x1f' read -r name file line old new test <<<"$1"
  dir=$MUTANTS_OUT/$name
  mkdir -p "$dir"
  start=$(date +%s)
  cd "$MUTANTS_ROOT" || exit 1
  cp -a rtl dv scripts sw Makefile "$dir/"

  # Plant the fault, or report the line gone
  if [ -n "$file" ]; then
    if ! plant "$dir/$file" "$line" "$old" "$new" >"$dir/plant.log" 2>&1; then
      echo "gone $(($(date +%s) - start))" >"$dir/verdict"
      return 0
    fi
  fi

  # Run the test in the copy
  (
    cd "$dir" || exit 1
    # Copies compile without optimization, which cuts a build to about a
    # third, and the quick runs are too short for that to matter.
    unset MAKELEVEL MFLAGS
    export MAKEFLAGS="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
    export JOBS=$MUTANTS_BUILD_JOBS
    timeout "$MUTANTS_TIMEOUT" bash -c "$test"
  ) >"$dir/test.log" 2>&1
  status=$?
  local verdict
  if [ "$status" -eq 124 ]; then
    verdict=timeout
  elif grep -qE '%Error: Exiting due to|FAIL:? .*\(?build|: error:|No rule to make target' "$dir/test.log"; then
    verdict=nobuild
  elif [ "$status" -ne 0 ]; then
    verdict=failed
  elif grep -qE '^[A-Za-z0-9_]+: [1-9][0-9]* passed, 0 failed|^TEST .*: PASS' "$dir/test.log"; then
    verdict=passed
  else
    verdict=noverdict
  fi
  echo "$verdict $(($(date +%s) - start))" >"$dir/verdict"

  # Only the logs are kept
  find "$dir" -mindepth 1 -maxdepth 1 ! -name '*.log' ! -name verdict -exec rm -rf {} +
}

if [ "${1:-}" = --one ]; then
  run_one "$2"
  exit 0
fi

root=$(pwd)
out=$(realpath -m "${1:-build/mutants}")
table=${MUTANTS_TABLE:-dv/cpr/mutants/mutants.tsv}
units_file=${MUTANTS_UNITS_FILE:-dv/cpr/mutants/units.txt}
waivers=${MUTANTS_WAIVERS:-$(dirname "$table")/waivers.txt}
# Prefix of the closing lines, so that each block's summary can be told apart
label=${MUTANTS_LABEL:-mutants}
jobs=${MUTANTS_JOBS:-$(nproc 2>/dev/null || echo 2)}
export MUTANTS_BUILD_JOBS=${MUTANTS_BUILD_JOBS:-2}
export MUTANTS_TIMEOUT=${MUTANTS_TIMEOUT:-600}
# A waiver proof still running after this many seconds fails
MUTANTS_PROOF_TIMEOUT=${MUTANTS_PROOF_TIMEOUT:-1800}
export MUTANTS_ROOT=$root

if [ ! -f "$table" ]; then
  echo "mutants: no table $table, no mutant run"
  exit 1
fi

# Enabled units
if [ -n "${MUTANTS_UNITS:-}" ]; then
  enabled=" $MUTANTS_UNITS "
else
  enabled=" $(grep -v '^\s*#' "$units_file" 2>/dev/null | tr '\n' ' ') "
fi

# Waivers, at most two and each with a reason
declare -A waived=()
if [ -f "$waivers" ]; then
  while read -r id reason; do
    [ -z "$id" ] && continue
    case "$id" in \#*) continue ;; esac
    if [ -z "$reason" ]; then
      echo "mutants: waiver of $id has no reason, no mutant run"
      exit 1
    fi
    waived[$id]=$reason
  done <"$waivers"
fi
if [ "${#waived[@]}" -gt 2 ]; then
  echo "mutants: ${#waived[@]} waivers, at most 2 are allowed, no mutant run"
  exit 1
fi

# A report-only pass reads the verdicts of an earlier run in the same folder
report_only=${MUTANTS_REPORT_ONLY:-0}
if [ "$report_only" = 0 ]; then
  rm -rf "$out"
fi
mkdir -p "$out"

# Rows of enabled units, and one baseline per distinct test
declare -a ids=()
declare -A unit_of=() file_of=() line_of=() class_of=() old_of=() new_of=() test_of=()
declare -A base_of=()
tests=()
while IFS=$'\t' read -r id unit file line class old new test; do
  case "$id" in '' | \#* | id) continue ;; esac
  if [[ "$enabled" != *" $unit "* ]]; then
    echo "$id $unit off"
    continue
  fi
  if [ -n "${MUTANTS_ONLY:-}" ] && [[ " $MUTANTS_ONLY " != *" $id "* ]]; then
    continue
  fi
  ids+=("$id")
  unit_of[$id]=$unit
  file_of[$id]=$file
  line_of[$id]=$line
  class_of[$id]=$class
  old_of[$id]=$old
  new_of[$id]=$new
  test_of[$id]=$test
  found=""
  for k in "${!tests[@]}"; do
    [ "${tests[$k]}" = "$test" ] && found=base$((k + 1))
  done
  if [ -z "$found" ]; then
    tests+=("$test")
    found=base${#tests[@]}
  fi
  base_of[$id]=$found
done <"$table"

# Job list: name, then file, line, old and new text (empty for a baseline), then
# test, split by a unit separator because a tab would let empty fields collapse
jobs_file=$out/jobs.txt
: >"$jobs_file"
for k in "${!tests[@]}"; do
  printf 'base%d\x1f\x1f\x1f\x1f\x1f%s\n' $((k + 1)) "${tests[$k]}" >>"$jobs_file"
done
for id in "${ids[@]}"; do
  printf '%s\x1f%s\x1f%s\x1f%s\x1f%s\x1f%s\n' "$id" "${file_of[$id]}" "${line_of[$id]}" \
    "${old_of[$id]}" "${new_of[$id]}" "${test_of[$id]}" >>"$jobs_file"
done

export MUTANTS_OUT=$out

# The top-level and tracker runs are the longest, so they start first
began=$(date +%s)
[ "$report_only" = 0 ] && {
  grep -E 'dv/[a-z]+/tb' "$jobs_file"
  grep -E 'dv/[a-z]+/unit/tracker' "$jobs_file"
  grep -vE -e 'dv/[a-z]+/tb' -e 'dv/[a-z]+/unit/tracker' "$jobs_file"
} | tr '\n' '\0' | xargs -0 -P "$jobs" -I{} "$0" --one {}

# Baseline verdicts
declare -A base_ok=()
for k in "${!tests[@]}"; do
  name=base$((k + 1))
  verdict=lost
  [ -f "$out/$name/verdict" ] && read -r verdict seconds <"$out/$name/verdict"
  if [ "$verdict" = passed ]; then
    base_ok[$name]=1
  else
    echo "$name unmutated test $verdict: ${tests[$k]}"
  fi
done

# Row verdicts
killed=0
survived=0
unsettled=0
blocking=0
waived_rows=()
results=$out/results.tsv
printf 'id\tunit\tclass\tresult\tseconds\n' >"$results"
for id in "${ids[@]}"; do
  verdict=lost
  seconds=0
  [ -f "$out/$id/verdict" ] && read -r verdict seconds <"$out/$id/verdict"
  case "$verdict" in
    gone) result=gone ;;
    nobuild) result="no build" ;;
    timeout) result=timeout ;;
    failed) result=killed ;;
    passed) result=survived ;;
    *) result="no verdict" ;;
  esac
  if [ "$result" != gone ] && [ -z "${base_ok[${base_of[$id]}]:-}" ]; then
    result="not run, unmutated test fails"
  fi
  note=""
  if [ "$result" = killed ]; then
    killed=$((killed + 1))
  elif [ "$result" = survived ]; then
    survived=$((survived + 1))
    if [ -n "${waived[$id]:-}" ]; then
      note=" (waived: ${waived[$id]})"
      waived_rows+=("$id")
    else
      blocking=$((blocking + 1))
    fi
  else
    unsettled=$((unsettled + 1))
    blocking=$((blocking + 1))
  fi
  printf '%s %-8s %-8s %-30s %s, %ss%s\n' "$id" "${unit_of[$id]}" "${class_of[$id]}" \
    "${file_of[$id]}:${line_of[$id]}" "$result" "$seconds" "$note"
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "${unit_of[$id]}" "${class_of[$id]}" "$result" "$seconds" >>"$results"
done

# A waived survivor with a proof in the table's proofs folder stands only if
# the proof passes. An sby proof reads the unmutated RTL. An eqy proof compares
# gold/rtl, the unmutated RTL, with gate/rtl, a copy with the row's fault.
proofs=$(dirname "$table")/proofs
proved=0
for id in "${!waived[@]}"; do
  [ -f "$proofs/$id.sby" ] || [ -f "$proofs/$id.eqy" ] || continue
  start=$(date +%s)
  if [ -f "$proofs/$id.sby" ]; then
    (cd "$proofs" && TMPDIR=${TMPDIR:-/tmp} timeout "$MUTANTS_PROOF_TIMEOUT" \
      sby -f -d "$out/proof_$id" "$id.sby") >"$out/proof_$id.log" 2>&1
  else
    rm -rf "$out/eqy_$id"
    mkdir -p "$out/eqy_$id/gold" "$out/eqy_$id/gate"
    cp -a rtl "$out/eqy_$id/gold/"
    cp -a rtl "$out/eqy_$id/gate/"
    cp "$proofs/$id.eqy" "$out/eqy_$id/"
    row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
    IFS=$'\t' read -r _ _ pfile pline _ pold pnew _ <<<"$row"
    if [ -n "$row" ] && plant "$out/eqy_$id/gate/$pfile" "$pline" "$pold" "$pnew" \
      >"$out/proof_$id.log" 2>&1; then
      (cd "$out/eqy_$id" && TMPDIR=${TMPDIR:-/tmp} timeout "$MUTANTS_PROOF_TIMEOUT" \
        eqy -f -d "$out/proof_$id" "$id.eqy") >>"$out/proof_$id.log" 2>&1
    fi
  fi
  # sby writes its verdict into a status file, eqy names an empty file after it
  if [ -f "$proofs/$id.sby" ]; then
    status=$(cut -d' ' -f1 "$out/proof_$id/status" 2>/dev/null)
  else
    status=$(cd "$out/proof_$id" 2>/dev/null && ls PASS FAIL ERROR 2>/dev/null | head -n 1)
  fi
  if [ "$status" = PASS ]; then
    echo "$id waiver proof passed, $(($(date +%s) - start))s"
    [[ " ${waived_rows[*]} " == *" $id "* ]] && proved=$((proved + 1))
  else
    echo "$id waiver proof ${status:-did not run}, see $out/proof_$id.log"
    blocking=$((blocking + 1))
  fi
done

# The closing line must not read as a test runner's "N passed, N failed"
echo "$label: wall time $(($(date +%s) - began)) s on $jobs jobs"
summary="$label: $killed killed, $survived survived (${#waived_rows[@]} waived"
if [ "$proved" -eq "${#waived_rows[@]}" ]; then
  summary+=" with a passing proof)"
else
  summary+=", $proved with a passing proof)"
fi
[ "$unsettled" -gt 0 ] && summary+=", $unsettled without a verdict"
echo "$summary, $blocking unwaived"
[ "$blocking" -eq 0 ]
