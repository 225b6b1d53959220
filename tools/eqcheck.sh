#!/usr/bin/env bash
# ==============================================================================
# eqcheck.sh: one eqcheck job, RTL against netlist or netlist against layout
# ==============================================================================
set -euo pipefail

# Words are name=value. kind=rtl proves netlist= against the sources of
# list= (macros of macro_models= as black boxes), guided by stages=.
# kind=layout proves the routed netlist layout= against netlist=, register by
# register. Both take work=, top=, clock=, libs=, budget= (seconds),
# threads= and defines= (macros for the sources). Only exit 0 is a proof;
# eqcheck's own exit code is passed on.
declare -A option=([budget]=7200 [threads]=1 [macro_models]="" [stages]="" [layout]="" [list]="" [defines]="")
for word in "$@"; do
  [[ $word =~ ^([a-z_]+)=(.*)$ ]] || { echo "eqcheck.sh: word '$word' is not name=value" >&2; exit 5; }
  option[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
done
for name in kind work top clock netlist libs; do
  [ -n "${option[$name]:-}" ] || { echo "eqcheck.sh: $name= is missing" >&2; exit 5; }
done

# ------------------------------------------------------------------------------
# Inputs
# ------------------------------------------------------------------------------

# eqcheck refuses links and inputs in its working folder, so the inputs are
# copied (stages as hard links) one folder below it.
work=${option[work]}
rm -rf "$work"
mkdir -p "$work/in"
cd "$work"

quoted_list() {
  local first=1 item
  printf '['
  for item in "$@"; do
    [ $first -eq 1 ] || printf ', '
    printf "'%s'" "$item"
    first=0
  done
  printf ']'
}

read -r -a libs <<< "${option[libs]}"
for lib in "${libs[@]}"; do
  [ -f "$lib" ] || { echo "eqcheck.sh: no library $lib" >&2; exit 5; }
done
cp "${option[netlist]}" in/netlist.v

case ${option[kind]} in
  rtl)
    [ -n "${option[list]}" ] && [ -d "${option[stages]}" ] || \
      { echo "eqcheck.sh: kind=rtl needs list= and stages=" >&2; exit 5; }
    boxes=()
    read -r -a models <<< "${option[macro_models]}"
    for model in "${models[@]}"; do
      boxes+=(--blackbox "$(basename "${model%.*}")" "$model")
    done
    read -r -a names <<< "${option[defines]}"
    defines=()
    for name in "${names[@]}"; do
      defines+=(-D "$name")
    done
    gatesyn ref --top "${option[top]}" "${defines[@]}" "${boxes[@]}" -F "${option[list]}" \
      -o in/ref.v --findings in/ref.findings > ref.log 2>&1 || \
      { echo "eqcheck.sh: reference not written, log in $work/ref.log" >&2; exit 4; }
    # The stages instantiate the macros without declaring them, and the
    # checker leaves out every stage that it cannot link, so the boxes of the
    # reference are added to each stage that has none of its own. A packed
    # stage keeps its own gzip header, whose time field holds the length of
    # the text as read, so that field grows by the length of the boxes.
    cp -al "${option[stages]}" in/stages
    python3 - in/ref.v.boxes in/stages/*.v <<'PYTHON' || { echo "eqcheck.sh: boxes not added to the stages" >&2; exit 5; }
import gzip, os, re, struct, sys, zlib

boxes = open(sys.argv[1], "rb").read()
names = re.findall(rb"^module ([A-Za-z0-9_$]+)", boxes, re.M)
if names:
    declared = re.compile(rb"^module (" + b"|".join(map(re.escape, names)) + rb")\b", re.M)
    for stage in sys.argv[2:]:
        raw = open(stage, "rb").read()
        packed = raw[:2] == b"\x1f\x8b"
        text = gzip.decompress(raw) if packed else raw
        if declared.search(text):
            continue
        text += boxes
        if packed:
            flags = raw[3]
            if flags & ~0x10:
                sys.exit(f"eqcheck.sh: {stage}: gzip header flags {flags:#x} not read")
            head_end = raw.index(b"\0", 10) + 1 if flags & 0x10 else 10
            length = struct.unpack("<I", raw[4:8])[0] + len(boxes)
            head = raw[:4] + struct.pack("<I", length) + raw[8:head_end]
            deflate = zlib.compressobj(6, zlib.DEFLATED, -15)
            body = deflate.compress(text) + deflate.flush()
            text = head + body + struct.pack("<II", zlib.crc32(text), len(text) & 0xFFFFFFFF)
        # a new file, so the hard link to the synthesis folder is left alone
        with open(stage + ".new", "wb") as out:
            out.write(text)
        os.replace(stage + ".new", stage)
PYTHON
    # an x of the reference may take any value where the sources leave one open
    golden_x=free
    if grep -qE '^(x|undriven|full_case|parallel_case)\b' in/ref.findings; then
      golden_x=dont_care
    fi
    {
      echo "input_paths:"
      echo "  - ['in/ref.v', 'in/ref.v.boxes']"
      echo "  - ['in/netlist.v', 'in/ref.v.boxes']"
      echo "mode: replace"
      echo "golden_x: $golden_x"
      echo "coarse_cells: true"
      echo "hints: ['in/stages']"
    } > job.yaml
    ;;
  layout)
    [ -f "${option[layout]}" ] || { echo "eqcheck.sh: kind=layout needs layout=" >&2; exit 5; }
    cp "${option[layout]}" in/layout.v
    {
      echo "input_paths:"
      echo "  - ['in/netlist.v']"
      echo "  - ['in/layout.v']"
      echo "registers: paired"
    } > job.yaml
    ;;
  *)
    echo "eqcheck.sh: kind=${option[kind]} is neither rtl nor layout" >&2
    exit 5
    ;;
esac

{
  echo "verilog_design1_top: '${option[top]}'"
  echo "verilog_design2_top: '${option[top]}'"
  echo "liberty_files: $(quoted_list "${libs[@]}")"
  echo "clock: ['${option[clock]}']"
  echo "report_json: 'report.json'"
  echo "budget_wall_s: ${option[budget]}"
  echo "threads: ${option[threads]}"
} >> job.yaml

# ------------------------------------------------------------------------------
# Proof
# ------------------------------------------------------------------------------

rc=0
eqcheck --config job.yaml > eqcheck.log 2>&1 || rc=$?
sed -n 's/^.*\[eqcheck\] Verdict: //p' eqcheck.log | tail -1
exit $rc
