#!/usr/bin/env bash
set -euo pipefail

# TOOLS THAT MAKE CI RUNS
status=0
for tool in poppy gatesyn; do
  if command -v "$tool" >/dev/null; then
    "$tool" --version 2>&1 | head -n 1
  else
    echo "tools: $tool is not on PATH, and it is part of the machine image" >&2
    status=1
  fi
done

# COCOTB ON THE SIMULATOR
if ! cocotb-config --lib-name-path vpi icarus >/dev/null; then
  echo "tools: cocotb has no VPI library for the simulator" >&2
  status=1
fi
exit "$status"
