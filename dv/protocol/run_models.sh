#!/usr/bin/env bash
# Builds and runs the rumur protocol models. Usage: run_models.sh BUILD_DIR [MODEL ...]
set -u

here="$(cd "$(dirname "$0")" && pwd)"
build="${1:-build/model}"
limit="${MODEL_TIME_LIMIT:-300}"
threads="${MODEL_THREADS:-0}"
mkdir -p "$build"
build="$(cd "$build" && pwd)"
shift $(($# > 0 ? 1 : 0))
only=" $* "

for tool in rumur cc timeout stdbuf; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL: $tool not found"
    exit 1
  fi
done

# name, source, then constant overrides
runs=(
  "msg_mesi        lhn_msg.m  MODE_MOESI=false MODE_DCT=false"
  "msg_mesi_dct    lhn_msg.m  MODE_MOESI=false MODE_DCT=true"
  "msg_moesi       lhn_msg.m  MODE_MOESI=true  MODE_DCT=false"
  "msg_moesi_dct   lhn_msg.m  MODE_MOESI=true  MODE_DCT=true"
  "pipe            lhn_pipe.m"
)

status=0
printf '%-16s %-8s %12s %14s %8s\n' model result states rules seconds
for run in "${runs[@]}"; do
  set -- $run
  name="$1"
  src="$here/$2"
  shift 2
  if [ "$only" != "  " ] && [[ $only != *" $name "* ]]; then continue; fi
  model="$build/$name.m"
  cp "$src" "$model"
  for setting in "$@"; do
    key="${setting%%=*}"
    value="${setting#*=}"
    sed -i "s/^  $key: [a-z0-9]*;/  $key: $value;/" "$model"
    if ! grep -q "^  $key: $value;" "$model"; then
      echo "FAIL: $name: constant $key not found"
      exit 1
    fi
  done

  if ! rumur --threads "$threads" --output "$build/$name.c" "$model" >"$build/$name.rumur.log" 2>&1 ||
     ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >"$build/$name.cc.log" 2>&1; then
    printf '%-16s %-8s\n' "$name" "BUILD"
    status=1
    continue
  fi

  start=$(date +%s)
  # line-buffered, so that a run cut off by the limit still shows its progress
  timeout "$limit" stdbuf -oL "$build/$name" >"$build/$name.log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  log="$build/$name.log"

  summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1)
  states=$(echo "$summary" | awk '{print $1}')
  rules=$(echo "$summary" | awk '{print $3}')
  # an unhit cover counts as an error in rumur, so split it out
  errors=$(grep -E '^[[:space:]]*[0-9]+ error\(s\) found' "$log" | awk '{print $1}')
  unhit=$(grep -c 'not hit' "$log")

  if [ $rc -eq 124 ]; then
    result="TIMEOUT"
  elif [ -z "$summary" ]; then
    result="NOSUMMARY"
  elif grep -q 'The following is the error trace' "$log" || [ "${errors:-0}" -gt "$unhit" ]; then
    result="ERROR"
  elif grep -q 'No error found' "$log" || [ "${errors:-0}" -eq "$unhit" ]; then
    result="PASS"
  else
    result="UNKNOWN"
  fi
  [ "$result" = "PASS" ] || status=1
  printf '%-16s %-8s %12s %14s %8s\n' "$name" "$result" "${states:--}" "${rules:--}" "$seconds"
  grep -E 'cover ".*" (hit|not hit)' "$log" | sed "s/^[[:space:]]*/  $name: /"
done

exit $status
