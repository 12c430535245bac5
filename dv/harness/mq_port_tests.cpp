// Tests of register waits, phase ends under a stop, mode changes and the reset weights
#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "mq_graph.h"
#include "mq_surgery.h"
#include "mq_tests.h"

namespace mq {

namespace {

constexpr int kResetWeight = 2;
constexpr int kWaitLimit = 16;
constexpr int kSweepEnd = 385;
constexpr int kSweepStep = 7;
constexpr int kAimedPatterns = 3;
constexpr int kAimSpread = 3;
constexpr int kScreenAttempts = 2000;
constexpr uint32_t kWatchdogMin = 1024;
constexpr uint32_t kWatchdogMax = 0xFFFFFF;

const char *const kPhaseNames[] = {"load", "grow", "peel", "clear", "idle"};

using Visit = std::function<void(int, int, int, int, int)>;

uint32_t weight_address(int type, int cls, int kind, int a, int b) {
  return uint32_t(b) | uint32_t(a) << 5 | uint32_t(kind) << 10 | uint32_t(cls) << 12 | uint32_t(type) << 14;
}

int stored_weight(const Config &cfg, uint32_t address) {
  return cfg.weights.w[(address >> 14) & 1][(address >> 12) & 3][(address >> 10) & 3][(address >> 5) & 31][address & 31];
}

bool all_out(Testbench &tb) { return tb.drained() && !tb.sink_mid_record() && !tb.apb_busy(); }

// weight entries of one patch
void for_each_entry(int d, const Visit &visit) {
  for (int type = 0; type < 2; type++)
    for (int cls = 0; cls < 3; cls++)
      for (int kind = 0; kind < 3; kind++) {
        int rows = kind == kKindTime ? d + 1 : d;
        int columns = kind == kKindTime ? (d - 1) / 2 : d;
        for (int a = 0; a < rows; a++)
          for (int b = 0; b < columns; b++) visit(type, cls, kind, a, b);
      }
}

// Every entry of the current mode gets a weight from 1 to 4
void write_random_weights(Testbench &tb) {
  const Config &cfg = tb.config();
  Visit write = [&](int type, int cls, int kind, int a, int b) {
    tb.write_weight(type, cls, kind, a, b, 1 + int(tb.rng()() % 4));
  };
  if (cfg.two_patches)
    for_each_surgery_weight(cfg.d, cfg.merge_xx, write);
  else
    for_each_entry(cfg.d, write);
  tb.update_model_config();
}

// Phase of the job running at cycle, kPhases when none runs
int phase_at(const std::vector<JobPhases> &jobs, uint64_t cycle) {
  for (auto job = jobs.rbegin(); job != jobs.rend(); ++job) {
    if (job->start[kPhaseLoad] > cycle) continue;
    uint64_t end = job->seen[kPhaseClear] ? job->done[kPhaseClear] : job->abandoned ? job->abandon_cycle : UINT64_MAX;
    if (cycle > end) return kPhases;
    int phase = kPhaseLoad;
    for (int next = kPhaseGrow; next < kPhases; next++)
      if (job->start[next] >= job->start[kPhaseLoad] && job->start[next] > 0 && job->start[next] <= cycle) phase = next;
    return phase;
  }
  return kPhases;
}

// Whether [first, last] meets a phase of any job
bool meets_phase(const std::vector<JobPhases> &jobs, int phase, uint64_t first, uint64_t last) {
  for (const JobPhases &job : jobs) {
    if (job.start[phase] == 0 || job.start[phase] < job.start[kPhaseLoad]) continue;
    uint64_t end = job.seen[phase] ? job.done[phase] : job.abandoned ? job.abandon_cycle : UINT64_MAX;
    if (job.start[phase] <= last && end >= first) return true;
  }
  return false;
}

// WEIGHT_DATA read back to back while an experiment decodes
int test_weight_read_busy(Testbench &tb) {
  const Options &opt = tb.options();
  const std::string &name = opt.name;
  int d = opt.d;
  start(tb, d, rounds_for(tb, 0), opt.basis);
  write_random_weights(tb);
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  std::vector<uint32_t> entries;
  for_each_entry(d, [&](int type, int cls, int kind, int a, int b) {
    entries.push_back(weight_address(type, cls, kind, a, b));
  });

  struct Access {
    uint64_t first;
    uint64_t last;
    int waits;
  };
  std::vector<Access> accesses;
  int longest = 0;
  long busy_reads = 0;
  for (int shot = 0; shot < opt.shots; shot++) {
    // the first experiment reads the entry that the weight writes left in WEIGHT_ADDR
    if (shot > 0) {
      tb.wait_idle();
      tb.write_ok(kRegWeightAddr, entries[tb.rng()() % entries.size()], "WEIGHT_ADDR");
    }
    uint32_t address = read(tb, kRegWeightAddr);
    uint32_t expected = uint32_t(stored_weight(tb.config(), address));

    send_quiet_shot(tb, sampler);
    while (!all_out(tb)) {
      uint64_t posted = tb.cycle();
      ApbResult result = tb.apb_read(kRegWeightData);
      int waits = int(result.cycle - posted - 1);
      if (result.slverr || result.rdata != expected) {
        char text[160];
        snprintf(text, sizeof text, "WEIGHT_DATA at WEIGHT_ADDR 0x%04x during the experiment: expected %u, observed %u%s",
                 address, expected, result.rdata, result.slverr ? " with PSLVERR" : "");
        tb.fail(text);
      }
      if (waits > kWaitLimit) {
        char text[128];
        snprintf(text, sizeof text, "WEIGHT_DATA read held PREADY low for %d cycles, limit %d", waits, kWaitLimit);
        tb.fail(text);
      }
      longest = std::max(longest, waits);
      accesses.push_back(Access{posted + 1, result.cycle, waits});
      if (!tb.drained()) busy_reads++;
    }
  }

  // reads against the job phases
  const std::vector<JobPhases> &jobs = tb.monitor().jobs();
  long in_phase[kPhases] = {};
  int longest_in_phase[kPhases] = {};
  for (const Access &access : accesses)
    for (int phase = 0; phase < kPhases; phase++)
      if (meets_phase(jobs, phase, access.first, access.last)) {
        in_phase[phase]++;
        longest_in_phase[phase] = std::max(longest_in_phase[phase], access.waits);
      }
  printf("INFO %s: %zu WEIGHT_DATA reads, %ld with records outstanding, longest wait %d cycles\n", name.c_str(),
         accesses.size(), busy_reads, longest);
  for (int phase = 0; phase < kPhases; phase++)
    printf("INFO %s: %ld reads met a %s phase, longest wait there %d cycles\n", name.c_str(), in_phase[phase],
           kPhaseNames[phase], longest_in_phase[phase]);
  cover(tb, in_phase[kPhaseGrow] > 0, "WEIGHT_DATA read while a job grows");
  cover(tb, in_phase[kPhasePeel] > 0, "WEIGHT_DATA read while a job peels");
  check_counters(tb);
  return 0;
}

struct Sweep {
  int hits[kPhases + 1] = {};
  int count = 0;
};

void report_sweep(Testbench &tb, const Sweep &sweep, const char *what) {
  printf("INFO %s: %d %s, taken in", tb.options().name.c_str(), sweep.count, what);
  for (int phase = 0; phase <= kPhases; phase++) printf(" %s %d", kPhaseNames[phase], sweep.hits[phase]);
  printf("\n");
}

// Load ends of the jobs from index first on, in cycles after tlast, up to the end of the sweep
std::vector<uint64_t> load_ends(const std::vector<JobPhases> &jobs, size_t first, uint64_t tlast) {
  std::vector<uint64_t> ends;
  for (size_t k = first; k < jobs.size(); k++) {
    uint64_t done = jobs[k].done[kPhaseLoad];
    if (jobs[k].seen[kPhaseLoad] && done > tlast && done - tlast <= uint64_t(kSweepEnd)) ends.push_back(done - tlast);
  }
  return ends;
}

// Rounds 0 to last of one shot, or every round and the FINAL packet when last is -1. Returns the
// cycle of the last packet's TLAST.
uint64_t send_rounds(Testbench &tb, const Shot &shot, int last = -1) {
  int rounds = int(shot.outcome.size());
  long before = tb.packets_sent();
  tb.send_shot(shot.outcome, shot.erasure, shot.readout, shot.true_observable, last);
  long packets = last < 0 ? rounds + 1 : last + 1;
  tb.run_until([&] { return tb.packets_sent() >= before + packets; }, "the last packet of the shot");
  return tb.cycle() - 1;
}

// Configures a test that aims its stops by cycle, so it takes no port stalls. Returns R.
int start_aimed(Testbench &tb, const std::string &test, int least_rounds) {
  const Options &opt = tb.options();
  int rounds = rounds_for(tb, 0);
  if (opt.backpressure > 0 || opt.gap > 0) tb.fail(test + " aims by cycle and takes no --bp or --gap");
  if (rounds < least_rounds) tb.fail(test + " needs R of at least " + std::to_string(least_rounds));
  start(tb, opt.d, rounds, opt.basis);
  return rounds;
}

// CTRL.SOFT_RESET with its access phase in the given cycle, or as soon after it as the APB allows.
// Returns the phase of the job running in the access cycle, and the access cycle in done.
int soft_reset_at(Testbench &tb, uint64_t access, uint64_t *done = nullptr) {
  tb.run_until([&] { return tb.cycle() + 1 >= access; }, "the soft reset cycle");
  tb.soft_reset_started();
  ApbResult result = tb.apb_write(kRegCtrl, 1);
  tb.check(!result.slverr, "CTRL.SOFT_RESET write answered PSLVERR");
  if (done != nullptr) *done = result.cycle;
  int phase = phase_at(tb.monitor().jobs(), result.cycle);
  wait_soft_reset(tb);
  tb.write_ok(kRegIrqStatus, 8, "IRQ_STATUS clear");
  return phase;
}

// CTRL.SOFT_RESET swept over the last window's jobs, counted from the FINAL packet's TLAST, each soft
// reset followed by a clean experiment. The sweep alone meets the end of a load only now and then, so
// replays of a few syndromes then aim at the load ends that a clean run of each shows. The block's
// timing repeats with the same packets and no port stalls.
int test_stop_at_load_end(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = start_aimed(tb, "stop_at_load_end", 1);
  write_random_weights(tb);
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);

