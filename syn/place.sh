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

# SYNTHESIS TO PLACEMENT
# The flow writes a report after global placement (placed) and after its buffering
# and sizing step (resized). Old reports are removed first. The resized one is checked.
echo "place.sh: $design, flow variant $variant, started $(date -u '+%Y-%m-%d %H:%M UTC')"
flow_status=0
for step in placed:3_3_place_gp resized:3_4_place_resized; do
  stage=${step%%:*}
  report=$reports/3_place_slice_$stage.rpt
  rm -f "$report"
  /usr/bin/time -v -o "place_${design}_${variant}_$stage.time" \
    "${flow[@]}" LHN_PLACE_STAGE="$stage" "$results/${step#*:}.odb" \
    > "place_${design}_${variant}_$stage.log" 2>&1 || flow_status=$?
  if [[ $flow_status != 0 ]]; then
    tail -n 30 "place_${design}_${variant}_$stage.log"
    echo "place.sh: flow failed at $stage with status $flow_status"
    break
  fi

  # RUN TIME AND MEMORY OF THE STEP
  if [[ -f "$report" ]]; then
    sed -n -e 's/^.*Elapsed (wall clock) time.*: /wall time /p' \
      -e 's/^.*Maximum resident set size (kbytes): /peak memory kB /p' \
      "place_${design}_${variant}_$stage.time" >> "$report"
  fi
done

# CHECKS
if [[ -f "$reports/3_place_slice_placed.rpt" ]]; then
  echo "place.sh: after global placement (not checked)"
  cat "$reports/3_place_slice_placed.rpt"
  echo
fi
bash "$root/syn/place_check.sh" "$reports/3_place_slice_resized.rpt" || exit 1
exit $flow_status
