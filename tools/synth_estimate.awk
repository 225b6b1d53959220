# ==============================================================================
# synth_estimate.awk: signed slack of the closing gatesyn estimate
# ==============================================================================

# Reads synth.log and prints the slack of FLOW-040 in ps, "+24" where the
# clock is met with 24 ps to spare and "-31" where it is missed by 31 ps.

/^Note: \[FLOW-040\] / {
  notes++
  if (match($0, /met with [0-9.]+ ps to spare/)) {
    split(substr($0, RSTART, RLENGTH), words, " ")
    slack = "+" words[3]
  } else if (match($0, /missed by [0-9.]+ ps/)) {
    split(substr($0, RSTART, RLENGTH), words, " ")
    slack = "-" words[3]
  } else {
    printf "synth_estimate.awk: FLOW-040 not parsed: %s\n", $0 > "/dev/stderr"
    failed = 1
  }
}

END {
  if (notes != 1) {
    printf "synth_estimate.awk: %d FLOW-040 notes, one expected\n", notes > "/dev/stderr"
    exit 1
  }
  if (failed) exit 1
  print slack
}
