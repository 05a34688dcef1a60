#!/usr/bin/env bash
# Usage: dv/gate/run_netlist.sh test|xprop NETLIST BUILD_DIR FILTER_SETS=n NUM_AGENTS=n NUM_TRACKERS=n
set -uo pipefail

mode=${1:?test or xprop}
netlist=${2:?netlist}
build=${3:?build folder}
shift 3
for size in "$@"; do
  case "$size" in
    FILTER_SETS=* | NUM_AGENTS=* | NUM_TRACKERS=*) declare "${size%%=*}=${size#*=}" ;;
    *) echo "run_netlist.sh: unknown size $size" >&2; exit 2 ;;
  esac
done
: "${FILTER_SETS:?}" "${NUM_AGENTS:?}" "${NUM_TRACKERS:?}"
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"

root=$(cd "$(dirname "$0")/../.." && pwd)
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
if [[ ! -s "$netlist" ]]; then
  echo "run_netlist.sh: no netlist at $netlist" >&2
  exit 1
fi
mkdir -p "$build"
build=$(cd "$build" && pwd)
cd "$root" || exit 2

# CELL AND MACRO MODELS
libs=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_libs=("$libs"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_nldm_*.lib.gz "$libs"/asap7sc7p5t_SEQ_RVT_TT_nldm_*.lib)
models=("$cells"/*RVT*.v "$cells/empty.v" syn/models/*.sv)

case "$mode" in
  # MIXED TOP-LEVEL TEST IN VERILATOR
  test)
    # Verilator decides on inlining by walking the instance list of each cell's module once
    # per instance, which had not finished after an hour for the 440,000 cells of the layout
    # netlist. Yosys therefore replaces every cell by its Liberty function inside the units,
    # which keep their hierarchy and instance names for the views.
    # The testbench keeps its own name for the design, so the netlist's top module is
    # renamed and wrapped by a module with the RTL's name, ports and verification views.
    gates=$build/lhn_top_netlist.v
    {
      for lib in "${cell_libs[@]}"; do echo "read_liberty -ignore_miss_func $lib"; done
      echo "read_verilog -sv -lib $(echo "$root"/syn/models/*.sv)"
      echo "read_verilog $netlist"
      echo "hierarchy -check -top lhn_top"
      echo "setattr -mod -set keep_hierarchy 1 lhn_*"
      echo "flatten"
      echo "opt_clean -purge"
      echo "rename lhn_top lhn_top_netlist"
      echo "write_verilog -noattr $gates"
    } > "$build/cells.ys"
    yosys -q -l "$build/cells.log" "$build/cells.ys" > /dev/null 2>&1 || {
      tail -n 30 "$build/cells.log"
      echo "run_netlist.sh: cell mapping failed"
      exit 1
    }
    if ! grep -q '^module lhn_top_netlist(' "$gates" || grep -q '_ASAP7_75t_R ' "$gates"; then
      echo "run_netlist.sh: the mapped netlist has no lhn_top_netlist module or still has cells" >&2
      exit 1
    fi
    seed=${LHN_NETLIST_SEED:-401}

    # The netlist gives about 180 MB of C++, which is compiled file by file without optimization.
    verilator --binary --timing -O1 -Wno-fatal -Wno-lint -Wno-style \
      --output-groups 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
      --x-assign unique --x-initial unique --top-module lhn_tb \
      -DLHN_FILTER_SETS="$FILTER_SETS" -DLHN_NUM_AGENTS="$NUM_AGENTS" \
      -DLHN_NUM_TRACKERS="$NUM_TRACKERS" \
      --Mdir "$build/test" -o lhn_tb -j "${LHN_JOBS:-3}" \
      rtl/common/lhn_pkg.sv syn/models/*.sv "$gates" dv/gate/lhn_gate_top.sv \
      -f dv/tb.f > "$build/test_build.log" 2>&1 || {
      tail -n 30 "$build/test_build.log"
      echo "run_netlist.sh: testbench build failed"
      exit 1
    }
    "$build/test/lhn_tb" +name=netlist_mixed +test=random +sets="$FILTER_SETS" \
      +agents="$NUM_AGENTS" +trackers="$NUM_TRACKERS" +seed="$seed" \
      +moesi=1 +dct=1 +policy=0 +dma=1 +cycles="${LHN_NETLIST_CYCLES:-4000}" \
      +verilator+seed+"$seed" +verilator+rand+reset+2 > "$build/test.log" 2>&1
    status=$?
    tail -n 20 "$build/test.log"

    # The testbench ends with status 0 after a failed check too, so its result line decides.
    if [[ $status != 0 ]] || ! grep -qx 'TEST netlist_mixed PASS' "$build/test.log" ||
      grep -q -e '^TEST netlist_mixed FAIL' -e '^%Error' "$build/test.log"; then
      echo "run_netlist.sh: netlist test failed"
      exit 1
    fi
    ;;

  # RESET FROM UNKNOWN STATE IN ICARUS
  xprop)
    iverilog -g2012 -o "$build/xprop.vvp" -s lhn_gate_xprop \
      -P lhn_gate_xprop.FILTER_SETS="$FILTER_SETS" -P lhn_gate_xprop.NUM_AGENTS="$NUM_AGENTS" \
      rtl/common/lhn_pkg.sv "${models[@]}" "$netlist" dv/gate/lhn_gate_xprop.sv \
      > "$build/xprop_build.log" 2>&1 || {
      grep -v 'sorry: ifnone with an edge-sensitive path' "$build/xprop_build.log" | tail -n 30
      echo "run_netlist.sh: Icarus build failed"
      exit 1
    }
    vvp -n "$build/xprop.vvp" > "$build/xprop.log" 2>&1
    tail -n 25 "$build/xprop.log"
    grep -q '^xprop: passed$' "$build/xprop.log" || { echo "run_netlist.sh: reset check failed"; exit 1; }
    ;;

  *)
    echo "run_netlist.sh: mode must be test or xprop" >&2
    exit 2
    ;;
esac
