#!/usr/bin/env bash
# Build and run the geometry function testbench
set -eu
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
out=${BUILD:-build}/ut_geometry
mkdir -p "$out"

# Same flags as the Makefile's unit builds. The unit-% rule cannot take the
# +incdir of files.f as a prerequisite, so we build here.
verilator --cc --exe --build -j 0 --assert -Wall -O2 -CFLAGS -O2 \
  -CFLAGS "-I$root/dv/unit" --x-assign unique --x-initial unique \
  --Mdir "$out" --top-module geometry_tb -o tb ${MQ_VERILATOR_FLAGS:-} \
  lint/waivers.vlt -f dv/unit/geometry/files.f > "$out/build.log" 2>&1 ||
  { cat "$out/build.log"; echo "FAIL geometry: build failed, log in $out/build.log"; exit 1; }

exec "$out/tb" +verilator+rand+reset+2 +verilator+seed+7
