#!/bin/sh
# Layout and equivalence check of a gatesyn netlist
set -e

step=$1
shift

flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work/flow" \
    PNR_NETLIST="$netlist" OPENROAD_EXE="$PNR_EXE" NUM_CORES="${PNR_CORES:-3}" "$@"
}

layout() {
  config=$(realpath "$1")
  netlist=$(realpath "$2")
  work=$(realpath -m "$3")
  results=$(flow print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')
  logs=$(flow print-LOG_DIR | sed -n 's/^LOG_DIR: //p')
  sdc=$(flow print-SDC_FILE | sed -n 's/^SDC_FILE: //p')

  # Stand the netlist in for the flow's own synthesis
  echo "pnr: netlist $netlist"
  mkdir -p "$results"
  cp -p "$netlist" "$results/1_2_yosys.v"
  cp -p "$sdc" "$results/1_2_yosys.sdc"

  # Run every layout step, keeping the netlist above
  echo "pnr: layout with $PNR_EXE on ${PNR_CORES:-3} cores, logs in $logs"
  start=$(date +%s)
  status=0
  flow -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish || status=$?
  echo "pnr: layout ended with status $status after $(( ($(date +%s) - start) / 60 )) minutes"

  # Summarize what the steps reached
  for log in "$logs"/*.log; do
    name=$(basename "$log" .log)
    case $name in
      *.tmp) echo "pnr: step ${name%.tmp} stopped" ;;
      *) if [ -f "$results/$name.odb" ] || [ "$name" = 6_report ]; then
           echo "pnr: step $name done"
         else
           echo "pnr: step $name failed"
         fi ;;
    esac
  done
  return $status
}

equiv() {
  file_list=$1
  netlist=$2
  stages=$3
  work=$(realpath -m "$4")
  shift 4
  defines=""
  for define in PPK_SRAM_MACROS "$@"; do
    defines="$defines -D $define"
  done
  libs=""
  for lib in "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*; do
    libs="$libs --lib $lib"
  done

  # Write the reference beside a copy of the routed netlist
  echo "pnr: equivalence reference in $work/in"
  mkdir -p "$work/in"
  # The macro models declare the black boxes' ports
  gatesyn ref --top ppk_top $libs $EQUIV_BLACKBOX $defines -f "$file_list" $EQUIV_MODELS \
    --findings "$work/in/ref.findings" -o "$work/in/ref.v"
  cp "$netlist" "$work/in/net.v"
  rm -rf "$work/in/stages"
  cp -r "$stages" "$work/in/stages"

  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: 'ppk_top'"
    echo "verilog_design2_top: 'ppk_top'"
    printf "liberty_files: ["
    sep=""
    for lib in $libs; do
      [ "$lib" = "--lib" ] && continue
      printf "%s'%s'" "$sep" "$lib"
      sep=", "
    done
    echo "]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    echo "hints: ['in/stages']"
    echo "budget_wall_s: ${EQUIV_BUDGET:-3600}"
  } > "$work/job.yaml"

  # Prove the routed netlist against the reference
  echo "pnr: equivalence check, log in $work/equiv.log"
  cd "$work"
  eqcheck --config job.yaml > equiv.log 2>&1 || {
    status=$?
    tail -20 equiv.log
    echo "pnr: equivalence check failed with status $status"
    return $status
  }
  tail -5 equiv.log
  echo "pnr: routed netlist proved equal to the RTL"
}

case $step in
  layout) layout "$@" ;;
  equiv) equiv "$@" ;;
  *) echo "pnr.sh: unknown step $step" >&2; exit 2 ;;
esac