  // sweep, each pass one cycle later than the one before
  Sweep sweep;
  int passes = std::max(1, opt.shots);
  for (int pass = 0; pass < passes; pass++)
    for (int offset = pass % kSweepStep; offset <= kSweepEnd; offset += kSweepStep) {
      uint64_t tlast = send_rounds(tb, sampler.sample(rounds));
      sweep.hits[soft_reset_at(tb, tlast + 1 + uint64_t(offset))]++;
      sweep.count++;
      send_rounds(tb, sampler.sample(rounds));
      tb.drain("experiment after the soft reset");
    }
  report_sweep(tb, sweep, "soft resets swept after the FINAL packet");

  // aimed replays
  Sweep aimed;
  long repeats = 0, replays = 0;
  for (int pattern = 0; pattern < kAimedPatterns; pattern++) {
    Shot shot = sampler.sample(rounds);
    size_t first = tb.monitor().jobs().size();
    uint64_t tlast = send_rounds(tb, shot);
    tb.drain("calibration experiment");
    std::vector<uint64_t> ends = load_ends(tb.monitor().jobs(), first, tlast);
    for (uint64_t end : ends)
      for (int delta = -kAimSpread; delta <= kAimSpread; delta++) {
        uint64_t replay = send_rounds(tb, shot);
        aimed.hits[soft_reset_at(tb, uint64_t(int64_t(replay + end) + delta))]++;
        aimed.count++;

        first = tb.monitor().jobs().size();
        uint64_t again = send_rounds(tb, shot);
        tb.drain("experiment after the soft reset");
        repeats += load_ends(tb.monitor().jobs(), first, again) == ends ? 1 : 0;
        replays++;
      }
  }
  report_sweep(tb, aimed, "soft resets aimed at load ends");
  printf("INFO %s: %ld of %ld clean reruns repeated the load ends of their calibration run\n", opt.name.c_str(),
         repeats, replays);
  cover(tb, sweep.hits[kPhaseGrow] > 0, "soft reset while a job grows");
  cover(tb, aimed.hits[kPhaseLoad] > 0, "aimed soft reset while a job loads");
  return 0;
}

// Soft resets aimed at a history toggle that waits behind the one before it. The commit filter
// drops such a toggle when stopping rises, two cycles after the write's access phase. Calibration
// runs send rounds 0 to 2d - 1 or 3d - 1, so that the jobs of the last window made ready run after
// the last packet, and note the toggle waits. Replays then aim at each wait from a few cycles early.
int test_stop_at_toggle_wait(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = start_aimed(tb, "stop_at_toggle_wait", 3 * d);
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  const std::vector<uint64_t> &waits = tb.monitor().toggle_waits();

  auto clean = [&] {
    send_rounds(tb, sampler.sample(rounds));
    tb.drain("experiment after the soft reset");
  };

  int patterns = 0, calibrations = 0, aimed = 0, hits = 0;
  while (patterns < opt.shots && calibrations < kScreenAttempts) {
    Shot shot = sampler.sample(rounds);
    int last = calibrations % 2 == 0 ? 2 * d - 1 : 3 * d - 1;
    calibrations++;
    uint64_t tlast = send_rounds(tb, shot, last);
    size_t seen = waits.size();
    tb.run(uint64_t(kSweepEnd) * 8);
    std::vector<uint64_t> targets;
    for (size_t k = seen; k < waits.size(); k++)
      if (waits[k] > tlast && (k == seen || waits[k - 1] + 1 != waits[k])) targets.push_back(waits[k] - tlast);
    soft_reset_at(tb, tb.cycle() + 2);
    clean();
    if (targets.empty()) continue;
    patterns++;

    for (uint64_t target : targets)
      for (int delta = -kAimSpread - 1; delta <= 1; delta++) {
        uint64_t replay = send_rounds(tb, shot, last);
        uint64_t access = 0;
        soft_reset_at(tb, uint64_t(int64_t(replay + target) + delta - 1), &access);
        hits += std::find(waits.begin(), waits.end(), access + 2) != waits.end() ? 1 : 0;
        aimed++;
        clean();
      }
  }
  printf("INFO %s: %d of %d calibration runs showed a toggle wait, %d soft resets aimed, %d met a waiting toggle\n",
         opt.name.c_str(), patterns, calibrations, aimed, hits);
  cover(tb, hits > 0, "soft reset whose stop meets a waiting history toggle");
  return 0;
}

// ABORT swept and then aimed like the soft reset, over the jobs of the window that the last round sent
// makes ready. That is round 2d - 1 or 3d - 1: the ingress holds an ABORT header while the history is
// full or after a FINAL packet, so an ABORT there would wait for the jobs instead of meeting them.
int test_abort_at_load_end(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = start_aimed(tb, "abort_at_load_end", 3 * d);
  write_random_weights(tb);
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);

