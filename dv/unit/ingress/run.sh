#!/usr/bin/env bash
# Build and run the ingress and history testbench
set -eu
name=ingress
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
out=${BUILD:-build}/unit/ingress
mkdir -p "$out"

# Same flags as the Makefile's unit builds
verilator --cc --exe --build -j 2 --assert -Wall -O2 -CFLAGS -O2 \
  -CFLAGS "-I$root/dv/unit -I$root/dv/model -I$root/dv/sampler" --x-assign unique --x-initial unique \
  --Mdir "$out" --top-module ingress_tb -o tb ${MQ_VERILATOR_FLAGS:-} \
  lint/waivers.vlt -f dv/unit/ingress/files.f > "$out/build.log" 2>&1 ||
  { cat "$out/build.log"; echo "FAIL $name: build failed, log in $out/build.log"; exit 1; }

exec "$out/tb" +verilator+rand+reset+2 +verilator+seed+7
