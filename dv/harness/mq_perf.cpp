#include <algorithm>
#include <chrono>
#include <cstdio>
#include <string>
#include <vector>

#include "Vmq_top__Dpi.h"
#include "mq_tests.h"

namespace mq {

namespace {

const uint64_t kWindowTarget = 9061;
const uint64_t kReactionTarget = 2665;

// Grow phase figures of one job from the growth monitor
struct GrowthJob {
  size_t job = 0;
  long cycles = 0;
  long passes = 0;
  long status_parts = 0;
  long grow_visits = 0;
  long frontier_peak = 0;
  long status = 0;
  long grow = 0;
  long drain = 0;
  long rewake = 0;
  long settle = 0;
  long other = 0;
};

Testbench *growth_target = nullptr;
std::vector<GrowthJob> growth_jobs;

// Reaction time of one shot, split at the phases of the last window's basis job
struct ReactionSplit {
  uint64_t total = 0;
  uint64_t wait = 0;
  uint64_t load = 0;
  uint64_t grow = 0;
  uint64_t peel = 0;
  uint64_t logical = 0;
};

// Phase budgets per job (mean, 99th percentile), estimates and not targets
void print_phases(const std::string &name, const Monitor &monitor) {
  static const char *const phases[] = {"load", "grow", "peel", "clear"};
  static const int budgets[kPhases][2] = {{150, 150}, {700, 1200}, {400, 750}, {100, 150}};
  printf("PERF %s: %-8s %8s %10s %10s %10s %14s\n", name.c_str(), "phase", "jobs", "mean", "p99", "max",
         "budget");
  for (int phase = 0; phase < kPhases; phase++) {
    Percentiles cycles = percentiles(monitor.phase_cycles(phase));
    printf("PERF %s: %-8s %8ld %10.1f %10llu %10llu %7d / %5d\n", name.c_str(), phases[phase], cycles.count,
           cycles.mean, (unsigned long long)cycles.p99, (unsigned long long)cycles.p100, budgets[phase][0],
           budgets[phase][1]);
  }
}

void print_slowest(const std::string &name, const Monitor &monitor) {
  std::vector<GrowthJob> slowest = growth_jobs;
  std::sort(slowest.begin(), slowest.end(),
            [](const GrowthJob &a, const GrowthJob &b) { return a.cycles > b.cycles; });
  if (slowest.size() > 10) slowest.resize(10);
  printf("PERF %s: slowest grow phases (cycles, passes, status parts, grow visits, frontier peak, cycles by part)\n",
         name.c_str());
  printf("PERF %s: %6s %4s %6s %6s %8s %6s %8s %6s %6s %6s %6s %6s %6s %6s\n", name.c_str(), "job", "type", "grow",
         "passes", "statuses", "visits", "frontier", "status", "grow", "drain", "rewake", "settle", "other", "peel");
  for (const GrowthJob &job : slowest) {
    const JobPhases &phases = monitor.jobs()[job.job];
    long peel = phases.seen[kPhasePeel] ? long(phases.done[kPhasePeel] - phases.start[kPhasePeel]) : -1;
    printf("PERF %s: %6zu %4d %6ld %6ld %8ld %6ld %8ld %6ld %6ld %6ld %6ld %6ld %6ld %6ld\n", name.c_str(), job.job,
           phases.type, job.cycles, job.passes, job.status_parts, job.grow_visits, job.frontier_peak, job.status,
           job.grow, job.drain, job.rewake, job.settle, job.other, peel);
  }

  // per pass over all jobs
  long passes = 0, status_parts = 0, visits = 0, cycles = 0, status = 0, grow = 0, drain = 0, rewake = 0, settle = 0,
       other = 0;
  for (const GrowthJob &job : growth_jobs) {
    passes += job.passes;
    status_parts += job.status_parts;
    visits += job.grow_visits;
    cycles += job.cycles;
    status += job.status;
    grow += job.grow;
    drain += job.drain;
    rewake += job.rewake;
    settle += job.settle;
    other += job.other;
  }
  double count = double(std::max<long>(passes, 1));
  printf("PERF %s: %ld grow phases, %ld passes, %ld status parts, per pass: %.1f cycles, %.1f grow visits, "
         "status %.1f, grow %.1f, drain %.1f, rewake %.1f, settle %.1f, other %.1f\n",
         name.c_str(), long(growth_jobs.size()), passes, status_parts, double(cycles) / count, double(visits) / count,
         double(status) / count, double(grow) / count, double(drain) / count, double(rewake) / count,
         double(settle) / count, double(other) / count);
}

// The LOGICAL record follows the peel of the basis type's last window, whose job loads
// after the final readout. Everything before its load is the wait for the jobs ahead.
std::vector<ReactionSplit> reaction_splits(Testbench &tb, const std::vector<int> &basis_of_shot) {
  std::vector<ReactionSplit> splits;
  const std::vector<JobPhases> &jobs = tb.monitor().jobs();
  const std::vector<ShotInfo> &shots = tb.shots();
  size_t first = 0;
  for (size_t shot = 0; shot < shots.size() && shot < basis_of_shot.size(); shot++) {
    if (shots[shot].latency < 0) continue;
    uint64_t final_cycle = shots[shot].final_cycle;
    uint64_t logical = final_cycle + uint64_t(shots[shot].latency);
    while (first < jobs.size() && jobs[first].start[kPhaseLoad] < final_cycle) first++;
    const JobPhases *last = nullptr;
    for (size_t index = first; index < jobs.size() && jobs[index].start[kPhaseLoad] < logical; index++) {
      const JobPhases &job = jobs[index];
      if (job.type == basis_of_shot[shot] && job.seen[kPhasePeel] && job.done[kPhasePeel] <= logical) last = &job;
    }
    if (last == nullptr) continue;
    ReactionSplit split;
    split.total = logical - final_cycle;
    split.wait = last->start[kPhaseLoad] - final_cycle;
    split.load = last->done[kPhaseLoad] - last->start[kPhaseLoad];
    split.grow = last->done[kPhaseGrow] - last->done[kPhaseLoad];
    split.peel = last->done[kPhasePeel] - last->done[kPhaseGrow];
    split.logical = logical - last->done[kPhasePeel];
    splits.push_back(split);
  }
  return splits;
}

void print_reaction_split(const std::string &name, std::vector<ReactionSplit> splits, long reactions) {
  printf("PERF %s: reaction split over %zu of %ld shots\n", name.c_str(), splits.size(), reactions);
  if (splits.empty()) return;
  std::vector<uint64_t> parts[5];
  for (const ReactionSplit &split : splits) {
    parts[0].push_back(split.wait);
    parts[1].push_back(split.load);
    parts[2].push_back(split.grow);
    parts[3].push_back(split.peel);
    parts[4].push_back(split.logical);
  }
  std::sort(splits.begin(), splits.end(),
            [](const ReactionSplit &a, const ReactionSplit &b) { return a.total < b.total; });
  size_t rank = std::max<size_t>((99 * splits.size() + 99) / 100, 1) - 1;
  const ReactionSplit &at = splits[rank];
  uint64_t at_parts[5] = {at.wait, at.load, at.grow, at.peel, at.logical};
  static const char *const labels[] = {"wait for the jobs ahead", "load", "grow", "peel", "to the LOGICAL record"};
  printf("PERF %s: %-24s %10s %10s %10s\n", name.c_str(), "reaction part", "mean", "p99", "at p99");
  for (int part = 0; part < 5; part++) {
    Percentiles figure = percentiles(parts[part]);
    printf("PERF %s: %-24s %10.1f %10llu %10llu\n", name.c_str(), labels[part], figure.mean,
           (unsigned long long)figure.p99, (unsigned long long)at_parts[part]);
  }
  printf("PERF %s: %-24s %10s %10s %10llu\n", name.c_str(), "reaction", "", "", (unsigned long long)at.total);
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
  growth_jobs.clear();
  growth_target = &tb;

  // The basis changes after every sweep of d shots, so both bases see every phase.
  long rounds_sent = 0;
  int shot = 0;
  std::vector<int> basis_of_shot;
  for (; rounds_sent < total && (!opt.shots_given || shot < opt.shots); shot++) {
    int basis = opt.basis ^ ((shot / d) & 1);
    int rounds = base + shot % d;
    if (basis != tb.config().basis) {
      set_basis(tb, basis);
      tb.load_weights(tables[basis]);
    }
    set_rounds(tb, rounds);
    basis_of_shot.push_back(basis);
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
  print_slowest(name, monitor);
  std::vector<ReactionSplit> splits = reaction_splits(tb, basis_of_shot);
  print_reaction_split(name, splits, reaction.count);
  growth_target = nullptr;

  // targets
  std::string missed;
  char text[96];
  if (windows.count == 0 || reaction.count == 0) missed += " no window or reaction time was measured;";
  if (growth_jobs.empty()) missed += " no grow phase was reported by the growth monitor;";
  if (long(splits.size()) != reaction.count) missed += " a reaction time could not be split;";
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

void mq_growth_job(int cycles, int passes, int status_parts, int grow_visits, int frontier_peak, int status_cycles,
                   int grow_cycles, int drain_cycles, int rewake_cycles, int settle_cycles, int other_cycles) {
  if (mq::growth_target == nullptr || mq::growth_target->monitor().jobs().empty()) return;
  mq::GrowthJob job;
  job.job = mq::growth_target->monitor().jobs().size() - 1;
  job.cycles = cycles;
  job.passes = passes;
  job.status_parts = status_parts;
  job.grow_visits = grow_visits;
  job.frontier_peak = frontier_peak;
  job.status = status_cycles;
  job.grow = grow_cycles;
  job.drain = drain_cycles;
  job.rewake = rewake_cycles;
  job.settle = settle_cycles;
  job.other = other_cycles;
  mq::growth_jobs.push_back(job);
}