  // no ERROR record, and nothing of the experiment after its ABORT record
  int next_seq = 0;
  int aborted_seq = -1;
  int aborted_round = -1;
  int ended_seq = -1;
  int abort_records = 0;
  uint64_t abort_cycle = 0;
  tb.watch_headers([&](uint64_t cycle, uint64_t header, bool) {
    if ((header & 0xF) == kPacketAbort) abort_cycle = cycle;
  });
  tb.watch_records([&](const Record &record) {
    uint64_t header = record[0];
    int kind = record_kind(header);
    if (kind == kRecordError) tb.fail("ERROR record after an ABORT packet: " + describe_record(record));
    if (kind == kRecordAbort) {
      if (record_seq(header) != aborted_seq || record_round(header) != aborted_round || record_type(header) != 0 ||
          record_code(header) != 0 || record.size() != 1 || (header >> 48) != 0)
        tb.fail("ABORT record differs from SEQ " + std::to_string(aborted_seq) + ", ROUND " +
                std::to_string(aborted_round) + ": " + describe_record(record));
      abort_records++;
      ended_seq = aborted_seq;
      return;
    }
    if (record_seq(header) == ended_seq)
      tb.fail("record after the ABORT record of its experiment: " + describe_record(record));
  });

  // rounds 0 to last, then the ABORT header presented offset cycles after the cycle that follows
  // the last TLAST. Returns the phase at its handshake.
  auto abort_at = [&](const Shot &shot, int last, uint64_t offset) {
    uint64_t tlast = send_rounds(tb, shot, last);
    aborted_seq = next_seq++;
    aborted_round = last + 1;
    TxPacket abort_packet;
    abort_packet.beats = make_abort_packet();
    abort_packet.release = tlast + 1 + offset;
    abort_cycle = 0;
    int records_before = abort_records;
    tb.send(abort_packet);
    tb.run_until([&] { return abort_cycle > 0; }, "the ABORT header");
    tb.drain("records after the ABORT");
    tb.wait_idle();
    if (abort_records != records_before + 1) tb.fail("no ABORT record for the ABORT packet");
    return phase_at(tb.monitor().jobs(), abort_cycle);
  };
  auto clean = [&](const Shot &shot) {
    send_rounds(tb, shot);
    next_seq++;
    tb.drain("experiment after the ABORT");
  };

