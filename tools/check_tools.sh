#!/usr/bin/env bash
# Fails when a tool that the checks call is missing
set -u
missing=0
for tool in poppy gatesyn verilator verilator_coverage g++ slang sby yosys yosys-abc yices-smt2 python3 gcc make; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool" >&2
    missing=1
  fi
done
python3 -c 'import sys; sys.exit(0 if sys.version_info[:2] >= (3, 11) else 1)' || {
  echo "python3 is older than 3.11" >&2
  missing=1
}
exit "$missing"
