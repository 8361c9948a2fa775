#!/bin/sh
# ============================================================================
# run.sh : build and check the Murphi link models
# ============================================================================
#
# Usage: run.sh BUILD_DIR [NAME ...]
# Each check builds one variant of a model, compiles the verifier and runs it
# under a five-minute limit. A pass variant must finish with no error. A plan
# variant keeps one rule as first written, and a credit variant sets a total
# out of range. Both must fail with the named property, so the models keep
# showing the case that each rule answers.

set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:?build directory}
shift
limit=${MODEL_TIME_LIMIT:-300}
mkdir -p "$build"
status=0

# variant NAME MODEL EXPECT SETTINGS...
# EXPECT is "pass" or the text that the failing property must print.
variant() {
  name=$1
  model=$2
  expect=$3
  shift 3
  if [ -n "$only" ] && ! echo " $only " | grep -q " $name "; then
    return
  fi
  src="$build/$name.m"
  cp "$here/$model.m" "$src"
  for setting in "$@"; do
    key=${setting%%=*}
    value=${setting#*=}
    sed -i "s/^\(  $key *\): .*;/\1: $value;/" "$src"
    grep -q "^  $key *: $value;" "$src" || { echo "$name: no constant $key"; status=1; return; }
  done
  if ! rumur --threads 1 --value-type int32_t --counterexample-trace full --pack-state off \
      --output "$build/$name.c" "$src" ||
     ! gcc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread; then
    echo "$name: build failed"
    status=1
    return
  fi
  start=$(date +%s)
  timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$build/$name.log" | tail -1)
  if [ "$rc" -eq 124 ]; then
    echo "$name: FAIL, not finished in $limit s"
    status=1
  elif [ "$expect" = pass ]; then
    if [ "$rc" -eq 0 ] && grep -q "No error found" "$build/$name.log"; then
      echo "$name: pass, $states states, $seconds s"
    else
      echo "$name: FAIL, see $build/$name.log"
      grep -m1 -A2 "error trace for" "$build/$name.log"
      status=1
    fi
  else
    if [ "$rc" -ne 0 ] && grep -m1 -A2 -E "error trace for|violated" "$build/$name.log" | grep -q "$expect"; then
      echo "$name: shows \"$expect\" as expected, $states states, $seconds s"
    else
      echo "$name: FAIL, expected \"$expect\", see $build/$name.log"
      status=1
    fi
  fi
}

only="$*"

# Message model, fixed rules
variant link_retry        jj_link pass USE_CREDIT=false PKT_MAX=1 USE_IDLE=false USE_WIDTH=false DEPTH=2 HOLES=1
variant link_width        jj_link pass USE_CREDIT=false PKT_MAX=1 USE_IDLE=false DEPTH=2 HOLES=1
variant link_credit       jj_link pass USE_IDLE=false USE_WIDTH=false DEPTH=2 HOLES=1 PKT_MAX=1
variant link_min_credit   jj_link pass USE_IDLE=false USE_WIDTH=false DEPTH=2 HOLES=1 ADVERTISED=3 PKT_MAX=2
variant link_power        jj_link pass USE_CREDIT=false PKT_MAX=1 USE_WIDTH=false DEPTH=2 HOLES=1
variant link_power_credit jj_link pass USE_WIDTH=false DEPTH=2 HOLES=1 PKT_MAX=1 ADVERTISED=4
variant link_restart      jj_link pass USE_RESET=true USE_IDLE=false USE_WIDTH=false DEPTH=2 HOLES=1 PKT_MAX=1 ADVERTISED=4

# Message model, rules as first planned, and credit totals out of range
variant plan_gap_timer   jj_link "link drains" FIX_GAP_TIMER=false USE_CREDIT=false PKT_MAX=1 USE_IDLE=false USE_WIDTH=false DEPTH=2 HOLES=1
variant plan_idle_hold   jj_link "sleeping end" FIX_IDLE_HOLD=false USE_CREDIT=false PKT_MAX=1 USE_WIDTH=false DEPTH=2 HOLES=1
variant plan_answer_hold jj_link "sleeping end" FIX_ANSWER_HOLD=false USE_CREDIT=false PKT_MAX=1 USE_WIDTH=false DEPTH=2 HOLES=1
variant plan_cross_nak   jj_link "data flit after the idle handshake" FIX_CROSS_NAK=false USE_WIDTH=false DEPTH=2 HOLES=1 PKT_MAX=1 ADVERTISED=4
variant plan_repeat_wait jj_link "IDLE_ACK in unexpected state" FIX_REPEAT_WAIT=false USE_CREDIT=false PKT_MAX=1 USE_WIDTH=false DEPTH=2 HOLES=1
variant plan_idle_answer jj_link "training cannot wake" FIX_IDLE_ANSWER=false FIX_CTRL_REPEAT=false USE_CREDIT=false PKT_MAX=1 USE_WIDTH=false DEPTH=2 HOLES=1
variant plan_ctrl_repeat jj_link "link drains" FIX_CTRL_REPEAT=false USE_CREDIT=false PKT_MAX=1 USE_IDLE=false USE_WIDTH=false DEPTH=2 HOLES=1
variant plan_restart     jj_link "credits conserved" FIX_RESTART_CREDIT=false USE_RESET=true USE_IDLE=false USE_WIDTH=false DEPTH=2 HOLES=1 PKT_MAX=1 ADVERTISED=4
variant below_min_credit jj_link "link drains" USE_IDLE=false USE_WIDTH=false DEPTH=2 HOLES=1 ADVERTISED=2 PKT_MAX=2
variant above_max_credit jj_link "link drains" USE_IDLE=false USE_WIDTH=false DEPTH=2 HOLES=1 ADVERTISED=8 PKT_MAX=1

# RX checker and reorder pipeline
variant rxpipe              jj_rxpipe pass
variant plan_rxpipe_bypass  jj_rxpipe "delivery out of order" FULL_EMPTY=false
variant rxpipe_skid_one     jj_rxpipe pass SKID=1 WAIT_WRITE=false

exit $status