  // sweep, each pass one cycle later than the one before
  Sweep sweep;
  int passes = std::max(1, opt.shots);
  for (int pass = 0; pass < passes; pass++)
    for (int offset = pass % kSweepStep; offset <= kSweepEnd; offset += kSweepStep) {
      int last = (offset / kSweepStep) % 2 == 0 ? 2 * d - 1 : 3 * d - 1;
      sweep.hits[abort_at(sampler.sample(rounds), last, uint64_t(offset))]++;
      sweep.count++;
      clean(sampler.sample(rounds));
    }
  report_sweep(tb, sweep, "ABORT packets swept");

  // Aimed replays. The calibration run sends its remaining rounds once the sweep range is over.
  Sweep aimed;
  for (int pattern = 0; pattern < kAimedPatterns; pattern++) {
    Shot shot = sampler.sample(rounds);
    int last = pattern % 2 == 0 ? 2 * d - 1 : 3 * d - 1;
    size_t first = tb.monitor().jobs().size();
    long before = tb.packets_sent();
    int index = tb.send_shot(shot.outcome, shot.erasure, shot.readout, shot.true_observable, last);
    tb.run_until([&] { return tb.packets_sent() > before + last; }, "the rounds of the calibration run");
    uint64_t tlast = tb.cycle() - 1;
    tb.run(uint64_t(kSweepEnd) + 1);
    std::vector<uint64_t> ends = load_ends(tb.monitor().jobs(), first, tlast);
    for (int round = last + 1; round <= rounds; round++) {
      TxPacket packet;
      packet.beats = round == rounds ? make_final_packet(d, rounds, shot.readout)
                                     : make_stab_packet(d, kPacketBulk, round, shot.outcome[size_t(round)],
                                                        shot.erasure[size_t(round)]);
      packet.shot = index;
      tb.send(packet);
    }
    next_seq++;
    tb.drain("calibration experiment");

    for (uint64_t end : ends)
      for (int delta = -kAimSpread; delta <= kAimSpread; delta++) {
        int64_t offset = int64_t(end) + delta - 1;
        if (offset < 0) continue;
        aimed.hits[abort_at(shot, last, uint64_t(offset))]++;
        aimed.count++;
        clean(shot);
      }
  }
  tb.watch_records(nullptr);
  tb.watch_headers(nullptr);
  report_sweep(tb, aimed, "ABORT packets aimed at load ends");
  cover(tb, sweep.hits[kPhaseGrow] > 0, "ABORT while a job grows");
  cover(tb, aimed.hits[kPhaseLoad] > 0, "aimed ABORT while a job loads");
  tb.check(read(tb, kRegCntAborts) == tb.model_counters().aborts, "CNT_ABORTS differs from the model");
  return 0;
}

// Load and grow ends of one job, in cycles after its load_start
struct JobEnds {
  uint64_t load = 0;
  uint64_t grow = 0;
  bool grew = false;
  bool grow_started = false;
};

// The one job of a type among the phase monitor's jobs from index first on
JobEnds job_ends(Testbench &tb, size_t first, int type) {
  const std::vector<JobPhases> &jobs = tb.monitor().jobs();
  const JobPhases *found = nullptr;
  for (size_t k = first; k < jobs.size(); k++) {
    if (jobs[k].type != type) continue;
    if (found != nullptr) tb.fail("the phase monitor saw two jobs of type " + std::to_string(type));
    found = &jobs[k];
  }
  if (found == nullptr || !found->seen[kPhaseLoad])
    tb.fail("the phase monitor saw no finished load of type " + std::to_string(type));
  JobEnds ends;
  ends.load = found->done[kPhaseLoad] - found->start[kPhaseLoad];
  ends.grow_started = found->start[kPhaseGrow] > 0;
  ends.grew = found->seen[kPhaseGrow];
  if (ends.grew) ends.grow = found->done[kPhaseGrow] - found->start[kPhaseLoad];
  return ends;
}

std::string describe_ends(const JobEnds &ends) {
  std::string text = "load end " + std::to_string(ends.load);
  if (ends.grew) return text + ", grow end " + std::to_string(ends.grow);
  return text + (ends.grow_started ? ", grow phase without an end" : ", no grow phase");
}

