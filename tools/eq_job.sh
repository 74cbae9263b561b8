#!/bin/bash
# Job file of the equivalence check of one routed block
# Arguments: top, clocks (space-separated), wall budget in seconds, libraries
set -euo pipefail
top=$1
clocks=$2
budget=$3
shift 3

list() {
  local out="" item
  for item in "$@"; do
    out+="${out:+, }'$item'"
  done
  echo "[$out]"
}

echo "input_paths:"
echo "  - ['in/ref.v', 'in/ref.v.boxes']"
echo "  - ['in/netlist.v', 'in/ref.v.boxes']"
echo "verilog_design1_top: '$top'"
echo "verilog_design2_top: '$top'"
echo "liberty_files: $(list "$@")"
echo "mode: replace"
echo "golden_x: free"
echo "coarse_cells: true"
# shellcheck disable=SC2086
echo "clock: $(list $clocks)"
# Glitches and crossings go unchecked with several clocks
if [ "$(wc -w <<< "$clocks")" -gt 1 ]; then
  echo "control_rule: off"
fi
echo "hints: ['in/stages']"
echo "budget_wall_s: $budget"
echo "threads: 2"
echo "report_json: report.json"
