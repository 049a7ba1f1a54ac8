#!/usr/bin/env bash
# Run the CI targets and add up their counts
set -u
cd "$(dirname "$0")/../.."
mkdir -p build/ci
total_pass=0
total_fail=0
times=()
ci_start=$(date +%s)

# Add the count line of one target's log to the totals
count() {
  local target=$1
  local line
  line=$(grep -E "^$target: [0-9]+ passed, [0-9]+ failed" "build/ci/$target.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "$target: no count printed, counted as one failure"
    total_fail=$((total_fail + 1))
    return
  fi
  total_pass=$((total_pass + $(echo "$line" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed.*/\1/')))
  total_fail=$((total_fail + $(echo "$line" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed.*/\2/')))
}

# Start lint and elab beside the tests, because each reads the design on
# one core and would leave the second core idle
pids=()
for target in lint elab; do
  rm -f "build/ci/$target.seconds"
  (
    start=$(date +%s)
    make --no-print-directory "$target" > "build/ci/$target.log" 2>&1
    echo $(($(date +%s) - start)) > "build/ci/$target.seconds"
  ) &
  pids+=($!)
done

# Run the tests while lint and elab finish
echo "=== make test"
start=$(date +%s)
make --no-print-directory test 2>&1 | tee build/ci/test.log
seconds=$(($(date +%s) - start))
echo "time: test $seconds s"
times+=("test $seconds s")
count test

# Report lint and elab
wait "${pids[@]}"
for target in lint elab; do
  echo "=== make $target (beside make test)"
  cat "build/ci/$target.log"
  seconds=$(cat "build/ci/$target.seconds" 2> /dev/null || echo "?")
  echo "time: $target $seconds s, beside make test"
  times+=("$target $seconds s, beside make test")
  count "$target"
done

# Run the remaining targets one after another
for target in coverage formal mutants; do
  echo "=== make $target"
  start=$(date +%s)
  make --no-print-directory "$target" 2>&1 | tee "build/ci/$target.log"
  seconds=$(($(date +%s) - start))
  echo "time: $target $seconds s"
  times+=("$target $seconds s")
  count "$target"
done

# Report the time of each target
for entry in "${times[@]}"; do echo "time: $entry"; done
echo "time: all targets $(($(date +%s) - ci_start)) s"
echo "$total_pass passed, $total_fail failed"
[ "$total_fail" -eq 0 ]
