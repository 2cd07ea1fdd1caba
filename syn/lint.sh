#!/usr/bin/env bash
# Lint of the shipped builds: lint.sh [verilator|slang|checkers|header] [TOP]
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
mkdir -p "$build/lint"

# Without a top every tool runs on both tops, and the header on brm_top alone
tools=${1:-verilator slang checkers header}
tops=${2:-brm_top brm_instance}
status=0

# The platform macro is read from its simulation model
macros=dv/models/fakeram7_64x256.v

# The chip top's files with brm_instance as a module of ports only, taken
# from the RTL by Yosys
top_sources() {
  local ports=$build/lint/ports/brm_instance.v
  mkdir -p "$build/lint/ports"
  yosys -q -l "$1" -p "read_slang -Irtl -f rtl/brm.f $macros --top brm_top \
      --blackboxed-module fakeram7_64x256 --blackboxed-module brm_instance;
      select =brm_instance; write_verilog -selected -blackboxes $ports.tmp" > /dev/null 2>&1 \
    && grep -q '^module brm_instance' "$ports.tmp" || return 1
  { echo '/* verilator lint_off UNDRIVEN */'
    echo '/* verilator lint_off UNUSEDSIGNAL */'
    cat "$ports.tmp"; } > "$ports"
  { echo "+incdir+rtl"
    grep -hv '^[+-]' rtl/*.f | grep -v '^rtl/brm_instance.v$' | sort -u
    echo "$macros"
    echo "$ports"; } > "$build/lint/top.f"
}

for top in $tops; do
  for tool in $tools; do
    log=$build/lint/${tool}_$top.log
    [[ $tool == header && $top != brm_top && -z ${2:-} ]] && continue
    case $tool in
      verilator)
        sources=(-f rtl/brm.f "$macros")
        if [[ $top == brm_top ]]; then
          # Verilator elaborates each of the six instances on its own, which
          # costs six times the instance lint. The instance is linted whole
          # above, so the chip top is linted against its port list.
          if ! top_sources "$log.ports"; then
            echo "FAIL lint verilator $top (no instance port list)"; status=1; continue
          fi
          sources=(-f "$build/lint/top.f")
        fi
        if verilator --lint-only -Wall -Irtl "${sources[@]}" --top-module "$top" > "$log" 2>&1; then
          echo "PASS lint verilator $top"
        else
          echo "FAIL lint verilator $top"; head -40 "$log"; status=1
        fi
        ;;
      slang)
        # The instance build shares the file list with the chip top, so slang
        # is told not to warn about the unused brm_top definition there.
        if slang -Irtl -f rtl/brm.f "$macros" --top "$top" -Weverything -Wno-unused-def > "$log" 2>&1 \
           && ! grep -q "warning:" "$log"; then
          echo "PASS lint slang $top"
        else
          echo "FAIL lint slang $top"; grep -E "error|warning" "$log" | head -40; status=1
        fi
        ;;
      checkers)
        # slang gives the implicit net of a bind connection the default net type
        # of the bound module (wire), and that net is used nowhere else. We make
        # its warning an error, so a checker bound to a signal that is gone fails.
        if slang -Irtl -Idv/checkers -f rtl/brm.f "$macros" dv/checkers/*.sv --top "$top" \
             -Werror=unused-implicit-net > "$log" 2>&1 \
           && ! grep -q "error:" "$log"; then
          echo "PASS lint checkers $top"
        else
          echo "FAIL lint checkers $top"; { grep -A2 "error:" "$log" || tail -5 "$log"; } | head -40; status=1
        fi
        ;;
      header)
        # sw/brm_regs.h describes the APB space of the chip top, so an instance
        # has nothing to check it against.
        if [[ $top != brm_top ]]; then
          echo "FAIL lint header $top (the header is checked against brm_top)"; status=1; continue
        fi
        if python3 syn/check_header.py sw/brm_regs.h "$build/lint" > "$log" 2>&1; then
          echo "PASS lint header $top: $(tail -1 "$log")"
        else
          echo "FAIL lint header $top"; head -40 "$log"; status=1
        fi
        ;;
      *) echo "FAIL lint: unknown tool $tool"; status=1 ;;
    esac
  done
done
exit $status
