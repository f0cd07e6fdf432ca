#!/usr/bin/env bash
# Hierarchical synthesis and slow-corner timing of the equalizer jobs in syn/synth_eq_jobs.txt
set -uo pipefail

out=$(realpath -m "${1:-build/synth_eq}")
shift || true
selected=("$@")
jobs_file=syn/synth_eq_jobs.txt

# Nets that abc leaves with one driver get a buffer tree before timing
export SYNTH_MAX_FANOUT=${SYNTH_MAX_FANOUT:-16}
export SYNTH_FANOUT_BUFFER=${SYNTH_FANOUT_BUFFER:-BUFx4f_ASAP7_75t_R}
export SYNTH_FILE_LIST=rtl/eq/lth_eq.f

# Yosys's default ABC script stalls in its SAT sweep on the twiddle products
export SYNTH_ABC_DEFAULT=$PWD/scripts/abc_map.script

# Design review row E2 asks for the path into the tracker's J register
export SYNTH_NAMED_PATHS="j_register=j_reg*"

mkdir -p "$out"
started=$(date +%s)
failed=0
ran=()
while IFS=$'\t' read -r job top params description; do
  case "$job" in '' | \#*) continue ;; esac
  if [ ${#selected[@]} -gt 0 ] && [[ " ${selected[*]} " != *" $job "* ]]; then
    continue
  fi
  args=()
  [ "$params" != - ] && read -r -a args <<<"$params"
  start=$(date +%s)
  echo "synth-eq: $job, $top $params"
  if ! SYNTH_TOP=$top scripts/synth.sh "$out/$job" "${args[@]}" >"$out/$job.log" 2>&1; then
    failed=1
  fi
  echo "synth-eq: $job done in $(($(date +%s) - start)) s"
  ran+=("$job")
done <"$jobs_file"

# A job whose table is missing or unreadable fails in the summary
python3 scripts/synth_summary.py "$jobs_file" "$out" "${ran[@]}" >"$out/summary.txt" || failed=1
printf "\nwall time %d s, at most %s parallel tool runs\n" $(($(date +%s) - started)) "${SYNTH_JOBS:-2}" \
  >>"$out/summary.txt"
cat "$out/summary.txt"
if [ "$failed" -ne 0 ]; then
  echo "synth-eq: a job failed, could not be read or has negative slack" >&2
  exit 1
fi
