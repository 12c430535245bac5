#!/usr/bin/env bash
# Build and run the weight table testbench of the lsx build
set -eu
name=weight_table
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
out=${BUILD:-build}/unit/weight_table
mkdir -p "$out"

# Same flags as the Makefile's unit builds
verilator --cc --exe --build -j 0 --assert -Wall -O2 -CFLAGS -O2 \
  -CFLAGS "-I$root/dv/unit" --x-assign unique --x-initial unique \
  --Mdir "$out" --top-module weight_table_tb -o tb ${MQ_VERILATOR_FLAGS:-} \
  lint/waivers.vlt -f dv/unit/weight_table/files.f > "$out/build.log" 2>&1 ||
  { cat "$out/build.log"; echo "FAIL $name: build failed, log in $out/build.log"; exit 1; }

exec "$out/tb" +verilator+rand+reset+2 +verilator+seed+7
