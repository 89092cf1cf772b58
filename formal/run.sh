#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/formal
mkdir -p "$out"
cd "$root/formal"

# all, txq, eccq or ecc
set_name=${1:-all}
case $set_name in
  all | txq | eccq | ecc) ;;
  *)
    echo "usage: formal/run.sh [all|txq|eccq|ecc]"
    exit 2
    ;;
esac
status=0

check() {
  local task=$1
  local expect=$2
  local found
  found=$(awk '{print $1}' "$out/$task/status" 2>/dev/null)
  found=${found:-ERROR}
  if [ "$found" = "$expect" ]; then
    echo "formal: $task $found as expected"
  else
    echo "formal: $task $found, expected $expect (log in $out/$task.log)"
    status=1
  fi
}

run_txq() {
  # Deliberate test bug, applied to a copy only: a full write merges into the latest write
  # even though a queued read still waits on it. The bug task must find the wrong read data.
  sed 's/ && !(|rd_match)$//' ../rtl/chan/ydm_txq_ins.sv > "$out/ydm_txq_ins_bug.sv"
  if cmp -s ../rtl/chan/ydm_txq_ins.sv "$out/ydm_txq_ins_bug.sv"; then
    echo "formal: the merge rule line for the test bug is gone"
    status=1
    return
  fi

  run_task() {
    timeout 1200 sby -f -d "$out/$1" ydm_txq.sby "$1" > "$out/$1.log" 2>&1
  }

  # two lanes, so the run stays on two cores
  run_task drain &
  drain_pid=$!
  for task in order stage depend data bug wait; do
    run_task "$task"
  done
  wait "$drain_pid"

  check order PASS
  check stage PASS
  check depend PASS
  check data PASS
  check drain PASS
  check wait PASS
  check bug FAIL
  if ! grep -q 'failed assertion .*read_data_a' "$out/bug.log"; then
    echo "formal: the test bug was not caught by read_data_a"
    status=1
  fi
}

# Make a copy of an RTL file with one deliberate test bug, and fail if the line is gone.
make_bug() {
  local source=$1
  local copy=$2
  local expression=$3
  sed "$expression" "../rtl/chan/$source" > "$out/$copy"
  if cmp -s "../rtl/chan/$source" "$out/$copy"; then
    echo "formal: the line of the test bug $copy is gone"
    status=1
    return 1
  fi
}

