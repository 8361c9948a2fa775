#!/usr/bin/env bash
# ============================================================================
# elab.sh : Yosys structural checks of one build
# ============================================================================
# Usage: scripts/elab.sh LANES-DEPTH-CLASSES, or scripts/elab.sh wrappers
set -euo pipefail
export TMPDIR=/tmp

mkdir -p "${BUILD_DIR:-build}/elab"

# One design through slang and Yosys. Read_slang ties a never-assigned
# variable to x, which check cannot see, so slang reports those first. The
# only latch allowed is the clock gate model.
check() {
  local top=$1 log=${BUILD_DIR:-build}/elab/$2.log
  shift 2
  echo "elab: $top $*"
  slang -q -Wnone -Wunassigned-variable -Werror -D SYNTHESIS -f rtl/jj_dll.f --top "$top" "$@"
  yosys -q -l "$log" -p "
    read_slang -D SYNTHESIS -f rtl/jj_dll.f --top $top $*
    hierarchy -check -top $top
    proc
    flatten
    select -assert-none t:\$*latch* a:src=*jj_clock_gate.sv* %d
    check -assert"
}

if [[ $1 == wrappers ]]; then
  for top in jj_sram_sp jj_clock_gate jj_sync jj_reset_sync; do
    check "$top" "$top"
  done
  exit 0
fi

IFS=- read -r lanes depth classes <<<"$1"
check jj_dll "jj_dll-$1" -G LANES="$lanes" -G DEPTH="$depth" -G CLASSES="$classes"
