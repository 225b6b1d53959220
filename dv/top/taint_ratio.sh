#!/bin/bash
# =============================================================================
# taint_ratio.sh: throughput with the taint policy on against off
# =============================================================================

# Arguments: kernel name, log without the policy, log with it, and optionally
# the figure to compare. Without a figure the measured region of the back end
# is read, which gives the exact instruction and cycle counts.
set -u
kernel=$1
off_log=$2
on_log=$3
figure=${4:-}
limit=0.97

for log in "$off_log" "$on_log"; do
  if ! grep -q '^TEST PASSED' "$log"; then
    echo "TEST FAILED: run $log did not pass"
    exit 1
  fi
done

# throughput of one run
throughput() {
  if [ -n "$figure" ]; then
    sed -n "s/^FIGURE $figure \([0-9.]*\)$/\1/p" "$1" | tail -1
  else
    sed -n 's/^back end: measured \([0-9]*\) instructions in \([0-9]*\) cycles$/\1 \2/p' "$1" |
      tail -1 | awk '$2 > 0 { printf "%.6f\n", $1 / $2 }'
  fi
}
off=$(throughput "$off_log")
on=$(throughput "$on_log")
if [ -z "$off" ] || [ -z "$on" ]; then
  echo "TEST FAILED: no throughput figure in the logs"
  exit 1
fi

awk -v kernel="$kernel" -v off="$off" -v on="$on" -v limit="$limit" 'BEGIN {
  if (off <= 0) { print "TEST FAILED: zero throughput without the policy"; exit 1 }
  ratio = on / off;
  printf "FIGURE taint_off_%s %.4f\n", kernel, off;
  printf "FIGURE taint_on_%s %.4f\n", kernel, on;
  printf "FIGURE taint_ratio_%s %.4f\n", kernel, ratio;
  if (ratio < limit) { printf "TEST FAILED: ratio %.4f below %.2f\n", ratio, limit; exit 1 }
  print "TEST PASSED";
}'
