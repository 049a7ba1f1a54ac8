# Table of the worst path of each unit pair

# Print one row
function row(slack_text, path_text) {
  split(open_pair, units, " ")
  printf "%-18s %-18s %10s  %s\n", units[1], units[2], slack_text, path_text
}

# Start a pair
/^pair / {
  if (open_pair != "") {
    print "synth-paths: no result for " open_pair
    failed = 1
  }
  open_pair = $2 " " $3
  pairs++
  endpoint = ""
  next
}

# Take the worst endpoint of the pair and its slack
/^Endpoint / && open_pair != "" {
  line = $0
  sub(/^Endpoint /, "", line)
  split(line, parts, ", slack ")
  endpoint = parts[1]
  slack = parts[2]
  next
}

# Close the pair at the start of its path
/^Startpoint / && open_pair != "" && endpoint != "" {
  start = $2
  sub(/,$/, "", start)
  row(sprintf("%.1f", slack), start " to " endpoint)
  if (slack + 0 < 0) negative++
  timed++
  open_pair = ""
  next
}

# Note a pair without a path
/^no path is found/ && open_pair != "" {
  row("none", "")
  open_pair = ""
  next
}

# Note the end of the script
/^synth_paths: done/ {
  if (open_pair != "") {
    print "synth-paths: no result for " open_pair
    failed = 1
  }
  done = 1
}

# Fail where the script stopped early or a pair was left open
END {
  printf "synth-paths: %d pairs, %d with a path, %d negative\n", pairs, timed, negative
  if (!done || pairs == 0 || failed) {
    print "synth-paths: FAIL, the script did not finish or a pair has no result"
    exit 1
  }
}
