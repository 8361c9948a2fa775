#!/usr/bin/env bash
# ============================================================================
# unit.sh : One unit around its CRC pipe, flat against sliced
# ============================================================================
# Usage: syn/equiv/unit.sh UNIT OLD_DESIGN NEW_DESIGN DIR
set -euo pipefail
unit=$1
source syn/equiv/equiv.sh
top=$(awk -v unit="$unit" '$1 == unit { print $2 }' "$(dirname "$3")/units")
[[ -n $top ]]
pipe="jj_crc_pipe\$jj_dll.$unit.u_crc_pipe"
script=$4/unit.$unit.ys

# The CRC pipe is cut out on both sides, because its check is separate
{
  load_side "$2" "$top" gold "$pipe"
  echo "design -stash gold"
  load_side "$3" "$top" gate "$pipe"
  echo "design -stash gate"
  prove
} >"$script"

run_check "unit.$unit" "$script"
