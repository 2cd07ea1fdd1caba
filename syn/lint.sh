#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build: the chip top and the instance
set -u
cd "$(dirname "$0")/.."
mkdir -p build/lint
status=0
# The platform macro is read from its simulation model
macros=dv/models/fakeram7_64x256.v
# The instance build shares the file list with the chip top, so slang is told
# not to warn about the unused brm_top definition there.
for top in brm_top brm_instance; do
  if verilator --lint-only -Wall -Irtl -f rtl/brm.f "$macros" --top-module "$top" > "build/lint/verilator_$top.log" 2>&1; then
    echo "PASS lint verilator $top"
  else
    echo "FAIL lint verilator $top"; head -40 "build/lint/verilator_$top.log"; status=1
  fi
  if slang -Irtl -f rtl/brm.f "$macros" --top "$top" -Weverything -Wno-unused-def > "build/lint/slang_$top.log" 2>&1 \
     && ! grep -q "warning:" "build/lint/slang_$top.log"; then
    echo "PASS lint slang $top"
  else
    echo "FAIL lint slang $top"; grep -E "error|warning" "build/lint/slang_$top.log" | head -40; status=1
  fi
done
exit $status
