#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)

usage() {
  echo "usage: run.sh [-j JOBS] [-b TEST_BUILD] BUILD_DIR [ID ...]"
  exit 2
}

jobs=$(nproc)
reuse=
while getopts "j:b:" option; do
  case $option in
    j) jobs=$OPTARG ;;
    b) reuse=$(realpath -m "$OPTARG") ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[[ $# -ge 1 ]] || usage
[[ $jobs =~ ^[1-9][0-9]*$ ]] || usage
build=$(realpath -m "$1")
shift
table=dv/mutants/table.tsv
waivers=dv/mutants/waivers.tsv
equivalents=dv/mutants/equivalent.tsv
[[ -s $table ]] || { echo "mutant table missing or empty"; exit 1; }
mkdir -p "$build"

# TEST RUNNER
# Unit tests go through the unit runner, the others through the top-level list.
# A kill needs a failure reported by the testbench itself: its own checks, an
# assertion or its cycle watchdog. A build error, a wall-clock time-out or a
# crash without such a report is not a kill.
# The copies are built with coverage points like the builds of make test, so
# that ccache holds every object that a change leaves alone.
# A copy runs the tests of its row one at a time, in the order of the table, and
# the first one that fails kills the row. The tests after it are not run, and
# the report names them. The baseline (mode all) runs its tests as one list.
run_test() {
  local tree=$1 test_name=$2 out=$3 mode=${4:-row}
  if [[ $test_name == unit_* ]]; then
    (cd "$tree" && LHN_COVERAGE=1 LHN_JOBS=1 bash dv/unit/run_unit.sh "$tree/build" "$test_name") >"$out" 2>&1
    if grep -q "^BUILD FAILED" "$out"; then
      echo "build-error"
    elif grep -q "^TEST $test_name PASS" "$out"; then
      echo "pass"
    elif grep -q "^TEST $test_name TIMEOUT" "$out"; then
      echo "timeout"
    elif grep -qE '^(FAIL|ERROR)|[[:space:]]ERROR |Assertion failed|%Fatal|\$fatal|watchdog' \
      "$tree/build/$test_name/run.log" 2>/dev/null; then
      echo "fail"
    else
      echo "crash"
    fi
  else
    # Top-level rows may name several tests, separated by commas.
    local names one
    IFS=',' read -r -a names <<<"$test_name"
    if [[ $mode == row ]]; then
      run_row_tests "$tree" "$out" "${names[@]}"
      return
    fi
    : >"$tree/testlist.one"
    for one in "${names[@]}"; do
      grep -E "^$one[[:space:]]" "$tree/dv/tests/cases/testlist" >>"$tree/testlist.one"
    done
    if (($(wc -l <"$tree/testlist.one") != ${#names[@]})); then
      echo "no-test"
      return
    fi
    (cd "$tree" && LHN_COVERAGE=1 LHN_JOBS=1 LHN_TESTLIST="$tree/testlist.one" bash dv/run_tests.sh "$tree/build") \
      >"$out" 2>&1
    if grep -q "^build with FILTER_SETS=.* failed" "$out"; then
      echo "build-error"
      return
    fi
    for one in "${names[@]}"; do
      if grep -qE "^TEST $one FAIL|Assertion failed|watchdog" "$tree/build/logs/$one.log" 2>/dev/null; then
        echo "fail"
        return
      fi
    done
    for one in "${names[@]}"; do
      if grep -q "^FAIL  $one: time-out" "$out"; then
        echo "timeout"
        return
      fi
      if ! grep -q "^PASS  $one$" "$out"; then
        echo "crash"
        return
      fi
    done
    echo "pass"
  fi
}

# The top-level tests of one row, one at a time. A time-out or a crash of one
# test is no kill, so the next test still runs, and the first such outcome is
# reported when no later test fails.
run_row_tests() {
  local tree=$1 out=$2 index one other=
  shift 2
  local names=("$@")
  for one in "${names[@]}"; do
    if ! grep -qE "^$one[[:space:]]" "$tree/dv/tests/cases/testlist"; then
      echo "no-test"
      return
    fi
  done
  : >"$out"
  rm -f "$tree/killed-by.txt" "$tree/not-run.txt"
  for index in "${!names[@]}"; do
    one=${names[index]}
    grep -E "^$one[[:space:]]" "$tree/dv/tests/cases/testlist" >"$tree/testlist.one"
    (cd "$tree" && LHN_COVERAGE=1 LHN_JOBS=1 LHN_TESTLIST="$tree/testlist.one" bash dv/run_tests.sh "$tree/build") \
      >>"$out" 2>&1
    if grep -q "^build with FILTER_SETS=.* failed" "$out"; then
      echo "build-error"
      return
    fi
    if grep -qE "^TEST $one FAIL|Assertion failed|watchdog" "$tree/build/logs/$one.log" 2>/dev/null; then
      echo "$one" >"$tree/killed-by.txt"
      echo "${names[@]:index+1}" >"$tree/not-run.txt"
      echo "fail"
      return
    fi
    if [[ -z $other ]] && grep -q "^FAIL  $one: time-out" "$out"; then
      other=timeout
    elif [[ -z $other ]] && ! grep -q "^PASS  $one$" "$out"; then
      other=crash
    fi
  done
  echo "${other:-pass}"
}

# CPU seconds (user and system) of the finished children of the calling shell.
# It must run in that shell itself, not in a command substitution.
cpu_seconds() {
  times >"$1"
  awk 'NR == 2 { split($1, user, /[ms]/); split($2, kernel, /[ms]/)
      printf "%.1f\n", 60 * (user[1] + kernel[1]) + user[2] + kernel[2] }' "$1"
}

# The build and run CPU seconds that the test runner printed into LOG
runner_cpu() {
  awk '/^(unit|top-level) tests CPU time: / { build += $5; run += $10 }
    END { printf "build %.1f run %.1f\n", build, run }' "$1"
}

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$1"/
}

# The row's line must occur exactly once in its file.
apply_row() {
  python3 - "$1" "$2" "$3" <<'PY'
import sys
path, old, new = sys.argv[1:4]
lines = open(path).read().split('\n')
hits = [i for i, line in enumerate(lines) if line == old]
if len(hits) != 1:
    sys.exit(1)
lines[hits[0]] = new
open(path, 'w').write('\n'.join(lines))
PY
}

# ONE MUTANT
run_mutant() {
  local id=$1 file=$2 old=$3 new=$4 test_name=$5
  local copy=$build/$id outcome start=$SECONDS

  copy_tree "$copy"
  if ! apply_row "$copy/$file" "$old" "$new"; then
    printf '%s\tline-gone\t%s\n' "$id" "$test_name" >"$copy/outcome"
    return
  fi

  outcome=$(run_test "$copy" "$test_name" "$copy/run.log")
  case $outcome in
    fail) outcome=killed ;;
    pass) outcome=survived ;;
  esac
  printf '%s\t%s\t%s\n' "$id" "$outcome" "$test_name" >"$copy/outcome"
  echo $((SECONDS - start)) >"$copy/seconds"
  cpu_seconds "$copy/times.txt" >"$copy/total.cpu"
  echo "$(runner_cpu "$copy/run.log") total $(cat "$copy/total.cpu")" >"$copy/cpu"

  if [[ -s $copy/killed-by.txt ]]; then
    mv "$copy/killed-by.txt" "$copy/killed-by"
    mv "$copy/not-run.txt" "$copy/not-run"
  fi

  # Each copy's testbench takes some hundred megabytes. Only the logs are kept.
  if [[ -d $copy/build ]]; then
    mkdir -p "$copy/logs"
    find "$copy/build" -name '*.log' -exec cp {} "$copy/logs/" \;
    rm -rf "$copy/build"
  fi
}

# PROVED EQUIVALENT
# A row in the table of proved equivalents runs no test. It is equivalent only
# when eqy proves its copy equal to the design in this run, at both sizes.
# A failed or undecided proof, a crash or a missing tool leaves it not decided.
prove_mutant() {
  local id=$1 file=$2 old=$3 new=$4 test_name=$5
  local copy=$build/$id outcome start=$SECONDS

  copy_tree "$copy"
  if ! apply_row "$copy/$file" "$old" "$new"; then
    printf '%s\tline-gone\t%s\n' "$id" "$test_name" >"$copy/outcome"
    return
  fi

  if bash dv/mutants/eqy.sh "$root" "$copy" "$file" "$copy/eqy" >"$copy/eqy.log" 2>&1; then
    outcome=equivalent
  else
    outcome=eqy-failed
  fi
  printf '%s\t%s\t%s\n' "$id" "$outcome" "$test_name" >"$copy/outcome"
  echo $((SECONDS - start)) >"$copy/seconds"
}

# SELECTED ROWS
ids=()
declare -A row_file row_old row_new row_test
while IFS=$'\t' read -r id file old new test_name _; do
  [[ -z $id || $id == \#* ]] && continue
  if (($# > 0)) && [[ " $* " != *" $id "* ]]; then continue; fi
  ids+=("$id")
  row_file[$id]=$file
  row_old[$id]=$old
  row_new[$id]=$new
  row_test[$id]=$test_name
done <"$table"
((${#ids[@]} > 0)) || { echo "no rows selected"; exit 1; }

# BASELINE AND MUTANTS, JOBS AT A TIME
# Every named test must also pass on the unmutated RTL, or a failure says
# nothing. With -b, a test that passed in the make test run under TEST_BUILD
# (unit and test folders) needs no second run, provided that run was
# instrumented and its sources are the ones here. The other baseline runs share
# the pool with the mutants and are checked before any result is reported.
# Their top-level tests run as one list so that they share one build per
# filter size.
digest=$(bash dv/source_digest.sh .)
passed_before() {
  local results=$reuse/test/results.txt
  [[ $1 == unit_* ]] && results=$reuse/unit/results.txt
  [[ -n $reuse && -s $results ]] && grep -qx "sources $digest" "$results" && grep -qx "coverage 1" "$results" &&
    grep -qx "PASS $1" "$results"
}

# The tests of a proved row are not run, so they need no baseline.
proved() {
  grep -q "^$1	" "$equivalents" 2>/dev/null
}

mapfile -t tests < <(for id in "${ids[@]}"; do
  proved "$id" || echo "${row_test[$id]}"
done | tr ',' '\n' | sort -u)
base_units=()
base_top=()
reused=()
for test_name in "${tests[@]}"; do
  if passed_before "$test_name"; then
    reused+=("$test_name")
  elif [[ $test_name == unit_* ]]; then
    base_units+=("$test_name")
  else
    base_top+=("$test_name")
  fi
done
copy_tree "$build/base"
running=0
throttle() {
  running=$((running + 1))
  if ((running >= jobs)); then
    wait -n
    running=$((running - 1))
  fi
}

for test_name in "${base_units[@]}"; do
  run_test "$build/base" "$test_name" "$build/base/$test_name.log" >"$build/base/$test_name.result" &
  throttle
done
if ((${#base_top[@]})); then
  top_list=$(IFS=','; echo "${base_top[*]}")
  run_test "$build/base" "$top_list" "$build/base/top.log" all >"$build/base/top.result" &
  throttle
fi

# Rows with unit tests go first. Rows with top-level tests wait for the
# baseline's testbench builds, so that ccache holds every file a mutant copy
# leaves unchanged and each copy recompiles only the files its change touches.
base_built() {
  local sizes built
  [[ -s $build/base/top.result ]] && return 0
  sizes=$(grep -c '^building testbench' "$build/base/top.log" 2>/dev/null)
  built=$(find "$build/base/build/logs" -name 'build_*.rc' 2>/dev/null | wc -l)
  ((${sizes:-0} > 0 && built == sizes))
}

for pass in unit top; do
  if [[ $pass == top && -n ${top_list:-} ]]; then
    until base_built; do sleep 5; done
  fi
  for id in "${ids[@]}"; do
    if [[ ${row_test[$id]} == unit_* ]]; then row_pass=unit; else row_pass=top; fi
    [[ $row_pass == "$pass" ]] || continue
    if grep -q "^$id	" "$waivers" 2>/dev/null; then
      printf '%s\twaived\t%s\n' "$id" "${row_test[$id]}" >"$build/$id.waived"
      continue
    fi
    if proved "$id"; then
      prove_mutant "$id" "${row_file[$id]}" "${row_old[$id]}" "${row_new[$id]}" "${row_test[$id]}" &
      throttle
      continue
    fi
    run_mutant "$id" "${row_file[$id]}" "${row_old[$id]}" "${row_new[$id]}" "${row_test[$id]}" &
    throttle
  done
done
wait

baseline_ok=1
if ((${#reused[@]})); then
  echo "baseline from the make test run in $reuse: ${reused[*]} passed"
fi
for test_name in "${base_units[@]}"; do
  result=$(cat "$build/base/$test_name.result")
  echo "baseline $test_name: $result"
  [[ $result == pass ]] || baseline_ok=0
done
if ((${#base_top[@]})); then
  result=$(cat "$build/base/top.result")
  echo "baseline top-level tests ($top_list): $result"
  [[ $result == pass ]] || baseline_ok=0
fi
((baseline_ok)) || { echo "baseline failed, mutant results are not valid"; exit 1; }

# REPORT
results=$build/results.tsv
: >"$results"
for id in "${ids[@]}"; do
  if [[ -f $build/$id.waived ]]; then
    cat "$build/$id.waived" >>"$results"
    rm -f "$build/$id.waived"
  elif [[ -f $build/$id/outcome ]]; then
    cat "$build/$id/outcome" >>"$results"
  else
    printf '%s\tno-result\t%s\n' "$id" "${row_test[$id]}" >>"$results"
  fi
done

while IFS=$'\t' read -r id outcome test_name; do
  seconds=$(cat "$build/$id/seconds" 2>/dev/null || echo 0)
  case $outcome in
    killed)
      if [[ -s $build/$id/killed-by ]]; then
        not_run=$(cat "$build/$id/not-run")
        echo "$id killed by $(cat "$build/$id/killed-by") ($seconds s)${not_run:+, not run: ${not_run// /, }}"
      else
        echo "$id killed by $test_name ($seconds s)"
      fi
      ;;
    survived) echo "$id SURVIVED $test_name ($seconds s)" ;;
    waived) echo "$id waived" ;;
    equivalent) echo "$id equivalent, proved by eqy ($seconds s)" ;;
    eqy-failed) echo "$id not decided (eqy proof failed), see $build/$id/eqy.log" ;;
    *) echo "$id not decided ($outcome, not a kill), see $build/$id/run.log" ;;
  esac
done <"$results"

killed=$(grep -c '	killed	' "$results")
survived=$(grep -c '	survived	' "$results")
waived=$(grep -c '	waived	' "$results")
equivalent=$(grep -c '	equivalent	' "$results")
other=$((${#ids[@]} - killed - survived - waived - equivalent))
echo "mutants: $killed killed, $survived survived, $waived waived, $equivalent equivalent, $other not decided"

# CPU TIME
# The copies' builds and test runs as their runners report them, and the
# whole of each copy (tree copy and runner included), then the baseline runs.
for id in "${ids[@]}"; do
  cat "$build/$id/cpu" 2>/dev/null
done | awk '{ build += $2; run += $4; total += $6; count++ }
  END { printf "mutant copies CPU time: %.0f s in builds, %.0f s in test runs, %.0f s in all over %d copies\n",
    build, run, total, count }'
cat "$build"/base/*.log 2>/dev/null | awk '/^(unit|top-level) tests CPU time: / { build += $5; run += $10 }
  END { printf "baseline runs CPU time: %.0f s in builds, %.0f s in test runs\n", build, run }'
((survived == 0 && other == 0))
