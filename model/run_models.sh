#!/usr/bin/env bash
# Murphi model runs
set -u

build=build/model
limit=300
mkdir -p "$build"

# Check one model: source, name, expected result (holds or counterexample)
check() {
  local source=$1 name=$2 expect=$3 status start
  echo "model: building $name"
  rumur --quiet --colour off --output "$build/$name.c" "$source" || return 1
  gcc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread || return 1
  echo "model: running $name"
  start=$(date +%s)
  timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1
  status=$?
  grep -E "states, .* rules fired" "$build/$name.log"
  echo "model: $name took $(($(date +%s) - start)) s"
  if [ "$expect" = holds ]; then
    if [ $status -eq 0 ] && grep -q "No error found" "$build/$name.log"; then
      echo "model: $name holds"
      return 0
    fi
    echo "model: $name FAILED (exit $status), see $build/$name.log"
  else
    if [ $status -eq 1 ] && grep -q "error trace" "$build/$name.log"; then
      echo "model: $name gives the expected counterexample"
      return 0
    fi
    echo "model: $name did not give a counterexample (exit $status)"
  fi
  return 1
}

failed=0

# Check the models as designed
for name in atc_messages atc_pipeline; do
  check "model/$name.m" "$name" holds || failed=1
done

# Clear each design choice and expect a counterexample
for pair in atc_messages:VICTIM_NEEDS_IDLE atc_messages:STALE_ON_OVERLAP \
  atc_messages:GIVE_BACK_ON_STOP atc_messages:FORCED_OWN_SLOT \
  atc_messages:FORCED_STALES_OLDER atc_messages:FORCED_ASKS_AGAIN \
  atc_messages:INSTALL_OVER_HIDES_OLD atc_messages:INVAL_MATCHES_INVISIBLE \
  atc_pipeline:REQUALIFY atc_pipeline:KILL_ON_INSTALL atc_pipeline:VICTIM_SKIPS_HIT \
  atc_pipeline:VICTIM_NEEDS_IDLE atc_pipeline:NO_INSTALL_IN_APPLY \
  atc_pipeline:WAKE_COVERS_L2 atc_pipeline:INSTALL_OVER_HIDES_OLD \
  atc_pipeline:INVAL_MATCHES_INVISIBLE; do
  name=${pair%%:*}
  choice=${pair##*:}
  if ! grep -q "^  $choice: true;" "model/$name.m"; then
    echo "model: $choice not found in $name"
    failed=1
    continue
  fi
  sed "s/^  $choice: true;/  $choice: false;/" "model/$name.m" > "$build/${name}_no_$choice.m"
  check "$build/${name}_no_$choice.m" "${name}_no_$choice" counterexample || failed=1
done

if [ $failed -ne 0 ]; then
  echo "model: FAILED"
  exit 1
fi
echo "model: all checks done"
