#!/usr/bin/env bash
# Build and run the peeler testbench with a search list of SL_DEPTH words,
# in the mem build or with "lsx" in the lsx build: run.sh SL_DEPTH [lsx]
set -eu
depth=${1:?search list depth}
build=${2:-mem}
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
case $build in
  mem) name=peeler_sl$depth; lsx=0 ;;
  lsx) name=peeler_lsx_sl$depth; lsx=1 ;;
  *) echo "FAIL peeler: unknown build $build"; exit 1 ;;
esac
out=${BUILD:-build}/ut_peel/${build}_sl$depth
mkdir -p "$out"

# Same flags as the Makefile's unit builds
verilator --cc --exe --build -j 4 --assert -Wall -O2 -CFLAGS -O2 \
  -CFLAGS "-I$root/dv/unit" -CFLAGS "-DMQ_PEELER_LSX=$lsx" --x-assign unique --x-initial unique \
  --Mdir "$out" --top-module peeler_tb -GSL_DEPTH="$depth" -GLSX="$lsx" -o tb ${MQ_VERILATOR_FLAGS:-} \
  lint/waivers.vlt -f dv/unit/peeler/files.f > "$out/build.log" 2>&1 ||
  { cat "$out/build.log"; echo "FAIL $name: build failed, log in $out/build.log"; exit 1; }

exec "$out/tb" +verilator+rand+reset+2 +verilator+seed+7
