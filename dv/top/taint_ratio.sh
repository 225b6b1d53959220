#!/bin/bash
# =============================================================================
# taint_ratio.sh: throughput with the taint policy on against off
# =============================================================================

# Arguments: name, log without the policy, log with it, and optionally the
# figure to compare. Without a figure the measured region of the back end is
# read, which gives the exact instruction and cycle counts. The figure
# "kernels" compares every uopc_ipc_NAME kernel figure of the two runs on its
# own, and both runs must hold the same kernels.
set -u
name=$1
off_log=$2
on_log=$3
figure=${4:-}
low=0.97
high=1.03

for log in "$off_log" "$on_log"; do
  if ! grep -q '^TEST PASSED' "$log"; then
    echo "TEST FAILED: run $log did not pass"
    exit 1
  fi
done

# kernel figures of one run, one "NAME VALUE" a line
kernel_figures() {
  sed -n 's/^FIGURE uopc_ipc_\([a-z0-9_]*\) \([0-9.]*\)$/\1 \2/p' "$1" |
    grep -v '^\(min\|min_held\|flushed_[a-z0-9_]*\) '
}

if [ "$figure" = kernels ]; then
  kernel_figures "$off_log" | sort > off.kernels
  kernel_figures "$on_log" | sort > on.kernels
  if [ ! -s off.kernels ]; then
    echo "TEST FAILED: no kernel figure in $off_log"
    exit 1
  fi
  if ! cmp -s <(cut -d' ' -f1 off.kernels) <(cut -d' ' -f1 on.kernels); then
    echo "TEST FAILED: the two runs hold different kernels"
    exit 1
  fi
  join off.kernels on.kernels | awk -v name="$name" -v low="$low" -v high="$high" '
    {
      if ($2 <= 0) { printf "TEST FAILED: kernel %s has zero throughput without the policy\n", $1; bad++; next }
      ratio = $3 / $2;
      printf "FIGURE taint_ratio_%s_%s %.4f (%.2f against %.2f)\n", name, $1, ratio, $3, $2;
      if (count == 0 || ratio < worst) { worst = ratio; worst_kernel = $1 }
      if (count == 0 || ratio > best) best = ratio;
      count++;
      if (ratio < low || ratio > high) {
        printf "TEST FAILED: kernel %s ratio %.4f outside %.2f to %.2f\n", $1, ratio, low, high;
        bad++;
      }
    }
    END {
      printf "FIGURE taint_ratio_%s_min %.4f (%s)\n", name, worst, worst_kernel;
      printf "FIGURE taint_ratio_%s_max %.4f\n", name, best;
      if (bad == 0) print "TEST PASSED";
      exit bad != 0;
    }'
  exit $?
fi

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

awk -v name="$name" -v off="$off" -v on="$on" -v low="$low" -v high="$high" 'BEGIN {
  if (off <= 0) { print "TEST FAILED: zero throughput without the policy"; exit 1 }
  ratio = on / off;
  printf "FIGURE taint_off_%s %.4f\n", name, off;
  printf "FIGURE taint_on_%s %.4f\n", name, on;
  printf "FIGURE taint_ratio_%s %.4f\n", name, ratio;
  if (ratio < low || ratio > high) { printf "TEST FAILED: ratio %.4f outside %.2f to %.2f\n", ratio, low, high; exit 1 }
  print "TEST PASSED";
}'
