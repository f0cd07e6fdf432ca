#!/usr/bin/env bash
# Gate-level checks of lth_cpr at LANES = 4: synthesis, the flop models, one top-level test and reset from X
set -euo pipefail

out=$(realpath -m "${1:-build/gate}")
repo=$(pwd)
lanes=4
test_name=${GATE_TEST:-mods}
seed=${GATE_SEED:-2}
# One compile job, since the Icarus check runs beside the testbench build. The
# limit applies to Yosys, Verilator and the compiler each, and the largest
# process of a build reached 4.7 GB.
jobs=${GATE_JOBS:-1}
memory_kb=${GATE_MEMORY_KB:-7000000}

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
stdcell="$FLOW_HOME/platforms/asap7/verilog/stdcell"
for tool in yosys verilator iverilog vvp; do
  command -v "$tool" >/dev/null || { echo "gate: $tool not found"; exit 1; }
done

mkdir -p "$out"
summary="$out/summary.txt"
: >"$summary"

# The reset check from X runs in the background, so a failure stops it too
fail() {
  echo "gate: $*" | tee -a "$summary"
  if [ -n "${reset_pid:-}" ]; then
    kill "$reset_pid" 2>/dev/null || true
  fi
  exit 1
}

seconds_since() {
  echo $(($(date +%s) - $1))
}

# Synthesis, flattened, with the platform's libraries as the flow lists them
work="$out/synth"
mkdir -p "$work"
cat >"$work/config.mk" <<MK
export PLATFORM = asap7
export DESIGN_NAME = lth_cpr
export CORNER = WC
MK
libs=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$work/config.mk" WORK_HOME="$work" \
  print-LIB_FILES 2>/dev/null | sed -n 's/^LIB_FILES: //p')
dont_use=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$work/config.mk" WORK_HOME="$work" \
  print-DONT_USE_CELLS 2>/dev/null | sed -n 's/^DONT_USE_CELLS: //p')
[ -n "$libs" ] || fail "no liberty files from the flow's platform config"
netlist="$work/lth_cpr_l$lanes.v"

# A netlist from an earlier run can be given in GATE_PREBUILT
if [ -n "${GATE_PREBUILT:-}" ]; then
  [ -s "$GATE_PREBUILT" ] || fail "GATE_PREBUILT $GATE_PREBUILT not found"
  cp "$GATE_PREBUILT" "$netlist"
  echo "synth: netlist taken from $GATE_PREBUILT" | tee -a "$summary"
else
  rm -f "$netlist"
  start=$(date +%s)
  if ! (ulimit -v "$memory_kb" &&
    GATE_LANES=$lanes GATE_LIBS="$libs" GATE_DONT_USE="$dont_use" GATE_PERIOD=2083 \
      GATE_NETLIST="$netlist" GATE_LATCH_MAP="$FLOW_HOME/platforms/asap7/yoSys/cells_latch_R.v" \
      GATE_SOURCES="$(sed "s|^|$repo/|" rtl/cpr/lth_cpr.f | tr '\n' ' ')" \
      yosys -c scripts/gate_synth.tcl) >"$work/synth.log" 2>&1; then
    tail -20 "$work/synth.log"
    fail "synthesis FAILED (log $work/synth.log)"
  fi
  [ -s "$netlist" ] || fail "netlist missing ($netlist)"
  echo "synth: LANES=$lanes done in $(seconds_since "$start") s" | tee -a "$summary"
fi

