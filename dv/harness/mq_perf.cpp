#include <chrono>
#include <cstdio>
#include <string>

#include "mq_tests.h"

namespace mq {

namespace {

const uint64_t kWindowTarget = 9061;
const uint64_t kReactionTarget = 2665;

void print_phases(const std::string &name, const Monitor &monitor) {
  static const char *const phases[] = {"load", "grow", "peel", "clear"};
  printf("PERF %s: %-8s %8s %10s %10s %10s\n", name.c_str(), "phase", "jobs", "mean", "p99", "max");
  for (int phase = 0; phase < kPhases; phase++) {
    Percentiles cycles = percentiles(monitor.phase_cycles(phase));
    printf("PERF %s: %-8s %8ld %10.1f %10llu %10llu\n", name.c_str(), phases[phase], cycles.count, cycles.mean,
           (unsigned long long)cycles.p99, (unsigned long long)cycles.p100);
  }
}

}  // namespace

// customer's paced run
int test_perf(Testbench &tb) {
  const Options &opt = tb.options();
  const std::string &name = opt.name;
  int d = opt.d;
  long total = opt.total_rounds > 0 ? opt.total_rounds : 10000;
  int base = 5 * d;
  auto wall_start = std::chrono::steady_clock::now();
  auto wall_seconds = [&] {
    return std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
  };

  start(tb, d, base, opt.basis);
  Noise noise = noise_of(opt.noise);
  Sampler x_sampler(d, 0, noise, opt.p, opt.seed);
  Sampler z_sampler(d, 1, noise, opt.p, opt.seed + 1);
  WeightTable tables[2];
  if (opt.weights == "noise")
    for (int basis = 0; basis < 2; basis++)
      tables[basis] = integer_weights(edge_probabilities(d, basis, noise, opt.p), d);
  else if (opt.weights != "uniform")
    tb.fail("perf takes --weights noise or uniform");
  tb.load_weights(tables[opt.basis]);
  tb.pace(opt.period);

  // The basis changes after every sweep of d shots, so both bases see every phase.
  long rounds_sent = 0;
  int shot = 0;
  for (; rounds_sent < total && (!opt.shots_given || shot < opt.shots); shot++) {
    int basis = opt.basis ^ ((shot / d) & 1);
    int rounds = base + shot % d;
    if (basis != tb.config().basis) {
      set_basis(tb, basis);
      tb.load_weights(tables[basis]);
    }
    set_rounds(tb, rounds);
    Shot sample = (basis == 0 ? x_sampler : z_sampler).sample(rounds);
    tb.send_shot(sample.outcome, sample.erasure, sample.readout, sample.true_observable);
    rounds_sent += rounds;
    if ((shot + 1) % 10 == 0)
      printf("PROGRESS %s: shot %d, %ld of %ld rounds, cycle %llu, %.0f s\n", name.c_str(), shot + 1, rounds_sent,
             total, (unsigned long long)tb.cycle(), wall_seconds());
    fflush(stdout);
  }
  tb.drain("records of the last shot");
  check_counters(tb);
  uint32_t register_window = read(tb, kRegMaxWindowCycles);
  uint32_t fallback = read(tb, kRegCntFallback);

  // figures
  const Monitor &monitor = tb.monitor();
  Percentiles windows = percentiles(monitor.window_cycles());
  Percentiles reaction = percentiles(tb.reaction_cycles());
  double seconds = wall_seconds();
  printf("PERF %s: %ld rounds in %d shots, d = %d, one round per %d cycles, %llu cycles in %.0f s (%.0f cycles/s)\n",
         name.c_str(), rounds_sent, shot, d, opt.period, (unsigned long long)tb.cycle(), seconds,
         seconds > 0 ? double(tb.cycle()) / seconds : 0.0);
  printf("PERF %s: %-40s %10s %10s\n", name.c_str(), "figure", "value", "target");
  printf("PERF %s: %-40s %10llu %10llu\n", name.c_str(), "worst window, ready to second job end",
         (unsigned long long)windows.p100, (unsigned long long)kWindowTarget);
  printf("PERF %s: %-40s %10u\n", name.c_str(), "MAX_WINDOW_CYCLES", register_window);
  printf("PERF %s: %-40s %10.1f\n", name.c_str(), "mean window", windows.mean);
  printf("PERF %s: %-40s %10d %10d\n", name.c_str(), "largest backlog in layers", monitor.max_backlog(), d);
  printf("PERF %s: %-40s %10llu\n", name.c_str(), "reaction p50", (unsigned long long)reaction.p50);
  printf("PERF %s: %-40s %10llu %10llu\n", name.c_str(), "reaction p99", (unsigned long long)reaction.p99,
         (unsigned long long)kReactionTarget);
  printf("PERF %s: %-40s %10llu\n", name.c_str(), "reaction p100", (unsigned long long)reaction.p100);
  printf("PERF %s: %-40s %10ld\n", name.c_str(), "windows measured", windows.count);
  printf("PERF %s: %-40s %10ld\n", name.c_str(), "jobs loaded but not committed", monitor.uncommitted());
  printf("PERF %s: %-40s %10u\n", name.c_str(), "CNT_FALLBACK", fallback);
  print_phases(name, monitor);

  // targets
  std::string missed;
  char text[96];
  if (windows.count == 0 || reaction.count == 0) missed += " no window or reaction time was measured;";
  if (windows.p100 > kWindowTarget) {
    snprintf(text, sizeof text, " window %llu > %llu cycles;", (unsigned long long)windows.p100,
             (unsigned long long)kWindowTarget);
    missed += text;
  }
  if (monitor.max_backlog() > d) {
    snprintf(text, sizeof text, " backlog %d > %d layers;", monitor.max_backlog(), d);
    missed += text;
  }
  if (reaction.p99 > kReactionTarget) {
    snprintf(text, sizeof text, " reaction p99 %llu > %llu cycles;", (unsigned long long)reaction.p99,
             (unsigned long long)kReactionTarget);
    missed += text;
  }
  if (!missed.empty()) {
    missed.pop_back();
    tb.fail("targets missed:" + missed);
  }
  return 0;
}

}  // namespace mq
