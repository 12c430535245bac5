#!/bin/bash
# Standard cells of the peeler alone: area.sh [mem|lsx]
set -euo pipefail
cd "$(dirname "$0")/../../.."
build=${1:-mem}
case $build in
  mem) d_max=17 lsx=0 ;;
  lsx) d_max=11 lsx=1 ;;
  *) echo "area: unknown build $build"; exit 1 ;;
esac
test -n "${FLOW_HOME:-}" || { echo "area: FLOW_HOME must point at the OpenROAD flow scripts"; exit 1; }
out=${BUILD:-build}/unit/peeler_area_$build
mkdir -p "$out/lib"
platform=$FLOW_HOME/platforms/asap7
libs=""
for lib in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120; do
  gunzip -c "$platform/lib/NLDM/asap7sc7p5t_$lib.lib.gz" > "$out/lib/$lib.lib"
  libs="$libs $PWD/$out/lib/$lib.lib"
done
libs="$libs $platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
echo 1876 > "$out/clock_period.txt"
MQ_ROOT=$PWD AREA_DIR=$PWD/$out D_MAX=$d_max LSX=$lsx LIB_FILES="${libs# }" \
  DONT_USE_CELLS='*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*' ABC_DRIVER_CELL=BUFx2_ASAP7_75t_R ABC_LOAD_IN_FF=3.898 \
  LATCH_MAP_FILE=$platform/yoSys/cells_latch_R.v SYNTH_ARGS=-noabc ABC_AREA=0 SCRIPTS_DIR=$FLOW_HOME/scripts \
  SDC_FILE_CLOCK_PERIOD=$PWD/$out/clock_period.txt \
  yosys -q -l "$out/yosys.log" -c dv/unit/peeler/area.tcl > /dev/null || \
  { grep -i 'error' "$out/yosys.log" | head; echo "area $build: FAILED, log in $out/yosys.log"; exit 1; }
python3 dv/unit/peeler/registers.py "$out/registers.json" > "$out/registers.txt"
cat "$out/units.txt"
echo
cat "$out/registers.txt"
