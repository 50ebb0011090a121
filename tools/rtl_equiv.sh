#!/usr/bin/env bash
# RTL against RTL equivalence by gatesyn and eqcheck
#
#   rtl_equiv.sh GOLD GATE WORK TOP BOXES [DEFINE ...]
#
# GOLD and GATE each hold an rtl/ folder with ppk.f. BOXES lists modules, unchanged on both
# sides, to compare at their pins alone. EQUIV_THREADS and EQUIV_BUDGET (seconds) bound each
# eqcheck run.
set -euo pipefail

tools=$(cd "$(dirname "$0")" && pwd)
gold=$(realpath "$1")
gate=$(realpath "$2")
work=$(realpath -m "$3")
top=$4
boxes=$5
shift 5
defines=("$@")
threads=${EQUIV_THREADS:-2}
budget=${EQUIV_BUDGET:-1800}

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)

rm -rf "$work"
mkdir -p "$work/in"

# Read each side into words and build it into a netlist with registers named as in the RTL
for side in gold gate; do
  dir=$gold
  [ $side = gate ] && dir=$gate
  echo "rtl_equiv: gatesyn on $side, top $top${defines[*]:+, defines ${defines[*]}}"
  start=$SECONDS
  (cd "$dir" && SYNTH_THREADS=$threads EQUIV_LIBS="${libs[*]}" nice -n 10 gatesyn "$tools/rtl_equiv.tcl" \
    rtl/ppk.f "$top" "$work/in/$side" "$boxes" "${defines[@]}") > "$work/$side.synth.log" 2>&1 || {
    tail -n 20 "$work/$side.synth.log"
    echo "rtl_equiv: gatesyn on $side failed"
    exit 1
  }
  grep -E '^(cells|registers) ' "$work/$side.synth.log" | tr '\n' ' ' | sed 's/^/rtl_equiv: /; s/ $/\n/'
  echo "rtl_equiv: $side read and built in $((SECONDS - start)) s," \
    "$(grep -c $'\tkept\t' "$work/in/$side.removed.tsv") register bits kept," \
    "$(grep -c $'\tunread$' "$work/in/$side.removed.tsv") unread"
done

# Declare the black boxes for the netlist, which instantiates them without a definition
candidate="'in/gate.net.v'"
if [ -n "$boxes" ]; then
  box_options=()
  for module in $boxes; do
    box_options+=(--blackbox "$module")
  done
  define_options=()
  for define in "${defines[@]}"; do
    define_options+=(-D "$define")
  done
  (cd "$gate" && gatesyn ref --top "$top" --boxes-by-parameters "${box_options[@]}" "${define_options[@]}" \
    -f rtl/ppk.f -o "$work/in/boxes.v") > "$work/boxes.log" 2>&1 || {
    tail -n 20 "$work/boxes.log"
    echo "rtl_equiv: the box declarations were not written"
    exit 1
  }
  candidate="'in/gate.net.v', 'in/boxes.v.boxes'"
fi

# Hold the gate netlist against the words of each side, register by register. The first job
# relates the gold RTL to the netlist and the second shows the netlist faithful to the gate
# RTL, so together they relate the two RTL sides.
lib_list=$(printf "'%s', " "${libs[@]}")
for side in gold gate; do
  cat > "$work/$side.yaml" <<EOF
input_paths:
  - ['in/$side.words.v']
  - [$candidate]
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
registers: paired
golden_x: free
coarse_cells: words
controls: plain
clock: ['clk']
hints: ['in/gate.stages']
report_json: $side.json
threads: $threads
budget_rss_gb: 8
budget_wall_s: $budget
EOF
  echo "rtl_equiv: eqcheck, $side words against the gate netlist, log in $work/$side.log"
  start=$SECONDS
  status=0
  (cd "$work" && nice -n 10 eqcheck --config "$side.yaml") > "$work/$side.log" 2>&1 || status=$?
  grep 'Verdict:' "$work/$side.log" | sed 's/^.*Verdict: /rtl_equiv: /' || true
  if [ $status -ne 0 ]; then
    echo "rtl_equiv: eqcheck on $side ended with status $status after $((SECONDS - start)) s"
    exit 1
  fi
  echo "rtl_equiv: $side proved in $((SECONDS - start)) s"
done
echo "rtl_equiv: gold and gate RTL equivalent"
