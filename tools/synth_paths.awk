# ==============================================================================
# synth_paths.awk: worst-path table from a gatesyn report
# ==============================================================================

# Reads the "worst paths" section of report.txt and prints one line a path:
# rank, slack (ps), logic depth (cells), start point and end point. A report
# without that section, or a path without a start point, is an error.

BEGIN {
  section = 0
  paths = 0
  printf "%-4s  %10s  %5s  %-40s  %s\n", "rank", "slack_ps", "depth", "start", "end"
}

/^worst paths$/ { section = 1; next }
section && /^={10,}$/ && paths > 0 { section = 0 }

section && /^Endpoint / {
  if (paths > 0) finish()
  paths++
  end_point = $2
  sub(/,$/, "", end_point)
  slack = $4
  start_point = ""
  last_cell = ""
  depth = 0
  next
}

section && /^Startpoint / {
  start_point = $2
  sub(/,$/, "", start_point)
  next
}

# a cell that the path passes twice (a full adder's CON to SN) counts once
section && / -> / {
  for (field = 1; field <= NF; field++) {
    if ($(field) == "->") {
      cell = $(field - 1)
      sub(/\/[^\/]*$/, "", cell)
      if (cell != last_cell) depth++
      last_cell = cell
      break
    }
  }
  next
}

function finish() {
  if (start_point == "") {
    printf "synth_paths.awk: no start point for %s\n", end_point > "/dev/stderr"
    failed = 1
  }
  printf "%-4d  %10.1f  %5d  %-40s  %s\n", paths, slack, depth, start_point, end_point
}

END {
  if (paths > 0) finish()
  if (paths == 0) {
    print "synth_paths.awk: no worst paths section" > "/dev/stderr"
    exit 1
  }
  exit failed
}
