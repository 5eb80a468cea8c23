#!/usr/bin/env bash
# Lay out units with the OpenROAD flow for IHP SG13G2
set -u -o pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
cd "$root"
units="${PNR_UNITS:-bul_capture_buffer bul_fft bul_search_datapath}"

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr: OpenROAD flow not found (FLOW_HOME)"
  exit 1
fi

# Run the flow to the final report, one unit at a time
status=0
for unit in $units; do
  work="$root/build/pnr/$unit"
  mkdir -p "$work"
  echo "pnr: $unit, log in $work/flow.log"
  start=$(date +%s)
  if ! make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$unit" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}" finish \
    >"$work/flow.log" 2>&1; then
    tail -n 30 "$work/flow.log"
    echo "pnr: $unit FAILED"
    status=1
    continue
  fi
  echo "pnr: $unit done in $(( ($(date +%s) - start) / 60 )) minutes"
done

# Summarize every unit and check the limits
python3 "$root/syn/pnr_report.py" --build "$root/build/pnr" $units || status=1
exit $status
