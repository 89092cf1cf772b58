#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/formal
mkdir -p "$out"
cd "$root/formal"

# Deliberate test bug, applied to a copy only: a full write merges into the latest write
# even though a queued read still waits on it. The bug task must find the wrong read data.
sed 's/ && !(|rd_match)$//' ../rtl/chan/ydm_txq_ins.sv > "$out/ydm_txq_ins_bug.sv"
if cmp -s ../rtl/chan/ydm_txq_ins.sv "$out/ydm_txq_ins_bug.sv"; then
  echo "formal: the merge rule line for the test bug is gone"
  exit 1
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

exit $status
