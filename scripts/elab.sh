#!/usr/bin/env bash
# Yosys elaboration check: no latch, combinational loop, undriven or multiply driven net
# Usage: scripts/elab.sh LOG FILE_LIST TOP [NAME=VALUE ...]
set -euo pipefail
log=$1
list=$2
top=$3
shift 3
params=()
for p in "$@"; do params+=(-G "$p"); done

yosys -q -l "$log" -p "
  read_slang -f $list --top $top --ignore-assertions ${params[*]};
  hierarchy -check -top $top;
  proc;
  opt_clean;
  check -assert;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
" || { echo "elab $top $*: FAILED (see $log)"; exit 1; }
echo "elab $top $*: clean"
