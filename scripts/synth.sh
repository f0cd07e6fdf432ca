#!/usr/bin/env bash
# Hierarchical synthesis and slow-corner timing at 480 MHz on ASAP7, by default of lth_cpr at full size
# SYNTH_TOP and SYNTH_FILE_LIST pick another top, whose parameters are then given in full
set -euo pipefail

# One module's synthesis, run by xargs below
if [ "${1:-}" = --module ]; then
  work=$SYNTH_OUT/modules/$2
  stored=$(cat "$work/digest" 2>/dev/null || true)
  if [ -s "$work/netlist.v" ] && { [ "$stored" = "$3" ] || [ "$stored" = "$3-speed" ]; }; then
    echo "synth: $2 unchanged, netlist reused"
    exit 0
  fi
  rm -rf "$work"
  mkdir -p "$work"
  start=$(date +%s)
  if SYNTH_MODULE=$2 SYNTH_DESIGN=$SYNTH_OUT/rtlil/$2.il SYNTH_NETLIST=$work/netlist.v /usr/bin/time -v -o "$work/synth.time" \
      yosys -q -l "$work/synth.log" -c scripts/synth_module.tcl >/dev/null 2>&1; then
    echo "$3" >"$work/digest"
    echo "synth: $2 mapped in $(($(date +%s) - start)) s"
  else
    echo "synth: $2 FAILED, see $work/synth.log"
  fi
  exit 0
fi

out=$(realpath -m "${1:-build/synth}")
shift || true
top=${SYNTH_TOP:-lth_cpr}
file_list=${SYNTH_FILE_LIST:-rtl/cpr/lth_cpr.f}
if [ -n "${SYNTH_TOP:-}" ]; then
  params=("$@")
else
  params=(LANES=128 "$@")
fi
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
jobs=${SYNTH_JOBS:-2}

# Yosys's abc stalls on a dumb terminal or a long temporary path
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi

mkdir -p "$out"
summary=$out/summary.txt
started=$(date +%s)

# Libraries and cells the flow uses for the platform
printf 'export PLATFORM = asap7\nexport DESIGN_NAME = %s\nexport CORNER = WC\n' "$top" >"$out/config.mk"
flow() {
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$out/config.mk" WORK_HOME="$out" "print-$1" \
    </dev/null 2>/dev/null | sed -n "s/^$1: //p"
}
export SYNTH_LIBS SYNTH_DONT_USE
SYNTH_LIBS=$(flow LIB_FILES)
SYNTH_DONT_USE=$(flow DONT_USE_CELLS)
if [ -z "$SYNTH_LIBS" ]; then
  echo "synth: no liberty files from the flow's platform config" >&2
  exit 1
fi
export SYNTH_PERIOD=2083 SYNTH_SDC=$PWD/syn/constraint.sdc SYNTH_OUT=$out
export SYNTH_LATCH_MAP=$FLOW_HOME/platforms/asap7/yoSys/cells_latch_R.v
# SYNTH_ABC_DEFAULT names a mapping script for every module; empty is
# Yosys's own default script
export SYNTH_ABC_SCRIPT=${SYNTH_ABC_DEFAULT:-}
speed_script=$FLOW_HOME/scripts/abc_speed.script
export SYNTH_DRIVER_CELL SYNTH_LOAD
SYNTH_DRIVER_CELL=$(flow ABC_DRIVER_CELL)
SYNTH_LOAD=$(flow ABC_LOAD_IN_FF)

