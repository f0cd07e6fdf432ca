#!/usr/bin/env bash
# One-lane synthesis and timing of the datapath blocks on ASAP7 at 480 MHz (slow corner)
set -euo pipefail
out=$(realpath -m "${1:-build/synth_lane}")
shift || true
repo=$(pwd)
blocks=("$@")
if [ ${#blocks[@]} -eq 0 ]; then
  mapfile -t blocks < <(ls syn/lane/lth_lane_*.sv | xargs -n1 basename | sed 's/\.sv$//')
fi
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
mkdir -p "$out"
summary="$out/summary.txt"
: >"$summary"

for top in "${blocks[@]}"; do
  work="$out/$top"
  mkdir -p "$work"
  cat >"$work/config.mk" <<MK
export PLATFORM = asap7
export DESIGN_NAME = $top
export DESIGN_NICKNAME = $top
export VERILOG_FILES = $(for f in $(cat rtl/cpr/lth_cpr.f); do [ -f "$f" ] && printf "%s " "$repo/$f"; done) $repo/syn/lane/$top.sv
export SDC_FILE = $repo/syn/lane/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNER = WC
export WORK_HOME = $work
MK
  if ! make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$work/config.mk" \
      WORK_HOME="$work" synth >"$work/synth.log" 2>&1; then
    echo "$top: synthesis FAILED" | tee -a "$summary"
    continue
  fi
  netlist=$(ls "$work"/results/asap7/"$top"/base/1_synth.v "$work"/results/asap7/"$top"/base/1_2_yosys.v 2>/dev/null | head -n 1 || true)
  libs=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$work/config.mk" print-LIB_FILES 2>/dev/null | sed -n 's/^LIB_FILES: //p')
  cat >"$work/sta.tcl" <<TCL
foreach lib {$libs} { read_liberty \$lib }
read_verilog $netlist
link_design $top
read_sdc $repo/syn/lane/constraint.sdc
report_checks -path_delay max -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
TCL
  if ! sta -no_init -exit "$work/sta.tcl" >"$work/sta.log" 2>&1; then
    echo "$top: timing FAILED" | tee -a "$summary"
    continue
  fi
  cells=$(grep -E "cells" "$work"/reports/asap7/"$top"/base/synth_stat.txt 2>/dev/null | head -n 1 | awk '{print $1}' || true)
  wns=$(grep -E "^worst slack" "$work/sta.log" | awk '{print $NF}' || true)
  if [ -z "$cells" ] || [ -z "$wns" ]; then
    echo "$top: report unreadable" | tee -a "$summary"
    continue
  fi
  echo "$top: cells $cells worst_slack_ps $wns" | tee -a "$summary"
done

if grep -qE "FAILED|unreadable" "$summary"; then
  exit 1
fi