// WATCHDOG stepped by one cycle over the end of a long load and of the grow phase after it. Every
// stabilizer of the basis type is erased in every round of a noiseless experiment of one window per
// type, so that type's job loads every detector. A calibration run at the largest WATCHDOG times the
// job, and each stepped run marks it in the model when a phase ends more than WATCHDOG cycles after
// its load_start. The runs repeat the timing only without port stalls.
int test_watchdog_load_end(Testbench &tb) {
  const Options &opt = tb.options();
  const std::string &name = opt.name;
  int d = opt.d;
  int erased = opt.basis;
  int rounds = start_aimed(tb, "watchdog_load_end", 1);
  if (rounds > 2 * d - 1) tb.fail("watchdog_load_end needs R of at most 2d - 1, one window per type");
  tb.model().trace_jobs(true);

  // noiseless rounds, basis type erased
  Shot shot = shot_from_faults(d, opt.basis, rounds, {});
  std::vector<Plaquette> lattice = plaquettes(d);
  for (int round = 0; round < rounds; round++)
    for (size_t n = 0; n < lattice.size(); n++)
      if (lattice[n].type == erased) shot.erasure[size_t(round)][n] = 1;

  // One experiment at the given WATCHDOG, with the erased type's job marked when it is due to expire.
  // Returns the phase ends of the jobs by type.
  int seq = 0;
  auto experiment = [&](uint32_t limit, bool expire) {
    tb.wait_idle();
    tb.write_ok(kRegWatchdog, limit, "WATCHDOG");
    tb.config().watchdog = limit;
    tb.update_model_config();
    if (expire) tb.model().mark_watchdog(uint32_t(seq), erased, 0);
    uint32_t errors = read(tb, kRegCntErrors);
    size_t first = tb.monitor().jobs().size();

    send_rounds(tb, shot);
    tb.drain("records of the experiment");
    tb.wait_idle();

    bool marked = false;
    for (const JobTrace &job : tb.model().take_jobs())
      if (job.type == erased && job.first_round == 0) marked = job.watchdog;
    char text[128];
    snprintf(text, sizeof text, "WATCHDOG %u: the model's job of the erased type is %smarked", limit,
             marked ? "" : "not ");
    tb.check(marked == expire, text);
    if (!opt.loopback) {
      uint32_t rise = read(tb, kRegCntErrors) - errors;
      snprintf(text, sizeof text, "WATCHDOG %u: CNT_ERRORS rose by %u, expected %d", limit, rise, expire ? 1 : 0);
      tb.check(rise == (expire ? 1u : 0u), text);
    }
    seq++;
    return std::vector<JobEnds>{job_ends(tb, first, 0), job_ends(tb, first, 1)};
  };

  // Calibration
  std::vector<JobEnds> calibration = experiment(kWatchdogMax, false);
  const JobEnds timed = calibration[size_t(erased)];
  const JobEnds other = calibration[size_t(1 - erased)];
  printf("INFO %s: calibration at WATCHDOG 0x%06x: erased type %s; other type %s\n", name.c_str(), kWatchdogMax,
         describe_ends(timed).c_str(), describe_ends(other).c_str());
  uint64_t other_end = other.grew ? other.grow : other.load;
  if (other_end > kWatchdogMin / 2) {
    char text[128];
    snprintf(text, sizeof text, "the other type's job took %llu cycles, above half the least WATCHDOG",
             (unsigned long long)other_end);
    tb.fail(text);
  }
  if (timed.load < kWatchdogMin + 2) tb.fail("the erased type's load ends too early to step WATCHDOG over it");

  // WATCHDOG values over each phase end
  std::vector<uint32_t> limits;
  auto step_over = [&](uint64_t end) {
    for (int delta = -2; delta <= 1; delta++) limits.push_back(uint32_t(int64_t(end) + delta));
  };
  step_over(timed.load);
  if (timed.grew) step_over(timed.grow);
  std::sort(limits.begin(), limits.end());
  limits.erase(std::unique(limits.begin(), limits.end()), limits.end());

  // Stepped runs
  int load_expiries = 0, grow_expiries = 0;
  for (uint32_t limit : limits) {
    bool at_load = timed.load > limit;
    bool at_grow = !at_load && timed.grew && timed.grow > limit;
    const char *expected = at_load ? "load end" : at_grow ? "grow end" : "none";
    // printed ahead of the run, so that a checker that stops the simulation follows its WATCHDOG
    printf("INFO %s: WATCHDOG %u, expected end: %s\n", name.c_str(), limit, expected);
    fflush(stdout);
    const JobEnds job = experiment(limit, at_load || at_grow)[size_t(erased)];

    char text[160];
    snprintf(text, sizeof text, "WATCHDOG %u: the erased type's load took %llu cycles, %llu in the calibration run",
             limit, (unsigned long long)job.load, (unsigned long long)timed.load);
    tb.check(job.load == timed.load, text);
    snprintf(text, sizeof text, "WATCHDOG %u: a grow phase started after a load that ended past the limit", limit);
    tb.check(!at_load || !job.grow_started, text);
    if (!at_load && !at_grow && timed.grew) {
      snprintf(text, sizeof text, "WATCHDOG %u: the grow phase ended %llu cycles after load_start, %llu in the "
               "calibration run", limit, (unsigned long long)job.grow, (unsigned long long)timed.grow);
      tb.check(job.grow == timed.grow, text);
    }
    load_expiries += at_load ? 1 : 0;
    grow_expiries += at_grow ? 1 : 0;
  }
  cover(tb, load_expiries > 0 && limits.back() >= timed.load, "WATCHDOG on both sides of the load end");
  cover(tb, timed.grew && grow_expiries > 0 && limits.back() >= timed.grow, "WATCHDOG on both sides of the grow end");

  // Clean experiment at the test limit
  tb.wait_idle();
  tb.write_ok(kRegWatchdog, opt.watchdog, "WATCHDOG back to the test limit");
  tb.config().watchdog = opt.watchdog;
  tb.update_model_config();
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  send_rounds(tb, sampler.sample(rounds));
  tb.drain("records of the clean experiment");
  check_counters(tb);
  return 0;
}

