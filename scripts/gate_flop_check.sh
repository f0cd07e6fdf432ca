#!/usr/bin/env bash
# Liberty flops of the simulation netlist against the platform's Verilog models
set -euo pipefail

usage="usage: scripts/gate_flop_check.sh OUT_DIR CELL_LIST [LIBERTY...]"
out=$(realpath -m "${1:?$usage}")
cell_list=${2:?$usage}
shift 2
libs=("$@")

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
stdcell="$FLOW_HOME/platforms/asap7/verilog/stdcell"
for tool in python3 iverilog vvp verilator; do
  command -v "$tool" >/dev/null || { echo "flop check: $tool not found"; exit 1; }
done
[ -s "$cell_list" ] || { echo "flop check: cell list $cell_list missing or empty"; exit 1; }

# Liberty files as the flow lists them, unless given
if [ ${#libs[@]} -eq 0 ]; then
  mkdir -p "$out/flow"
  cat >"$out/flow/config.mk" <<MK
export PLATFORM = asap7
export DESIGN_NAME = lth_cpr
export CORNER = WC
MK
  read -r -a libs <<<"$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$out/flow/config.mk" \
    WORK_HOME="$out/flow" print-LIB_FILES 2>/dev/null | sed -n 's/^LIB_FILES: //p')"
fi
[ ${#libs[@]} -gt 0 ] || { echo "flop check: no liberty files"; exit 1; }

mkdir -p "$out"
python3 scripts/gate_flop_check.py --liberty "${libs[@]}" --out "$out" "$cell_list" ||
  { echo "flop check: FAILED to write the cell wrappers"; exit 1; }
mapfile -t types <"$out/flop_types.txt"
[ ${#types[@]} -gt 0 ] || { echo "flop check: no flop type in $cell_list"; exit 1; }

# Each flop against its cell model in Icarus, without timing checks, then the
# same flop in Verilator against the model's trace, with the random initial
# values of the netlist test
models=("$stdcell"/*RVT*.v)
[ -f "${models[0]}" ] || { echo "flop check: no cell models in $stdcell"; exit 1; }
failed=0
for type in "${types[@]}"; do
  log="$out/$type.log"
  if ! iverilog -g2012 -gno-specify -o "$out/$type.vvp" -s lth_gate_flop_tb "$out/${type}_defines.vh" \
      "$out/${type}_model.v" "$out/${type}_sim.v" dv/cpr/gate/lth_gate_flop_tb.sv "${models[@]}" \
      >"$out/$type.build.log" 2>&1; then
    echo "flop check: $type Icarus build FAILED (log $out/$type.build.log)"
    failed=1
    continue
  fi
  rm -f "$out/$type.trace"
  timeout 600 vvp -n "$out/$type.vvp" +TRACE="$out/$type.trace" >"$log" 2>&1 || true
  result=$(grep -m1 "^FLOPCHECK PASS $type:" "$log" || true)
  if [ -z "$result" ]; then
    echo "flop check: $type FAILED: $(grep -m1 '^FLOPCHECK FAIL' "$log" | cut -d' ' -f4- || true)" \
      "(log $log)"
    failed=1
    continue
  fi

  replay_log="$out/$type.replay.log"
  if ! verilator --binary --timing --x-initial unique --x-assign unique --timescale 1ns/1ps -j 1 --top-module lth_gate_flop_replay -Mdir "$out/$type.obj" \
      "$out/${type}_defines.vh" "$out/${type}_sim.v" dv/cpr/gate/lth_gate_flop_replay.sv \
      >"$out/$type.replay_build.log" 2>&1; then
    echo "flop check: $type Verilator build FAILED (log $out/$type.replay_build.log)"
    failed=1
    continue
  fi
  timeout 600 "$out/$type.obj/Vlth_gate_flop_replay" +verilator+rand+reset+2 +verilator+seed+1 +TRACE="$out/$type.trace" >"$replay_log" 2>&1 || true
  replay=$(grep -m1 "^REPLAY PASS $type:" "$replay_log" || true)
  if [ -z "$replay" ]; then
    echo "flop check: $type FAILED in Verilator: $(grep -m1 '^REPLAY FAIL' "$replay_log" | cut -d' ' -f4- ||
      true) (log $replay_log)"
    failed=1
    continue
  fi
  steps=$(echo "$result" | sed -n 's/.*, \([0-9]*\) steps$/\1/p')
  replayed=$(echo "$replay" | sed -n 's/.* of \([0-9]*\) steps compared$/\1/p')
  if [ -z "$steps" ] || [ "$replayed" != $((steps + 1)) ]; then
    echo "flop check: $type FAILED: Verilator replayed ${replayed:-no} lines of a $steps step trace"
    failed=1
    continue
  fi
  echo "flop check: ${result#FLOPCHECK PASS }, Verilator replay ${replay#REPLAY PASS "$type": }"
done
[ "$failed" -eq 0 ] || exit 1
echo "flop check: ${#types[@]} flop types equal to the Verilog models"
