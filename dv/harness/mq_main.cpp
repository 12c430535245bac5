#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "mq_tb.h"

namespace {

void usage() {
  fprintf(stderr,
          "usage: mq_tb --name NAME --test TEST [--seed N] [--d N] [--basis 0|1] [--noise cc|phen|circuit]\n"
          "             [--p P] [--shots N] [--rounds N|sweep|random] [--bp PERCENT] [--gap PERCENT]\n"
          "             [--weights uniform|random|noise] [--stall-limit CYCLES] [--watchdog CYCLES]\n"
          "             [--period CYCLES] [--total-rounds N] [--merge xx|zz] [--truth-limit PERCENT]\n"
          "             [--merge-round N] [--loopback] [--verbose]\n"
          "tests: random back_to_back pass_step corners reset soft_reset_ingress soft_reset_output\n"
          "       abort_stall truncated overlong malformed reset_state truncated_final registers\n"
          "       weight_table watchdog perf carry_chain time_space_corner backlog_burst\n"
          "       first_cycle_access lone_boundary touched_overflow bottom_erasure\n"
          "       surgery_random surgery_phases surgery_seam_error surgery_strip surgery_abort\n"
          "       surgery_soft_reset surgery_headers surgery_bad_kind surgery_scan_overflow\n"
          "       frame_reader peel_pending_parent peel_large_cluster abort_peel_sweep final_every_phase\n"
          "       frontier_middle frontier_mixed frontier_back_to_back frontier_fit long_chain\n"
          "       frontier_widest\n");
}

}  // namespace

int main(int argc, char **argv) {
  mq::Options opt;
#ifdef MQ_LSX
  opt.lsx = true;
#endif
  std::string replay;
  for (int k = 1; k < argc; k++) {
    std::string key = argv[k];
    if (key.rfind("+", 0) == 0) continue;
    if (key == "--verbose") {
      opt.verbose = true;
      continue;
    }
    if (key == "--loopback") {
      opt.loopback = true;
      continue;
    }
    if (k + 1 >= argc) {
      usage();
      return 2;
    }
    std::string value = argv[++k];
    if (key != "--name") replay += " " + key + " " + value;
    if (key == "--name") opt.name = value;
    else if (key == "--test") opt.test = value;
    else if (key == "--seed") opt.seed = strtoull(value.c_str(), nullptr, 0);
    else if (key == "--d") opt.d = atoi(value.c_str());
    else if (key == "--basis") opt.basis = atoi(value.c_str());
    else if (key == "--noise") opt.noise = value;
    else if (key == "--p") opt.p = atof(value.c_str());
    else if (key == "--shots") {
      opt.shots = atoi(value.c_str());
      opt.shots_given = true;
    }
    else if (key == "--rounds") opt.rounds = value;
    else if (key == "--bp") opt.backpressure = atoi(value.c_str());
    else if (key == "--gap") opt.gap = atoi(value.c_str());
    else if (key == "--weights") opt.weights = value;
    else if (key == "--stall-limit") opt.stall_limit = strtoull(value.c_str(), nullptr, 0);
    else if (key == "--watchdog") opt.watchdog = uint32_t(strtoul(value.c_str(), nullptr, 0));
    else if (key == "--period") opt.period = atoi(value.c_str());
    else if (key == "--total-rounds") opt.total_rounds = atol(value.c_str());
    else if (key == "--merge" && (value == "xx" || value == "zz")) opt.merge_xx = value == "xx" ? 1 : 0;
    else if (key == "--truth-limit") opt.truth_limit = atoi(value.c_str());
    else if (key == "--merge-round") opt.merge_round = atoi(value.c_str());
    else {
      usage();
      return 2;
    }
  }
  opt.argc = argc;
  opt.argv = argv;

  try {
    mq::Testbench tb(opt);
    mq::run_test(tb);
    tb.print_statistics();
    // A loopback run never touches the block's results, so it must not read as a pass
    printf("%s %s\n", opt.loopback ? "LOOPBACK" : "PASS", opt.name.c_str());
    return 0;
  } catch (const mq::TestFailure &failure) {
    printf("FAIL %s:%s: %s\n", opt.name.c_str(), replay.c_str(), failure.what());
    return 1;
  }
}
