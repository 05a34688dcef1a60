#!/usr/bin/env bash
# Usage: syn/place_check.sh REPORT
set -uo pipefail

report=${1:?place report}
if [[ ! -f "$report" ]]; then
  echo "place_check: no report ($report)"
  echo "place_check: FAILED"
  exit 1
fi
cat "$report"

number='-?[0-9]+(\.[0-9]+)?'
keys=(design stage cells macros physical die utilization corner 'path start' 'path end' 'path units' 'path cells'
      'path delay' 'wall time' 'peak memory')
lines=('design [a-z_]+ [a-z0-9_]+' 'stage (placed|resized)' "cells [0-9]+ placed [0-9]+" "macros [0-9]+" "physical cells [0-9]+"
       "die $number x $number um" "utilization $number %" "corner WC setup $number" 'path start [^ ]+'
       'path end [^ ]+' 'path units [^ ].*' 'path cells [0-9]+'
       "path delay $number wire $number cell $number start $number ps" 'wall time [0-9:.]+'
       'peak memory kB [0-9]+')
status=0
while IFS= read -r line; do
  matched=0
  for pattern in "${lines[@]}"; do
    [[ "$line" =~ ^${pattern}$ ]] && matched=1
  done
  [[ $matched == 1 ]] || { echo "place_check: unparsed line: $line"; status=1; }
done < "$report"
for key in "${keys[@]}"; do
  [[ $(grep -c "^$key " "$report") == 1 ]] || { echo "place_check: no single line for $key"; status=1; }
done

setup=$(sed -n 's/^corner WC setup //p' "$report")
awk -v s="${setup:-x}" 'BEGIN { exit !(s ~ /^-?[0-9.]+$/ && s >= 0) }' || { echo "place_check: setup slack at WC ${setup:-missing} ps"; status=1; }
read -r cells placed < <(sed -n 's/^cells \([0-9]*\) placed \([0-9]*\)$/\1 \2/p' "$report")
[[ -n "${cells:-}" && "$cells" == "$placed" && "$cells" -gt 0 ]] || { echo "place_check: cells not all placed"; status=1; }

if [[ $status == 0 ]]; then
  echo "place_check: passed"
else
  echo "place_check: FAILED"
fi
exit $status
