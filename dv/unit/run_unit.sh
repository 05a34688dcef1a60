#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../.."
[[ $# -ge 1 ]] || { echo "usage: run_unit.sh BUILD_DIR [TEST ...]"; exit 2; }
build=$(realpath -m "$1")
shift
mkdir -p "$build"
jobs=${LHN_JOBS:-$(nproc)}
time_limit=${LHN_UNIT_TIMEOUT:-600}
start=$SECONDS

# results.txt (see dv/run_tests.sh) is written once every bench has reported.
rm -f "$build/results.txt"
digest=$(bash dv/source_digest.sh .)

common=$(echo rtl/common/lhn_pkg.sv rtl/common/lhn_*_if.sv rtl/common/lhn_fifo.sv rtl/common/lhn_rr_arb.sv \
  rtl/common/lhn_secded_enc.sv rtl/common/lhn_secded_dec.sv rtl/common/lhn_ram_1p.sv rtl/common/lhn_ram_1r1w.sv \
  rtl/common/*_chk.sv rtl/common/*_bind.sv)

# UNIT TESTS: name, top module, sources, run arguments, C++ optimization
# The hazard bench runs for minutes at -O0, so its build is optimized.
tests=(
  "unit_set_index|lhn_set_index_tb|rtl/common/lhn_pkg.sv dv/unit/setindex/lhn_set_index_tb.sv|"
  "unit_hazard|tb_hazard|$(tr '\n' ' ' <dv/unit/hazard/tb_hazard.f)|+seed=1|-O1"
  "unit_ingress|tb_ingress|$(tr '\n' ' ' <dv/unit/ingress/tb_ingress.f)|+seed=1"
  "unit_ingress_8|tb_ingress|$(tr '\n' ' ' <dv/unit/ingress/tb_ingress.f) -GNUM_AGENTS=8|+seed=2"
  "unit_filter|lhn_filter_tb|$common $(echo rtl/filter/*.sv) rtl/maint/lhn_walk_select.sv dv/unit/filter/lhn_filter_tb.sv|+seed=1"
  "unit_filter_256|lhn_filter_tb|$common $(echo rtl/filter/*.sv) rtl/maint/lhn_walk_select.sv dv/unit/filter/lhn_filter_tb.sv -GFILTER_SETS=256|+seed=2"
  "unit_snoop|tb_snoop|$common $(echo rtl/snoop/*.sv) dv/unit/snoop/tb_snoop.sv|+seed=1"
  "unit_databuf|tb_databuf|$common $(echo rtl/atomic/lhn_atomic*.sv rtl/databuf/*.sv) dv/model/lhn_atomic_ref.c dv/model/lhn_model.c dv/model/lhn_home.c dv/model/lhn_dma.c dv/model/lhn_maint.c dv/unit/databuf/tb_databuf.sv|+seed=1"
  "unit_mempath|tb_mempath|$common $(echo rtl/atomic/lhn_atomic*.sv rtl/databuf/*.sv rtl/memport/*.sv) dv/unit/databuf/tb_mempath.sv|+seed=1"
  "unit_databuf_dma|tb_databuf_dma|$common $(echo rtl/atomic/lhn_atomic*.sv rtl/databuf/*.sv) dv/unit/databuf/tb_databuf_dma.sv|+seed=1"
  "unit_regs|tb_regs|$common $(echo rtl/regs/*.sv) dv/unit/regs/tb_regs.sv|+seed=1"
  "unit_ioport|tb_ioport|$common $(echo rtl/ioport/lhn_ioport_pkg.sv rtl/ioport/lhn_ioport_order.sv rtl/ioport/lhn_ioport_wr.sv rtl/ioport/lhn_ioport_rd.sv rtl/ioport/lhn_ioport.sv rtl/ioport/lhn_ioport_chk.sv rtl/ioport/lhn_ioport_bind.sv) dv/unit/ioport/tb_ioport.sv|+seed=1"
  "unit_walkpath|tb_walkpath|$common rtl/tracker/lhn_tracker_pkg.sv rtl/maint/lhn_walk_select.sv rtl/tracker/lhn_tracker_walk.sv dv/unit/walkpath/tb_walkpath.sv|+seed=1"
  "unit_walkpath_256|tb_walkpath|$common rtl/tracker/lhn_tracker_pkg.sv rtl/maint/lhn_walk_select.sv rtl/tracker/lhn_tracker_walk.sv dv/unit/walkpath/tb_walkpath.sv -GFILTER_SETS=256 -GNUM_AGENTS=24|+seed=2"
  "unit_walker|tb_walker|$common rtl/maint/lhn_walker.sv rtl/maint/lhn_walker_chk.sv rtl/maint/lhn_walker_bind.sv dv/unit/walker/tb_walker.sv|+seed=1"
  "unit_atomic|tb_atomic|$common $(echo rtl/atomic/*.sv) dv/model/lhn_atomic_ref.c dv/model/lhn_model.c dv/model/lhn_home.c dv/model/lhn_dma.c dv/model/lhn_maint.c dv/unit/atomic/tb_atomic.sv|+seed=1"
)

# With LHN_COVERAGE=1 every bench is built with coverage points and writes
# coverage.dat into its folder.
coverage=()
[[ ${LHN_COVERAGE:-0} == 1 ]] && coverage=(--coverage-line --coverage-user dv/coverage.vlt)

# CPU seconds (user and system) of the finished children of the calling shell.
# It must run in that shell itself, not in a command substitution.
cpu_seconds() {
  times >"$1"
  awk 'NR == 2 { split($1, user, /[ms]/); split($2, kernel, /[ms]/)
      printf "%.1f\n", 60 * (user[1] + kernel[1]) + user[2] + kernel[2] }' "$1"
}

# ONE TEST
# Each bench writes the CPU time of its build and of its run into cpu.txt.
# Most unit benches run for seconds, so their C++ is compiled without optimization to keep builds short.
run_one() {
  local name=$1 top=$2 sources=$3 run_args=$4 opt=${5:--O0}
  local dir=$build/$name status build_cpu seed
  mkdir -p "$dir"
  rm -f "$dir/cpu.txt"

  # BUILD
  # The C++ files are compiled one by one and the DFG pass is off, as for the
  # testbench (dv/run_tests.sh), so that a mutant copy of a bench recompiles
  # only the files that its change touches and takes the rest from ccache.
  # Each bench takes one compile job, since JOBS benches build at once.
  # MAKEFLAGS is cleared so that a caller's job server cannot replace that flag.
  # shellcheck disable=SC2086
  if ! env -u MAKEFLAGS verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 -fno-dfg --x-initial unique \
    --output-groups 0 -j 1 \
    "${coverage[@]}" \
    -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=-O0" \
    --top-module "$top" --Mdir "$dir/obj" -o sim $sources >"$dir/build.log" 2>&1; then
    cpu_seconds "$dir/times.txt" >"$dir/build.cpu"
    echo "build $(cat "$dir/build.cpu") run 0" >"$dir/cpu.txt"
    echo "BUILD FAILED $name (see $dir/build.log)"
    echo "TEST $name FAIL build"
    return
  fi

  # RUN
  # The bench starts from random initial state, drawn from its +seed (1 when
  # it has none), as the top-level tests do.
  cpu_seconds "$dir/times.txt" >"$dir/build.cpu"
  build_cpu=$(cat "$dir/build.cpu")
  # shellcheck disable=SC2086
  rm -f "$dir/coverage.dat"
  ((${#coverage[@]} == 0)) || run_args+=" +verilator+coverage+file+$dir/coverage.dat"
  seed=$(grep -o '+seed=[0-9]*' <<<"$run_args" | cut -d= -f2)
  run_args+=" +verilator+seed+${seed:-1} +verilator+rand+reset+2"
  timeout "$time_limit" "$dir/obj/sim" $run_args >"$dir/run.log" 2>&1
  status=$?
  cpu_seconds "$dir/times.txt" >"$dir/total.cpu"
  awk -v build="$build_cpu" '{ printf "build %.1f run %.1f\n", build, $1 - build }' "$dir/total.cpu" >"$dir/cpu.txt"
  if ((status == 124)); then
    echo "TEST $name TIMEOUT after ${time_limit}s (see $dir/run.log)"
  elif ((status == 0)) && grep -qE '^(TEST [a-z_]+ )?PASS' "$dir/run.log" && ! grep -qE '^(TEST [a-z_]+ )?FAIL|%Error' "$dir/run.log"; then
    echo "TEST $name PASS"
  else
    echo "TEST $name FAIL (exit $status, see $dir/run.log)"
  fi
}

# BUILD AND RUN, JOBS AT A TIME
names=()
running=0
for entry in "${tests[@]}"; do
  IFS='|' read -r name top sources run_args opt <<<"$entry"
  if (($# > 0)) && [[ " $* " != *" $name "* ]]; then continue; fi
  names+=("$name")
  run_one "$name" "$top" "$sources" "$run_args" "$opt" >"$build/$name.result" &
  running=$((running + 1))
  if ((running >= jobs)); then
    wait -n
    running=$((running - 1))
  fi
done
wait

# REPORT
passed=0
failed=0
for name in "${names[@]}"; do
  cat "$build/$name.result"
  if grep -q "^TEST $name PASS" "$build/$name.result"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

# REFERENCE MODEL SELF-TEST
if (($# == 0)) || [[ " $* " == *" unit_model "* ]]; then
  dir=$build/unit_model
  mkdir -p "$dir"
  if ! cc -std=c99 -Wall -Wextra -Werror -O1 -I dv/model -o "$dir/model_test" dv/model/lhn_model_test.c \
    dv/model/lhn_model.c dv/model/lhn_home.c dv/model/lhn_dma.c dv/model/lhn_maint.c dv/model/lhn_atomic_ref.c >"$dir/build.log" 2>&1; then
    echo "TEST unit_model FAIL build (see $dir/build.log)"
    model_outcome=FAIL
    failed=$((failed + 1))
  elif timeout "$time_limit" "$dir/model_test" >"$dir/run.log" 2>&1 && grep -q '^[0-9]* cases, 0 failed$' "$dir/run.log"; then
    echo "TEST unit_model PASS"
    model_outcome=PASS
    passed=$((passed + 1))
  else
    echo "TEST unit_model FAIL (see $dir/run.log)"
    model_outcome=FAIL
    failed=$((failed + 1))
  fi
fi

{
  echo "sources $digest"
  echo "coverage ${LHN_COVERAGE:-0}"
  echo "selection ${*:-all}"
  for name in "${names[@]}"; do
    if grep -q "^TEST $name PASS" "$build/$name.result"; then echo "PASS $name"; else echo "FAIL $name"; fi
  done
  if (($# == 0)) || [[ " $* " == *" unit_model "* ]]; then echo "$model_outcome unit_model"; fi
} >"$build/results.txt"

echo "unit tests wall time: $((SECONDS - start)) s"
for name in "${names[@]}"; do
  cat "$build/$name/cpu.txt" 2>/dev/null || echo "build 0 run 0"
done | awk '{ build += $2; run += $4 }
  END { printf "unit tests CPU time: %.0f s in bench builds, %.0f s in bench runs\n", build, run }'
echo "unit tests: $passed passed, $failed failed"
((failed == 0))
