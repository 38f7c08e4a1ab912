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
build_memory_gb=${GLS_BUILD_MEMORY_GB:-6}
loopback_test=${GLS_TEST:-+test=sts_loopback +seed=81 +code_len=31 +pre_symbols=32 +pulses=128 +payload=4}
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
libs=$FLOW_HOME/platforms/asap7/lib/NLDM

if [ ! -f "$netlist" ]; then
  echo "[gls] FAIL: no netlist at $netlist, run make synth first"
  exit 1
fi
mkdir -p "$build"

# Share compiled objects through ccache where it is installed
objcache=
if command -v ccache >/dev/null; then
  objcache=OBJCACHE=ccache
  export CCACHE_NOHASHDIR=1
  export CCACHE_BASEDIR=$root
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi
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
  rm -rf "$build/netlist" "$build/plan" "$build/obj"
  mkdir -p "$build/netlist" "$build/plan"

  # Write cell models from the liberty files
  # Verilator does not read the UDP tables of the PDK's Verilog models.
  echo "[gls] loopback: writing cell models from the liberty files"
  yosys -q -l "$build/cells.log" -p "read_liberty -ignore_miss_func \
    $libs/asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz \
    $libs/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz \
    $libs/asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz \
    $libs/asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz \
    $libs/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib; write_verilog -noattr $build/cells.v"

  # Split the netlist into one file per module
  # Yosys names each copy of a module \name$mnr_top.path, which the block
  # wrappers of Verilator cannot carry, so the names are rewritten to
  # name_path in word characters.
  echo "[gls] loopback: splitting the netlist into modules"
  perl -ne 'BEGIN { $dir = shift @ARGV }
    next if /^\s*\(\*.*\*\)\s*$/;
    s{\\(\w+)\$mnr_top\.(\S*)}{my ($m, $p) = ($1, $2); $p =~ s/\W+/_/g; $p =~ s/_$//; "${m}_$p"}ge;
    if (/^module (\w+)/) {
      close $out if $out;
      die "[gls] two modules named $1\n" if -e "$dir/$1.v";
      open $out, ">", "$dir/$1.v" or die;
    }
    print $out $_ if $out;' "$build/netlist" "$netlist"
  [ -f "$build/netlist/mnr_top.v" ] || {
    echo "[gls] loopback: no module mnr_top in the netlist"
    exit 1
  }

  # Write stubs that keep only the ports and the module instances
  for file in "$build"/netlist/*.v; do
    awk '/^module / { header = 1 }
      header { print; if (/\);[ \t]*$/) header = 0; next }
      /^[ \t]*(input|output|inout)[ \t]/ { print; next }
      /^[ \t]*mnr_[A-Za-z0-9_]+[ \t]+[^ \t]+[ \t]*\($/ { sub(/\($/, ""); print $0 "();"; skip = 1; next }
      skip { if (/^[ \t]*\);/) skip = 0; next }
      /^endmodule/ { print }' "$file" >"$build/plan/$(basename "$file")"
  done

  # Make every module below mnr_top a hierarchical block
  {
    echo '`verilator_config'
    for file in "$build"/netlist/*.v; do
      module=$(basename "$file" .v)
      [ "$module" = mnr_top ] || echo "hier_block -module \"$module\""
    done
  } >"$build/hier.vlt"
  echo "[gls] loopback: $(($(wc -l <"$build/hier.vlt") - 1)) blocks below mnr_top"

  # Plan the hierarchical build on the stubs
  # Verilator elaborates the whole design before it splits it into blocks,
  # which took more than 8 GB on the full netlist. The plan needs only the
  # module tree, and make -n stops it from verilating the blocks itself.
  echo "[gls] loopback: planning the hierarchical build"
  if ! verilator --cc --exe --main --timing --assert -O2 \
    -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND \
    --x-assign unique --x-initial unique --output-split 20000 --output-split-cfuncs 2000 \
    --hierarchical "$build/hier.vlt" -MAKEFLAGS -n \
    -Mdir "$build/obj" --top-module mnr_tb_top -f dv/gls/tb.f \
    -y "$build/plan" +libext+.v "$build/cells.v" -o sim_gls >"$build/plan.log" 2>&1; then
    tail -20 "$build/plan.log"
    echo "[gls] loopback: plan failed"
    exit 1
  fi

  # Point the commands of the plan at the netlist
  # A block holds no testbench code and no delays, so its command loses the
  # testbench files, --main and --timing, which --lib-create refuses.
  top_args=$build/obj/Vmnr_tb_top__hierMkArgs.f
  for args in "$build"/obj/*__hierMkArgs.f; do
    sed -i "s#$build/plan#$build/netlist#g; s#\"-MAKEFLAGS\" \"-n\" ##" "$args"
    if [ "$args" != "$top_args" ]; then
      sed -i '/^\(rtl\/pkg\|dv\/model\|dv\/tb\|dv\/tests\)\//d; s#"--main" ##; s#"--timing" ##' "$args"
    fi
  done

  # Verilate and compile the blocks, then the testbench
  # Every tool of the build runs under its own address-space cap. The netlist
  # verilates to several hundred MB of C++, so the build stays at -O0 to
  # shorten the compile.
  echo "[gls] loopback: building the testbench on the netlist, $jobs jobs, ${build_memory_gb} GB per process"
  rm -f "$build/loopback_time.log" "$build/loopback_build_time.log"
  if (ulimit -v $((build_memory_gb * 1024 * 1024)) &&
    measure "$build/loopback_build_time.log" timeout 10800 \
      make -C "$build/obj" -f Vmnr_tb_top_hier.mk -j "$jobs" hier_build \
      OPT_FAST=-O0 OPT_GLOBAL=-O0 OPT_SLOW=-O0 $objcache) >"$build/loopback_build.log" 2>&1; then
    cat "$build/loopback_build_time.log"
    # shellcheck disable=SC2086
    (cd "$build" && measure loopback_time.log timeout 21600 ./obj/sim_gls +verilator+rand+reset+2 \
      $loopback_test) 2>&1 | tee "$build/loopback.log" || true
    cat "$build/loopback_time.log"
    grep -q "^TEST PASSED" "$build/loopback.log" || failed+=(loopback)
  else
    tail -20 "$build/loopback_build.log"
    cat "$build/loopback_build_time.log" 2>/dev/null || true
    echo "[gls] loopback: build failed after $((SECONDS - started)) s"
    failed+=(loopback)
  fi
fi

if [ ${#failed[@]} -ne 0 ]; then
  echo "[gls] FAIL: ${failed[*]}"
  exit 1
fi
echo "[gls] PASS: $steps"
