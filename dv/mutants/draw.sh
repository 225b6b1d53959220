#!/usr/bin/env bash
# ==============================================================================
# draw.sh: draws one-line RTL faults into mutants.tsv
# ==============================================================================
set -euo pipefail

cd "$(dirname "$0")/../.."

TABLE=dv/mutants/mutants.tsv
TOTAL=${TOTAL:-30}
SEED=${SEED:-gazipur-mutants-1}

# units, their catching test, and their own files (packages and RAM wrappers excluded)
declare -A TEST=(
  [align]=align_random_s1
  [dec]=dec_random
  [ifetch]=ifetch_soak_snoop_error_2
  [nextpc]=nextpc_soak_seed1
  [uq]=uq_random_seed1
  [btb]=btb_random_1
  [tage]=tage_corr_4
  [ras]=nextpc_pred_soak_seed1
  [uopc]=uopc_random_s1
  [merge]=uopc_random_s2
  [taint]=taint_random_seed1
  [guard]=guard_random
)
UNITS=(align dec ifetch nextpc uq)

unit_files() {
  grep -v '^//' "rtl/gz_$1.f" | grep -v -e '_pkg\.sv$' -e '^gz_ram_' | sed 's|^|rtl/|'
}

# fixed random stream for shuf
stream() { openssl enc -aes-256-ctr -pass pass:"$SEED$1" -nosalt < /dev/zero 2> /dev/null; }

# ------------------------------------------------------------------------------
# Candidate lines: FILE:LINE:KIND, control or data
# ------------------------------------------------------------------------------

candidates() {
  local file
  for file in $(unit_files "$1"); do
    awk -v file="$file" '
      /^[[:space:]]*`ifndef[[:space:]]+SYNTHESIS/ { checks = 1; next }
      checks && /^[[:space:]]*`endif/ { checks = 0; next }
      checks { next }
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*(assert|cover|assume|\$|`)/ { next }
      {
        control = ($0 ~ /(^|[^a-z_])(if|case)[[:space:]]*\(/ || $0 ~ /&&|\|\|/ ||
                   $0 ~ /(==|!=)/ || $0 ~ /rst_ni|_en[^a-z]|valid|ready|state/)
        data = ($0 ~ /[0-9]'"'"'[dhb][0-9a-fA-F]+|\[[A-Za-z_0-9]+\]/)
        if (control) print file ":" NR ":control"
        else if (data) print file ":" NR ":data"
      }' "$file"
  done
}

# ------------------------------------------------------------------------------
# Fault operators, tried in a drawn order until one changes the line
# ------------------------------------------------------------------------------

mutate() {
  local text=$1 operator=$2 file=$3 new=
  case $operator in
    invert)   new=$(perl -pe 's/\bif\s*(\((?:[^()]++|(?1))*\))/if (!$1)/' <<< "$text") ;;
    equal)    new=$(sed -E 's/==/@EQ@/; t a; s/!=/==/; b; :a; s/@EQ@/!=/' <<< "$text") ;;
    constant) new=$(perl -pe 's/(\d+'"'"'d)(\d+)/$1.($2+1)/e' <<< "$text") ;;
    logic)    new=$(sed -E 's/&&/@AND@/; t a; s/\|\|/\&\&/; b; :a; s/@AND@/||/' <<< "$text") ;;
    term)     new=$(perl -pe 's/\s*&&\s*!?[A-Za-z_][A-Za-z_0-9.]*(\[[^\]]*\])?(?=\s*(&&|\|\||\)|;))//' <<< "$text") ;;
    state)
      local names
      names=$(grep -oE '\b(State|St)[A-Z][A-Za-z0-9]*\b' "$file" | sort -u || true)
      local first second
      first=$(grep -oE '\b(State|St)[A-Z][A-Za-z0-9]*\b' <<< "$text" | head -1 || true)
      second=$(grep -vx "$first" <<< "$names" | head -1 || true)
      if [ -n "$first" ] && [ -n "$second" ]; then new=${text/$first/$second}; fi ;;
    index)    new=$(perl -pe 's/(=.*\[)([A-Za-z_][A-Za-z_0-9]*)\]/$1$2 + 1]/' <<< "$text") ;;
  esac
  printf '%s' "$new"
}

OPERATORS=(invert equal constant logic term state index)

# ------------------------------------------------------------------------------
# Draw
# ------------------------------------------------------------------------------

# draw_unit UNIT COUNT SALT: appends COUNT rows of UNIT, half of them on
# control lines, skipping lines the table already holds
draw_unit() {
  local unit=$1 share=$2 salt=$3 control_share taken=0 kind want got file line text operator new
  control_share=$(((share + 1) / 2))
  for kind in control data; do
    want=$control_share
    [ "$kind" = data ] && want=$((share - taken))
    got=0
    while IFS=: read -r file line _; do
      [ "$got" -lt "$want" ] || break
      if awk -F'\t' -v f="$file" -v l="$line" '$2 == f && $3 == l {found = 1} END {exit !found}' "$TABLE"; then
        continue
      fi
      text=$(sed -n "${line}p" "$file")
      for operator in $(printf '%s\n' "${OPERATORS[@]}" | shuf --random-source=<(stream "$salt$file$line")); do
        new=$(mutate "$text" "$operator" "$file")
        if [ -n "$new" ] && [ "$new" != "$text" ]; then
          printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$unit" "$file" "$line" "$text" "$new" "${TEST[$unit]}" >> "$TABLE"
          got=$((got + 1))
          break
        fi
      done
    done < <(candidates "$unit" | grep ":$kind\$" | shuf --random-source=<(stream "$salt$unit$kind"))
    taken=$((taken + got))
  done
}

# Later draws only add rows: "draw.sh --add UNIT COUNT" replaces rows that
# left the table, with a salt taken from the number of rows drawn so far.
if [ "${1:-}" = --add ]; then
  [ -f "$TABLE" ] || { echo "draw: no table to add to" >&2; exit 1; }
  unit=$2
  count=$3
  [ -n "${TEST[$unit]:-}" ] || { echo "draw: unknown unit $unit" >&2; exit 1; }
  drawn=$(grep -c '^# drawn' "$TABLE" || true)
  echo "# drawn again: $count rows of $unit (salt add$drawn)" >> "$TABLE"
  draw_unit "$unit" "$count" "add$drawn"
  echo "draw: $(grep -vc '^#\|^unit' "$TABLE") rows in $TABLE"
  exit 0
fi

[ ! -f "$TABLE" ] || { echo "draw: $TABLE exists; rows are only added (--add UNIT COUNT)" >&2; exit 1; }

declare -A SIZE
sum=0
for unit in "${UNITS[@]}"; do
  SIZE[$unit]=$(cat $(unit_files "$unit") | wc -l)
  sum=$((sum + SIZE[$unit]))
done

{
  echo "# Deliberate test bugs. run.sh applies each row to a copy of rtl/ and never to rtl/ itself."
  echo "# Drawn once by draw.sh (seed $SEED); rows leave only when they no longer build or their line is gone."
  printf 'unit\tfile\tline\told\tnew\ttest\n'
} > "$TABLE"

given=0
index=0
for unit in "${UNITS[@]}"; do
  index=$((index + 1))
  if [ "$index" -eq "${#UNITS[@]}" ]; then share=$((TOTAL - given))
  else share=$(((SIZE[$unit] * TOTAL + sum / 2) / sum)); fi
  given=$((given + share))
  draw_unit "$unit" "$share" ""
done

echo "draw: $(grep -vc '^#\|^unit' "$TABLE") rows in $TABLE"
