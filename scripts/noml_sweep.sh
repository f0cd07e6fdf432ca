#!/usr/bin/env bash
# Runs the constant-phase and EVM tests of the build without the ML stage over seeds, angles, windows and pilot spacings
# Usage: scripts/noml_sweep.sh BUILD_DIR [RUNS] [JOBS] [VARIANTS] [SELECT]
# VARIANTS is a comma-separated list of testbench variants without the ML
# stage, by default l128_noml. The EVM runs are made at LANES = 128 only.
# SELECT is an extended regular expression that picks lines of the plan, by
# default every one.
set -uo pipefail
build=$(realpath -m "${1:?build folder}")
runs=${2:-16}
jobs=${3:-2}
variants=${4:-l128_noml}
select=${5:-.}
repo=$(cd "$(dirname "$0")/.." && pwd)
logs=$build/sweep_logs
summary=$logs/runs.txt
mkdir -p "$logs"
rm -f "$logs"/*.log "$summary" "$logs/counted.txt"
rm -rf "$logs/figures"
sweep_start=$SECONDS

for v in ${variants//,/ }; do
  case $v in
    l*_noml) ;;
    *) echo "noml_sweep: $v is not a variant without the ML stage"; exit 1 ;;
  esac
done

# Plan: each format at the longest window of the width (the Windows settings
# of a link without phase noise) and at its operating-point window. The
# constant-phase schedule is turned by an angle below its own step. With
# pilots every 16 or 64 symbols its jumps settle for two beats, and the slip
# corrector needs more than that to undo their quarter turns once pilots are
# further apart than two beats, so those spacings run only where they fit in
# two beats. That leaves no spacing at LANES = 4. With sparser pilots the test
# lets the jumps settle for VOTE + 1 pilot periods, and at LANES = 128 every
# format also runs the schedule at the longest window with a pilot every 256
# symbols. The long holds keep 128QAM at one angle for 22 beats after it
# settles, with VOTE = 1 and a pilot every 64 symbols, at the longest and the
# operating window, and their angles cover the whole circle. Pilots are sent
# at level 3, as by the testbench's transmitter, and at LANES = 128 the long
# holds and the runs with a pilot every 256 symbols are repeated at the same
# angles with pilots on the inner ring (level 1). The EVM runs, at
# LANES = 128 only, take spacings of 16, 64 and 256 symbols, and their carrier
# stays within 0.7 rad of zero. From near an eighth of a turn stage 1 can
# start a quarter turn away, and the symbols before the pilots correct it
# would dominate the EVM. That test takes no pilot level, so they stay at 3.
# Every angle follows from the seed.
# An angle from LOW to HIGH, a fixed fraction of the way for each seed
angle_of() {
  awk -v s="$1" -v m="$2" -v low="$3" -v high="$4" \
    'BEGIN { f = s * m; printf "%.5f", low + (f - int(f)) * (high - low) }'
}

plan() {
  local v lanes longest m point n1 pilots spacings level levels seed
  local points=(17 61 51 221)
  local formats=(16qam 32qam 64qam 128qam)
  for v in ${variants//,/ }; do
    lanes=${v%%_*}
    lanes=${lanes#l}
    longest=$((2 * lanes - 1 < 255 ? 2 * lanes - 1 : 255))
    for m in 0 1 2 3; do
      point=$((points[m] < longest ? points[m] : longest))
      for n1 in $(printf '%s\n' "$longest" "$point" | sort -un); do
        spacings=
        for pilots in 16 64; do
          [ "$pilots" -gt $((2 * lanes)) ] || spacings="$spacings $pilots"
        done
        [ "$lanes" -ne 128 ] || [ "$n1" -ne "$longest" ] || spacings="$spacings 256"
        for pilots in $spacings; do
          levels=3
          [ "$pilots" -ne 256 ] || levels="3 1"
          for level in $levels; do
            for seed in $(seq 1 "$runs"); do
              echo "$v const_phase_noml_${formats[m]} $n1 $pilots 2 0 $level $seed" \
                "$(angle_of "$seed" 0.6180339887 0 0.0245436926)"
            done
          done
        done
      done
      [ "$lanes" -eq 128 ] || continue

      # long holds
      if [ "$m" -eq 3 ]; then
        for level in 3 1; do
          for n1 in $(printf '%s\n' "$longest" "$point" | sort -un); do
            for seed in $(seq 1 "$runs"); do
              echo "$v const_phase_noml_${formats[m]} $n1 64 1 22 $level $seed" \
                "$(angle_of "$seed" 0.4142135624 -3.1415926536 3.1415926536)"
            done
          done
        done
      fi

      for pilots in 16 64 256; do
        for seed in $(seq 1 "$runs"); do
          echo "$v evm_noml_${formats[m]} $longest $pilots 2 0 3 $seed" \
            "$(angle_of "$seed" 0.7548776662 -0.7 0.7)"
        done
      done
    done
  done
}

# Plan lines read: variant test n1 pilots vote hold level seed angle
plan >"$logs/plan_all.txt"
grep -E -- "$select" "$logs/plan_all.txt" >"$logs/plan.txt"
if [ $? -gt 1 ]; then
  echo "noml_sweep: cannot select plan lines with $select"
  exit 1
fi
if [ ! -s "$logs/plan.txt" ]; then
  echo "noml_sweep: no plan line matches $select"
  exit 1
fi

# builds, with the per-lane blocks verilated once at 64 lanes as at 128
for v in ${variants//,/ }; do
  hier=
  [ "${v%%_*}" != l64 ] || hier=HIER=1
  if ! make -C "$repo/dv/cpr/tb" --no-print-directory -s build VARIANT="$v" BUILD_ROOT="$build/tb" \
    BUILD_DIR="$build/tb/$v" JOBS="$jobs" $hier; then
    echo "noml_sweep: $v build failed"
    exit 1
  fi
done

# A run counts only with one figure line whose settings are those planned,
# its verdict line, an exit status that matches the verdict, no simulator
# error or assertion, and no failure other than the target miss that the
# figure measures. Anything else fails the sweep.
run_one() {
  local v=$1 test=$2 n1=$3 pilots=$4 vote=$5 hold=$6 level=$7 seed=$8 angle=$9
  local tag=
  [ "$level" -eq 3 ] || tag=.l$level
  local name="$v.$test.n$n1.p$pilots.v$vote.h$hold$tag.s$seed"
  local log=$logs/$name.log
  local plusargs="+PILOT_SPACING=$pilots"
  local figure figures status other passed failed target reason
  local miss="\([0-9]* phases off by more than 1 LSB\|EVM SNR \)"
  local line="$v $test n1=$n1 pilots=$pilots vote=$vote hold=$hold level=$level seed=$seed"

  # A vote of 2 and a pilot level of 3 are the test's defaults, so those runs
  # pass no +VOTE or +PILOT_LEVEL, and the figure check still compares the
  # values the test used
  case $test in
    const_phase_*)
      plusargs="$plusargs +N1=$n1 +PHASE_OFFSET=$angle"
      [ "$vote" -eq 2 ] || plusargs="$plusargs +VOTE=$vote"
      [ "$hold" -eq 0 ] || plusargs="$plusargs +HOLD_BEATS=$hold"
      [ "$level" -eq 3 ] || plusargs="$plusargs +PILOT_LEVEL=$level" ;;
    # The EVM test writes its BER file to the working folder by default, where
    # parallel runs would overwrite each other
    evm_*)
      if [ "$vote" -ne 2 ] || [ "$hold" -ne 0 ] || [ "$level" -ne 3 ]; then
        echo "$line INVALID plan: the EVM test takes no vote, hold or pilot level"
        return 0
      fi
      mkdir -p "$logs/figures/$name"
      plusargs="$plusargs +PHASE=$angle +FIGURE_DIR=$logs/figures/$name" ;;
  esac
  timeout 900 "$build/tb/$v/Vlth_tb_top" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +TEST="$test" +SEED="$seed" $plusargs >"$log" 2>&1
  status=$?
  figures=$(grep -c "^FIGURE $test " "$log")
  figure=$(sed -n "s/^FIGURE $test //p" "$log" | head -1)
  passed=$(grep -c "^TEST $test seed $seed: PASS" "$log")
  failed=$(grep -c "^TEST $test seed $seed: FAIL" "$log")
  target=0
  if grep -q "^FAIL test=$test seed=$seed beat=- pol=- lane=- field=$miss" "$log"; then
    target=1
  fi

  # The testbench stops at its first failure with a fatal error and a stop,
  # which are expected only after the target miss
  other=$(grep "FAIL\|%Error\|%Fatal\|%Warning\|Assertion" "$log" \
    | grep -v "^FAIL $test $miss" \
    | grep -v "^FAIL test=$test seed=$seed beat=- pol=- lane=- field=$miss" \
    | grep -v "^TEST $test seed $seed: FAIL ")
  if [ "$target" -eq 1 ]; then
    other=$(grep -v "^\[[0-9]*\] %Fatal: [^ ]*lth_tb_top.sv:[0-9]*: Assertion failed in lth_tb_top.report_fail_text: check failed$" <<<"$other" \
      | grep -v "^%Error: [^ ]*lth_tb_top.sv:[0-9]*: Verilog \$stop$")
  fi
  other=$(head -1 <<<"$other" | cut -c1-200)

  if [ "$status" -ne 0 ] && [ "$status" -ne 1 ]; then
    reason="ended with status $status"
  elif [ -n "$other" ]; then
    reason=$other
  elif [ "$figures" -ne 1 ]; then
    reason="$figures figure lines"
  else
    case "$status $passed $failed $target" in
      "0 1 0 0" | "1 0 1 1") reason=$(figure_error "$test" "$n1" "$pilots" "$vote" "$hold" "$level" "$angle" <<<"$figure") ;;
      *) reason="$passed passing and $failed failing verdicts, target miss $target" ;;
    esac
  fi
  if [ -n "$reason" ]; then
    echo "$line INVALID exit $status: $reason"
    return 0
  fi
  echo "$line angle=$angle $figure"
}

# Checks that the figure has every field the summary reads, each once and
# numeric, and that it was measured at the planned window, spacing, vote,
# hold, pilot level and angle. The testbench prints the angle to four decimals.
figure_error() {
  awk -v test="$1" -v n1="$2" -v pilots="$3" -v vote="$4" -v hold="$5" -v level="$6" -v angle="$7" '
    function get(name) {
      if (!(name in f) || f[name] !~ /^-?[0-9]+(\.[0-9]+)?$/) bad = bad " " name
      return f[name] + 0
    }
    {
      for (i = 1; i <= NF; i++) {
        if (split($i, kv, "=") != 2) continue
        if (kv[1] in f) bad = bad " repeated " kv[1]
        f[kv[1]] = kv[2]
      }
    }
    END {
      if (test ~ /^const_phase_/) {
        get("worst_vs_samples_lsb"); get("misses"); get("symbols")
        if (get("window") != n1) bad = bad " window"
        if (get("vote") != vote) bad = bad " vote"
        if (get("hold_beats") != hold) bad = bad " hold_beats"
        if (hold > 0 && get("angles") != 1) bad = bad " angles"
        given = get("offset")
      } else {
        get("delta_db")
        if (get("n1") != n1) bad = bad " n1"
        given = get("phase")
      }
      if (get("pilot_spacing") != pilots) bad = bad " pilot_spacing"
      if (get("pilot_level") != level) bad = bad " pilot_level"
      if (given - angle > 0.0001 || angle - given > 0.0001) bad = bad " angle"
      if (bad != "") print "figure fields" bad
    }'
}
export -f run_one figure_error
export build logs

xargs -r -P "$jobs" -n 9 bash -c 'run_one "$0" "$1" "$2" "$3" "$4" "$5" "$6" "$7" "$8"' <"$logs/plan.txt" \
  | sort >"$summary"

# Worst constant-phase error and EVM range of each setting
awk -v counted="$logs/counted.txt" '
  function field(name,   i) {
    for (i = 10; i <= NF; i++) if (index($i, name "=") == 1) return substr($i, length(name) + 2) + 0
    unparsed = 1
  }
  $9 !~ /^angle=/ { next }
  { key = $1 " " $2 " " $3 " " $4 " " $5 " " $6 " " $7; unparsed = 0 }
  $2 ~ /^const_phase_/ {
    worst = field("worst_vs_samples_lsb")
    missed = field("misses")
    symbols = field("symbols")
    if (unparsed) next
    misses[key] += missed
    checked[key] += symbols
    n[key]++
    total++
    if (!(key in hi) || worst > hi[key]) { hi[key] = worst; at[key] = $8 " " $9 }
    if (!(key in lo) || worst < lo[key]) lo[key] = worst
    list[key] = list[key] " " worst
  }
  $2 ~ /^evm_/ {
    delta = field("delta_db")
    if (unparsed) next
    n[key]++
    total++
    if (!(key in hi) || delta > hi[key]) hi[key] = delta
    if (!(key in lo) || delta < lo[key]) { lo[key] = delta; at[key] = $8 " " $9 }
    evm[key] = 1
  }
  END {
    for (key in n) {
      if (key in evm)
        printf "%s runs=%d delta_db=%.3f..%.3f lowest at %s\n", key, n[key], lo[key], hi[key], at[key]
      else {
        k = split(substr(list[key], 2), v, " ")
        for (i = 1; i <= k; i++) for (j = i + 1; j <= k; j++) if (v[j] < v[i]) { t = v[i]; v[i] = v[j]; v[j] = t }
        printf "%s runs=%d worst_lsb=%d median_lsb=%s least_lsb=%d off_by_more_than_1=%d/%d worst at %s\n",
          key, n[key], hi[key], v[int((k + 1) / 2)], lo[key], misses[key], checked[key], at[key]
      }
    }
    print total + 0 > counted
  }' "$summary" | sort -k1,1V -k2,2 -k3,3V -k4,4V -k5,5V -k6,6V -k7,7V | tee "$logs/summary.txt"

# Every selected run must be summarized and none may be invalid
planned=$(wc -l <"$logs/plan.txt")
whole=$(wc -l <"$logs/plan_all.txt")
counted=$(cat "$logs/counted.txt" 2>/dev/null)
invalid=$(grep -c " INVALID " "$summary")
grep " INVALID " "$summary"
echo "noml_sweep: $planned planned of $whole, ${counted:-no} counted, $invalid invalid, $((SECONDS - sweep_start)) s"
[ "$planned" -gt 0 ] && [ "${counted:-0}" -eq "$planned" ] && [ "$invalid" -eq 0 ]
