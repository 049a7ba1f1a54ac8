# Table of the worst path of each unit pair

# Start a pair
/^pair / {
  if (open_pair != "") {
    print "synth-paths: no result for " open_pair
    failed = 1
  }
  open_pair = $2 " " $3
  pairs++
  next
}

# Take the worst endpoint of the pair
/^Endpoint / && open_pair != "" {
  line = $0
  sub(/^Endpoint /, "", line)
  split(line, parts, ", ")
  slack = parts[2]
  sub(/^slack /, "", slack)
  start = parts[3]
  sub(/^from /, "", start)
  printf "%-18s %-18s %10.1f  %s <- %s\n", substr(open_pair, 1, index(open_pair, " ") - 1), substr(open_pair, index(open_pair, " ") + 1), slack, parts[1], start
  if (slack + 0 < 0) negative++
  open_pair = ""
  timed++
  next
}

# Note a pair without a path
/^no path is found/ && open_pair != "" {
  printf "%-18s %-18s %10s\n", substr(open_pair, 1, index(open_pair, " ") - 1), substr(open_pair, index(open_pair, " ") + 1), "none"
  open_pair = ""
  next
}

# Close the last pair at the full reports
/^failing / {
  if (open_pair != "") {
    print "synth-paths: no result for " open_pair
    failed = 1
    open_pair = ""
  }
}

# Note the end of the script and the estimate
/^synth_paths: done/ {
  done = 1
}

/Note: \[FLOW-040\]/ {
  estimate = $0
}

# Fail where the script stopped early or a pair was left open
END {
  print "synth-paths: " estimate
  printf "synth-paths: %d pairs, %d with a path, %d negative\n", pairs, timed, negative
  if (!done || pairs == 0 || failed) {
    print "synth-paths: FAIL, the script did not finish or a pair has no result"
    exit 1
  }
}
