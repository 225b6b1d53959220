#!/usr/bin/env bash
# ==============================================================================
# run.sh: applies each drawn fault to a copy and runs its test
# ==============================================================================
set -euo pipefail

cd "$(dirname "$0")/../.."
TABLE=dv/mutants/mutants.tsv
WORK=${WORK:-build/mutants}
TIMEOUT=${MUTANT_TIMEOUT:-600}
JOBS=${JOBS:-$(nproc)}
ONLY=${ONLY:-}
WAIVED=dv/mutants/waived.tsv

mkdir -p "$WORK"

# one row: copy, apply, build, run; prints the row's result line
run_row() {
  local row=$1 unit file line old new test copy current top verdict result
  IFS=$'\t' read -r unit file line old new test < <(grep -v -e '^#' -e '^unit' "$TABLE" | sed -n "${row}p")
  copy=$WORK/$row
  rm -rf "$copy"
  mkdir -p "$copy"

  # copy of the sources, never the build folder
  cp -r rtl dv include tools formal Makefile "$copy"/

  # a line that moved is found again by its exact text when that text is unique
  current=$(sed -n "${line}p" "$copy/$file")
  if [ "$current" != "$old" ]; then
    local found
    found=$(grep -nxF -- "$old" "$copy/$file" | cut -d: -f1 || true)
    if [ -n "$found" ] && [ "$(wc -l <<< "$found")" -eq 1 ]; then
      line=$found
      current=$old
    fi
  fi
  if [ "$current" != "$old" ]; then
    result=line-gone
  else
    NEW="$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = $ENV{NEW} . "\n" }' "$copy/$file"
    top=$(sed -n '1s|^// top: *||p' "$copy/rtl/gz_$unit.f")
    if ! verilator --lint-only -Wno-fatal --top-module "$top" -F "$copy/rtl/gz_macros_sim.f" \
      -F "$copy/rtl/gz_$unit.f" > "$copy/build.log" 2>&1; then
      result=no-build
    else
      make -C "$copy" --no-print-directory BUILD=build TEST_TIMEOUT="$TIMEOUT" "build/test/$test/result" \
        > "$copy/run.log" 2>&1 || true
      verdict=$(cat "$copy/build/test/$test/result" 2>/dev/null || echo none)

      # only a failed check, assertion or watchdog kills; a compile error or a time-out does not
      if grep -q "exit 124" "$copy/run.log"; then
        result=timeout
      elif [ "$verdict" = pass ]; then
        result=survived
      elif grep -qE '^(TEST FAILED|ERROR: )' "$copy/build/test/$test/log" 2>/dev/null; then
        result=killed
      else
        result=no-build
      fi
    fi
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$row" "$unit" "$file" "$line" "$test" "$result"
}
export -f run_row
export TABLE WORK TIMEOUT

rows=$(grep -v -e '^#' -e '^unit' "$TABLE" | wc -l)
summary=$WORK/summary.tsv
printf 'row\tunit\tfile\tline\ttest\tresult\n' > "$summary"
if [ -n "$ONLY" ]; then
  run_row "$ONLY" | tee -a "$summary"
else
  seq 1 "$rows" | xargs -P "$JOBS" -I{} bash -c 'run_row {}' | sort -n | tee -a "$summary"
fi

# a waived survivor names its row and reason in waived.tsv
killed=0
survived=0
waived=0
unbuilt=0
while IFS=$'\t' read -r row _ _ _ _ result; do
  case $result in
    killed) killed=$((killed + 1)) ;;
    survived | timeout)
      if [ -f "$WAIVED" ] && grep -qP "^$row\t\S" "$WAIVED"; then waived=$((waived + 1))
      else survived=$((survived + 1)); fi ;;
    *) unbuilt=$((unbuilt + 1)) ;;
  esac
done < <(tail -n +2 "$summary")

# A row that no longer builds or whose line is gone must leave the table, and
# until it does the run fails, because that row checked nothing.
echo "mutants: $killed killed, $survived survived, $waived waived, $unbuilt to remove"
[ "$waived" -le 2 ] || { echo "mutants: more than two waivers" >&2; exit 1; }
[ "$unbuilt" -eq 0 ] || { echo "mutants: $unbuilt rows did not build or lost their line" >&2; exit 1; }
[ "$survived" -eq 0 ]
