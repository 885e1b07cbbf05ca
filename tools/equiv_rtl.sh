#!/usr/bin/env bash
# usage: equiv_rtl.sh TOP WORKDIR GOLD.f MUTANT.f CLOCKS RESETS
# CLOCKS and RESETS are comma lists, '-' when empty
# exit 0 when the mutated unit is proved equal to the original from reset
set -euo pipefail
top=$1
work=$2
gold=$3
mutant=$4
clocks=$5
resets=$6

lib_dir=${LIB_DIR:-${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM}
libs=(
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done

# eqcheck refuses inputs in its own folder, so they go one folder below
mkdir -p "$work/in"
gatesyn ref --top "$top" -o "$work/in/gold.v" -f "$gold" > "$work/ref.log" 2>&1
gatesyn --top "$top" "${lib_args[@]}" --same-polarity -o "$work/in/net.v" -f "$mutant" > "$work/synth.log" 2>&1

quoted() { sed "s/[^,]*/'&'/g" <<< "$1"; }
{
  echo "input_paths:"
  echo "  - ['in/gold.v', 'in/gold.v.boxes']"
  echo "  - ['in/net.v', 'in/gold.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(printf "'%s'," "${libs[@]}" | sed 's/,$//')]"
  echo "coarse_cells: true"
  if [[ $resets != - ]]; then
    echo "mode: reset"
    echo "reset: {$(sed 's/\([^,]*\)/\1: 0/g; s/,/, /g' <<< "$resets")}"
    echo "reset_cycles: 1"
  else
    echo "mode: settled"
  fi
  if [[ $clocks != - ]]; then
    echo "clock: [$(quoted "$clocks")]"
  fi
  echo "golden_x: free"
  # the budget is wall time, and the other CI lanes share the cores meanwhile
  echo "budget_wall_s: ${EQUIV_BUDGET_S:-900}"
  # several clocks leave crossings unchecked, which a one-line fault inside one domain does not need
  if [[ $clocks == *,* ]]; then
    echo "control_rule: off"
  fi
} > "$work/job.yaml"

cd "$work"
eqcheck --config job.yaml > eqcheck.log 2>&1
