#!/usr/bin/env bash
set -eu -o pipefail
build=$1
shift
mkdir -p "$build/obj"
verilator --binary --timing -O3 -Wno-fatal -Wno-lint -Wno-style -j "$(nproc)" \
  -Irtl -f dv/tb/resolution/files.f --top-module tb_resolution \
  -Mdir "$build/obj" -o sim >"$build/build.log" 2>&1
start=$(date +%s)
"$build/obj/sim" +verilator+seed+1 +OUT_DIR="$build" "$@" | tee "$build/sim.log"
echo "simulation took $(($(date +%s) - start)) s" | tee -a "$build/sim.log"
grep -q "TB PASS" "$build/sim.log"
/usr/bin/python3 dv/scripts/resolution_check.py "$build" | tee "$build/check.log"
/usr/bin/python3 dv/scripts/resolution_offset.py "$build" | tee "$build/offset.log"
