#!/usr/bin/env bash
# Gate-level checks of the synthesized mnr_top
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
build=$(realpath -m "${BUILD_DIR:-build/gls}")
netlist=$(realpath -m "${GLS_NETLIST:-build/flow/results/asap7/mnr_top/base/1_2_yosys.v}")
steps=${GLS_STEPS:-reset loopback}
jobs=${GLS_JOBS:-2}
memory_gb=${GLS_MEMORY_GB:-12}
loopback_test=${GLS_TEST:-+test=sts_loopback +seed=81 +code_len=31 +pre_symbols=32 +pulses=128 +payload=4}
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
libs=$FLOW_HOME/platforms/asap7/lib/NLDM

if [ ! -f "$netlist" ]; then
  echo "[gls] FAIL: no netlist at $netlist, run make synth first"
  exit 1
fi
mkdir -p "$build"
ulimit -v $((memory_gb * 1024 * 1024))
echo "[gls] netlist $netlist, $(grep -c '_ASAP7_75t_R ' "$netlist") cell instances in its module bodies"
failed=()

# Time a command and note its peak memory in the log named first
measure() {
  local log=$1
  shift
  /usr/bin/time -f "[gls] %e s, peak memory %M kB" -a -o "$log" "$@"
}

# Reset from X in Icarus
if [[ " $steps " == *" reset "* ]]; then
  echo "[gls] reset: compiling the netlist for Icarus"
  rm -f "$build/reset_time.log"
  if measure "$build/reset_build.log" timeout 7200 iverilog -g2012 -s mnr_gls_reset_tb -o "$build/reset.vvp" \
    dv/gls/mnr_gls_reset_tb.sv dv/gls/fakeregfile_128x64.v dv/gls/fakeregfile_32x46.v \
    "$netlist" "$cells"/asap7sc7p5t_*.v >"$build/reset_build.log" 2>&1; then
    tail -1 "$build/reset_build.log"
    measure "$build/reset_time.log" timeout 7200 vvp -n "$build/reset.vvp" 2>&1 |
      tee "$build/reset.log" || true
    cat "$build/reset_time.log"
    grep -q "^TEST PASSED" "$build/reset.log" || failed+=(reset)
  else
    grep -v "sorry: ifnone" "$build/reset_build.log" | tail -20
    echo "[gls] reset: compile failed"
    failed+=(reset)
  fi
fi

# Top-level test on the netlist in Verilator
if [[ " $steps " == *" loopback "* ]]; then
  started=$SECONDS
  # Write cell models from the liberty files
  # Verilator does not read the UDP tables of the PDK's Verilog models.
  echo "[gls] loopback: writing cell models from the liberty files"
  yosys -q -l "$build/cells.log" -p "read_liberty -ignore_miss_func \
    $libs/asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz \
    $libs/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz \
    $libs/asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz \
    $libs/asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz \
    $libs/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib; write_verilog -noattr $build/cells.v"

  # The netlist has no parameter, so the harness's AXI_ADDR_WIDTH finds no pin
  echo "[gls] loopback: building the testbench on the netlist"
  rm -f "$build/loopback_time.log"
  if measure "$build/loopback_build.log" timeout 10800 verilator --binary --timing --assert -O2 \
    -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND \
    --x-assign unique --x-initial unique --output-split-cfuncs 2000 \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O1" --build-jobs "$jobs" \
    -Mdir "$build/obj" --top-module mnr_tb_top -f dv/gls/tb.f "$netlist" "$build/cells.v" \
    -o "$build/sim_gls" >"$build/loopback_build.log" 2>&1; then
    tail -1 "$build/loopback_build.log"
    # shellcheck disable=SC2086
    (cd "$build" && measure loopback_time.log timeout 21600 ./sim_gls +verilator+rand+reset+2 \
      $loopback_test) 2>&1 | tee "$build/loopback.log" || true
    cat "$build/loopback_time.log"
    grep -q "^TEST PASSED" "$build/loopback.log" || failed+=(loopback)
  else
    tail -20 "$build/loopback_build.log"
    echo "[gls] loopback: build failed after $((SECONDS - started)) s"
    failed+=(loopback)
  fi
fi

if [ ${#failed[@]} -ne 0 ]; then
  echo "[gls] FAIL: ${failed[*]}"
  exit 1
fi
echo "[gls] PASS: $steps"
