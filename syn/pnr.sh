#!/usr/bin/env bash
# ============================================================================
# pnr.sh : ASAP7 layout of jj_dll units and their results
# ============================================================================
# Usage: syn/pnr.sh UNIT.LANES-DEPTH-CLASSES, syn/pnr.sh row UNIT.LANES-DEPTH-CLASSES,
#        or syn/pnr.sh units|table LANES-DEPTH-CLASSES
set -euo pipefail
export TMPDIR=/tmp

# The body is one block, so bash reads it whole before it starts
{

if [[ $1 == *.* ]]; then
  mode=run
  unit=${1%%.*}
  build=${1#*.}
elif [[ $1 == row ]]; then
  mode=row
  unit=${2%%.*}
  build=${2#*.}
else
  mode=$1
  build=$2
fi
root=$(pwd)
dir=${BUILD_DIR:-build}/pnr/$build

# ============================================================================
# Units
# ============================================================================

# Every module that is a child of jj_dll, largest first, each once
if [[ $mode == units ]]; then
  units=${BUILD_DIR:-build}/syn/$build/units
  [[ -s $units ]] || BUILD_DIR=${BUILD_DIR:-build} syn/synth.sh elab "$build"
  awk '{ sub(/\$.*/, "", $2) } !seen[$2]++ { print $2 }' "$units"
  exit
fi

# ============================================================================
# Flow run
# ============================================================================

if [[ $mode == run ]]; then
  out=$dir/$unit
  rm -rf "$out"
  mkdir -p "$out"
  start=$(date +%s)
  rc=0
  (cd "$out" && timeout "${PNR_LIMIT:-12h}" make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/pnr/config.mk" UNIT="$unit" BUILD="$build" \
    NUM_CORES="${PNR_CORES:-2}" >flow.log 2>&1) || rc=$?
  echo "$rc $(($(date +%s) - start))" >"$out/exit"
fi

exit
}
