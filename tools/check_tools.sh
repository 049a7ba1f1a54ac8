#!/usr/bin/env bash
# Check that the simulator and synthesis are on PATH
status=0
for tool in poppy gatesyn; do
  if ! command -v "$tool" > /dev/null 2>&1; then
    echo "ci: $tool is missing"
    status=1
  fi
done
exit $status
