#!/usr/bin/env bash
# Usage: eqy.sh GOLD_ROOT GATE_ROOT FILE WORK_DIR [JOBS]
set -uo pipefail

[[ $# -ge 4 ]] || { echo "usage: eqy.sh GOLD_ROOT GATE_ROOT FILE WORK_DIR [JOBS]"; exit 2; }
gold=$(realpath "$1")
gate=$(realpath "$2")
file=$3
work=$(realpath -m "$4")
jobs=${5:-1}
top=$(basename "$file" .sv)

command -v eqy >/dev/null 2>&1 || { echo "eqy not found"; exit 1; }
command -v yosys >/dev/null 2>&1 || { echo "yosys not found"; exit 1; }
for tree in "$gold" "$gate"; do
  [[ -s $tree/rtl/lhn.f && -s $tree/$file ]] || { echo "no sources for $top in $tree"; exit 1; }
done
mkdir -p "$work"

sources() {
  sed -e 's://.*$::' -e '/^[[:space:]]*[-+]/d' -e '/^[[:space:]]*$/d' "$1/rtl/lhn.f" | sed "s:^:$1/:" | tr '\n' ' '
}

# The unit is read as synthesis reads a layout unit. Only the ports and the
# registers keep their names, so that eqy cuts the design at the registers. A
# cut at a named net inside the logic would hide the relations between the
# nets on either side of it, and a row whose change only drops a term that
# another term implies would then fail to prove.
design() {
  cat <<EOF
read_slang -D SYNTHESIS -D LHN_FAKERAM --compat=vcs --ignore-assertions --allow-toplevel-iface-ports $(sources "$1") --top $top $2
prep -top $top
memory_map
opt_clean
select -set state t:*dff* %co:+[Q] w:* %i
select -set keep @state i:* o:* %u %u
rename -hide w:* @keep %d
EOF
}

# SIZES
# The size of the unit's layout run and the full size. Parameters that the
# unit does not have are ignored. A passed proof keeps only its log.
sizes=(
  "layout:-G FILTER_SETS=256 -G NUM_AGENTS=8 -G NUM_TRACKERS=32"
  "full:-G FILTER_SETS=4096 -G NUM_AGENTS=32 -G NUM_TRACKERS=128"
)

status=0
for entry in "${sizes[@]}"; do
  name=${entry%%:*}
  params=${entry#*:}
  config=$work/$name.eqy
  {
    echo "[gold]"
    design "$gold" "$params"
    echo
    echo "[gate]"
    design "$gate" "$params"
    echo
    echo "[strategy sat]"
    echo "use sat"
    echo "depth 5"
  } >"$config"
  eqy -j "$jobs" -f -d "$work/$name" "$config" >"$work/$name.log" 2>&1
  rc=$?
  if ((rc == 0)) && grep -q "Successfully proved designs equivalent" "$work/$name.log" &&
    grep -q "DONE (PASS, rc=0)" "$work/$name.log"; then
    echo "eqy $top $name size: equivalent"
    rm -rf "${work:?}/$name"
  else
    echo "eqy $top $name size: not proved (exit $rc), see $work/$name.log"
    status=1
  fi
done
exit "$status"