# Elaboration with every instance kept as a module, then one module per
# distinct body
overrides=""
if [ ${#params[@]} -gt 0 ]; then
  overrides=$(printf -- '-G %s ' "${params[@]}")
fi
if ! /usr/bin/time -v -o "$out/elab.time" yosys -q -l "$out/elab.log" -p "
    read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $top $overrides \
      -f $file_list;
    hierarchy -check -top $top;
    write_rtlil $out/elab.il" >/dev/null 2>&1; then
  echo "synth: elaboration FAILED, see $out/elab.log" >&2
  exit 1
fi
rm -rf "$out/rtlil"
python3 scripts/synth_modules.py "$out/elab.il" "$out/rtlil" "$out/modules.tsv"
rm -f "$out/elab.il"

# Synthesis, larger bodies first. The two largest run alone, because at 128
# lanes they take 4 to 5 GB each. A netlist is reused only when the module's text
# and the mapping script are both unchanged.
script_digest=$(cat scripts/synth_module.tcl ${SYNTH_ABC_SCRIPT:+"$SYNTH_ABC_SCRIPT"} | sha1sum | cut -c1-16)
sort -t$'\t' -k5,5nr "$out/modules.tsv" |
  awk -F'\t' -v s="$script_digest" '{printf "%s\t%s-%s\n", $1, $6, s}' >"$out/order.txt"
head -n 2 "$out/order.txt" | tr '\t\n' '\0\0' | xargs -0 -r -n 2 nice -n 10 "$0" --module
tail -n +3 "$out/order.txt" | tr '\t\n' '\0\0' | xargs -0 -r -n 2 -P "$jobs" nice -n 10 "$0" --module

# Timing from the leaves up, each module with its children's models. A
# module that misses timing is mapped again with the flow's speed script.
time_module() {
  cells=""
  slack=""
  tns=""
  rm -f "$work/sta.log" "$work/model.lib"
  if [ -s "$work/netlist.v" ] && SYNTH_MODULE=$module SYNTH_MODELS=$models SYNTH_NETLIST=$work/netlist.v \
      SYNTH_MODEL=$work/model.lib /usr/bin/time -v -o "$work/sta.time" sta -no_init -exit scripts/synth_module_sta.tcl \
      </dev/null >"$work/sta.log" 2>&1; then
    cells=$(grep -o '"num_cells": *[0-9]*' "$work/netlist.v.json" | head -n 1 | grep -o '[0-9]*$' || true)
    buffers=$(awk '/^fanout buffers/ {print $3}' "$work/sta.log")
    if [[ "$cells" =~ ^[0-9]+$ && "$buffers" =~ ^[0-9]+$ ]]; then
      cells=$((cells + buffers))
    else
      cells=""
    fi
    slack=$(awk '/^worst slack max/ {print $NF}' "$work/sta.log")
    tns=$(awk '/^tns max/ {print $NF}' "$work/sta.log")
  fi
}

printf "%-24s %9s %10s %12s %10s %9s %-8s %s\n" module instances cells all_cells slack_ps tns_ps mapping \
  first_instance >"$summary"
failed=0
total=0
peak_kb=0
while IFS=$'\t' read -r module instances children path lines digest; do
  digest=$digest-$script_digest
  work=$out/modules/$module
  models=""
  own=0
  if [ "$children" != - ]; then
    for entry in ${children//,/ }; do
      models+="$out/modules/${entry%%:*}/model.lib "
      own=$((own - ${entry##*:}))
    done
  fi
  time_module
  mapping=default
  if [[ "$(cat "$work/digest" 2>/dev/null)" == *-speed ]]; then
    mapping=speed
  elif [[ "$slack" == -* ]]; then
    cp "$work/sta.log" "$out/modules/$module.default_sta.log"
    SYNTH_ABC_SCRIPT=$speed_script nice -n 10 "$0" --module "$module" "$digest-speed" </dev/null
    mapping=speed
    time_module
  fi
  for time_file in "$work"/*.time; do
    kb=$(awk '/Maximum resident set size/ {print $NF}' "$time_file" 2>/dev/null || true)
    [ -n "$kb" ] && [ "$kb" -gt "$peak_kb" ] && peak_kb=$kb
  done
  if ! [[ "$cells" =~ ^[0-9]+$ && "$slack" =~ ^-?[0-9]+(\.[0-9]+)?$ && "$tns" =~ ^-?[0-9]+(\.[0-9]+)?$ ]] ||
      [ ! -s "$work/model.lib" ]; then
    printf "%-24s %9s %10s %12s %10s %9s %-8s %s\n" "$module" "$instances" FAILED - - - "$mapping" "$path" \
      >>"$summary"
    failed=1
    continue
  fi
  own=$((own + cells))
  total=$((total + own * instances))
  printf "%-24s %9d %10d %12d %10s %9s %-8s %s\n" "$module" "$instances" "$own" $((own * instances)) "$slack" \
    "$tns" "$mapping" "$path" >>"$summary"
  [[ "$slack" == -* ]] && failed=1
done <"$out/modules.tsv"

{
  printf "\nparameters %s\n" "${params[*]}"
  printf "cells of the whole design %d, top worst slack %s ps\n" "$total" "$(awk -v t="$top" '$1 == t {print $5}' "$summary")"
  printf "wall time %d s, peak memory of one tool run %d MB\n" $(($(date +%s) - started)) $((peak_kb / 1024))
} >>"$summary"
cat "$summary"
if [ "$failed" -ne 0 ]; then
  echo "synth: a module failed, could not be read or has negative slack" >&2
  exit 1
fi
