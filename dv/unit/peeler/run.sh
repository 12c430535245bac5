#!/usr/bin/env bash
# Build and run the peeler testbench with a search list of SL_DEPTH words: run.sh SL_DEPTH
set -eu
depth=${1:?search list depth}
name=peeler_sl$depth
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
out=${BUILD:-build}/ut_peel/sl$depth
mkdir -p "$out"

# Same flags as the Makefile's unit builds
verilator --cc --exe --build -j 0 --assert -Wall -O2 -CFLAGS -O2 \
  -CFLAGS "-I$root/dv/unit" --x-assign unique --x-initial unique \
  --Mdir "$out" --top-module peeler_tb -GSL_DEPTH="$depth" -o tb ${MQ_VERILATOR_FLAGS:-} \
  lint/waivers.vlt -f dv/unit/peeler/files.f > "$out/build.log" 2>&1 ||
  { cat "$out/build.log"; echo "FAIL $name: build failed, log in $out/build.log"; exit 1; }

exec "$out/tb" +verilator+rand+reset+2 +verilator+seed+7
