#!/usr/bin/env bash
# Usage: syn/place.sh WORK_DIR [FLOW_VARIABLE=VALUE ...]
# FILTER_SETS, NUM_AGENTS and NUM_TRACKERS among the flow variables set the slice size.
set -euo pipefail

work=${1:-build/place}
shift $(($# < 1 ? $# : 1))
root=$(cd "$(dirname "$0")/.." && pwd)

: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"

# Yosys abc can hang when TMPDIR is a long path.
export TMPDIR=/tmp

mkdir -p "$work"
cd "$work"

flow=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$root/syn/config.mk" "NUM_CORES=${NUM_CORES:-4}" LHN_PLACE_SLICE=1 "$@")
variant=$("${flow[@]}" --no-print-directory print-FLOW_VARIANT | sed -n 's/^FLOW_VARIANT: //p')
design=$("${flow[@]}" --no-print-directory print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: //p')
if [[ -z "$variant" || -z "$design" ]]; then
  echo "place.sh: flow variant or design unknown" >&2
  exit 1
fi
results=results/asap7/$design/$variant
reports=reports/asap7/$design/$variant

# SYNTHESIS TO GLOBAL PLACEMENT
# The report is written by the flow after global placement, so an old one is removed first.
echo "place.sh: $design, flow variant $variant, started $(date -u '+%Y-%m-%d %H:%M UTC')"
rm -f "$reports/3_place_slice.rpt"
flow_status=0
/usr/bin/time -v -o "place_${design}_$variant.time" "${flow[@]}" "$results/3_3_place_gp.odb" \
  > "place_${design}_$variant.log" 2>&1 || flow_status=$?
if [[ $flow_status != 0 ]]; then
  tail -n 30 "place_${design}_$variant.log"
  echo "place.sh: flow failed with status $flow_status"
fi

# RUN TIME AND MEMORY
if [[ -f "$reports/3_place_slice.rpt" ]]; then
  sed -n -e 's/^.*Elapsed (wall clock) time.*: /wall time /p' \
    -e 's/^.*Maximum resident set size (kbytes): /peak memory kB /p' \
    "place_${design}_$variant.time" >> "$reports/3_place_slice.rpt"
fi

# CHECKS
bash "$root/syn/place_check.sh" "$reports/3_place_slice.rpt" || exit 1
exit $flow_status
