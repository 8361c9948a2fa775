#!/usr/bin/env bash
# ============================================================================
# synth.sh : ASAP7 synthesis and static timing of one unit
# ============================================================================
# Usage: syn/synth.sh UNIT.LANES-DEPTH-CLASSES, or syn/synth.sh table RUN...
set -euo pipefail
export TMPDIR=/tmp
root=${BUILD_DIR:-build}/syn

# ============================================================================
# Results table
# ============================================================================

# A run that did not finish, or that misses setup or hold, fails the target
if [[ $1 == table ]]; then
  shift
  format='%-16s %-28s %-8s %-10s %-9s %-9s %-6s %-6s %s\n'
  rule=(================ ============================ ======== ========== ========= ========= ====== ====== ============)
  {
    printf "$format" "${rule[@]}"
    printf "$format" Unit Parameters Cells 'Area um2' 'Setup ps' 'Hold ps' Depth 'Time s' Result
    printf "$format" "${rule[@]}"
    for run in "$@"; do
      row=$root/${run/./-}/row
      if [[ -s $row ]]; then
        read -r unit _ status params cells area setup hold levels seconds <"$row"
      else
        read -r unit status params cells area setup hold levels seconds <<<"${run%%.*} missing - - - - - - -"
      fi
      if [[ $status == done ]]; then
        status=met
        awk -v s="$setup" -v h="$hold" 'BEGIN { exit !(s < 0 || h < 0) }' && status=violated
      fi
      printf "$format" "$unit" "$params" "$cells" "$area" "$setup" "$hold" "$levels" "$seconds" "$status"
    done
    printf "$format" "${rule[@]}"
  } | tee "$root/results.rst"
  ! grep -Eq ' (violated|unfinished|failed|missing) *$' "$root/results.rst"
  exit
fi

# ============================================================================
# Run setup
# ============================================================================

IFS=. read -r unit build <<<"$1"
IFS=- read -r lanes depth classes <<<"$build"
out=$root/$unit-$build
mkdir -p "$out" "$root/lib"

# Slow-corner RVT libraries, unpacked once
nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=("$nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
for lib in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  if [[ ! -s $root/lib/$lib.lib ]]; then
    zcat "$nldm/asap7sc7p5t_$lib.lib.gz" >"$root/lib/$lib.lib.$$"
    mv "$root/lib/$lib.lib.$$" "$root/lib/$lib.lib"
  fi
  libs+=("$root/lib/$lib.lib")
done
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"

# Units with interface ports are read through their flat wrapper, and a
# port that the wrapper leaves open stops the run
top=$unit
extra=
if [[ -f syn/wrap/${unit}_flat.sv ]]; then
  top=${unit}_flat
  extra=syn/wrap/${unit}_flat.sv
fi
params=
names=
for pair in LANES="$lanes" DEPTH="$depth" CLASSES="$classes"; do
  if grep -Eq "^\s*parameter\s+int\s+unsigned\s+${pair%=*}\b" "$(find rtl -name "$unit.sv")"; then
    params+=" -G $pair"
    names+=${names:+,}$pair
  fi
done

# ============================================================================
# Synthesis and timing
# ============================================================================

# The RAM wrapper stays a black box, so its arrays never become flops
printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 4.0\n' >"$out/abc.constr"
cat >"$out/synth.ys" <<EOF
read_slang -D SYNTHESIS -f rtl/jj_dll.f $extra --top $top$params \
  --blackboxed-module jj_sram_sp -Werror=unconnected-port
hierarchy -check -top $top
synth -top $top -flatten
check -assert
dfflibmap -liberty ${libs[0]} $dont_use
abc -D 1875 -constr $out/abc.constr ${libs[*]/#/-liberty } $dont_use
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
select -assert-none t:\$*
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
write_verilog -blackboxes $out/blackboxes.v
EOF

# The STA netlist reader takes no parameters on a black box instance
export STA_LIBS="${libs[*]}" STA_DIR=$out STA_TOP=$top
start=$(date +%s)
rc=0
timeout "${SYNTH_LIMIT:-25m}" bash -c "
  yosys -q -l $out/yosys.log -s $out/synth.ys >/dev/null &&
  perl -0pi -e 's/jj_sram_sp #\(.*?\n  \) /jj_sram_sp /gs' $out/netlist.v &&
  sta -no_init -exit syn/sta.tcl >$out/sta.log 2>&1" || rc=$?
status=done
((rc == 124)) && status=unfinished
((rc != 0 && rc != 124)) && status=failed

# One row: unit, build, status, parameters, cells, area, setup, hold, depth, time
result=$(awk '/^RESULT/ { print $2, $3, $4, $5, $6 }' "$out/sta.log" 2>/dev/null || true)
[[ $status == done ]] || result="- - - - -"
echo "$unit $build $status ${names:-none} $result $(($(date +%s) - start))" | tee "$out/row"