// One experiment of the mode that MERGE_CFG holds, the two-patch one with a merge or without
void send_experiment(Testbench &tb, Sampler &one_patch, SurgerySampler &two_patches, bool merge) {
  const Config &cfg = tb.config();
  int d = cfg.d;
  int rounds = cfg.rounds;
  if (!cfg.two_patches) {
    send_quiet_shot(tb, one_patch);
    return;
  }
  int merge_round = -1, split_round = -1;
  if (merge) {
    merge_round = 1 + int(tb.rng()() % uint64_t(rounds - 2));
    split_round = merge_round + 1 + int(tb.rng()() % uint64_t(rounds - 1 - merge_round));
  }
  SurgeryShot shot = two_patches.sample(rounds, merge_round, split_round);
  for (int round = 0; round <= rounds; round++) {
    TxPacket packet;
    if (round == rounds) {
      packet.beats = make_surgery_final_packet(d, rounds, shot.readout);
    } else {
      int kind = round == 0             ? kPacketFirst
                 : round == merge_round ? kPacketMerge
                 : round == split_round ? kPacketSplit
                                        : kPacketBulk;
      packet.beats = make_surgery_stab_packet(d, kind, round, shot.outcome[round], shot.erasure[round], shot.strip);
      packet.starts_experiment = round == 0;
    }
    tb.send(packet);
  }
}

void wait_not_busy(Testbench &tb) {
  tb.drain("records before the MERGE_CFG write");
  for (int poll = 0;; poll++) {
    if (!(read(tb, kRegStatus) & kStatusBusy)) return;
    if (poll > 20000) tb.fail("STATUS.BUSY stays 1 after the last record");
    tb.run(8);
  }
}

