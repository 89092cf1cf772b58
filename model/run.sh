#!/bin/sh
# usage: model/run.sh [build directory]
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-$here/../build/model}
limit=300
status=0

if ! command -v rumur > /dev/null 2>&1; then
  echo "model: rumur not found (apt package rumur)"
  exit 1
fi
mkdir -p "$build" || exit 1

# check NAME MODEL EXPECTED [CONSTANT[=VALUE] ...]
# Each constant is set to its value, or false when none is given. An empty
# EXPECTED means the run must find no error. Otherwise the constants also
# restore an earlier rule, and the run must stop on the EXPECTED message, so
# that the recorded counterexample stays reachable.
check() {
  name=$1
  model=$2
  expected=$3
  shift 3

  cp "$here/$model" "$build/$name.m"
  for setting in "$@"; do
    constant=${setting%%=*}
    value=false
    case $setting in *=*) value=${setting#*=} ;; esac
    if ! grep -q "^  $constant: " "$build/$name.m"; then
      echo "$name: FAIL, no constant $constant in $model"
      status=1
      return
    fi
    sed -i "s/^  $constant: .*;/  $constant: $value;/" "$build/$name.m"
  done

  if ! rumur --threads 2 --output "$build/$name.c" "$build/$name.m" > "$build/$name.rumur.log" 2>&1 \
     || ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread; then
    echo "$name: FAIL, verifier did not build"
    status=1
    return
  fi

  start=$(date +%s)
  timeout $limit "$build/$name" > "$build/$name.log" 2>&1
  result=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]* states\), .*/\1/p' "$build/$name.log")

  if [ $result -eq 124 ]; then
    echo "$name: FAIL, still running after $limit s"
    status=1
  elif [ -z "$expected" ]; then
    if [ $result -eq 0 ] && grep -q "No error found" "$build/$name.log"; then
      echo "$name: pass, $states, $seconds s"
    else
      echo "$name: FAIL, see $build/$name.log"
      grep -E "failed|violated|deadlock" "$build/$name.log" | head -1
      status=1
    fi
  else
    if [ $result -ne 0 ] && grep -qF "$expected" "$build/$name.log"; then
      echo "$name: counterexample reached ($expected), $states, $seconds s"
    else
      echo "$name: FAIL, counterexample \"$expected\" not reached, see $build/$name.log"
      status=1
    fi
  fi
}

data="SECOND_ROW MIN_BATCH=1 PAGE_POLICY ROW_TIMING_FREE PROGRESS_CHECK"
rows="READ_DEPTH=1 PARTIAL_PIECES SECOND_VALUE DRAIN_CHECK"

check msg msg.m ""
check sched_data sched.m "" $data
check sched_rows sched.m "" $rows
check sched_data_block sched.m "" $data STAGE1_BLOCK=true
check sched_rows_block sched.m "" $rows STAGE1_BLOCK=true

check msg_chain_war msg.m "write passes an older read to its address" CHAIN_LOADS_WAR
check sched_chain_war sched.m "write passes an older read" $data CHAIN_LOADS_WAR
check sched_pin_mask sched.m "pinned write issues before its forward copy" $data PIN_MASKS_NEXT_PICK
check sched_batch_pre sched.m "oldest urgent entry waits past the bound" $rows BATCH_WITHOUT_PRE

exit $status
