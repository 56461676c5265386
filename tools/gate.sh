#!/usr/bin/env bash
# Gate-level run of the whole top on Poppy: gatesyn's flat netlist of
# als_top with the ASAP7 cell models and our RAM macro models, every
# register starting unknown.
#   tools/gate.sh BUILD_DIR
# GATE_NETLIST names a netlist to run in place of a new synthesis.
set -u -o pipefail

build=${1:?build folder}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
cells=$flow_home/platforms/asap7/verilog/stdcell
netlist=${GATE_NETLIST:-}

mkdir -p "$build"
if [ -z "$netlist" ]; then
  SYNTH_THREADS=${SYNTH_THREADS:-3} bash tools/synth.sh "$build/synth" als_top || exit 1
  netlist=$build/synth/als_top/netlist.v
fi
[ -f "$netlist" ] || { echo "gate: no netlist $netlist" >&2; exit 2; }

models=()
for f in "$cells"/*RVT*.v "$cells/empty.v"; do
  models+=(--source "$f")
done
[ ${#models[@]} -ge 6 ] || { echo "gate: cell models missing in $cells" >&2; exit 2; }

start=$(date +%s)
python3 tools/simrun.py --gates --top als_top --module test_gate_top \
  --pythonpath dv/tests --pythonpath dv --pythonpath dv/tb \
  --source "$netlist" "${models[@]}" -f rtl/macros/macros.f \
  --build "$build/sim" --seed "${SEED:-1}"
rc=$?
echo "gate: exit $rc after $(($(date +%s) - start)) s" | tee "$build/time.txt"
exit $rc