# Netlist under its own name, built only from the platform's standard cells
gate_netlist="$out/lth_cpr_netlist.v"
sed 's/^module lth_cpr(/module lth_cpr_netlist(/' "$netlist" >"$gate_netlist"
[ "$(grep -c '^module lth_cpr_netlist(' "$gate_netlist")" -eq 1 ] || fail "netlist top lth_cpr not found"
cell_models=("$stdcell"/*RVT*.v "$stdcell/empty.v")
[ -f "$stdcell/empty.v" ] && [ ${#cell_models[@]} -gt 1 ] || fail "cell models missing in $stdcell"
grep -ho '^module [A-Za-z0-9_]*' "${cell_models[@]}" | awk '{print $2}' | sort -u >"$out/cell_models.txt"
awk '$1 ~ /_ASAP7_/ && $2 ~ /^[\\_A-Za-z]/ {print $1}' "$gate_netlist" | sort -u >"$out/cell_types.txt"
instances=$(awk '$1 ~ /_ASAP7_/ && $2 ~ /^[\\_A-Za-z]/' "$gate_netlist" | wc -l)
unknown=$(grep -vE '_ASAP7_' <(grep -E '^ +[A-Za-z_][A-Za-z0-9_$]* +[\\_A-Za-z].* \($' "$gate_netlist" | awk '{print $1}' | sort -u) || true)
missing=$(comm -23 "$out/cell_types.txt" "$out/cell_models.txt")
[ -z "$unknown" ] || fail "netlist instantiates cells outside the library: $unknown"
[ -z "$missing" ] || fail "no simulation model for: $missing"
echo "netlist: $instances cell instances of $(wc -l <"$out/cell_types.txt") types, all in the platform's cell models" |
  tee -a "$summary"

# Flop types of the netlist against their cell models, before any test
flop_log="$out/flop_check.log"
# shellcheck disable=SC2086
if ! scripts/gate_flop_check.sh "$out/flops" "$out/cell_types.txt" $libs >"$flop_log" 2>&1; then
  grep '^flop check:' "$flop_log" || tail -5 "$flop_log"
  fail "flop check FAILED (log $flop_log)"
fi
grep '^flop check: .*replay' "$flop_log" | sed 's/^flop check: /flops: /' | tee -a "$summary"
tail -1 "$flop_log" | sed 's/^flop check: /flops: /' | tee -a "$summary"

# Reset from X in Icarus with the cell models as they are. It runs beside the
# Verilator build and test and is collected at the end.
reset_log="$out/reset.log"
reset_status="$out/reset_status.txt"
rm -f "$reset_status"
(
  start=$(date +%s)
  if ! iverilog -g2012 -gno-specify -o "$out/reset_tb.vvp" -s lth_gate_reset_tb \
      dv/cpr/gate/lth_gate_reset_tb.sv "$gate_netlist" "${cell_models[@]}" >"$out/reset_build.log" 2>&1; then
    echo "Icarus build FAILED (log $out/reset_build.log)" >"$reset_status"
    exit 0
  fi
  timeout 5400 vvp -n "$out/reset_tb.vvp" >"$reset_log" 2>&1 || true
  echo "done in $(seconds_since "$start") s" >"$reset_status"
) &
reset_pid=$!

# Top-level test against the reference model, netlist in place of the RTL.
# Verilator needs about 35 kB per instance of the platform's cell models and
# can let a flop built from their UDPs see the new value of the flop before
# it, so the test runs on a flat copy of the netlist instead. Every cell there
# is an assignment or a flop built from its liberty function. Yosys proves
# each combinational function equal to the platform's Verilog model first,
# and the flops were checked against their models above.
sim_netlist="$out/lth_cpr_sim.v"
start=$(date +%s)
# shellcheck disable=SC2086
python3 scripts/gate_sim_netlist.py --liberty $libs --functions "$out/cell_functions.v" \
  "$netlist" "$sim_netlist" >"$out/sim_netlist.log" 2>&1 ||
  fail "simulation netlist FAILED (log $out/sim_netlist.log)"
comb_models=()
for group in AO INVBUF OA SIMPLE; do
  awk -f scripts/gate_cells.awk "$stdcell"/asap7sc7p5t_${group}_RVT_*.v >"$out/cells_$group.v"
  comb_models+=("$out/cells_$group.v")
done
comb_types=$(grep -o '^module [A-Za-z0-9_]*' "$out/cell_functions.v" | awk '{print $2}')
GATE_COMB_MODELS="${comb_models[*]}" GATE_COMB_TYPES="$(echo $comb_types)" \
  GATE_FUNCTIONS="$out/cell_functions.v" yosys -q -l "$out/cell_check.log" -c scripts/gate_cell_check.tcl \
  >/dev/null 2>&1 || fail "cell functions differ from the Verilog models (log $out/cell_check.log)"
proved=$(grep -c '^cell check: .* equal' "$out/cell_check.log" || true)
[ "$proved" -eq "$(echo $comb_types | wc -w)" ] || fail "cell check proved $proved types only"
echo "sim netlist: $(tail -1 "$out/sim_netlist.log" | cut -d' ' -f2-), $proved gate functions proved equal" \
  "to the Verilog models, $(seconds_since "$start") s" | tee -a "$summary"

{
  echo "$repo/rtl/cpr/lth_pkg.sv"
  echo "$repo/dv/cpr/gate/lth_cpr.sv"
  echo "$sim_netlist"
} >"$out/gate.f"
start=$(date +%s)
if ! (ulimit -v "$memory_kb" &&
  make -C dv/cpr/tb build VARIANT=l4 JOBS="$jobs" OPT=-O0 COPT=-O0 BUILD_DIR="$out/tb" DUT_F="$out/gate.f" \
    RTL_SOURCES="$sim_netlist $repo/dv/cpr/gate/lth_cpr.sv" CHECKERS=) >"$out/tb_build.log" 2>&1; then
  tail -20 "$out/tb_build.log"
  wait "$reset_pid" || true
  fail "testbench build FAILED (log $out/tb_build.log)"
fi
echo "tb build: $(seconds_since "$start") s" | tee -a "$summary"

start=$(date +%s)
test_log="$out/test_$test_name.log"
test_status=0
timeout 3600 "$out/tb/Vlth_tb_top" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +TEST="$test_name" +SEED="$seed" >"$test_log" 2>&1 || test_status=$?
test_result=$(grep -m1 "^TEST $test_name seed $seed: PASS" "$test_log" || true)
if [ -n "$test_result" ] && [ "$test_status" -eq 0 ]; then
  echo "test: $test_result, $(seconds_since "$start") s" | tee -a "$summary"
else
  grep -m3 "FAIL\|Error\|error" "$test_log" || tail -5 "$test_log"
  echo "gate: test $test_name seed $seed FAILED, exit $test_status, after $(seconds_since "$start") s (log $test_log)" |
    tee -a "$summary"
fi

wait "$reset_pid" || true
[ -s "$reset_status" ] || fail "reset from X did not finish"
grep -q '^done' "$reset_status" || fail "reset from X: $(cat "$reset_status")"
grep -E "^(X at|idle:|traffic:|XCHECK)" "$reset_log" || true
result=$(grep -m1 "^XCHECK PASS" "$reset_log" || true)
[ -n "$result" ] || fail "reset from X FAILED, $(cat "$reset_status") (log $reset_log)"
echo "reset: $result, $(cut -d' ' -f3- "$reset_status")" | tee -a "$summary"
[ -n "$test_result" ] || fail "test $test_name FAILED"

echo "gate: PASS" | tee -a "$summary"