run_eccq() {
  # Deliberate test bugs, applied to copies only: the gather takes a write that a read pins or
  # holds in the same cycle, a full write merges into a check-pending write, a held read is
  # released by the data WR, a chain is released by the data WR, a read or fill is forwarded
  # from a fill-pending write, a fill-pending write is ready, and a write left out of one
  # check WR still takes forwards.
  make_bug ydm_txq_wr.sv ydm_txq_wr_keep_bug.sv 's/ & wr_sent_q & ~keep_i))$/ \& wr_sent_q))/' \
    || return
  make_bug ydm_txq_ins.sv ydm_txq_ins_merge_bug.sv \
    's/assign merge_open = pin_open \& ~wr_check_i \& ~wr_partial_i;/assign merge_open = pin_open \& ~wr_partial_i;/' \
    || return
  make_bug ydm_txq_rd.sv ydm_txq_rd_hold_bug.sv \
    "s/(ecc_en_i ? wr_gone_i\[rd_hold_idx_q\[entry\]\]/(1'b0 ? wr_gone_i[rd_hold_idx_q[entry]]/" \
    || return
  make_bug ydm_txq_wr.sv ydm_txq_wr_waw_bug.sv \
    's/assign pick_free_onehot = ecc_en_i ? pick_check : pick_onehot;/assign pick_free_onehot = pick_onehot;/' \
    || return

  make_bug ydm_txq.sv ydm_txq_fill_refuse_bug.sv \
    "s/      .wr_fill_i      (wr_fill),/      .wr_fill_i      ('0),/" || return
  make_bug ydm_txq_wr.sv ydm_txq_wr_fill_issue_bug.sv \
    's/assign ready_o\[entry\] = base_ready\[entry\] \&\& !wr_fill_q\[entry\]/assign ready_o[entry] = base_ready[entry]/' \
    || return
  make_bug ydm_txq_ins.sv ydm_txq_ins_left_bug.sv \
    's/assign pin_open = ~wr_refuse_i \& ~wr_left_i;/assign pin_open = ~wr_refuse_i;/' || return

  # the bounded check in a second lane, so the run stays on two cores
  local task
  timeout 600 sby -f -d "$out/eccq_hazard" ydm_txq_ecc.sby hazard > "$out/eccq_hazard.log" 2>&1 &
  local lane_pid=$!
  for task in reach keep_bug merge_bug hold_bug waw_bug fill_refuse_bug fill_issue_bug left_bug; do
    timeout 600 sby -f -d "$out/eccq_$task" ydm_txq_ecc.sby "$task" > "$out/eccq_$task.log" 2>&1
  done
  wait "$lane_pid"

  check eccq_hazard PASS
  check eccq_reach PASS
  if grep -q 'Unreached cover' "$out/eccq_reach.log"; then
    echo "formal: a cover point of the ECC queue harness was not reached"
    status=1
  fi
  local pair
  for pair in keep_bug:gather_exact_a merge_bug:merge_unsent_a hold_bug:read_after_check_a \
    waw_bug:write_after_check_a fill_refuse_bug:fill_no_forward_a fill_issue_bug:fill_no_issue_a \
    left_bug:forward_latest_a; do
    check "eccq_${pair%%:*}" FAIL
    if ! grep -q "failed assertion .*${pair##*:}" "$out/eccq_${pair%%:*}.log"; then
      echo "formal: the test bug ${pair%%:*} was not caught by ${pair##*:}"
      status=1
    fi
  done
}

run_ecc() {
  # deliberate test bug, applied to a copy only: a decoded data bit is never flipped back
  sed 's/fixed\[w\] = words\[w\] ^ flip\[w\];/fixed[w] = words[w];/' \
    ../rtl/chan/ydm_ecc_dec.sv > "$out/ydm_ecc_dec_bug.sv"
  if cmp -s ../rtl/chan/ydm_ecc_dec.sv "$out/ydm_ecc_dec_bug.sv"; then
    echo "formal: the correction line for the ecc test bug is gone"
    status=1
    return
  fi

  local tasks
  tasks=$(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1}' ydm_ecc.sby)

  # words with two flipped bits also in a second lane, so the run stays on two cores
  local task
  (
    for task in double_w0 double_w2 double_w4 double_w6; do
      timeout 600 sby -f -d "$out/ecc_$task" ydm_ecc.sby "$task" > "$out/ecc_$task.log" 2>&1
    done
  ) &
  local lane_pid=$!
  for task in $tasks; do
    case $task in double_w0 | double_w2 | double_w4 | double_w6) continue ;; esac
    timeout 600 sby -f -d "$out/ecc_$task" ydm_ecc.sby "$task" > "$out/ecc_$task.log" 2>&1
  done
  wait "$lane_pid"

  for task in $tasks; do
    if [ "$task" = bug ]; then
      check ecc_bug FAIL
    else
      check "ecc_$task" PASS
    fi
  done
  if ! grep -q 'failed assertion .*decode_a' "$out/ecc_bug.log"; then
    echo "formal: the ecc test bug was not caught by decode_a"
    status=1
  fi
}

if [ "$set_name" = all ] || [ "$set_name" = txq ]; then
  run_txq
fi
if [ "$set_name" = all ] || [ "$set_name" = eccq ]; then
  run_eccq
fi
if [ "$set_name" = all ] || [ "$set_name" = ecc ]; then
  run_ecc
fi

exit $status
