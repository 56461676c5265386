#!/usr/bin/env bash
# Synthesis of each design unit alone with gatesyn on the ASAP7 slow corner:
#   tools/synth.sh BUILD_DIR [UNIT..]
# Each unit gets BUILD_DIR/UNIT/ with the log, reports and netlist, and
# BUILD_DIR/summary.txt gathers the figures. SYNTH_RAMS=macros|boxes picks
# the RAM model; by default the macros are used if the RAM wrappers map
# them (ALS_ASAP7_MACROS), and the wrappers are black boxes otherwise.
# The exit code is non-zero if any unit fails to synthesize or to report.
set -u -o pipefail

build=${1:?build folder}
shift
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  units=(als_cls als_bufsys als_port_1g als_port_10g als_regs als_host als_fwd als_timing als_sync
    als_top)
fi

platform=${PLATFORM_DIR:-/opt/orfs/flow/platforms/asap7}
threads=${SYNTH_THREADS:-8}
lib=$platform/lib/NLDM

# Slow corner, RVT cells, and the RAM macros
source "$(dirname "$0")/asap7_libs.sh"
for f in "${std_libs[@]}" "${macro_libs[@]}"; do
  [ -f "$f" ] || { echo "synth: missing library $f" >&2; exit 2; }
done

rams=${SYNTH_RAMS:-}
if [ -z "$rams" ]; then
  if grep -q ALS_ASAP7_MACROS rtl/common/als_ram_sp.v &&
    grep -q ALS_ASAP7_MACROS rtl/common/als_ram_1r1w.v; then
    rams=macros
  else
    rams=boxes
  fi
fi
libs=("${std_libs[@]}")
[ "$rams" = macros ] && libs+=("${macro_libs[@]}")

unit_list() {
  case $1 in
    als_cls) echo rtl/cls/cls.f ;;
    als_bufsys) echo rtl/bufsys/bufsys.f ;;
    als_port_1g | als_port_10g) echo rtl/port/port.f ;;
    als_regs | als_host) echo rtl/regs/regs.f ;;
    als_fwd) echo rtl/fwd/fwd.f ;;
    als_timing) echo rtl/timing/timing.f ;;
    als_sync) echo rtl/sync/sync.f ;;
    als_top) echo rtl/als.f ;;
    *) return 1 ;;
  esac
}

unit_sdc() {
  case $1 in
    als_port_1g | als_port_10g | als_top) echo syn/$1.sdc ;;
    *) echo syn/als_core.sdc ;;
  esac
}

# Source state of a unit: commit, and the blob of every file it reads
record_sources() {
  local list=$1 dir
  dir=$(dirname "$list")
  echo "commit $(git rev-parse --short HEAD 2>/dev/null || echo none)"
  echo "rams $rams"
  {
    echo "$list"
    sed -n 's/^[[:space:]]*\([^+/#][^[:space:]]*\)[[:space:]]*$/\1/p' "$list" |
      while read -r f; do realpath --relative-to=. "$dir/$f"; done
    ls rtl/include/*.vh
  } | sort -u | while read -r f; do
    state=$(git status --porcelain -- "$f" 2>/dev/null | cut -c1-2)
    echo "file $f $(git hash-object "$f") ${state:-  }"
  done
}

mkdir -p "$build"
gatesyn --version > "$build/version.txt" 2>&1
failed=0
for unit in "${units[@]}"; do
  list=$(unit_list "$unit") || { echo "synth: unknown unit $unit" >&2; failed=1; continue; }
  sdc=$(unit_sdc "$unit")
  out=$build/$unit
  rm -rf "$out"
  mkdir -p "$out"
  record_sources "$list" > "$out/sources.txt"
  echo "synth: $unit ($rams)"
  start=$(date +%s)
  if gatesyn tools/synth.tcl "$unit" "$list" "$sdc" "$out" "$rams" "$threads" "${libs[@]}" \
    > "$out/synth.log" 2>&1; then
    echo "seconds $(($(date +%s) - start))" >> "$out/sources.txt"
  else
    echo "synth: $unit failed, see $out/synth.log" >&2
    tail -5 "$out/synth.log" >&2
    failed=1
  fi
done

python3 tools/synth_summary.py "$build" "${units[@]}" > "$build/summary.txt" || failed=1
cat "$build/summary.txt"
exit $failed
