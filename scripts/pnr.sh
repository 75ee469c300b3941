#!/usr/bin/env bash
# Layout of units of the large build
set -uo pipefail
[ $# -gt 0 ] || { echo "pnr: no unit given"; exit 1; }
[ -n "${FLOW_HOME:-}" ] || { echo "pnr: FLOW_HOME is not set"; exit 1; }
root="$PWD"
cores="${PNR_CORES:-3}"
status=0
works=()

# Run the flow of each unit in its own work folder
for unit in "$@"; do
  work="$root/build/pnr/$unit"
  mkdir -p "$work"
  echo "pnr: $unit, flow started $(date -u +%H:%M:%S), log in build/pnr/$unit/run.log"
  if make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" IPK_ROOT="$root" \
    IPK_UNIT="$unit" NUM_CORES="$cores" >"$work/run.log" 2>&1; then
    echo "pnr: $unit, flow finished $(date -u +%H:%M:%S)"
  else
    tail -20 "$work/run.log"
    echo "pnr: $unit, flow FAILED"
    status=1
  fi
  works+=("$work")
done

# Read the reports of every run, failed runs included
python3 "$root/scripts/pnr_report.py" "${works[@]}" || status=1
exit "$status"