// TWO_PATCHES cleared after two-patch experiments, then set again
int test_two_patches_clear(Testbench &tb) {
  const Options &opt = tb.options();
  if (!opt.lsx) tb.fail("two_patches_clear needs the lsx build");
  int d = opt.d;
  start(tb, d, rounds_for(tb, 0), opt.basis);
  Sampler one_patch(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  SurgerySampler two_patches[2] = {
      SurgerySampler(d, opt.basis, 0, noise_of(opt.noise), opt.p, opt.seed + 1),
      SurgerySampler(d, opt.basis, 1, noise_of(opt.noise), opt.p, opt.seed + 2)};

  std::vector<uint32_t> modes = {kMergeCfgTwoPatches | kMergeCfgXx};
  for (int pass = 0; pass < std::max(1, opt.shots); pass++)
    for (uint32_t mode : {0u, kMergeCfgTwoPatches, 0u, kMergeCfgTwoPatches | kMergeCfgXx}) modes.push_back(mode);
  int one_patch_runs = 0;
  for (uint32_t mode : modes) {
    wait_not_busy(tb);
    write_merge_cfg(tb, int(mode & kMergeCfgXx), (mode & kMergeCfgTwoPatches) != 0);
    tb.expect_read(kRegMergeCfg, mode, "MERGE_CFG");
    // where an entry is stored depends on MERGE_CFG, so each mode gets its weights again
    write_random_weights(tb);
    if (mode & kMergeCfgTwoPatches) {
      for (bool merge : {true, false}) {
        send_experiment(tb, one_patch, two_patches[mode & kMergeCfgXx], merge);
        tb.drain("records of the two-patch experiment");
      }
    } else {
      send_experiment(tb, one_patch, two_patches[0], false);
      tb.drain("records of the one-patch experiment");
      one_patch_runs++;
    }
  }
  printf("INFO %s: %d one-patch experiments between two-patch ones\n", opt.name.c_str(), one_patch_runs);
  check_counters(tb);
  return 0;
}

// Fault locations of run_circuit in the order it draws them
struct FaultSite {
  CircuitNoise::Location kind;
  int round;
  int layer;
  int ancilla;
  int qubit;
};

std::vector<FaultSite> circuit_locations(int d, int rounds) {
  static const int kOrder[2][4] = {{0, 1, 2, 3}, {0, 2, 1, 3}};
  std::vector<Plaquette> lattice = plaquettes(d);
  int ancillas = int(lattice.size());
  std::vector<FaultSite> locations;
  for (int round = 0; round < rounds; round++) {
    for (int n = 0; n < ancillas; n++) locations.push_back({CircuitNoise::Reset, round, -1, n, -1});
    for (int q = 0; q < d * d; q++) locations.push_back({CircuitNoise::Data, round, -1, -1, q});
    for (int layer = 0; layer < 4; layer++)
      for (int n = 0; n < ancillas; n++) {
        int q = lattice[size_t(n)].corner[kOrder[lattice[size_t(n)].type][layer]];
        if (q >= 0) locations.push_back({CircuitNoise::Pair, round, layer, n, q});
      }
    for (int n = 0; n < ancillas; n++) locations.push_back({CircuitNoise::Measure, round, -1, n, -1});
  }
  for (int q = 0; q < d * d; q++) locations.push_back({CircuitNoise::Readout, rounds, -1, -1, q});
  return locations;
}

int paulis_at(const FaultSite &site) {
  if (site.kind == CircuitNoise::Pair) return 15;
  return site.kind == CircuitNoise::Data ? 3 : 1;
}

// Circuit noise with given Paulis at given locations, which checks that the circuit draws in the listed order
class PlacedFaults : public CircuitNoise {
 public:
  PlacedFaults(const std::vector<FaultSite> &locations, const std::map<size_t, int> &faults)
      : locations_(locations), faults_(faults) {}

  int draw(Location kind, int data_qubit) override {
    if (next_ >= locations_.size() || locations_[next_].kind != kind || locations_[next_].qubit != data_qubit)
      in_order_ = false;
    auto found = faults_.find(next_++);
    return found == faults_.end() ? 0 : found->second;
  }

  bool in_order() const { return in_order_ && next_ == locations_.size(); }

 private:
  const std::vector<FaultSite> &locations_;
  std::map<size_t, int> faults_;
  size_t next_ = 0;
  bool in_order_ = true;
};

size_t find_location(Testbench &tb, const std::vector<FaultSite> &locations, CircuitNoise::Location kind, int round,
                     int layer, int ancilla, int qubit) {
  for (size_t index = 0; index < locations.size(); index++) {
    const FaultSite &site = locations[index];
    if (site.kind == kind && site.round == round && site.layer == layer && (ancilla < 0 || site.ancilla == ancilla) &&
        (qubit < 0 || site.qubit == qubit))
      return index;
  }
  tb.fail("fault location not in the circuit");
}

// Other type's first outcomes at random, as the sampler draws them
std::vector<uint8_t> random_reference(Testbench &tb, int d, int basis) {
  std::vector<Plaquette> lattice = plaquettes(d);
  std::vector<uint8_t> reference(lattice.size(), 0);
  for (size_t n = 0; n < lattice.size(); n++)
    if (lattice[n].type != basis) reference[n] = uint8_t(tb.rng()() & 1);
  return reference;
}

// LOGICAL OUTCOME of one shot on a model of its own
int model_outcome(const Config &cfg, const Shot &shot) {
  int d = cfg.d;
  int rounds = int(shot.outcome.size());
  Model model(cfg);
  for (int round = 0; round < rounds; round++)
    model.push(make_stab_packet(d, round == 0 ? kPacketFirst : kPacketBulk, round, shot.outcome[round], shot.erasure[round]));
  model.push(make_final_packet(d, rounds, shot.readout));
  for (const Record &record : model.take_records())
    if (record_kind(record[0]) == kRecordLogical) return record_outcome(record[0]);
  return -1;
}

Shot placed_shot(Testbench &tb, int d, int basis, int rounds, const std::vector<FaultSite> &locations,
                 const std::map<size_t, int> &faults, int logical) {
  PlacedFaults noise(locations, faults);
  Shot shot = run_circuit(d, basis, rounds, noise, random_reference(tb, d, basis), logical);
  if (!noise.in_order()) tb.fail("the circuit drew its fault locations in another order than listed");
  return shot;
}

// WEIGHT_DATA after rst_n at entries of every kind and class, at d = 3, 5 and D_MAX
void check_reset_weights(Testbench &tb) {
  tb.wait_init_done();
  tb.expect_read(kRegWeightData, kResetWeight, "WEIGHT_DATA at the reset WEIGHT_ADDR");
  int d_max = int(read(tb, kRegBuild) & 0xFF);
  int reads = 1;
  auto expect_entry = [&](int type, int cls, int kind, int a, int b, const char *mode) {
    uint32_t address = weight_address(type, cls, kind, a, b);
    tb.write_ok(kRegWeightAddr, address, "WEIGHT_ADDR");
    char text[96];
    snprintf(text, sizeof text, "reset weight at WEIGHT_ADDR 0x%04x, %s", address, mode);
    tb.expect_read(kRegWeightData, kResetWeight, text);
    reads++;
  };

  for (int d : {3, 5, d_max}) {
    tb.write_ok(kRegDistance, uint32_t(d), "DISTANCE");
    for (int type = 0; type < 2; type++)
      for (int cls = 0; cls < 3; cls++)
        for (int kind = 0; kind < 3; kind++) {
          int rows = kind == kKindTime ? d + 1 : d;
          int columns = kind == kKindTime ? (d - 1) / 2 : d;
          int picks[][2] = {{0, 0}, {rows - 1, columns - 1}, {rows / 2, columns / 2}, {rows - 1, 0}, {0, columns - 1},
                            {int(tb.rng()() % uint64_t(rows)), int(tb.rng()() % uint64_t(columns))}};
          for (auto &pick : picks) expect_entry(type, cls, kind, pick[0], pick[1], "one patch");
        }
  }

  // two-patch ranges of the lsx build at D_MAX
  if (tb.options().lsx) {
    int d = d_max;
    for (uint32_t mode : {kMergeCfgTwoPatches | kMergeCfgXx, kMergeCfgTwoPatches}) {
      tb.write_ok(kRegMergeCfg, mode, "MERGE_CFG");
      int measured = (mode & kMergeCfgXx) ? 0 : 1;
      for (int type = 0; type < 2; type++)
        for (int cls = 0; cls < 3; cls++)
          for (int kind = 0; kind < 3; kind++) {
            bool measured_role = type == measured;
            int rows = kind == kKindTime ? (measured_role ? d + 1 : 2 * d + 2) : (measured_role ? d : 2 * d + 1);
            int columns = kind == kKindTime ? (measured_role ? d : (d - 1) / 2) : (measured_role ? 2 * d + 1 : d);
            int picks[][2] = {{0, 0}, {rows - 1, columns - 1}, {rows / 2, columns / 2},
                              {int(tb.rng()() % uint64_t(rows)), int(tb.rng()() % uint64_t(columns))}};
            for (auto &pick : picks) expect_entry(type, cls, kind, pick[0], pick[1], "two patches");
          }
    }
    tb.write_ok(kRegMergeCfg, 0, "MERGE_CFG back to one patch");
  }
  printf("INFO %s: %d WEIGHT_DATA reads of the reset weights, D_MAX %d\n", tb.options().name.c_str(), reads, d_max);
}

// Reset weights: two circuit faults that a distance-5 decoder corrects, then random fault pairs
int test_reset_weights(Testbench &tb) {
  const Options &opt = tb.options();
  const std::string &name = opt.name;
  const int d = 5;
  const int basis = 1;
  tb.reset(8);

  // A read in the first cycle after reset waits through the initialization sweep
  ApbResult first = tb.apb_read(kRegWeightData);
  tb.check(!first.slverr && first.rdata == uint32_t(kResetWeight), "WEIGHT_DATA read in the initialization sweep");
  check_reset_weights(tb);
  tb.configure(d, 15, basis);
  tb.write_ok(kRegWatchdog, opt.watchdog, "WATCHDOG");
  tb.config().watchdog = opt.watchdog;
  tb.update_model_config();

  // LOGICAL outcome of each experiment by SEQ, against the prepared value
  std::map<int, int> truth;
  std::map<int, std::string> labels;
  int next_seq = 0;
  long wrong = 0, checked = 0;
  tb.watch_records([&](const Record &record) {
    if (record_kind(record[0]) != kRecordLogical) return;
    auto found = truth.find(record_seq(record[0]));
    if (found == truth.end()) tb.fail("LOGICAL record of no experiment sent: " + describe_record(record));
    checked++;
    if (record_outcome(record[0]) != found->second) {
      wrong++;
      printf("INFO %s: LOGICAL OUTCOME %d against the prepared %d, %s\n", name.c_str(), record_outcome(record[0]),
             found->second, labels[found->first].c_str());
    }
    truth.erase(found);
  });
  auto send = [&](const Shot &shot, const std::string &label) {
    truth[next_seq] = shot.true_observable;
    labels[next_seq] = label;
    next_seq++;
    tb.send_shot(shot.outcome, shot.erasure, shot.readout, shot.true_observable);
  };

  // Y on ancilla 14 and X on its data qubit after its fourth CNOT of round 10, X on qubit 1 before round 11
  {
    std::vector<FaultSite> locations = circuit_locations(d, 15);
    std::map<size_t, int> faults;
    faults[find_location(tb, locations, CircuitNoise::Pair, 10, 3, 14, -1)] = 0x1 | 0xC;
    faults[find_location(tb, locations, CircuitNoise::Data, 11, -1, -1, 1)] = 0x1;
    send(placed_shot(tb, d, basis, 15, locations, faults, 0), "directed pair");
    tb.drain("records of the directed pair");
    if (wrong > 0) tb.fail("LOGICAL OUTCOME of the directed pair differs from the prepared 0");
    tb.check(checked == 1, "no LOGICAL record for the directed pair");
  }

  // Random pairs of single faults, a block of shots per R. Plain random pairs rarely need half-edge
  // growth, so every other pair is drawn until the model with every weight 1 decodes it wrongly.
  int blocks[] = {3, 5, 8, 11, 15};
  int per_block = std::max(1, opt.shots / int(sizeof blocks / sizeof blocks[0]));
  int whole_edge_misses = 0;
  for (int rounds : blocks) {
    set_rounds(tb, rounds);
    Config whole_edges = tb.config();
    std::memset(whole_edges.weights.w, 1, sizeof whole_edges.weights.w);
    std::vector<FaultSite> locations = circuit_locations(d, rounds);
    for (int shot = 0; shot < per_block; shot++) {
      Shot sample;
      std::string label;
      for (int attempt = 0; attempt < kScreenAttempts; attempt++) {
        size_t first = tb.rng()() % locations.size();
        size_t second = tb.rng()() % (locations.size() - 1);
        if (second >= first) second++;
        std::map<size_t, int> faults;
        faults[first] = 1 + int(tb.rng()() % uint64_t(paulis_at(locations[first])));
        faults[second] = 1 + int(tb.rng()() % uint64_t(paulis_at(locations[second])));
        int logical = int(tb.rng()() & 1);
        sample = placed_shot(tb, d, basis, rounds, locations, faults, logical);
        char text[96];
        snprintf(text, sizeof text, "R %d, locations %zu and %zu, Paulis %d and %d", rounds, first, second,
                 faults[first], faults[second]);
        label = text;
        if (shot % 2 == 1) break;
        if (model_outcome(whole_edges, sample) != logical) {
          whole_edge_misses++;
          label += ", wrong with every weight 1";
          break;
        }
      }
      tb.run_until([&] { return tb.source_pending() <= 1; }, "ingress to take the previous shot");
      send(sample, label);
    }
  }
  tb.drain("records of the random pairs");
  tb.watch_records(nullptr);
  printf("INFO %s: %ld LOGICAL outcomes checked, %d of them of pairs that every weight 1 decodes wrongly, %ld differ "
         "from the prepared value\n",
         name.c_str(), checked, whole_edge_misses, wrong);
  if (!truth.empty()) tb.fail(std::to_string(truth.size()) + " experiments without a LOGICAL record");
  if (wrong > 0) tb.fail(std::to_string(wrong) + " fault pairs decoded to the wrong LOGICAL OUTCOME");
  return 0;
}

}  // namespace

bool run_port(Testbench &tb, const std::string &test, int &result) {
  if (test == "weight_read_busy") result = test_weight_read_busy(tb);
  else if (test == "stop_at_load_end") result = test_stop_at_load_end(tb);
  else if (test == "abort_at_load_end") result = test_abort_at_load_end(tb);
  else if (test == "stop_at_toggle_wait") result = test_stop_at_toggle_wait(tb);
  else if (test == "watchdog_load_end") result = test_watchdog_load_end(tb);
  else if (test == "two_patches_clear") result = test_two_patches_clear(tb);
  else if (test == "reset_weights") result = test_reset_weights(tb);
  else return false;
  return true;
}

}  // namespace mq
