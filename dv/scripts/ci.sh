#!/usr/bin/env bash
# Run the CI targets and add up their counts
set -u
cd "$(dirname "$0")/../.."
mkdir -p build/ci
total_pass=0
total_fail=0
times=()
ci_start=$(date +%s)

# Start elab beside lint, because each reads the design on one core
rm -f build/ci/elab.seconds
start=$(date +%s)
(
  make --no-print-directory elab > build/ci/elab.log 2>&1
  echo $(($(date +%s) - start)) > build/ci/elab.seconds
) &
elab_pid=$!

for target in lint test elab coverage formal mutants; do
  echo "=== make $target"
  start=$(date +%s)
  if [ "$target" = elab ]; then
    wait "$elab_pid"
    cat build/ci/elab.log
    seconds=$(cat build/ci/elab.seconds 2> /dev/null || echo "?")
    echo "time: elab $seconds s, beside lint"
  else
    make --no-print-directory "$target" 2>&1 | tee "build/ci/$target.log"
    seconds=$(($(date +%s) - start))
    echo "time: $target $seconds s"
  fi
  times+=("$target $seconds s")
  line=$(grep -E "^$target: [0-9]+ passed, [0-9]+ failed" "build/ci/$target.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "$target: no count printed, counted as one failure"
    total_fail=$((total_fail + 1))
    continue
  fi
  p=$(echo "$line" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed.*/\1/')
  f=$(echo "$line" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed.*/\2/')
  total_pass=$((total_pass + p))
  total_fail=$((total_fail + f))
done

# Report the time of each target
for entry in "${times[@]}"; do echo "time: $entry"; done
echo "time: all targets $(($(date +%s) - ci_start)) s"
echo "$total_pass passed, $total_fail failed"
[ "$total_fail" -eq 0 ]
