#!/usr/bin/env bash
set -u

ROOT=$(cd "$(dirname "$0")/.." && pwd)
BUILD=${1:-${LHN_BUILD_DIR:-$ROOT/build/test}}
mkdir -p "$BUILD" && BUILD=$(cd "$BUILD" && pwd)
JOBS=${LHN_JOBS:-$(nproc)}
TIMEOUT=${LHN_TEST_TIMEOUT:-600}
LIST=${LHN_TESTLIST:-$ROOT/dv/tests/cases/testlist}
KNOWN=$ROOT/dv/known_issues.txt

cd "$ROOT" || exit 2
mkdir -p "$BUILD/logs"

# BUILD
# One testbench per filter size and agent and tracker count, all built at once
# and shared by every test of that size. The tests are class methods (see lhn_tb.sv), so no process grows
# too large for gcc and the C++ is optimized.
# A build that runs at most two tests of the main list is compiled at -O0,
# because there the compile time of -O1 outweighs the run time it saves.
# LHN_TB_OPT sets the level of every build.
opt=${LHN_TB_OPT:--O1}

# The DFG pass numbers its temporaries across the whole design, so a change in
# one unit would renumber the C++ of all others. With -fno-dfg a mutant copy
# differs from the base build in one or two files.
# Verilator would join its C++ files into one group per build job. In the
# builds that a planted fault uses they are kept apart, which lets ccache hand
# the mutant copies every file that their RTL change leaves alone. The other
# builds join them into eight groups, which takes about half the compile time
# of 370 separate files.
groups=${LHN_OUTPUT_GROUPS:-}

# With LHN_COVERAGE=1 the RTL is built with line, branch and cover-statement
# points, and every test writes its own data file into the cov folder.
coverage=()
if [ "${LHN_COVERAGE:-0}" = 1 ]; then
  coverage=(--coverage-line --coverage-user dv/coverage.vlt)
  mkdir -p "$BUILD/cov"
fi

# RESULTS FILE
# results.txt names the sources it was run on (dv/source_digest.sh) and the
# outcome of every test. dv/coverage.sh and the planted-fault baseline read it,
# so it is removed first and written only once every test has been reported.
script_start=$SECONDS
rm -f "$BUILD/results.txt" "$BUILD/results.tmp"
digest=$(bash "$ROOT/dv/source_digest.sh" "$ROOT")

# CPU seconds (user and system) of the finished children of the calling shell.
# It must run in that shell itself, not in a command substitution, which would
# count the children of its own subshell.
cpu_seconds() {
  times >"$1"
  awk 'NR == 2 { split($1, user, /[ms]/); split($2, kernel, /[ms]/)
      printf "%.1f\n", 60 * (user[1] + kernel[1]) + user[2] + kernel[2] }' "$1"
}

# A build key is the filter size, with the agent and tracker counts appended
# when a test names counts other than the full-size 32 and 128.
# It is worked out in the shell alone, because it runs for every line of the
# main list in every call, planted-fault copies included.
build_key() {
  local sets="" agents="" trackers="" word words
  read -r -a words <<<"$*"
  for word in "${words[@]}"; do
    if [[ $word =~ ^\+sets=([0-9]*) ]]; then sets=${BASH_REMATCH[1]}; fi
    if [[ $word =~ ^\+agents=([0-9]*) ]]; then agents=${BASH_REMATCH[1]}; fi
    if [[ $word =~ ^\+trackers=([0-9]*) ]]; then trackers=${BASH_REMATCH[1]}; fi
  done
  agents=${agents:-32}
  trackers=${trackers:-128}
  if [ "$agents" = 32 ] && [ "$trackers" = 128 ]; then
    echo "$sets"
  else
    echo "${sets}_a${agents}_t${trackers}"
  fi
}

