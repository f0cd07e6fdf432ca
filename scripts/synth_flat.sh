#!/usr/bin/env bash
# Flat synthesis and slow-corner timing of the jobs in syn/synth_jobs.txt (ASAP7, 480 MHz)
set -euo pipefail

out=$(realpath -m "${1:-build/synth_flat}")
shift || true
repo=$(pwd)
selected=("$@")
jobs_file=${SYNTH_JOBS_FILE:-syn/synth_jobs.txt}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"

# Yosys's abc stalls on a dumb terminal or a long temporary path
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi

units=(u_regs u_ingress u_freq_tracker u_stage1 u_unwrap u_stage2 u_slip)
sources=$(for f in $(cat rtl/cpr/lth_cpr.f); do printf "%s " "$repo/$f"; done)
sources+=$(for f in syn/lane/lth_lane_*.sv; do printf "%s " "$repo/$f"; done)

mkdir -p "$out"
summary="$out/summary.txt"
: >"$summary"
printf "%-18s %-22s %-44s %-16s %9s %10s\n" job top parameters block cells slack_ps >>"$summary"

started=$(date +%s)
peak_kb=0
failed=0

note_peak() {
  local kb
  kb=$(awk '/Maximum resident set size/ {print $NF}' "$1" 2>/dev/null || true)
  if [ -n "$kb" ] && [ "$kb" -gt "$peak_kb" ]; then
    peak_kb=$kb
  fi
}

