#!/usr/bin/env bash
# Fails unless every tool the flow calls is on PATH, and prints their versions
set -euo pipefail
status=0
for tool in verilator verilator_coverage slang verible-verilog-format gatesyn poppy sby yosys yosys-abc yices-smt2 btormc; do
  if ! command -v "$tool" >/dev/null; then
    echo "missing tool: $tool" >&2
    status=1
  fi
done
[ "$status" -eq 0 ] || exit 1
verilator --version
slang --version | head -1
gatesyn --version | head -1
poppy --version | head -1
sby --version | head -1
yosys -V | head -1