describe_key() {
  local key=$1
  local counts=${key#*_a}
  if [ "$key" = "${key%%_*}" ]; then
    echo "FILTER_SETS=$key"
  else
    echo "FILTER_SETS=${key%%_*}, NUM_AGENTS=${counts%_t*}, NUM_TRACKERS=${counts#*_t}"
  fi
}

# Build keys of the main list, one per test. The main list is counted for
# every list, so that a planted-fault copy compiles its build at the level of
# make test and finds its objects in the compiler cache.
main_keys=$(grep -v '^\s*#' "$ROOT/dv/tests/cases/testlist" | while read -r name args; do
  if [ -n "$name" ]; then build_key "$args"; fi
done)

# Keys of the top-level tests named in the planted-fault table
fault_keys() {
  local tests
  tests=$(awk -F'\t' '!/^#/ && NF >= 5 { print $5 }' "$ROOT/dv/mutants/table.tsv" | tr ',' '\n' | sort -u)
  grep -v '^\s*#' "$ROOT/dv/tests/cases/testlist" | while read -r name args; do
    if [ -n "$name" ] && echo "$tests" | grep -qx "$name"; then build_key "$args"; fi
  done | sort -u
}

# BUILD JOBS
# The builds share LHN_JOBS compile jobs, fewer when memory is short, because a
# gcc job on the large files of the ungrouped builds can take over 1 GB. Every
# build gets at least one job, and the ungrouped builds take the remainder.
# MAKEFLAGS is cleared for Verilator: under a parallel make it names the
# caller's job server, and Verilator then drops its own job flag and its make
# compiles one file at a time.
build_jobs_plan() {
  local count=0 budget=$JOBS memory_kb share extra key
  memory_kb=$(awk '/^MemAvailable:/ { print $2 }' /proc/meminfo 2>/dev/null)
  if [ -n "$memory_kb" ] && [ $((memory_kb / 1536000)) -lt "$budget" ]; then
    budget=$((memory_kb / 1536000))
  fi
  for key in $keys; do count=$((count + 1)); done
  share=$((budget / count))
  extra=$((budget % count))
  [ "$share" -ge 1 ] || { share=1; extra=0; }
  for key in $(echo "$ungrouped" | grep -xF "$keys") $(echo "$keys" | grep -vxF "$ungrouped"); do
    if [ "$extra" -gt 0 ]; then
      echo "$key $((share + 1))"
      extra=$((extra - 1))
    else
      echo "$key $share"
    fi
  done
}

# The C++ level of a build key
key_level() {
  if [ -z "${LHN_TB_OPT:-}" ] && [ "$(echo "$main_keys" | grep -cxF "$1")" -le 2 ]; then
    echo -O0
  else
    echo "$opt"
  fi
}

build_one() {
  local key=$1
  local jobs=$2
  local sets=${key%%_*}
  local key_groups=$groups
  if [ -z "$key_groups" ]; then
    key_groups=8
    if echo "$ungrouped" | grep -qx "$key"; then key_groups=0; fi
  fi
  local defines=(-DLHN_FILTER_SETS="$sets")
  local start=$SECONDS
  local key_opt
  key_opt=$(key_level "$key")
  if [ "$key" != "$sets" ]; then
    local counts=${key#*_a}
    defines+=(-DLHN_NUM_AGENTS="${counts%_t*}" -DLHN_NUM_TRACKERS="${counts#*_t}")
  fi
  mkdir -p "$BUILD/sets$key"
  env -u MAKEFLAGS verilator --binary --timing --assert -O2 -fno-dfg --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    --output-split 3000 --output-split-cfuncs 3000 --output-groups "$key_groups" \
    -MAKEFLAGS "OPT_FAST=$key_opt OPT_SLOW=-O0" \
    --top-module lhn_tb "${defines[@]}" "${coverage[@]}" \
    --Mdir "$BUILD/sets$key" -o lhn_tb -j "$jobs" \
    -f rtl/lhn.f -f rtl/lhn_chk.f -f dv/tb.f >"$BUILD/logs/build_$key.log" 2>&1
  echo $? >"$BUILD/logs/build_$key.rc"
  echo $((SECONDS - start)) >"$BUILD/logs/build_$key.seconds"
  cpu_seconds "$BUILD/logs/build_$key.times" >"$BUILD/logs/build_$key.cpu"
}

keys=$(grep -v '^\s*#' "$LIST" | while read -r name args; do
  [ -n "$name" ] && build_key "$args"
done | sort -u)
ungrouped=$(fault_keys)
while read -r key jobs; do
  echo "building testbench with $(describe_key "$key"), $jobs compile jobs, C++ at $(key_level "$key")"
  build_one "$key" "$jobs" &
done < <(build_jobs_plan)
wait
for key in $keys; do
  if [ "$(cat "$BUILD/logs/build_$key.rc")" != 0 ]; then
    tail -40 "$BUILD/logs/build_$key.log"
    echo "build with $(describe_key "$key") failed"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# RUN
# Every test starts from random initial state. Verilator gives each variable
# without an initializer, flops and RAM contents included, a random value
# drawn from the test's seed (+verilator+rand+reset+2 on a build with
# --x-initial unique), so a flop or RAM word read before reset or a write
# does not read as zero.
run_one() {
  local name=$1
  shift
  local key
  key=$(build_key "$*")
  local seed
  seed=$(echo "$*" | grep -o '+seed=[0-9]*' | cut -d= -f2)
  local log="$BUILD/logs/$name.log"
  local start cov_file=()
  [ ${#coverage[@]} -eq 0 ] || cov_file=(+verilator+coverage+file+"$BUILD/cov/$name.dat")
  rm -f "$BUILD/cov/$name.dat"
  cpu_seconds "$log.times" >"$log.cpu"
  start=$(date +%s.%N)
  timeout "$TIMEOUT" "$BUILD/sets$key/lhn_tb" +name="$name" +verilator+seed+"${seed:-1}" +verilator+rand+reset+2 \
    "${cov_file[@]}" "$@" \
    > "$log" 2>&1
  echo $? > "$log.rc"
  echo "$start $(date +%s.%N)" | awk '{ printf "%.1f\n", $2 - $1 }' >"$log.seconds"
  local before
  before=$(cat "$log.cpu")
  cpu_seconds "$log.times" >"$log.cpu"
  awk -v before="$before" '{ printf "%.1f\n", $1 - before }' "$log.cpu" >"$log.cpu.tmp" && mv "$log.cpu.tmp" "$log.cpu"
}

run_start=$SECONDS
running=0
while read -r name args; do
  case "$name" in '' | '#'*) continue ;; esac
  run_one "$name" $args &
  running=$((running + 1))
  if [ "$running" -ge "$JOBS" ]; then
    wait -n
    running=$((running - 1))
  fi
done < "$LIST"
wait
run_seconds=$((SECONDS - run_start))

# REPORT
passed=0
failed=0
known=0
while read -r name args; do
  case "$name" in '' | '#'*) continue ;; esac
  log="$BUILD/logs/$name.log"
  rc=$(cat "$log.rc" 2>/dev/null || echo 99)
  if [ "$rc" = 0 ] && grep -qx "TEST $name PASS" "$log" && ! grep -q "TEST $name FAIL" "$log" &&
      ! grep -q '^%Error' "$log"; then
    result="PASS"
  elif [ "$rc" = 124 ]; then
    result="FAIL time-out after ${TIMEOUT}s"
  else
    result=$(grep -m1 "^TEST $name FAIL" "$log" | cut -d" " -f4- || true)
    [ -n "$result" ] || result="no result line (exit code $rc): $(grep -m1 '%Error' "$log" || true)"
    result="FAIL $result"
  fi
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
    outcome=PASS
    echo "PASS  $name"
    if grep -q "^$name\s" "$KNOWN" 2>/dev/null; then
      echo "      $name passes but is listed in dv/known_issues.txt"
    fi
  elif grep -q "^$name\s" "$KNOWN" 2>/dev/null; then
    known=$((known + 1))
    outcome=KNOWN
    echo "KNOWN $name: ${result#FAIL }"
  else
    failed=$((failed + 1))
    outcome=FAIL
    echo "FAIL  $name: ${result#FAIL }"
  fi
  echo "$outcome $name" >>"$BUILD/results.tmp"
  grep -E '^(snoop latency|read bandwidth|fairness|retries|dma throughput|dma stream stress):' "$log" | sed 's/^/      /'
done < "$LIST"

# COVER POINTS OF THE RANDOM TESTS
random_logs=$(grep -v '^\s*#' "$LIST" | awk '$1 ~ /^random_/ { print $1 }' | sed "s#.*#$BUILD/logs/&.log#")
if [ -n "$random_logs" ]; then
  echo "home model cover points over the random tests (hits):"
  # shellcheck disable=SC2086
  cat $random_logs 2>/dev/null | awk '/^LHN-HOME cover [^:]/ {
      name = substr($0, 16, 44); sub(/ +$/, "", name)
      if (!(name in hits)) order[n++] = name
      hits[name] += $NF
    }
    END {
      if (n == 0) print "      none printed"
      for (i = 0; i < n; i++) printf "      %-44s %s\n", order[i], hits[order[i]] ? hits[order[i]] : "not hit"
    }'
fi

# TIMES
# Wall time depends on the load, so every build and test also gives its CPU
# time (user and system), and times.txt lists the tests by CPU time.
build_cpu=0
for key in $keys; do
  cpu=$(cat "$BUILD/logs/build_$key.cpu")
  echo "build with $(describe_key "$key"): $(cat "$BUILD/logs/build_$key.seconds") s, $cpu CPU s"
  build_cpu=$(awk -v sum="$build_cpu" -v add="$cpu" 'BEGIN { print sum + add }')
done
grep -v '^\s*#' "$LIST" | awk '$1 != "" { print $1 }' | while read -r name; do
  echo "$name $(cat "$BUILD/logs/$name.log.cpu" 2>/dev/null || echo 0) $(cat "$BUILD/logs/$name.log.seconds" 2>/dev/null || echo 0)"
done | sort -k2,2 -g -r >"$BUILD/logs/times.txt"
awk -v jobs="$JOBS" '{ cpu += $2; wall += $3; if (NR == 1) { longest = $2; name = $1 } }
  END { printf "test run time: %.0f CPU s and %.0f s summed over %d tests, longest %.0f CPU s (%s), %d at a time\n",
    cpu, wall, NR, longest, name, jobs }' "$BUILD/logs/times.txt"
echo "test run wall time: $run_seconds s"
echo "top-level tests wall time: $((SECONDS - script_start)) s"
awk -v build="$build_cpu" '{ run += $2 }
  END { printf "top-level tests CPU time: %.0f s in testbench builds, %.0f s in test runs\n", build, run }' \
  "$BUILD/logs/times.txt"

{
  echo "sources $digest"
  echo "coverage ${LHN_COVERAGE:-0}"
  cat "$BUILD/results.tmp"
} >"$BUILD/results.txt"
rm -f "$BUILD/results.tmp"

echo "$passed passed, $failed failed, $known known failures"
[ "$failed" -eq 0 ]