while read -r job top params; do
  case "$job" in '' | \#*) continue ;; esac
  if [ ${#selected[@]} -gt 0 ] && [[ " ${selected[*]} " != *" $job "* ]]; then
    continue
  fi

  # Fresh run, so no report of an earlier run is read by mistake. With
  # STA_ONLY=1 the netlist of the last run is timed again instead.
  work="$out/$job"
  if [ "${STA_ONLY:-0}" != 1 ]; then
    rm -rf "$work"
  fi
  mkdir -p "$work"
  top_params=""
  if [ "$params" != "-" ]; then
    top_params=$(echo "$params" | tr '=' ' ')
  fi

  # Delay lines stay flops at the reduced sizes built here, so the memory
  # limit is raised above the flow's default of 4,096 bits. The adder map is
  # left empty, because its full-adder extraction ran for over 15 minutes on
  # the 4-lane slip corrector alone.
  cat >"$work/config.mk" <<MK
export PLATFORM = asap7
export DESIGN_NAME = $top
export DESIGN_NICKNAME = $job
export VERILOG_FILES = $sources
export VERILOG_TOP_PARAMS = $top_params
export SDC_FILE = $repo/syn/constraint.sdc
export SYNTH_CANONICALIZE_TCL = $repo/syn/keep_units.tcl
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_MEMORY_MAX_BITS = 16384
export ADDER_MAP_FILE =
export CORNER = WC
export NUM_CORES = 2
export WORK_HOME = $work
MK

  base="$work/results/asap7/$job/base"
  netlist="$base/1_2_yosys.v"
  stat="$work/reports/asap7/$job/base/synth_stat.txt"
  if [ "${STA_ONLY:-0}" = 1 ] && [ -f "$netlist" ] && [ -f "$stat" ]; then
    :
  elif ! /usr/bin/time -v -o "$work/synth.time" make -C "$work" -f "$FLOW_HOME/Makefile" \
      DESIGN_CONFIG="$work/config.mk" WORK_HOME="$work" "$netlist" </dev/null >"$work/synth.log" 2>&1; then
    note_peak "$work/synth.time"
    printf "%-18s %-22s %-44s %-16s %9s %10s\n" "$job" "$top" "$params" all "FAILED" "-" >>"$summary"
    failed=1
    continue
  fi
  note_peak "$work/synth.time"

  libs=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$work/config.mk" WORK_HOME="$work" \
    print-LIB_FILES </dev/null 2>/dev/null | sed -n 's/^LIB_FILES = //p;s/^LIB_FILES: //p')
  cat >"$work/sta.tcl" <<TCL
foreach lib {$libs} { read_liberty \$lib }
read_verilog $netlist
link_design $top
read_sdc $repo/syn/constraint.sdc

# Per-unit endpoints, for the top only. Units are kept as modules with
# everything below them flattened, so their children are leaf cells.
set unit_names {}
foreach unit {${units[*]}} {
  set unit_cells [get_cells -quiet \$unit]
  if {[llength \$unit_cells] == 0} { continue }
  set leaves [get_cells -quiet \$unit/*]
  puts "unit_cells \$unit [llength \$leaves]"
  group_path -name \$unit -to \$leaves
  lappend unit_names \$unit
}

report_checks -path_delay max -digits 1 -group_path_count 1
report_tns -digits 1
report_worst_slack -max -digits 1
foreach unit \$unit_names {
  set paths [find_timing_paths -path_delay max -path_group \$unit -group_path_count 1]
  if {[llength \$paths] == 0} {
    puts "unit_slack \$unit none"
  } else {
    puts "unit_slack \$unit [format %.1f [get_property [lindex \$paths 0] slack]]"
  }
}
TCL
  if ! /usr/bin/time -v -o "$work/sta.time" sta -no_init -exit "$work/sta.tcl" </dev/null >"$work/sta.log" 2>&1; then
    note_peak "$work/sta.time"
    printf "%-18s %-22s %-44s %-16s %9s %10s\n" "$job" "$top" "$params" all "-" "FAILED" >>"$summary"
    failed=1
    continue
  fi
  note_peak "$work/sta.time"

  # Cell count of the whole job from Yosys, slack from OpenSTA
  cells=$(awk '/Number of cells/ {n = $NF} /^ *[0-9]+ +[0-9.Ee+-]+ +cells$/ {n = $1} END {print n}' "$stat" 2>/dev/null || true)
  wns=$(awk '/^worst slack/ {print $NF}' "$work/sta.log")
  if ! [[ "$cells" =~ ^[0-9]+$ ]] || ! [[ "$wns" =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
    printf "%-18s %-22s %-44s %-16s %9s %10s\n" "$job" "$top" "$params" all "unreadable" "-" >>"$summary"
    failed=1
    continue
  fi
  printf "%-18s %-22s %-44s %-16s %9s %10s\n" "$job" "$top" "$params" all "$cells" "$wns" >>"$summary"

  for unit in "${units[@]}"; do
    unit_cells=$(awk -v u="$unit" '$1 == "unit_cells" && $2 == u {print $3}' "$work/sta.log")
    unit_wns=$(awk -v u="$unit" '$1 == "unit_slack" && $2 == u {print $3}' "$work/sta.log")
    [ -z "$unit_cells" ] && [ -z "$unit_wns" ] && continue
    if ! [[ "$unit_cells" =~ ^[0-9]+$ ]] || ! [[ "$unit_wns" =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
      printf "%-18s %-22s %-44s %-16s %9s %10s\n" "$job" "$top" "$params" "$unit" "unreadable" "-" >>"$summary"
      failed=1
      continue
    fi
    printf "%-18s %-22s %-44s %-16s %9s %10s\n" "$job" "$top" "$params" "$unit" "$unit_cells" "$unit_wns" >>"$summary"
  done
done <"$jobs_file"

elapsed=$(($(date +%s) - started))
printf "\nwall time %d s, peak memory of one tool run %d MB\n" "$elapsed" $((peak_kb / 1024)) >>"$summary"
cat "$summary"

if [ "$failed" -ne 0 ]; then
  echo "make synth: a job failed or its report could not be read" >&2
  exit 1
fi
if grep -qE '^\S+ +\S+ +.* -[0-9]+(\.[0-9]+)?$' "$summary"; then
  echo "make synth: negative setup slack" >&2
  exit 1
fi
