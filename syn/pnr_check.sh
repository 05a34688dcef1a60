#!/usr/bin/env bash
# Usage: syn/pnr_check.sh REPORTS_DIR
set -uo pipefail

reports=${1:?reports folder}
status=0
fail() {
  echo "pnr_check: $*"
  status=1
}

# ROUTER DRC
drc=$reports/5_route_drc.rpt
if [[ ! -f "$drc" ]]; then
  fail "no router DRC report ($drc)"
else
  violations=$(grep -c 'violation type' "$drc")
  echo "router DRC violations: $violations"
  [[ "$violations" == 0 ]] || fail "$violations router DRC violations"
fi

# ROUTING AND SLACK
corners=$reports/6_corners.rpt
if [[ ! -f "$corners" ]]; then
  fail "no corner report ($corners)"
else
  routed=$(sed -n 's/^routed \([01]\)$/\1/p' "$corners")
  echo "every net routed: ${routed:-unknown}"
  [[ "$routed" == 1 ]] || fail "unrouted nets or no routing line"

  for corner in WC BC; do
    line=$(grep "^corner $corner " "$corners")
    setup=$(sed -n 's/^corner [A-Z]* setup \(-\{0,1\}[0-9.]*\) hold .*$/\1/p' <<< "$line")
    hold=$(sed -n 's/^.* hold \(-\{0,1\}[0-9.]*\)$/\1/p' <<< "$line")
    if [[ -z "$setup" || -z "$hold" ]]; then
      fail "corner $corner: no slack line"
      continue
    fi
    echo "corner $corner: worst setup slack $setup ps, worst hold slack $hold ps"
    awk -v s="$setup" 'BEGIN { exit !(s < 0) }' && fail "corner $corner: negative setup slack $setup ps"
    awk -v h="$hold" 'BEGIN { exit !(h < 0) }' && fail "corner $corner: negative hold slack $hold ps"
  done
fi

if [[ $status == 0 ]]; then
  echo "pnr_check: passed"
else
  echo "pnr_check: FAILED"
fi
exit $status
