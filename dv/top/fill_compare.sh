#!/bin/bash
# =============================================================================
# fill_compare.sh: installed lines with and without a forced wrong path
# =============================================================================

# Arguments: log of the run with the forced wrong path, log of the run
# without it. Both runs must pass, and every line that the I-cache installed
# in the forced run must also be installed in the other, so that the wrong
# path left no allocation. A full fill buffer may drop a committed line, so
# lines missing from the forced run are only counted.
set -u
forced_log=$1
plain_log=$2

for log in "$forced_log" "$plain_log"; do
  if ! grep -q '^TEST PASSED' "$log"; then
    echo "TEST FAILED: run $log did not pass"
    exit 1
  fi
done

sed -n 's/^FILL_INSTALL //p' "$forced_log" | sort -u > forced_lines.txt
sed -n 's/^FILL_INSTALL //p' "$plain_log" | sort -u > plain_lines.txt
if [ ! -s plain_lines.txt ] || [ ! -s forced_lines.txt ]; then
  echo "TEST FAILED: no install seen"
  exit 1
fi

extra=$(comm -23 forced_lines.txt plain_lines.txt)
echo "FIGURE fill_lines_installed $(wc -l < plain_lines.txt)"
echo "FIGURE fill_lines_lost_to_wrong_path $(comm -13 forced_lines.txt plain_lines.txt | wc -l)"
if [ -n "$extra" ]; then
  echo "lines installed only with the wrong path forced in:"
  echo "$extra"
  echo "TEST FAILED: the wrong path left I-cache lines"
  exit 1
fi
echo "TEST PASSED"
