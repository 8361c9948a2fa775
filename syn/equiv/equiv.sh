# ============================================================================
# equiv.sh : Yosys steps shared by the equivalence checks
# ============================================================================

# Commands that load TOP from an elaborated block, flattened, as NAME.
# Further arguments name modules to cut out, whose instance inputs become
# outputs of TOP and whose outputs become inputs shared by both sides. The
# ICG cell is read as its latch and AND model, and every gated flop becomes
# a flop with a load enable, so that the gate enables are checked as well.
load_side() {
  local design=$1 top=$2 name=$3
  shift 3
  cat <<YOSYS
design -reset
read_rtlil $design
read_verilog syn/asap7_icg_model.v
YOSYS
  for module in "$@"; do
    echo "blackbox $module"
  done
  cat <<YOSYS
hierarchy -check -top $top
proc
flatten
YOSYS
  for module in "$@"; do
    echo "expose -evert t:$module"
  done
  cat <<YOSYS
memory
simplemap t:\$dlatch %co2 t:\$and %i
formalff -declockgate
opt_clean
select -assert-none t:\$dlatch
dffunmap
rename $top $name
YOSYS
}

# Commands that pair the signals of the same name in gold and gate and
# prove every pair
prove() {
  cat <<YOSYS
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 1
equiv_status
equiv_induct -seq 1
equiv_status -assert
YOSYS
}

# Run SCRIPT with the check limit and give its row: check, pairs, time in
# seconds and result
run_check() {
  local check=$1 script=$2 log=${2%.ys}.log start=$SECONDS rc=0 result pairs
  timeout "${EQUIV_LIMIT:-30m}" nice -n 15 yosys -q -l "$log" -s "$script" >/dev/null 2>&1 || rc=$?
  pairs=$(awk '/^Found [0-9]+ \$equiv cells in equiv:/ { count = $2 } END { print count + 0 }' "$log")
  result=failed
  ((rc == 124)) && result=unfinished
  ((rc == 0)) && grep -q 'Equivalence successfully proven!' "$log" && result=proved
  echo "$check $pairs $((SECONDS - start)) $result"
}
