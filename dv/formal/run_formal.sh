#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")"
[[ $# -ge 1 ]] || { echo "usage: run_formal.sh BUILD_DIR [GROUP ...]"; exit 2; }
build=$(realpath -m "$1")
shift
mkdir -p "$build"
jobs=${LHN_JOBS:-$(nproc)}
time_limit=${LHN_FORMAL_TIMEOUT:-1800}

for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla; do
  command -v "$tool" >/dev/null 2>&1 || { echo "FORMAL FAIL: $tool not found"; exit 1; }
done

# PROOF LIST: one line per task of every .sby
runs=()
for file in *.sby; do
  group=${file%.sby}
  if (($# > 0)) && [[ " $* " != *" $group "* ]]; then continue; fi
  tasks=$(sby --dumptasks "$file")
  if [[ -z $tasks ]]; then
    runs+=("$group|$file|")
  else
    for task in $tasks; do runs+=("$group|$file|$task"); done
  fi
done
((${#runs[@]})) || { echo "FORMAL FAIL: no proof selected"; exit 1; }

# ONE PROOF
# The result line gives the status, the engine and the depth from the .sby,
# and the wall time. Anything but PASS fails, an undecided proof included.
proof_name() {
  if [[ -n $2 ]]; then echo "$1_$2"; else echo "$1"; fi
}

run_one() {
  local group=$1 file=$2 task=$3 name
  name=$(proof_name "$group" "$task")
  local dir=$build/$name start=$SECONDS status engine mode depth kind
  timeout "$time_limit" sby -f -d "$dir" "$file" $task >"$build/$name.log" 2>&1
  status=$(awk 'NR == 1 {print $1}' "$dir/status" 2>/dev/null)
  [[ -n $status ]] || status=ERROR
  grep -q 'DONE (PASS' "$build/$name.log" || [[ $status != PASS ]] || status=ERROR
  engine=$(sby --dumpcfg "$file" $task | awk '/^\[engines\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1 " " $2; exit}')
  mode=$(sby --dumpcfg "$file" $task | awk '/^mode / {print $2}')
  depth=$(sby --dumpcfg "$file" $task | awk '/^depth / {print $2}')
  if [[ $mode == bmc ]]; then
    kind="bounded, depth ${depth:-20}"
  elif [[ $engine == "abc pdr" ]]; then
    kind="unbounded (pdr)"
  else
    kind="unbounded (k-induction, k ${depth:-20})"
  fi
  printf 'PROOF %-28s %-6s %-15s %-34s %5d s\n' "$name" "$status" "$engine" "$kind" $((SECONDS - start))
}

# RUN, JOBS AT A TIME
running=0
for entry in "${runs[@]}"; do
  IFS='|' read -r group file task <<<"$entry"
  run_one "$group" "$file" "$task" >"$build/$(proof_name "$group" "$task").result" &
  running=$((running + 1))
  if ((running >= jobs)); then
    wait -n
    running=$((running - 1))
  fi
done
wait

# SUMMARY
failed=0
for entry in "${runs[@]}"; do
  IFS='|' read -r group file task <<<"$entry"
  name=$(proof_name "$group" "$task")
  if [[ -s $build/$name.result ]]; then
    cat "$build/$name.result"
    grep -q ' PASS ' "$build/$name.result" || failed=1
  else
    echo "PROOF $name ERROR no result"
    failed=1
  fi
done
if ((failed)); then
  echo "FORMAL FAIL (logs in $build)"
  exit 1
fi
echo "FORMAL PASS ${#runs[@]} proofs"
