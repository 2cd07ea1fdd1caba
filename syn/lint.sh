#!/usr/bin/env bash
# Verilator -Wall or slang on one shipped build: lint.sh [verilator|slang] [brm_top|brm_instance]
# With no arguments every tool runs on every top.
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
mkdir -p "$build/lint"
tools=${1:-verilator slang}
tops=${2:-brm_top brm_instance}
status=0
# The platform macro is read from its simulation model
macros=dv/models/fakeram7_64x256.v
# The instance build shares the file list with the chip top, so slang is told
# not to warn about the unused brm_top definition there.
for top in $tops; do
  for tool in $tools; do
    log=$build/lint/${tool}_$top.log
    case $tool in
      verilator)
        if verilator --lint-only -Wall -Irtl -f rtl/brm.f "$macros" --top-module "$top" > "$log" 2>&1; then
          echo "PASS lint verilator $top"
        else
          echo "FAIL lint verilator $top"; head -40 "$log"; status=1
        fi
        ;;
      slang)
        if slang -Irtl -f rtl/brm.f "$macros" --top "$top" -Weverything -Wno-unused-def > "$log" 2>&1 \
           && ! grep -q "warning:" "$log"; then
          echo "PASS lint slang $top"
        else
          echo "FAIL lint slang $top"; grep -E "error|warning" "$log" | head -40; status=1
        fi
        ;;
      *) echo "FAIL lint: unknown tool $tool"; status=1 ;;
    esac
  done
done
exit $status
