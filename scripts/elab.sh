#!/usr/bin/env bash
# Yosys elaboration check: no latch, combinational loop, undriven or multiply driven net
set -euo pipefail
log=$1
shift
params=()
for p in "$@"; do params+=(-G "$p"); done

yosys -q -l "$log" -p "
  read_slang -f rtl/cpr/lth_cpr.f --top lth_cpr --ignore-assertions ${params[*]};
  hierarchy -check -top lth_cpr;
  proc;
  opt_clean;
  check -assert;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
" || { echo "elab $*: FAILED (see $log)"; exit 1; }
echo "elab $*: clean"
