#!/usr/bin/env bash
# usage: equiv_change.sh ROUTE TOP BEFORE_TREE AFTER_TREE WORKDIR [CLOCKS] [RESETS]
# ROUTE is netlist, netlist_reset, ref or named; each tree holds rtl/TOP.f of one side of an RTL change
# CLOCKS and RESETS are comma lists (defaults clk_i,tck_i and rst_ni,trst_ni)
# EQUIV_FILES names the file list inside each tree, rtl/TOP.f by default, so that a unit can be taken alone
# EQUIV_PARAMS holds NAME=VALUE words that set the parameters of such a unit
# exit 0 only when eqcheck proves the two sides equal
set -euo pipefail
route=$1
top=$2
before=$(cd "$3" && pwd -P)
after=$(cd "$4" && pwd -P)
work=$5
clocks=${6:-clk_i,tck_i}
resets=${7:-rst_ni,trst_ni}
budget=${EQUIV_BUDGET_S:-900}
threads=${EQUIV_THREADS:-1}
files=${EQUIV_FILES:-rtl/$top.f}
params=()
for word in ${EQUIV_PARAMS:-}; do
  params+=(-G "$word")
done
here=$(cd "$(dirname "$0")" && pwd -P)

lib_dir=${LIB_DIR:-${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM}
libs=(
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
synth_flags=("${params[@]}" --same-polarity --threads "$threads"
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*')
for lib in "${libs[@]}"; do
  synth_flags+=(--lib "$lib")
done
for side in "$before" "$after"; do
  [[ -f $side/$files ]] || { echo "equiv_change: $side/$files is missing"; exit 1; }
done

[[ -n $work && $work != / ]] || { echo "equiv_change: no work folder"; exit 1; }
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)

# one side flat, with every register under its source name
synth_named() {
  local side=$1 tree=$2
  shift 2
  gatesyn --top "$top" "${synth_flags[@]}" --registers keep "$@" -o "$work/in/$side.v" \
    -F "$tree/$files" > "$work/synth_$side.log" 2>&1 || { tail -20 "$work/synth_$side.log"; exit 1; }
}

# both sides from reset, registers free, the stages of the synthesized side as hints
write_job() {
  local golden=$1 candidate=$2 coarse=$3
  quoted() { sed "s/[^,]*/'&'/g; s/,/, /g" <<< "$1"; }
  {
    echo "input_paths:"
    echo "  - $golden"
    echo "  - $candidate"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [$(printf "'%s'," "${libs[@]}" | sed 's/,$//')]"
    if [[ $coarse == yes ]]; then
      echo "coarse_cells: true"
    fi
    echo "mode: reset"
    echo "reset: {$(sed 's/\([^,]*\)/\1: 0/g; s/,/, /g' <<< "$resets")}"
    echo "reset_cycles: 1"
    echo "golden_x: free"
    echo "clock: [$(quoted "$clocks")]"
    if [[ $clocks == *,* ]]; then
      echo "control_rule: off"
    fi
    echo "hints: ['in/hints']"
    echo "budget_wall_s: $budget"
    echo "threads: $threads"
    echo "report_json: report.json"
  } > "$work/job.yaml"
}

run_job() {
  cd "$work"
  local start code verdict
  start=$(date +%s)
  set +e
  timeout $((budget + 300)) eqcheck --config job.yaml > eqcheck.log 2>&1
  code=$?
  set -e
  verdict=$(grep -o 'Verdict: .*' eqcheck.log | tail -1 || true)
  echo "equiv_change: $top: exit $code after $(($(date +%s) - start)) s: ${verdict:-no verdict line}"
  if [[ $code -ne 0 || $verdict != "Verdict: EQUIVALENT"* ]]; then
    tail -20 eqcheck.log
    exit 1
  fi
}

start=$(date +%s)
case $route in

  # the side before the change synthesized with its stages, proved against the RTL after it
  netlist)
    gatesyn --top "$top" "${synth_flags[@]}" --stages "$work/stages" -o "$work/before.v" \
      -F "$before/$files" > "$work/synth.log" 2>&1 || { tail -20 "$work/synth.log"; exit 1; }
    echo "equiv_change: $top before the change synthesized in $(($(date +%s) - start)) s"
    EQUIV_BUDGET_S=$budget EQUIV_THREADS=$threads bash "$here/equiv_netlist.sh" "$top" \
      "$after/$files" "$work/before.v" "$work/check" "$clocks" "$work/stages"
    ;;

  # the same netlist and stages against the reference of the side after, both from reset
  netlist_reset)
    gatesyn ref --top "$top" "${params[@]}" -o "$work/in/ref.v" --findings "$work/findings.txt" \
      -F "$after/$files" > "$work/ref.log" 2>&1 || { tail -20 "$work/ref.log"; exit 1; }
    gatesyn --top "$top" "${synth_flags[@]}" --stages "$work/in/hints" -o "$work/in/before.v" \
      -F "$before/$files" > "$work/synth.log" 2>&1 || { tail -20 "$work/synth.log"; exit 1; }
    echo "equiv_change: $top before the change synthesized in $(($(date +%s) - start)) s"
    write_job "['in/ref.v', 'in/ref.v.boxes']" "['in/before.v', 'in/ref.v.boxes']" yes
    run_job
    ;;

  # The reference of the side before against the side after with its register names kept.
  # Leave the search open, because with search: moved the checker gave no answer within a
  # minute, as the moved registers load on other conditions.
  ref)
    gatesyn ref --top "$top" "${params[@]}" -o "$work/in/ref.v" --findings "$work/findings.txt" \
      -F "$before/$files" > "$work/ref.log" 2>&1 || { tail -20 "$work/ref.log"; exit 1; }
    synth_named after "$after" --stages "$work/in/hints"
    echo "equiv_change: $top flattened on both sides in $(($(date +%s) - start)) s"
    write_job "['in/ref.v', 'in/ref.v.boxes']" "['in/after.v', 'in/ref.v.boxes']" yes
    run_job
    ;;

  # Both sides synthesized flat with their register names kept, so that every register
  # but the moved ones pairs by name. The reference gives its registers names of its own.
  named)
    synth_named before "$before"
    synth_named after "$after" --stages "$work/in/hints"
    echo "equiv_change: $top flattened on both sides in $(($(date +%s) - start)) s"
    write_job "'in/before.v'" "'in/after.v'" no
    run_job
    ;;

  *)
    echo "equiv_change: unknown route $route (netlist, netlist_reset, ref or named)"
    exit 1
    ;;
esac
