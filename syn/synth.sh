#!/usr/bin/env bash
# ============================================================================
# synth.sh : ASAP7 synthesis and static timing of jj_dll and its units
# ============================================================================
# Usage: syn/synth.sh elab|runs|whole|table LANES-DEPTH-CLASSES,
#        syn/synth.sh UNIT.LANES-DEPTH-CLASSES,
#        or syn/synth.sh parts UNIT.LANES-DEPTH-CLASSES
set -euo pipefail
export TMPDIR=/tmp

# The body is one block, so bash reads it whole before it starts. An edit
# to this file during a long run then cannot corrupt the running copy.
{

if [[ $1 == *.* ]]; then
  mode=unit
  unit=${1%%.*}
  build=${1#*.}
elif [[ $1 == parts ]]; then
  mode=parts
  unit=${2%%.*}
  build=${2#*.}
else
  mode=$1
  build=$2
fi
IFS=- read -r lanes depth classes <<<"$build"
root=${BUILD_DIR:-build}/syn
dir=$root/$build
mkdir -p "$dir" "$root/lib"

# The reports of another port budget split (PORT_BUDGET, read by the SDC)
# go to a folder of their own in each run and in the build
budget=
if [[ -n ${PORT_BUDGET:-} ]]; then
  budget=/budget-${PORT_BUDGET//\//-}
fi

# ============================================================================
# Libraries
# ============================================================================

# RVT libraries of the slow (SS) and fast (FF) corners, unpacked once, and
# the RAM macro. Synthesis maps to the slow libraries.
platform=$FLOW_HOME/platforms/asap7
nldm=$platform/lib/NLDM
macro=fakeram7_64x256
libs=("$nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
fast_libs=("$nldm/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib")
for lib in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120 AO_RVT_FF_nldm_211120 INVBUF_RVT_FF_nldm_220122 \
  OA_RVT_FF_nldm_211120 SIMPLE_RVT_FF_nldm_211120; do
  if [[ ! -s $root/lib/$lib.lib ]]; then
    zcat "$nldm/asap7sc7p5t_$lib.lib.gz" >"$root/lib/$lib.lib.$$"
    mv "$root/lib/$lib.lib.$$" "$root/lib/$lib.lib"
  fi
  if [[ $lib == *_FF_* ]]; then
    fast_libs+=("$root/lib/$lib.lib")
  else
    libs+=("$root/lib/$lib.lib")
  fi
done
macro_lib=$nldm/$macro.lib

# Cells kept out of mapping, as in the platform's DONT_USE_CELLS. The ICG
# cell that the clock gate mapping instantiates is not touched by this.
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"

# ============================================================================
# Elaboration
# ============================================================================

# The RTL RAM wrapper and clock gate are swapped for their mappings to the
# macro and the ICG cell. The units are the children of jj_dll, listed
# largest first as instance and module name.
elaborate() {
  grep -q '^rtl/common/jj_sram_sp.sv$' rtl/jj_dll.f
  grep -q '^rtl/common/jj_clock_gate.sv$' rtl/jj_dll.f
  sed -e 's#^rtl/common/jj_sram_sp.sv$#syn/jj_sram_sp_macro.sv#' \
    -e 's#^rtl/common/jj_clock_gate.sv$#syn/jj_clock_gate_cell.sv#' rtl/jj_dll.f >"$dir/files.f"
  cat >"$dir/elab.ys" <<YOSYS
read_liberty -lib $macro_lib ${libs[0]}
read_slang -D SYNTHESIS -f $dir/files.f --top jj_dll -G LANES=$lanes -G DEPTH=$depth \
  -G CLASSES=$classes --best-effort-hierarchy -Werror=unconnected-port
hierarchy -check -purge_lib -top jj_dll
tee -q -o $dir/modules.txt ls
write_rtlil $dir/design.il.tmp
YOSYS
  yosys -q -l "$dir/elab.log" -s "$dir/elab.ys" >/dev/null
  awk '/^module / { name = substr($2, 2) } name { size[name]++ }
    END { for (name in size) print size[name], name }' "$dir/design.il.tmp" |
    awk '{ at = index($2, "$jj_dll.") } at { path = substr($2, at + 8); split(path, part, ".")
      size[part[1]] += $1 } at && path == part[1] { module[path] = $2 }
      END { for (unit in module) print size[unit], unit, module[unit] }' |
    sort -rn | awk '{ print $2, $3 }' >"$dir/units"
  [[ -s $dir/units ]]

  # Every latch of the RTL is a clock gate, so a latch left here means that
  # the ICG mapping was not read
  if grep -q '^ *cell \$dlatch' "$dir/design.il.tmp"; then
    echo "synth: the elaborated block holds a latch, the clock gate is not mapped to its cell" >&2
    exit 1
  fi
  mv "$dir/design.il.tmp" "$dir/design.il"
}

if [[ $mode == elab ]]; then
  elaborate
  exit
fi

# One run per unit and one for the logic of jj_dll around them
if [[ $mode == runs ]]; then
  awk -v build="$build" '{ print $1 "." build } END { print "jj_dll." build }' "$dir/units"
  exit
fi

# ============================================================================
# Results table
# ============================================================================

# A run that did not finish, or that misses setup or hold, fails the target
if [[ $mode == table ]]; then
  mkdir -p "$dir$budget"
  format='%-20s %-16s %-8s %-6s %-10s %-9s %-9s %-9s %-9s %-6s %-10s %-10s %-6s %-6s %s\n'
  rule=(==================== ================ ======== ====== ========== ========= ========= ========= \
    ========= ====== ========== ========== ====== ====== ==========)
  {
    printf "$format" "${rule[@]}"
    printf "$format" Unit Module Cells Macros 'Area um2' 'Setup ps' 'Hold ps' 'BC setup' 'BC hold' \
      Depth 'Macro hold' 'BC macro' Misses 'Time s' Result
    printf "$format" "${rule[@]}"
    for run in $(awk '{ print $1 }' "$dir/units") jj_dll whole; do
      fields=(name status module cells macros area setup hold fast_setup fast_hold levels macro_hold
        fast_macro_hold misses seconds)
      if [[ -s $dir/$run$budget/row ]]; then
        read -r "${fields[@]}" <"$dir/$run$budget/row"
      else
        read -r "${fields[@]}" <<<"$run missing - - - - - - - - - - - - -"
      fi

      # Hold at the macro pins is left to layout, and a miss there is
      # marked macro-hold rather than met
      if [[ $status == done ]]; then
        status=met
        for slack in "$setup" "$hold" "$fast_setup" "$fast_hold" "$macro_hold" "$fast_macro_hold"; do
          [[ $slack == none || $slack =~ ^-?[0-9]+\.[0-9]$ ]] || status=failed
        done
        [[ $misses =~ ^[0-9]+$ ]] || status=failed
        for slack in "$setup" "$hold" "$fast_setup" "$fast_hold"; do
          [[ $status == met && $slack == -* ]] && status=violated
        done
        [[ $status == met && $misses != 0 ]] && status=macro-hold
      fi
      printf "$format" "$name" "$module" "$cells" "$macros" "$area" "$setup" "$hold" "$fast_setup" \
        "$fast_hold" "$levels" "$macro_hold" "$fast_macro_hold" "$misses" "$seconds" "$status"
    done
    printf "$format" "${rule[@]}"
  } | tee "$dir$budget/results.rst"
  ! grep -Eq ' (violated|unfinished|failed|missing) *$' "$dir$budget/results.rst"
  exit
fi

# ============================================================================
# Synthesis of one unit
# ============================================================================

# SYNTH_RETIME times the netlist of the last run again without
# synthesizing, for a change of constraints that synthesis does not read
if [[ $mode == unit ]]; then
  [[ -s $dir/design.il ]] || elaborate
  out=$dir/$unit
  mkdir -p "$out$budget"
  rm -f "$out$budget/row"
  [[ -n ${SYNTH_RETIME:-} ]] || rm -f "$out/netlist.v"
  if [[ $unit == jj_dll ]]; then
    top=jj_dll
    hide="blackbox $(awk '{ printf " %s", $2 }' "$dir/units")"
  else
    top=$(awk -v unit="$unit" '$1 == unit { print $2 }' "$dir/units")
    hide=
  fi
  [[ -n $top ]]
  printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 4.0\n' >"$out/abc.constr"
  cat >"$out/synth.ys" <<YOSYS
read_rtlil $dir/design.il
$hide
hierarchy -check -top $top
synth -top $top -flatten
check -assert
dfflibmap -liberty ${libs[0]} $dont_use
abc -D 1875 -constr $out/abc.constr ${libs[*]/#/-liberty } $dont_use
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
select -assert-none t:\$*
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v.tmp
write_verilog -blackboxes $out/blackboxes.v
YOSYS
  netlists="$out/netlist.v"
  [[ $unit == jj_dll ]] && netlists="$out/blackboxes.v $netlists"
  # Yosys resolves a net with two drivers to one of them and only warns,
  # which once tied every lane output of a unit to a constant
  commands="yosys -q -l $out/yosys.log -s $out/synth.ys >/dev/null &&
    ! grep -m 5 'multiple conflicting drivers' $out/yosys.log >&2 &&
    mv $out/netlist.v.tmp $out/netlist.v"
  if [[ -n ${SYNTH_RETIME:-} ]]; then
    commands="ls $netlists >/dev/null"
  fi
fi

# ============================================================================
# Cells of a unit by part
# ============================================================================

# The unit is mapped with its own submodules kept, and their cells are
# summed by module name. ABC then sees each part alone, so the sum differs
# a little from the flat count of the unit run.
if [[ $mode == parts ]]; then
  [[ -s $dir/design.il ]] || elaborate
  out=$dir/$unit-parts
  mkdir -p "$out"
  top=$(awk -v unit="$unit" '$1 == unit { print $2 }' "$dir/units")
  [[ -n $top ]]
  printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 4.0\n' >"$out/abc.constr"
  cat >"$out/synth.ys" <<YOSYS
read_rtlil $dir/design.il
hierarchy -check -top $top
synth -top $top
dfflibmap -liberty ${libs[0]} $dont_use
abc -D 1875 -constr $out/abc.constr ${libs[*]/#/-liberty } $dont_use
opt_clean -purge
select -assert-none t:\$*
tee -q -o $out/stat.json stat -json
YOSYS
  timeout "${SYNTH_LIMIT:-25m}" yosys -q -l "$out/yosys.log" -s "$out/synth.ys" >/dev/null
  python3 - "$out/stat.json" "$top" <<'PYTHON' | tee "$out/parts.txt"
import json, sys
stats = {name.lstrip("\\"): stat for name, stat in json.load(open(sys.argv[1]))["modules"].items()}
parts = {}
for name, stat in stats.items():
    local = sum(count for kind, count in stat["num_cells_by_type"].items()
                if kind.lstrip("\\") not in stats)
    part = name.split("$")[0] + (" (own logic)" if name == sys.argv[2] else "")
    instances, cells = parts.get(part, (0, 0))
    parts[part] = (instances + 1, cells + local)
for part, (instances, cells) in sorted(parts.items(), key=lambda item: -item[1][1]):
    print(f"{part:32} {instances:4} {cells:9}")
print(f"{'total':37} {sum(cells for _, cells in parts.values()):9}")
PYTHON
  exit
fi

# ============================================================================
# Timing of the whole block
# ============================================================================

# The unit netlists and the netlist around them, linked under jj_dll
if [[ $mode == whole ]]; then
  out=$dir/whole
  mkdir -p "$out$budget"
  rm -f "$out$budget/row"
  unit=whole
  top=jj_dll
  netlists=
  for run in $(awk '{ print $1 }' "$dir/units") jj_dll; do
    netlists+=" $dir/$run/netlist.v"
  done
  commands="ls $netlists >/dev/null"
fi

# ============================================================================
# Run and result row
# ============================================================================

export STA_LIBS="${libs[*]} $macro_lib" STA_FAST_LIBS="${fast_libs[*]} $macro_lib" STA_NETLISTS="$netlists" STA_TOP=$top STA_MACRO=$macro
start=$(date +%s)
rc=0
timeout "${SYNTH_LIMIT:-25m}" bash -c "$commands && sta -no_init -exit syn/sta.tcl >$out$budget/sta.log 2>&1" || rc=$?
status=done
((rc == 124)) && status=unfinished
((rc != 0 && rc != 124)) && status=failed

# One row: run, status, module, cells, macros, area, setup and hold at the
# slow and at the fast corner, depth, hold at the macro pins at the slow and
# at the fast corner, macro pins that miss hold, time
result=$(awk '/^RESULT/ && NF == 12 { $1 = ""; print substr($0, 2) }' "$out$budget/sta.log" \
  2>/dev/null || true)
[[ $status == done && -z $result ]] && status=failed
[[ $status == done ]] || result="- - - - - - - - - - -"
echo "$unit $status ${top%%\$*} $result $(($(date +%s) - start))" | tee "$out$budget/row"
exit
}
