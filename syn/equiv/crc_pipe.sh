#!/usr/bin/env bash
# ============================================================================
# crc_pipe.sh : CRC pipe of one unit, flat against sliced
# ============================================================================
# Usage: syn/equiv/crc_pipe.sh UNIT OLD_DESIGN NEW_DESIGN DIR
set -euo pipefail
unit=$1
source syn/equiv/equiv.sh
top="jj_crc_pipe\$jj_dll.$unit.u_crc_pipe"
script=$4/crc_pipe.$unit.ys

{
  load_side "$2" "$top" gold
  echo "design -stash gold"
  load_side "$3" "$top" gate

  # The slice registers under the flat names. Bit (bit, segment) of the
  # flat segment parities sits at bit*32 + segment, and in a slice at
  # bit*16 + segment - 16*slice, and the groups follow the same rule.
  echo "cd gate"
  echo "add -wire segment_q 2048"
  echo "add -wire group_q 256"
  for bit in $(seq 0 63); do
    for slice in 0 1; do
      echo "connect -set segment_q[$((bit * 32 + slice * 16 + 15)):$((bit * 32 + slice * 16))]" \
        "\\g_slice[$slice].u_slice.segment_q[$((bit * 16 + 15)):$((bit * 16))]"
      echo "connect -set group_q[$((bit * 4 + slice * 2 + 1)):$((bit * 4 + slice * 2))]" \
        "\\g_slice[$slice].u_slice.group_q[$((bit * 2 + 1)):$((bit * 2))]"
    done
  done
  for stage in 0 1 2; do
    echo "add -wire g_carry[$stage].span_q 1952"
    for slice in 0 1; do
      echo "connect -set g_carry[$stage].span_q[$((slice * 976 + 975)):$((slice * 976))]" \
        "\\g_slice[$slice].u_slice.g_carry[$stage].span_q"
    done
  done
  echo "cd .."
  echo "design -stash gate"

  prove
} >"$script"

run_check "crc_pipe.$unit" "$script"
