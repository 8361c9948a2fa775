#!/usr/bin/env bash
# ============================================================================
# run.sh : Equivalence checks of the CRC pipe cut at 4-64-4
# ============================================================================
# Usage: syn/equiv/run.sh OLD_REVISION NEW_REVISION
set -euo pipefail
export TMPDIR=/tmp

build=4-64-4
root=$(realpath -m "${BUILD_DIR:-build}/equiv")
declare -A revisions=([old]=$1 [new]=$2)

# ============================================================================
# Elaboration of both sides
# ============================================================================

# Each side is elaborated from its own tree by its own synth.sh
for side in old new; do
  rm -rf "$root/$side"
  mkdir -p "$root/$side/tree"
  git archive "${revisions[$side]}" | tar -x -C "$root/$side/tree"
  (cd "$root/$side/tree" && BUILD_DIR=$root/$side nice -n 15 syn/synth.sh elab $build)
done
old=$root/old/syn/$build/design.il
new=$root/new/syn/$build/design.il

# ============================================================================
# Checks
# ============================================================================

# One at a time, each within EQUIV_LIMIT. A check that is not proved fails
# the run.
format='%-30s %-10s %-9s %s\n'
rule=(============================== ========== ========= ==========)
{
  printf "$format" "${rule[@]}"
  printf "$format" Check Pairs 'Time s' Result
  printf "$format" "${rule[@]}"
  for check in crc_pipe.u_flit_builder crc_pipe.u_rx_check unit.u_flit_builder unit.u_rx_check; do
    row=$(syn/equiv/${check%%.*}.sh "${check#*.}" "$old" "$new" "$root" || echo "$check - - failed")
    printf "$format" $row
  done
  printf "$format" "${rule[@]}"
} | tee "$root/results.rst"
! grep -Eq ' (failed|unfinished) *$' "$root/results.rst"
