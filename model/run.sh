#!/bin/sh
# Build and check the protocol models; usage: model/run.sh [build-dir]
set -u
here=$(cd "$(dirname "$0")" && pwd)
# make passes BUILD from its command line in the environment
default=build/model
if [ -n "${BUILD:-}" ]; then default="$BUILD/model"; fi
build=${1:-$default}
mkdir -p "$build" || exit 1
status=0

for name in sync commit; do
  log="$build/$name.log"
  if ! rumur "$here/$name.m" --deadlock-detection stuck --output "$build/$name.c" >"$log" 2>&1; then
    echo "$name: rumur failed, see $log"
    status=1
    continue
  fi
  # -march=native is never used: gcc 12 miscompiles the checker under it
  if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >>"$log" 2>&1; then
    echo "$name: compile failed, see $log"
    status=1
    continue
  fi
  timeout 300 "$build/$name" >>"$log" 2>&1
  rc=$?
  states=$(grep -E '^[[:space:]]+[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1 | sed 's/^[[:space:]]*//')
  if [ $rc -eq 124 ]; then
    echo "$name: FAIL, stopped after five minutes"
    status=1
  elif [ $rc -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "$name: FAIL, $(grep -A2 -E 'error trace for|violated|not hit' "$log" | grep -v '^$' | head -n 3 | tr -s ' \t\n' ' ') ($states), see $log"
    status=1
  elif [ -z "$states" ]; then
    echo "$name: FAIL, no state count in $log"
    status=1
  else
    echo "$name: no error found, $states"
  fi
done
exit $status
