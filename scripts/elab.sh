#!/usr/bin/env bash
# Elaborate both builds in Yosys and fail on latches, loops, undriven or multiply driven nets
set -euo pipefail
command -v yosys >/dev/null || { echo "elab: yosys not found"; exit 1; }
mkdir -p build/elab
for build in large small; do
  if [ "$build" = large ]; then params="-G NUM_CH=64 -G MAX_SPS=32"; else params="-G NUM_CH=8 -G MAX_SPS=16"; fi
  echo "elab: yosys, $build build"
  log="build/elab/$build.log"
  if ! yosys -q -l "$log" -p "
      read_slang -D SYNTHESIS $params --top ipk_demod -f rtl/ipk.f -f rtl/ipk_macros.f \
        --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_128x64
      hierarchy -top ipk_demod
      proc
      flatten
      opt_clean
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
      check -assert
      tee -q -o build/elab/$build.stat stat
    " >/dev/null 2>&1; then
    grep -E "Warning|ERROR|Error" "$log" | head -40
    echo "elab: $build build FAILED (log in $log)"
    exit 1
  fi
  cells=$(awk '/cells$/ {print $1; exit}' "build/elab/$build.stat")
  macros=$(awk '/fakeregfile/ {sum += $1} END {print sum + 0}' "build/elab/$build.stat")
  echo "elab: $build build clean, $cells word-level cells, $macros register-file macros"
done
