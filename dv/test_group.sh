# Build group of a dv/tests.list line: the tests of one group share one testbench build,
# so the first of each group runs alone before the rest. Sourced by dv/run_tests.sh and
# dv/coverage/run.sh.
test_group() {
  local name=$1 command=$2
  case $command in
    *run_top.sh\ mem*) echo top_mem ;;
    *run_top.sh\ lsx*) echo top_lsx ;;
    *unit/growth/run.sh\ growth_lsx_*) echo growth_lsx ;;
    *unit/growth/run.sh\ growth_recheck_hold*) echo growth_recheck ;;
    *unit/growth/run.sh*) echo growth ;;
    *unit/peeler/run.sh*) echo "peeler_${command##*run.sh }" ;;
    *model/tests/run.sh*) echo model ;;
    *) echo "$name" ;;
  esac
}
