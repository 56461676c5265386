#!/usr/bin/env bash
# Layout of each design unit: gatesyn, then laypnr under the stock flow,
# the report check and the eqcheck proof of the routed netlist.
#   tools/pnr.sh BUILD_DIR [UNIT..]
# PNR_STEPS (default "synth flow check eq") picks the steps, so that a
# layout can be checked or proved again without being redone.
set -u -o pipefail

build=${1:?build folder}
shift
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  units=(als_host als_sync als_cls als_port_1g als_port_10g als_fwd als_regs als_bufsys als_timing)
fi

root=$(pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
platform=$flow_home/platforms/asap7
lib=$platform/lib/NLDM
cores=${NUM_CORES:-3}
steps=${PNR_STEPS:-synth flow check eq}
eq_wall=${PNR_EQ_WALL:-3600}
laypnr_exe=$(command -v laypnr) || { echo "pnr: laypnr not found" >&2; exit 2; }

# Slow corner, RVT cells, and the RAM macros
source "$(dirname "$0")/asap7_libs.sh"

unit_list() {
  case $1 in
    als_cls) echo rtl/cls/cls.f ;;
    als_bufsys) echo rtl/bufsys/bufsys.f ;;
    als_port_1g | als_port_10g) echo rtl/port/port.f ;;
    als_regs | als_host) echo rtl/regs/regs.f ;;
    als_fwd) echo rtl/fwd/fwd.f ;;
    als_timing) echo rtl/timing/timing.f ;;
    als_sync) echo rtl/sync/sync.f ;;
    *) return 1 ;;
  esac
}

unit_kind() {
  case $1 in
    als_port_1g) echo port_1g ;;
    als_port_10g) echo port_10g ;;
    *) echo core ;;
  esac
}

unit_clocks() {
  case $1 in
    als_port_1g) echo "clk gmii_rx_clk gmii_tx_clk" ;;
    als_port_10g) echo "clk xgmii_rx_clk xgmii_tx_clk" ;;
    *) echo clk ;;
  esac
}

# Synthesis for layout, with the stages and the RTL reference for eqcheck
run_synth() {
  local unit=$1 out=$2 list sdc
  list=$(unit_list "$unit")
  sdc=$root/syn/$(unit_kind "$unit" | sed 's/^core$/als_core/;s/^port_/als_port_/').sdc
  rm -rf "$out/synth" "$out/eq"
  mkdir -p "$out/synth" "$out/eq/in"
  git rev-parse --short HEAD > "$out/synth/commit.txt"
  git status --porcelain -- rtl syn >> "$out/synth/commit.txt"
  SYNTH_STAGES=$out/eq/in/stages SYNTH_REFERENCE=$out/eq/in/ref.v \
    gatesyn tools/synth.tcl "$unit" "$list" "$sdc" "$out/synth" macros "$cores" \
    "${std_libs[@]}" "${macro_libs[@]}" > "$out/synth/synth.log" 2>&1
}

# The stock flow on laypnr, from the synthesized netlist to GDS
run_flow() {
  local unit=$1 out=$2 kind work results
  kind=$(unit_kind "$unit")
  work=$out/flow
  results=$work/results/asap7/$unit/base
  rm -rf "$work"
  mkdir -p "$results"
  python3 "$root/syn/layout/macro_lefs.py" --platform "$platform" --out "$work/macros" \
    $(for f in "${macro_libs[@]}"; do basename "$f" .lib; done) || return 1
  cp "$out/synth/netlist.v" "$work/netlist.v"
  cp "$out/synth/netlist.v" "$results/1_2_yosys.v"
  cp "$root/syn/$(sed 's/^core$/als_core/;s/^port_/als_port_/' <<< "$kind").sdc" \
    "$results/1_2_yosys.sdc"
  make -f "$flow_home/Makefile" \
    DESIGN_CONFIG="$root/syn/layout/$kind/config.mk" \
    DESIGN_NAME="$unit" WORK_HOME="$work" FLOW_HOME="$flow_home" \
    OPENROAD_EXE="$laypnr_exe" NUM_CORES="$cores" \
    SYNTH_NETLIST_FILES="$work/netlist.v" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
    finish > "$out/flow.log" 2>&1
}

run_check() {
  local unit=$1 out=$2
  python3 "$root/syn/layout/check_layout.py" --unit "$unit" \
    --reports "$out/flow/reports/asap7/$unit/base" > "$out/check.txt" 2>&1
}

# eqcheck runs in the real folder with its inputs one folder below
run_eq() {
  local unit=$1 out=$2 eq clocks libs
  eq=$(realpath "$out/eq")
  cp "$out/flow/results/asap7/$unit/base/6_final.v" "$eq/in/routed.v"
  clocks=$(unit_clocks "$unit" | sed "s/[^ ]*/'&'/g;s/ /, /g")
  libs=$(printf "'%s', " "${std_libs[@]}" "${macro_libs[@]}")
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/routed.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$unit'"
    echo "verilog_design2_top: '$unit'"
    echo "liberty_files: [${libs%, }]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: [$clocks]"
    [ "$(unit_kind "$unit")" = core ] || echo "control_rule: off"
    echo "hints: ['in/stages']"
    echo "threads: $cores"
    echo "budget_wall_s: $eq_wall"
    echo "report_json: 'report.json'"
    echo "log_file: 'eq.log'"
  } > "$eq/job.yaml"
  (cd "$eq" && eqcheck --config job.yaml > run.txt 2>&1)
}

mkdir -p "$build"
{
  echo "gatesyn $(gatesyn --version 2>&1 | head -1)"
  echo "laypnr $(laypnr -version 2>&1 | tail -1)"
  echo "eqcheck $(eqcheck --version 2>&1 | head -1)"
} > "$build/version.txt"

failed=0
for unit in "${units[@]}"; do
  unit_list "$unit" > /dev/null || { echo "pnr: unknown unit $unit" >&2; failed=1; continue; }
  out=$build/$unit
  mkdir -p "$out"
  for step in $steps; do
    start=$(date +%s)
    echo "pnr: $unit $step"
    "run_$step" "$unit" "$out"
    rc=$?
    seconds=$(($(date +%s) - start))
    echo "$unit $step rc=$rc seconds=$seconds $(date -u +%H:%M)" >> "$build/times.txt"
    if [ $rc -ne 0 ]; then
      case $step in
        synth) echo "pnr: $unit synthesis failed, see $out/synth/synth.log" >&2 ;;
        flow) echo "pnr: $unit layout failed, see $out/flow.log" >&2 ;;
        check) echo "pnr: $unit layout check failed:" >&2; cat "$out/check.txt" >&2 ;;
        eq) echo "pnr: $unit equivalence failed (exit $rc: 1 differs, 2 no answer), see $out/eq/run.txt" >&2 ;;
      esac
      failed=1
      [ "$step" = check ] || break
    fi
  done
done
exit $failed
