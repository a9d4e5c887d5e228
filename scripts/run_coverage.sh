#!/usr/bin/env bash
# ============================================================================
# run_coverage.sh : coverage report of the last make test
# ============================================================================
set -euo pipefail

cd "$(dirname "$0")/.."

if ! command -v verilator_coverage > /dev/null; then
  echo "coverage: verilator_coverage is not on PATH"
  exit 1
fi

exec /usr/bin/python3 scripts/pa_coverage.py --out "${TEST_OUT:-build/test}" "$@"
