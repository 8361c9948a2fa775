#!/usr/bin/env bash
# ============================================================================
# pnr.sh : ASAP7 layout of jj_dll units and their results
# ============================================================================
# Usage: syn/pnr.sh UNIT.LANES-DEPTH-CLASSES,
#        syn/pnr.sh row|floorplan UNIT.LANES-DEPTH-CLASSES,
#        or syn/pnr.sh units|table LANES-DEPTH-CLASSES
set -euo pipefail
export TMPDIR=/tmp

# The body is one block, so bash reads it whole before it starts
{

if [[ $1 == *.* ]]; then
  mode=run
  unit=${1%%.*}
  build=${1#*.}
elif [[ $1 == row || $1 == floorplan ]]; then
  mode=$1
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

# Every module that is a child of jj_dll, largest first, each once. A unit
# that is laid out in parts (syn/pnr/parts) is listed as its parts.
if [[ $mode == units ]]; then
  units=${BUILD_DIR:-build}/syn/$build/units
  [[ -s $units ]] || BUILD_DIR=${BUILD_DIR:-build} syn/synth.sh elab "$build"
  awk '{ sub(/\$.*/, "", $2) } !seen[$2]++ { print $2 }' "$units" |
    awk 'NR == FNR { part[$2] = part[$2] " " $1; next }
      $1 in part { print substr(part[$1], 2); next } { print }' <(syn/pnr/part.py list) - |
    tr ' ' '\n'
  exit
fi

# ============================================================================
# Part netlist
# ============================================================================

# A part is cut from the block as jj_dll elaborates it, so it carries the
# parameters of the build. The block is elaborated again for every run, so
# that a part is never cut from an older RTL.
part_netlist() {
  local out=$1
  if syn/pnr/part.py list | awk -v unit="$unit" '$1 == unit { found = 1 } END { exit !found }'; then
    local elab=$out/part/syn/$build
    BUILD_DIR=$out/part syn/synth.sh elab "$build" >&2 || return 1
    rm -rf "$out/part/syn/lib"
    syn/pnr/part.py "$elab/units" "$elab/design.il" "$unit" "$out/part" >&2 || return 1
    echo "PART_NETLIST=$(realpath "$out/part/part.v")"
  fi
}

# ============================================================================
# Flow run
# ============================================================================

# A twin part is cut as any part and compared with the cut of its first
# part, which must be laid out already. The two netlists are equal when
# their statements are the same once the names of the parts and of their
# instances are left out, and the twin then takes the row of the first part.
first=$(awk -v unit="${unit:-}" '!/^#/ && $1 == unit { print $2 }' syn/pnr/twins)
if [[ $mode == run && -n $first ]]; then
  out=$dir/$unit
  rm -rf "$out"
  mkdir -p "$out"
  part_netlist "$out" >/dev/null
  python3 - "$unit" "$first" "$out" "$dir/$first" <<'PYTHON'
import re, sys
from pathlib import Path
sys.path.insert(0, "syn/pnr")
from part import read_parts
unit, first, out, first_out = sys.argv[1], sys.argv[2], Path(sys.argv[3]), Path(sys.argv[4])
parts = read_parts()
def statements(part, folder):
    text = (folder / "part" / "part.v").read_text()
    text = re.sub(r"^/\*.*?\*/\n", "", text, flags=re.S | re.M)
    for name in [part] + [name.replace("/", ".") for name in parts[part][1]]:
        text = text.replace(name, "PART")
    return sorted(text.splitlines())
row = first_out / "row"
if not row.is_file():
    sys.exit(f"pnr: {unit}: its first part {first} is not laid out")
if statements(unit, out) != statements(first, first_out):
    sys.exit(f"pnr: {unit}: its cut differs from that of {first}")
fields = row.read_text().split()
(out / "row").write_text(" ".join([unit] + fields[1:]) + "\n")
print(f"pnr: {unit}: cut equal to that of {first}, row taken from its layout", file=sys.stderr)
PYTHON
  cat "$out/row"
  [[ $(awk '{ print $2 }' "$out/row") == pass ]]
  exit
fi

if [[ $mode == run ]]; then
  out=$dir/$unit
  rm -rf "$out"
  mkdir -p "$out"
  start=$(date +%s)
  rc=0
  part=$(part_netlist "$out") || rc=$?
  ((rc)) || (cd "$out" && timeout "${PNR_LIMIT:-12h}" make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/pnr/config.mk" UNIT="$unit" BUILD="$build" $part \
    NUM_CORES="${PNR_CORES:-2}" >flow.log 2>&1) || rc=$?
  echo "$rc $(($(date +%s) - start))" >"$out/exit"

  # The commit of the sources, marked when they differ from it. A copy made
  # with git archive names its commit in .commit.
  if commit=$(git rev-parse --short HEAD 2>/dev/null); then
    git diff --quiet HEAD -- rtl syn || commit+=-modified
  else
    commit=$(cat .commit 2>/dev/null || echo unknown)
  fi
  echo "$commit" >"$out/commit"
  mode=row
fi

# ============================================================================
# Floorplan check
# ============================================================================

# Synthesis and floorplan of the flow, then its pin placement on the
# floorplan. Prints the cells after synthesis, the bits of the largest
# memory that is not a macro, pins, die width and height in um and core
# utilization in %, and fails where the flow fails or the pins do not fit.
if [[ $mode == floorplan ]]; then
  out=$dir/floorplan/$unit
  rm -rf "$out"
  mkdir -p "$out"
  part=$(part_netlist "$out")
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" UNIT="$unit"
    BUILD="$build" $part NUM_CORES="${PNR_CORES:-2}")
  (cd "$out" && "${flow[@]}" floorplan >flow.log 2>&1 &&
    "${flow[@]}" RUN_SCRIPT="$root/syn/pnr/pins.tcl" run >pins.log 2>&1) || true
  pins=$out/results/asap7/$unit/base/pins
  if [[ ! -s $pins ]]; then
    echo "pnr: $unit: no floorplan with its pins placed, see flow.log and pins.log in $out" >&2
    exit 1
  fi
  python3 - "$out" "$unit" <<'PYTHON'
import json, re, sys
from pathlib import Path
out, unit = Path(sys.argv[1]), sys.argv[2]
number = lambda value: value if isinstance(value, int) else int(value, 2)
memories = json.loads((out / f"results/asap7/{unit}/base/mem.json").read_text())["modules"]
bits = [number(cell["parameters"]["WIDTH"]) * number(cell["parameters"]["SIZE"])
        for module in memories.values() for cell in module["cells"].values() if cell["type"] == "$mem_v2"]

# A part's memories are those of the elaboration (syn/pnr/part.py)
if (out / "part/memories").is_file():
    bits = [int(line.split()[-1]) for line in (out / "part/memories").read_text().splitlines()]
stat = (out / f"reports/asap7/{unit}/base/synth_stat.txt").read_text()
cells = re.findall(r"^\s+(\d+) +\S+ +cells$", stat, re.M)[-1]
pins = (out / f"results/asap7/{unit}/base/pins").read_text().split()
print(unit, cells, max(bits, default=0), *pins)
PYTHON
  exit
fi

# ============================================================================
# Result row
# ============================================================================

# One row: unit, result, commit, cells, macros, area, utilization, setup
# and hold slack at WC and at BC, DRC count, power at WC and at BC, time.
# A missing report or a line that does not parse fails the row.
if [[ $mode == row ]]; then
  out=$dir/$unit
  python3 - "$out" "$unit" <<'PYTHON' | tee "$out/row"
import json, re, sys
from pathlib import Path
out, unit = Path(sys.argv[1]), sys.argv[2]
reports = out / "reports/asap7" / unit / "base"
logs = out / "logs/asap7" / unit / "base"
rc, seconds = (out / "exit").read_text().split()
commit = (out / "commit").read_text().strip() if (out / "commit").is_file() else "-"
try:
    final = json.loads((logs / "6_report.json").read_text())
    route = json.loads((logs / "5_2_route.json").read_text())
    finish = (reports / "6_finish.rpt").read_text()
    markers = (reports / "5_route_drc.rpt").read_text().count("violation type:")
    drc = int(route["detailedroute__route__drc_errors"])
    assert markers == drc, "DRC report and route metric differ"
    cells = int(final["finish__design__instance__count__stdcell"])
    macros = int(final["finish__design__instance__count__macros"])
    area = float(final["finish__design__instance__area"])
    utilization = 100 * float(final["finish__design__instance__utilization"])
    slack = {}
    for corner, delay, value in re.findall(r"^corner (\w+) (max|min) worst slack (\S+)$", finish, re.M):
        slack[corner, delay] = float(value)
    power = dict(re.findall(r"^Corner: (\w+)\n(?:(?!Corner:).*\n)*?Total +\S+ +\S+ +\S+ +(\S+)", finish, re.M))
    slacks = [slack[corner, delay] for corner in ("WC", "BC") for delay in ("max", "min")]
    powers = [1e3 * float(power[corner]) for corner in ("WC", "BC")]
except (OSError, KeyError, ValueError, AssertionError) as error:
    print(unit, "failed" if rc != "0" else "unparsed", commit, *["-"] * 11, seconds)
    print(f"pnr: {unit}: {error!r}", file=sys.stderr)
    sys.exit(0)
met = rc == "0" and drc == 0 and min(slacks) >= 0
print(unit, "pass" if met else "failed" if rc != "0" else "violated", commit, cells, macros,
      f"{area:.1f}", f"{utilization:.1f}", *[f"{value:.1f}" for value in slacks], drc,
      *[f"{value:.3f}" for value in powers], seconds)
PYTHON
  [[ $(awk '{ print $2 }' "$out/row") == pass ]]
  exit
fi

# ============================================================================
# Results table
# ============================================================================

# Every unit of the build, laid out or not, and a failure on any unit that
# did not pass
if [[ $mode == table ]]; then
  format='%-20s %-8s %-8s %-7s %-6s %-9s %-6s %-8s %-8s %-8s %-8s %-5s %-8s %-8s %s\n'
  rule=(==================== ======== ======== ======= ====== ========= ====== ======== ======== ======== \
    ======== ===== ======== ======== ======)
  {
    printf "$format" "${rule[@]}"
    printf "$format" Unit Result Commit Cells Macros 'Area um2' 'Util %' 'WC setup' 'WC hold' \
      'BC setup' 'BC hold' DRC 'WC mW' 'BC mW' 'Time s'
    printf "$format" "${rule[@]}"
    # An empty field is written \- so that the table stays valid text
    for unit in $(BUILD_DIR=${BUILD_DIR:-build} "$0" units "$build"); do
      if [[ -s $dir/$unit/row ]]; then
        read -ra fields <"$dir/$unit/row"
      else
        fields=("$unit" 'not run' - - - - - - - - - - - - -)
      fi
      for index in "${!fields[@]}"; do
        [[ ${fields[index]} == - ]] && fields[index]='\-'
      done
      printf "$format" "${fields[@]}"
    done
    printf "$format" "${rule[@]}"
  } | tee "$dir/results.rst"
  ! grep -Eq '^\S+ +(failed|violated|unparsed|not run) ' "$dir/results.rst"
  exit
fi

exit
}
