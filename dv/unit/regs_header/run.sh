#!/usr/bin/env bash
# ============================================================================
# run.sh : compile and run the register header check
# ============================================================================
set -euo pipefail

out=build/unit/regs_header
mkdir -p "$out"
"${CC:-gcc}" -std=c99 -Wall -Wextra -Werror -I sw -o "$out/check_header" \
  dv/unit/regs_header/check_header.c
"$out/check_header"
