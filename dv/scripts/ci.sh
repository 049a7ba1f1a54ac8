#!/usr/bin/env bash
# Run the CI targets and add up their counts
set -u
cd "$(dirname "$0")/../.."
mkdir -p build/ci
total_pass=0
total_fail=0
ci_start=$(date +%s)
targets=(lint elab test coverage formal mutants)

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

# Give the runners one slot file per job. Every simulation, coverage build, proof
# and mutant holds a slot while it runs, so the targets can run side by side and
# a core that one target leaves idle goes to the next.
jobs=${JOBS:-$(nproc)}
rm -rf build/ci/slots
mkdir -p build/ci/slots
for number in $(seq 1 "$jobs"); do
  : > "build/ci/slots/slot$number"
done
export CI_SLOTS="$PWD/build/ci/slots"

# Start every target at once. Lint and elab read the design on one core each
# and take no slot.
declare -A pid_of
for target in "${targets[@]}"; do
  rm -f "build/ci/$target.seconds"
  (
    start=$(date +%s)
    make --no-print-directory "$target" > "build/ci/$target.log" 2>&1
    echo $(($(date +%s) - start)) > "build/ci/$target.seconds"
  ) &
  pid_of[$!]=$target
done
echo "ci: started ${targets[*]} side by side on $jobs slots, logs in build/ci"

# Print each target's log as it finishes
times=()
while [ ${#pid_of[@]} -gt 0 ]; do
  finished=""
  wait -n -p finished "${!pid_of[@]}"
  [ -n "$finished" ] || break
  target=${pid_of[$finished]}
  unset "pid_of[$finished]"
  seconds=$(cat "build/ci/$target.seconds" 2> /dev/null || echo "?")
  echo "=== make $target ($seconds s from the start of the run)"
  cat "build/ci/$target.log"
  echo "time: $target $seconds s"
  times+=("$target $seconds s")
  count "$target"
done
for target in "${pid_of[@]}"; do
  echo "$target: not waited for, counted as one failure"
  total_fail=$((total_fail + 1))
done

# Report the time of each target
for entry in "${times[@]}"; do echo "time: $entry, side by side"; done
echo "time: all targets $(($(date +%s) - ci_start)) s"
echo "$total_pass passed, $total_fail failed"
[ "$total_fail" -eq 0 ]
