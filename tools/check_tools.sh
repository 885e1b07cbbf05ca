#!/usr/bin/env bash
# fails when a tool that the make targets call is missing
status=0
for tool in poppy gatesyn eqcheck verilator verilator_coverage slang sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla python3 make openocd; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
