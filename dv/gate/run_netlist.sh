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
models=("$cells"/*RVT*.v "$cells/empty.v" syn/models/*.sv)

case "$mode" in
  # MIXED TOP-LEVEL TEST IN VERILATOR
  test)
    # The testbench keeps its own name for the design, so the netlist's top module is
    # renamed and wrapped by a module with the RTL's name, ports and verification views.
    gates=$build/lhn_top_netlist.v
    sed -e 's/^module lhn_top(/module lhn_top_netlist(/' "$netlist" > "$gates"
    grep -q '^module lhn_top_netlist(' "$gates" || {
      echo "run_netlist.sh: no lhn_top module in $netlist" >&2
      exit 1
    }
    seed=${LHN_NETLIST_SEED:-401}
    verilator --binary --timing -O1 -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique --top-module lhn_tb \
      -DLHN_FILTER_SETS="$FILTER_SETS" -DLHN_NUM_AGENTS="$NUM_AGENTS" \
      -DLHN_NUM_TRACKERS="$NUM_TRACKERS" \
      --Mdir "$build/test" -o lhn_tb -j "${LHN_JOBS:-3}" \
      rtl/common/lhn_pkg.sv "${models[@]}" "$gates" dv/gate/lhn_gate_top.sv \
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
