#!/usr/bin/env bash
# usage: equiv_netlist.sh TOP FILELIST NETLIST WORKDIR [CLOCKS] [HINTS]
# CLOCKS is a comma list (default clk_i); HINTS is a --stages folder of the synthesis run
# EQUIV_DEFINES names the macros defined for the RTL, EQUIV_EXTRA_LIBS the Liberty of its macros
# exit 0 only when eqcheck proves the netlist equal to the RTL of TOP
set -euo pipefail
top=$1
filelist=$2
netlist=$3
work=$4
clocks=${5:-clk_i}
hints=${6:-}
budget=${EQUIV_BUDGET_S:-1800}

lib_dir=${LIB_DIR:-${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM}
libs=(
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
# macro libraries go last
read -r -a extra_libs <<< "${EQUIV_EXTRA_LIBS:-}"
libs+=("${extra_libs[@]}")
for lib in "${libs[@]}"; do
  [[ -f $lib ]] || { echo "equiv: library $lib is missing"; exit 1; }
done
[[ -f $netlist ]] || { echo "equiv: netlist $netlist is missing"; exit 1; }
[[ -f $filelist ]] || { echo "equiv: file list $filelist is missing"; exit 1; }

# eqcheck refuses a path through a symbolic link and inputs in its own folder
[[ -n $work && $work != / ]] || { echo "equiv: no work folder"; exit 1; }
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
cp "$netlist" "$work/in/net.v"
if [[ -n $hints ]]; then
  [[ -d $hints ]] || { echo "equiv: hints folder $hints is missing"; exit 1; }
  cp -r "$hints" "$work/in/hints"
fi

# defines of the top, and the macros as cells of their libraries
ref_options=()
read -r -a defines <<< "${EQUIV_DEFINES:-}"
for name in "${defines[@]}"; do
  ref_options+=(-D "$name")
done
for lib in "${extra_libs[@]}"; do
  ref_options+=(--lib "$lib")
done

if ! gatesyn ref --top "$top" "${ref_options[@]}" -o "$work/in/ref.v" --findings "$work/findings.txt" \
  -F "$filelist" > "$work/ref.log" 2>&1; then
  tail -20 "$work/ref.log"
  echo "equiv: $top: reference not written"
  exit 1
fi

quoted() { sed "s/[^,]*/'&'/g; s/,/, /g" <<< "$1"; }
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(printf "'%s'," "${libs[@]}" | sed 's/,$//')]"
  echo "coarse_cells: true"
  echo "mode: replace"
  echo "golden_x: free"
  echo "clock: [$(quoted "$clocks")]"
  # glitches and crossings between the clocks are left to timing sign-off
  if [[ $clocks == *,* ]]; then
    echo "control_rule: off"
  fi
  if [[ -n $hints ]]; then
    echo "hints: ['in/hints']"
  fi
  echo "budget_wall_s: $budget"
  echo "threads: ${EQUIV_THREADS:-2}"
  echo "report_json: report.json"
} > "$work/job.yaml"

cd "$work"
start=$(date +%s)
set +e
# a checker that overruns its own budget is stopped and fails
timeout $((budget + 300)) eqcheck --config job.yaml > eqcheck.log 2>&1
code=$?
set -e
took=$(($(date +%s) - start))
verdict=$(grep -o 'Verdict: .*' eqcheck.log | tail -1 || true)
echo "equiv: $top: exit $code after $took s: ${verdict:-no verdict line}"
if [[ $code -ne 0 || $verdict != "Verdict: EQUIVALENT"* ]]; then
  tail -20 eqcheck.log
  exit 1
fi
