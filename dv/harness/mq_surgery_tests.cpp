// Two-patch tests of the lsx build: lattice-surgery shots against the model and the sampler's truth
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "mq_surgery.h"
#include "mq_tests.h"

namespace mq {

namespace {


int measured_type(int merge_xx) { return merge_xx ? 0 : 1; }

// Noiseless values of one experiment's results
struct Truth {
  bool checked = true;
  bool merge = false;
  bool measured_basis = false;
  int merged = 0;
  int logical[2] = {0, 0};
};

// Results as reported, -1 until their record arrives
struct Reported {
  int merged = -1;
  int logical[2] = {-1, -1};
};

// Compares the MERGED and LOGICAL records that the scoreboard has accepted with the sampler's truth.
// Experiments are keyed by SEQ, which counts every accepted FIRST header after rst_n.
class TruthCheck {
 public:
  explicit TruthCheck(Testbench &tb) : tb_(tb) {
    tb.watch_records([this](const Record &record) { observe(record); });
  }
  ~TruthCheck() { tb_.watch_records(nullptr); }

  // Call for every FIRST header sent, with the truth when the experiment is expected to finish
  void started(const Truth *truth) {
    if (truth != nullptr) pending_[next_seq_ & 0xFFFF] = Pending{*truth, Reported()};
    next_seq_++;
  }

  int last_error() const { return last_error_; }
  int errors_seen() const { return errors_seen_; }

  // Every finished experiment has been seen, and the share of wrong results is within the limit
  void finish(int limit_percent) {
    if (!pending_.empty()) {
      char text[128];
      snprintf(text, sizeof text, "%zu experiments without all their LOGICAL and MERGED records, first SEQ %d",
               pending_.size(), pending_.begin()->first);
      tb_.fail(text);
    }
    printf("STAT %s: experiments=%d merged_records=%d checked_experiments=%d checked_merges=%d merged_wrong=%d "
           "logical_wrong=%d\n",
           tb_.options().name.c_str(), finished_, merged_records_, experiments_, merges_, merged_wrong_,
           logical_wrong_);
    int wrong = merged_wrong_ + logical_wrong_;
    int results = merges_ + experiments_;
    if (100 * wrong > limit_percent * results) {
      char text[128];
      snprintf(text, sizeof text, "%d of %d results differ from the sampler's truth, limit %d %%", wrong, results,
               limit_percent);
      tb_.fail(text);
    }
  }

 private:
  void observe(const Record &record) {
    uint64_t header = record[0];
    int kind = record_kind(header);
    if (kind == kRecordError) {
      last_error_ = record_code(header);
      errors_seen_++;
    }
    if (kind != kRecordMerged && kind != kRecordLogical) return;
    auto found = pending_.find(record_seq(header));
    if (found == pending_.end()) return;
    Reported &result = found->second.result;
    if (kind == kRecordMerged) {
      merged_records_++;
      if (!found->second.truth.merge) tb_.fail("MERGED record in an experiment without a merge");
      if (result.merged >= 0) tb_.fail("second MERGED record in one experiment");
      result.merged = record_outcome(header);
    } else {
      int patch = int((header >> 5) & 1);
      if (patch != (result.logical[0] >= 0 ? 1 : 0)) tb_.fail("LOGICAL records not in the order A, B");
      result.logical[patch] = record_outcome(header);
    }
    if (result.logical[1] < 0 || (found->second.truth.merge && result.merged < 0)) return;
    judge(found->second.truth, result);
    pending_.erase(found);
  }

  // The merged parity, and the outcomes, or after a merge in the basis of O only their sum
  void judge(const Truth &truth, const Reported &result) {
    finished_++;
    if (!truth.checked) return;
    experiments_++;
    if (truth.merge) {
      merges_++;
      if (result.merged != truth.merged) merged_wrong_++;
    }
    int a = result.logical[0], b = result.logical[1];
    bool right = truth.merge && !truth.measured_basis ? (a ^ b) == (truth.logical[0] ^ truth.logical[1])
                                                       : a == truth.logical[0] && b == truth.logical[1];
    if (!right) logical_wrong_++;
  }

  struct Pending {
    Truth truth;
    Reported result;
  };

  Testbench &tb_;
  std::map<int, Pending> pending_;
  int next_seq_ = 0;
  int last_error_ = 0;
  int errors_seen_ = 0;
  int merged_records_ = 0;
  int finished_ = 0;
  int experiments_ = 0;
  int merges_ = 0;
  int merged_wrong_ = 0;
  int logical_wrong_ = 0;
};


// Records of the first three experiments that the watchdog tests count
struct SeenRecords {
  int merged = 0;
  int merged_round = -1;
  int merged_raw = -1;
  int merged_corr = -1;
  int watchdogs = 0;
};

void watch_merged_and_watchdog(Testbench &tb, SeenRecords (&seen)[3]) {
  tb.watch_records([&seen](const Record &record) {
    uint64_t header = record[0];
    int seq = record_seq(header);
    if (seq > 2) return;
    SeenRecords &entry = seen[seq];
    if (record_kind(header) == kRecordMerged) {
      entry.merged++;
      entry.merged_round = int((header >> 8) & 0xFFFF);
      entry.merged_raw = int((header >> 49) & 1);
      entry.merged_corr = int((header >> 50) & 1);
    }
    if (record_kind(header) == kRecordError && record_code(header) == kErrorWatchdog) entry.watchdogs++;
  });
}

void write_all_surgery_weights(Testbench &tb, int d, int merge_xx, int weight) {
  for_each_surgery_weight(d, merge_xx, [&](int type, int cls, int kind, int a, int b) {
    tb.write_weight(type, cls, kind, a, b, weight);
  });
}

// RAW: the seam M outcomes of the merge round
int seam_parity(const std::vector<SurgeryPlaquette> &lattice, const SurgeryShot &shot, int merge) {
  int raw = 0;
  for (size_t n = 0; n < lattice.size(); n++)
    if (lattice[n].patch == 2) raw ^= shot.outcome[merge][n];
  return raw;
}

void start_two_patches(Testbench &tb, int d, int rounds, int basis, int merge_xx) {
  start(tb, d, rounds, basis);
  write_merge_cfg(tb, merge_xx, true);
  const Options &opt = tb.options();
  if (opt.weights == "random") {
    for_each_surgery_weight(d, merge_xx, [&](int type, int cls, int kind, int a, int b) {
      tb.write_weight(type, cls, kind, a, b, int(tb.rng()() % 16));
    });
    tb.update_model_config();
  } else if (opt.weights != "uniform") {
    tb.fail("two-patch tests take uniform or random weights");
  }
}

Truth truth_of(Testbench &tb, const SurgeryShot &shot) {
  Truth truth;
  truth.merge = shot.merge_round >= 0;
  // A merge of fewer than d rounds is not fault tolerant, so only its records are compared
  truth.checked = !truth.merge || shot.split_round - shot.merge_round >= tb.config().d;
  truth.measured_basis = tb.options().basis == measured_type(tb.options().merge_xx);
  truth.merged = shot.true_merged;
  truth.logical[0] = shot.true_logical[0];
  truth.logical[1] = shot.true_logical[1];
  return truth;
}

int shot_kind(const SurgeryShot &shot, int round) {
  if (round == 0) return kPacketFirst;
  if (round == shot.merge_round) return kPacketMerge;
  if (round == shot.split_round) return kPacketSplit;
  return kPacketBulk;
}

TxPacket surgery_packet(Testbench &tb, const SurgeryShot &shot, int round) {
  int d = tb.config().d;
  TxPacket packet;
  int rounds = int(shot.outcome.size());
  if (round == rounds) {
    packet.beats = make_surgery_final_packet(d, rounds, shot.readout);
  } else {
    int kind = shot_kind(shot, round);
    packet.beats = make_surgery_stab_packet(d, kind, round, shot.outcome[round], shot.erasure[round], shot.strip);
    packet.starts_experiment = kind == kPacketFirst;
  }
  return packet;
}

// Rounds 0 to last_round, and the FINAL packet when last_round is -1
void send_surgery_shot(Testbench &tb, TruthCheck &truth, const SurgeryShot &shot, int last_round = -1) {
  int rounds = int(shot.outcome.size());
  int stop = last_round >= 0 ? last_round : rounds;
  Truth value = truth_of(tb, shot);
  truth.started(last_round >= 0 ? nullptr : &value);
  for (int round = 0; round <= stop; round++) tb.send(surgery_packet(tb, shot, round));
}

// Random merge and split rounds, and one shot in eight without a merge. Where the rounds leave room,
// three merges in four last at least d rounds, so that the truth check applies to them.
SurgeryShot random_shot(Testbench &tb, SurgerySampler &sampler, int rounds) {
  uint64_t draw = tb.rng()() % 8;
  if (draw == 0) return sampler.sample(rounds, -1, -1);
  int d = tb.config().d;
  int shortest = draw > 2 && rounds >= d + 2 ? d : 1;
  int merge = 1 + int(tb.rng()() % uint64_t(rounds - 1 - shortest));
  int split = merge + shortest + int(tb.rng()() % uint64_t(rounds - merge - shortest));
  return sampler.sample(rounds, merge, split);
}

int surgery_rounds(Testbench &tb) {
  const Options &opt = tb.options();
  if (opt.rounds == "random") return 3 + int(tb.rng()() % uint64_t(3 * opt.d));
  int rounds = atoi(opt.rounds.c_str());
  if (rounds < 3) tb.fail("two-patch tests need at least 3 rounds for a merge");
  return rounds;
}

void finish_clean(Testbench &tb, TruthCheck &truth, bool windows_known = true) {
  tb.drain("records of the last shot");
  truth.finish(tb.options().truth_limit);
  check_counters(tb, windows_known);
}

// merges at random rounds, with the sampler's noise
int test_surgery_random(Testbench &tb) {
  const Options &opt = tb.options();
  start_two_patches(tb, opt.d, surgery_rounds(tb), opt.basis, opt.merge_xx);
  SurgerySampler sampler(opt.d, opt.basis, opt.merge_xx, noise_of(opt.noise), opt.p, opt.seed);
  TruthCheck truth(tb);
  for (int shot = 0; shot < opt.shots; shot++) {
    int rounds = shot == 0 ? tb.config().rounds : surgery_rounds(tb);
    set_rounds(tb, rounds);
    tb.run_until([&] { return tb.source_pending() <= 1; }, "ingress to take the previous shot");
    send_surgery_shot(tb, truth, random_shot(tb, sampler, rounds));
  }
  finish_clean(tb, truth);
  return 0;
}

// merge and split on consecutive rounds
int test_surgery_consecutive(Testbench &tb) {
  const Options &opt = tb.options();
  int rounds = 3 * opt.d + 1;
  start_two_patches(tb, opt.d, rounds, opt.basis, opt.merge_xx);
  SurgerySampler sampler(opt.d, opt.basis, opt.merge_xx, noise_of(opt.noise), opt.p, opt.seed);
  TruthCheck truth(tb);
  for (int shot = 0; shot < opt.shots; shot++) {
    int merge = 1 + shot % (rounds - 2);
    tb.run_until([&] { return tb.source_pending() <= 1; }, "ingress to take the previous shot");
    send_surgery_shot(tb, truth, sampler.sample(rounds, merge, merge + 1));
  }
  finish_clean(tb, truth);
  return 0;
}

// Merge at every round of four windows' worth, with the split at every later round at d = 3 and at
// d phases after the merge otherwise, so both land on every phase and on the commit line
int test_surgery_phases(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 4 * d;
  start_two_patches(tb, d, rounds, opt.basis, opt.merge_xx);
  SurgerySampler sampler(d, opt.basis, opt.merge_xx, noise_of(opt.noise), opt.p, opt.seed);
  TruthCheck truth(tb);
  int shots = 0;
  for (int merge = 1; merge <= rounds - 2; merge++)
    for (int split = merge + 1; split <= rounds - 1; split++) {
      if (d > 3 && split - merge > d) continue;
      if (d > 3 && (split - merge - 1) % 2 != merge % 2) continue;
      tb.run_until([&] { return tb.source_pending() <= 1; }, "ingress to take the previous shot");
      send_surgery_shot(tb, truth, sampler.sample(rounds, merge, split));
      shots++;
    }
  printf("INFO %s: %d merge and split pairs\n", opt.name.c_str(), shots);
  finish_clean(tb, truth);
  return 0;
}

// one data error of either Pauli on a seam column d - 1 or d + 1, shortly before or at the merge
int test_surgery_seam_error(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 3 * d + 1;
  start_two_patches(tb, d, rounds, opt.basis, opt.merge_xx);
  SurgerySampler sampler(d, opt.basis, opt.merge_xx, noise_of(opt.noise), 0.0, opt.seed);
  TruthCheck truth(tb);
  int shots = 0;
  for (int pauli = 0; pauli < 2; pauli++)
    for (int column : {d - 1, d + 1})
      for (int row = 0; row < d; row++)
        for (int before = 0; before <= 2; before++) {
          int merge = d + (shots % d);
          SurgeryFault fault{pauli == 0 ? SurgeryFault::DataX : SurgeryFault::DataZ, merge - before,
                             surgery_qubit(d, row, column)};
          tb.run_until([&] { return tb.source_pending() <= 1; }, "ingress to take the previous shot");
          send_surgery_shot(tb, truth, sampler.sample_faults(rounds, merge, merge + d, {fault}));
          shots++;
        }
  finish_clean(tb, truth);
  return 0;
}

// random strip readout, with a flipped strip readout or strip preparation in some shots, in both bases
int test_surgery_strip(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 3 * d;
  start_two_patches(tb, d, rounds, opt.basis, opt.merge_xx);
  TruthCheck truth(tb);
  for (int shot = 0; shot < opt.shots; shot++) {
    int basis = (opt.basis + shot) % 2;
    set_basis(tb, basis);
    SurgerySampler sampler(d, basis, opt.merge_xx, noise_of(opt.noise), 0.0, opt.seed + uint64_t(shot));
    int merge = 1 + int(tb.rng()() % uint64_t(d));
    int split = merge + d + int(tb.rng()() % uint64_t(rounds - merge - d));
    int row = int(tb.rng()() % uint64_t(d));
    std::vector<SurgeryFault> faults;
    if (shot % 3 == 1) faults.push_back({SurgeryFault::StripReadout, split, row});
    if (shot % 3 == 2) faults.push_back({SurgeryFault::StripPrep, merge, row});
    SurgeryShot sample = sampler.sample_faults(rounds, merge, split, faults);
    Truth value = truth_of(tb, sample);
    value.measured_basis = basis == measured_type(opt.merge_xx);
    truth.started(&value);
    for (int round = 0; round <= rounds; round++) tb.send(surgery_packet(tb, sample, round));
  }
  finish_clean(tb, truth);
  return 0;
}

// ABORT right after the MERGE packet and later while merged, each followed by a clean experiment
int test_surgery_abort(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 3 * d + 1;
  start_two_patches(tb, d, rounds, opt.basis, opt.merge_xx);
  SurgerySampler sampler(d, opt.basis, opt.merge_xx, noise_of(opt.noise), opt.p, opt.seed);
  TruthCheck truth(tb);
  for (int merged_rounds : {0, 1, d, 2 * d - 1}) {
    int merge = 1 + int(tb.rng()() % uint64_t(d));
    SurgeryShot shot = sampler.sample(rounds, merge, rounds - 1);
    send_surgery_shot(tb, truth, shot, merge + merged_rounds);
    TxPacket abort_packet;
    abort_packet.beats = make_abort_packet();
    tb.send(abort_packet);
    tb.drain("records after the ABORT");
    send_surgery_shot(tb, truth, random_shot(tb, sampler, rounds));
    tb.drain("experiment after the ABORT");
  }
  finish_clean(tb, truth, false);
  return 0;
}

// soft reset inside a BULK packet of the merged patch, then a clean experiment
int test_surgery_soft_reset(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 3 * d + 1;
  start_two_patches(tb, d, rounds, opt.basis, opt.merge_xx);
  SurgerySampler sampler(d, opt.basis, opt.merge_xx, noise_of(opt.noise), opt.p, opt.seed);
  TruthCheck truth(tb);
  send_surgery_shot(tb, truth, random_shot(tb, sampler, rounds));
  tb.drain("reference shot");

  int merge = 2;
  int split = rounds - 2;
  long sent = tb.packets_sent();
  send_surgery_shot(tb, truth, sampler.sample(rounds, merge, split), split - 1);
  tb.run_until([&] { return tb.packets_sent() >= sent + merge + d; }, "rounds before the soft reset");
  tb.source_pause_after_beats(1);
  tb.run_until([&] { return tb.source_paused(); }, "a BULK header of the merged patch");
  uint32_t rounds_before = read(tb, kRegCntRounds);

  tb.soft_reset_started();
  tb.source_flush_queued();
  tb.write_ok(kRegCtrl, 1, "CTRL.SOFT_RESET");
  tb.source_resume();
  tb.run_until([&] { return tb.source_idle(); }, "ingress to discard the rest of the packet");
  for (int poll = 0; read(tb, kRegCtrl) & 1; poll++) {
    if (poll > 20000) tb.fail("CTRL.SOFT_RESET never cleared");
    tb.run(8);
  }
  tb.soft_reset_finished();

  tb.check(read(tb, kRegCntRounds) >= rounds_before, "CNT_ROUNDS cleared by soft reset");
  send_surgery_shot(tb, truth, random_shot(tb, sampler, rounds));
  tb.drain("experiment after soft reset");
  tb.wait_idle();
  tb.expect_read(kRegMergeCfg, kMergeCfgTwoPatches | (opt.merge_xx ? kMergeCfgXx : 0), "MERGE_CFG kept");
  truth.finish(opt.truth_limit);
  return 0;
}

struct HeaderCase {
  const char *name;
  int rounds;
  std::vector<std::pair<int, int>> packets;  // kind and ROUND
  int code;
};

const int kShortSplit = -1;  // a SPLIT packet without its strip beat

// One illegal header sequence, its ERROR record, then a complete experiment
void run_header_case(Testbench &tb, TruthCheck &truth, SurgerySampler &sampler, const HeaderCase &c) {
  int d = tb.options().d;
  const int F = kPacketFirst, S = kPacketSplit, X = kPacketFinal;
  int ancillas = 2 * d * d + d - 1;
  set_rounds(tb, c.rounds);
  SurgeryShot shot = sampler.sample(std::max(c.rounds, 4), -1, -1);
  int errors_before = truth.errors_seen();
  for (const auto &[kind, round] : c.packets) {
    TxPacket packet;
    std::vector<uint8_t> outcome = round < int(shot.outcome.size()) ? shot.outcome[round]
                                                                     : std::vector<uint8_t>(ancillas, 0);
    std::vector<uint8_t> erasure(ancillas, 0);
    if (kind == X) {
      packet.beats = make_surgery_final_packet(d, round, shot.readout);
    } else if (kind == kShortSplit) {
      packet.beats = make_surgery_stab_packet(d, S, round, outcome, erasure, shot.strip);
      packet.beats.pop_back();
      packet.beats.back().last = true;
    } else {
      packet.beats = make_surgery_stab_packet(d, kind, round, outcome, erasure, shot.strip);
    }
    packet.starts_experiment = kind == F;
    if (kind == F) truth.started(nullptr);
    tb.send(packet);
  }
  tb.drain(std::string("ERROR and ABORT records of ") + c.name);
  if (truth.errors_seen() != errors_before + 1 || truth.last_error() != c.code) {
    char text[160];
    snprintf(text, sizeof text, "%s: last error code %d after %d ERROR records, expected code %d", c.name,
             truth.last_error(), truth.errors_seen() - errors_before, c.code);
    tb.fail(text);
  }
  int rounds = std::max(c.rounds, 3);
  set_rounds(tb, rounds);
  send_surgery_shot(tb, truth, random_shot(tb, sampler, rounds));
  tb.drain(std::string("experiment after ") + c.name);
}

// every illegal header sequence of two-patch mode, each followed by a clean experiment
int test_surgery_headers(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  const int F = kPacketFirst, B = kPacketBulk, M = kPacketMerge, S = kPacketSplit, X = kPacketFinal;
  std::vector<HeaderCase> cases = {
      {"MERGE with no experiment", 6, {{M, 1}}, kErrorNoFirst},
      {"SPLIT with no experiment", 6, {{S, 2}}, kErrorNoFirst},
      {"MERGE at round 0", 6, {{F, 0}, {M, 0}}, kErrorBadRound},
      {"MERGE out of order", 6, {{F, 0}, {M, 2}}, kErrorBadRound},
      {"SPLIT out of order", 6, {{F, 0}, {M, 1}, {S, 3}}, kErrorBadRound},
      {"MERGE at R", 3, {{F, 0}, {B, 1}, {B, 2}, {M, 3}}, kErrorBadRound},
      {"SPLIT at R", 4, {{F, 0}, {M, 1}, {B, 2}, {B, 3}, {S, 4}}, kErrorBadRound},
      {"FINAL not at R while merged", 5, {{F, 0}, {M, 1}, {B, 2}, {X, 3}}, kErrorBadRound},
      {"MERGE at R - 1", 4, {{F, 0}, {B, 1}, {B, 2}, {M, 3}}, kErrorBadMerge},
      {"MERGE while merged", 6, {{F, 0}, {M, 1}, {B, 2}, {M, 3}}, kErrorBadMerge},
      {"second merge", 6, {{F, 0}, {M, 1}, {S, 2}, {M, 3}}, kErrorBadMerge},
      {"SPLIT while split", 6, {{F, 0}, {B, 1}, {S, 2}}, kErrorBadMerge},
      {"SPLIT after the split", 6, {{F, 0}, {M, 1}, {S, 2}, {S, 3}}, kErrorBadMerge},
      {"FINAL while merged", 3, {{F, 0}, {M, 1}, {B, 2}, {X, 3}}, kErrorBadMerge},
      {"SPLIT without its strip beat", 6, {{F, 0}, {M, 1}, {kShortSplit, 2}}, kErrorEarlyTlast},
  };
  start_two_patches(tb, d, 6, opt.basis, opt.merge_xx);
  SurgerySampler sampler(d, opt.basis, opt.merge_xx, noise_of(opt.noise), opt.p, opt.seed);
  TruthCheck truth(tb);
  for (const HeaderCase &c : cases) run_header_case(tb, truth, sampler, c);
  truth.finish(opt.truth_limit);
  if (!opt.loopback)
    tb.check(read(tb, kRegCntErrors) == tb.model_counters().errors, "CNT_ERRORS differs from the model");
  return 0;
}

// The limits of the header table: the shortest legal merges next to R, and the illegal headers
// whose error depends on the order of the header checks
int test_surgery_header_limits(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  const int F = kPacketFirst, B = kPacketBulk, M = kPacketMerge, S = kPacketSplit;
  start_two_patches(tb, d, 3, opt.basis, opt.merge_xx);
  SurgerySampler sampler(d, opt.basis, opt.merge_xx, noise_of(opt.noise), opt.p, opt.seed);
  TruthCheck truth(tb);

  struct Legal {
    int rounds;
    int merge;
    int split;
  } legal[] = {{3, 1, 2}, {4, 1, 3}, {5, 3, 4}, {6, 4, 5}};
  for (const Legal &c : legal) {
    set_rounds(tb, c.rounds);
    int errors_before = truth.errors_seen();
    send_surgery_shot(tb, truth, sampler.sample(c.rounds, c.merge, c.split));
    tb.drain("legal merge");
    if (truth.errors_seen() != errors_before) {
      char text[128];
      snprintf(text, sizeof text, "MERGE at %d and SPLIT at %d with R = %d refused with code %d", c.merge, c.split,
               c.rounds, truth.last_error());
      tb.fail(text);
    }
  }

  std::vector<HeaderCase> cases = {
      {"MERGE at round 0 with no experiment", 6, {{M, 0}}, kErrorNoFirst},
      {"MERGE at R - 1 = 1", 2, {{F, 0}, {M, 1}}, kErrorBadMerge},
      {"SPLIT at R while split", 3, {{F, 0}, {B, 1}, {B, 2}, {S, 3}}, kErrorBadRound},
      {"MERGE at R while merged", 4, {{F, 0}, {M, 1}, {B, 2}, {B, 3}, {M, 4}}, kErrorBadRound},
      {"SPLIT out of order while split", 6, {{F, 0}, {B, 1}, {S, 3}}, kErrorBadRound},
  };
  for (const HeaderCase &c : cases) run_header_case(tb, truth, sampler, c);
  truth.finish(opt.truth_limit);
  if (!opt.loopback)
    tb.check(read(tb, kRegCntErrors) == tb.model_counters().errors, "CNT_ERRORS differs from the model");
  return 0;
}

// A patch detector next to the seam and the seam M detectors it touches in layer t_m
struct SeamSide {
  const char *name;
  int row;                // global plaquette (row, column)
  int column;
  int directions[2];      // toward the two seam detectors
};

// The job of the measured type that commits layer t_m, from the model's trace
const JobTrace *committing_job(const std::vector<JobTrace> &jobs, int type, int merge, int d) {
  for (const JobTrace &job : jobs)
    if (job.type == type && job.first_round <= merge && (job.last || merge < job.first_round + d)) return &job;
  return nullptr;
}

// An M-type data error just before round t_m on a qubit that a patch plaquette shares with a seam M
// plaquette, with the seam ancilla erased in the MERGE packet and the other seam edge cheaper in the
// table. Each case runs again without the erasure, where the other edge must win.
int test_surgery_erased_seam(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 3 * d + 1;
  int merge = d + 1;
  int split = merge + d;
  int measured = measured_type(opt.merge_xx);
  start_two_patches(tb, d, rounds, opt.basis, opt.merge_xx);
  SurgerySampler sampler(d, opt.basis, opt.merge_xx, noise_of(opt.noise), 0.0, opt.seed);
  std::vector<SurgeryPlaquette> lattice = surgery_lattice(d, opt.merge_xx);
  Geometry geometry(d, 2, 0);
  TruthCheck truth(tb);
  tb.model().trace_jobs(true);

  // Every BULK weight of M at 4, except one SPACE weight of 2 set per case
  for_each_surgery_weight(d, opt.merge_xx, [&](int type, int cls, int kind, int a, int b) {
    if (type == measured && cls == kClassBulk) tb.write_weight(type, cls, kind, a, b, 4);
  });
  tb.update_model_config();

  const SeamSide sides[] = {
      {"A", 2, d - 1, {kDirNE, kDirSE}},
      {"B", 1, d + 2, {kDirNW, kDirSW}},
  };
  int cases = 0;
  for (const SeamSide &side : sides)
    for (int pick = 0; pick < 2; pick++) {
      int u = side.row;
      int s = geometry.slot(u, side.column);
      int erased_dir = side.directions[pick];
      int other_dir = side.directions[1 - pick];
      int erased_a, erased_b, other_a, other_b;
      if (!geometry.data_qubit(u, s, erased_dir, erased_a, erased_b) ||
          !geometry.data_qubit(u, s, other_dir, other_a, other_b))
        tb.fail("seam case without its data qubits");
      int seam_row = u + ((erased_dir == kDirNE || erased_dir == kDirNW) ? -1 : 1);
      int seam_ancilla = -1;
      for (size_t n = 0; n < lattice.size(); n++)
        if (lattice[n].patch == 2 && lattice[n].i == seam_row) seam_ancilla = int(n);
      if (seam_ancilla < 0) tb.fail("seam ancilla not in the lattice");

      tb.wait_idle();
      tb.write_weight(measured, kClassBulk, kKindSpace, other_a, other_b, 2);
      tb.update_model_config();

      SurgeryFault fault{opt.merge_xx ? SurgeryFault::DataZ : SurgeryFault::DataX, merge,
                         surgery_qubit(d, erased_a, erased_b)};
      SurgeryShot shot = sampler.sample_faults(rounds, merge, split, {fault});
      for (int erased = 1; erased >= 0; erased--) {
        shot.erasure[merge][seam_ancilla] = uint8_t(erased);
        send_surgery_shot(tb, truth, shot);
        tb.drain("records of the erased seam case");
        cases++;

        // The lone defect sits next to the erased seam detector and leaves through the expected edge
        std::vector<JobTrace> jobs = tb.model().take_jobs();
        const JobTrace *job = committing_job(jobs, measured, merge, d);
        char where[96];
        snprintf(where, sizeof where, "side %s, erased seam row %d, %s", side.name, seam_row,
                 erased ? "erased" : "not erased");
        if (job == nullptr) tb.fail(std::string("no job commits layer t_m: ") + where);
        const Window &window = job->window;
        Geometry shape = window_geometry(window);
        int layer = merge - job->first_round;
        int defects = 0;
        for (uint8_t event : window.events) defects += event;
        int fl, fu, fs;
        BoundaryKind kind;
        bool edge = neighbour_kind(window, layer, u, s, erased_dir, fl, fu, fs, kind);
        if (defects != 1 || !window.events[shape.address(layer, u, s)])
          tb.fail(std::string("the defect is not alone next to the seam: ") + where);
        if (!edge || kind != kBoundaryMerge || fu != seam_row || fs != shape.seam_slot() ||
            window.erasures[shape.address(layer, fu, fs)] != erased)
          tb.fail(std::string("the seam detector is not the erased merge boundary: ") + where);
        int expected_dir = erased ? erased_dir : other_dir;
        if (job->correction.size() != 1 || !job->correction[0].boundary || job->correction[0].dir != expected_dir ||
            job->correction[0].layer != layer || job->correction[0].row != u || job->correction[0].slot != s)
          tb.fail(std::string("the correction does not leave through the expected seam edge: ") + where);
      }

      tb.wait_idle();
      tb.write_weight(measured, kClassBulk, kKindSpace, other_a, other_b, 4);
      tb.update_model_config();
    }
  printf("INFO %s: %d experiments\n", opt.name.c_str(), cases);
  finish_clean(tb, truth);
  return 0;
}

// The measured type's job that commits t_m ends by the watchdog, first in the first window and then
// in the second, after the first window has committed a flip on a seam column. Its MERGED record still
// comes, with RAW and the CORR of the earlier jobs, and a third experiment decodes normally.
int test_surgery_watchdog(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 3 * d + 1;
  int measured = measured_type(opt.merge_xx);
  start_two_patches(tb, d, rounds, opt.basis, opt.merge_xx);
  tb.write_ok(kRegWatchdog, 1024, "WATCHDOG at its minimum");
  tb.config().watchdog = 1024;
  write_all_surgery_weights(tb, d, opt.merge_xx, 15);
  tb.update_model_config();
  tb.model().trace_jobs(true);

  SeenRecords seen[3];
  watch_merged_and_watchdog(tb, seen);

  struct Dense {
    int merge;
    int split;
    int dense_from;         // d - 1 random rounds from here, the rest noiseless
    int seam_fault_round;   // -1 for none
    int corr;
    int watchdogs;
  } cases[] = {
      {2, 2 + d, 0, -1, 0, 2},
      {d + 1, 2 * d + 1, 2 * d, 2, 1, 4},
  };
  SurgerySampler sampler(d, opt.basis, opt.merge_xx, noise_of(opt.noise), opt.p, opt.seed);
  std::vector<SurgeryPlaquette> lattice = surgery_lattice(d, opt.merge_xx);
  for (int seq = 0; seq < 2; seq++) {
    const Dense &c = cases[seq];
    std::vector<SurgeryFault> faults;
    if (c.seam_fault_round >= 0)
      faults.push_back({opt.merge_xx ? SurgeryFault::DataZ : SurgeryFault::DataX, c.seam_fault_round,
                        surgery_qubit(d, 1, d - 1)});
    SurgeryShot shot = sampler.sample_faults(rounds, c.merge, c.split, faults);
    for (int round = c.dense_from; round < c.dense_from + d - 1; round++)
      for (size_t n = 0; n < lattice.size(); n++) shot.outcome[round][n] = uint8_t(tb.rng()() & 1);
    int raw = seam_parity(lattice, shot, c.merge);

    // Every job that holds a random layer runs past 1024 cycles at weight 15
    for (int type = 0; type < 2; type++) {
      tb.model().mark_watchdog(uint32_t(seq), type, c.dense_from);
      if (c.dense_from > 0) tb.model().mark_watchdog(uint32_t(seq), type, c.dense_from - d);
    }
    for (int round = 0; round <= rounds; round++) tb.send(surgery_packet(tb, shot, round));
    tb.drain("records of a dense experiment");

    std::vector<JobTrace> jobs = tb.model().take_jobs();
    const JobTrace *job = committing_job(jobs, measured, c.merge, d);
    char text[160];
    snprintf(text, sizeof text, "experiment %d: the job that commits t_m is not a watchdog job", seq);
    tb.check(job != nullptr && job->watchdog, text);
    snprintf(text, sizeof text,
             "experiment %d: MERGED records %d, ROUND %d, RAW %d, CORR %d, expected RAW %d and CORR %d", seq,
             seen[seq].merged, seen[seq].merged_round, seen[seq].merged_raw, seen[seq].merged_corr, raw, c.corr);
    tb.check(seen[seq].merged == 1 && seen[seq].merged_round == c.merge && seen[seq].merged_raw == raw &&
                 seen[seq].merged_corr == c.corr,
             text);
    snprintf(text, sizeof text, "experiment %d: %d WATCHDOG ERROR records, expected %d", seq, seen[seq].watchdogs,
             c.watchdogs);
    tb.check(seen[seq].watchdogs == c.watchdogs, text);
  }
  if (!opt.loopback) tb.check(read(tb, kRegCntErrors) == 6, "CNT_ERRORS after the dense experiments differs from 6");

  tb.wait_idle();
  tb.write_ok(kRegWatchdog, opt.watchdog, "WATCHDOG back to the test limit");
  tb.config().watchdog = opt.watchdog;
  tb.update_model_config();
  SurgeryShot quiet = sampler.sample(rounds, 2, 2 + d);
  for (int round = 0; round <= rounds; round++) tb.send(surgery_packet(tb, quiet, round));
  tb.drain("records of the quiet experiment");
  tb.check(seen[2].merged == 1 && seen[2].watchdogs == 0, "quiet experiment: one MERGED record, no watchdog");
  tb.watch_records(nullptr);
  return 0;
}

// Load and grow cycles of the phase monitor's jobs from index first on, keyed by type and first round.
// An abandoned run is skipped, because its window runs again in its place.
std::map<std::pair<int, int>, uint64_t> job_cycles(Testbench &tb, size_t first, int d) {
  std::map<std::pair<int, int>, uint64_t> cycles;
  const std::vector<JobPhases> &jobs = tb.monitor().jobs();
  int windows[2] = {0, 0};
  for (size_t n = first; n < jobs.size(); n++) {
    const JobPhases &job = jobs[n];
    if (job.abandoned) continue;
    // a window without events skips growth
    int phase = job.seen[kPhaseGrow] ? kPhaseGrow : kPhaseLoad;
    cycles[{job.type, d * windows[job.type]++}] = job.done[phase] - job.start[kPhaseLoad];
  }
  return cycles;
}

// The measured type's job that commits t_m ends by the watchdog after the first window has committed
// a flip on seam column d - 1, so its MERGED record carries RAW and a CORR of 1 from that window alone.
// The shot runs twice, first with the test's raised watchdog to time every job, then at 1024 cycles.
// A clean experiment follows.
int test_surgery_watchdog_seam(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 3 * d + 1;
  int merge = d + 1;
  int split = 2 * d + 1;
  int measured = measured_type(opt.merge_xx);
  const uint32_t limit = 1024;
  if (opt.basis != measured) tb.fail("the watchdog seam test needs the measured type as basis");
  start_two_patches(tb, d, rounds, opt.basis, opt.merge_xx);
  write_all_surgery_weights(tb, d, opt.merge_xx, 15);
  tb.update_model_config();
  tb.model().trace_jobs(true);

  SeenRecords seen[3];
  watch_merged_and_watchdog(tb, seen);

  // Seam flip in round 2, random M outcomes in rounds 2d to 3d - 1
  SurgerySampler sampler(d, opt.basis, opt.merge_xx, noise_of(opt.noise), opt.p, opt.seed);
  std::vector<SurgeryPlaquette> lattice = surgery_lattice(d, opt.merge_xx);
  SurgeryFault fault{opt.merge_xx ? SurgeryFault::DataZ : SurgeryFault::DataX, 2, surgery_qubit(d, 1, d - 1)};
  SurgeryShot shot = sampler.sample_faults(rounds, merge, split, {fault});
  for (int round = 2 * d; round < 3 * d; round++)
    for (size_t n = 0; n < lattice.size(); n++)
      if (lattice[n].measured && lattice[n].patch != 2) shot.outcome[round][n] = uint8_t(tb.rng()() & 1);
  int raw = seam_parity(lattice, shot, merge);

  // Only the measured type's windows from d and 2d hold random layers, so only its jobs end by the
  // watchdog.
  const std::pair<int, int> marked[] = {{measured, d}, {measured, 2 * d}};
  auto is_marked = [&](const std::pair<int, int> &job) {
    return job == marked[0] || job == marked[1];
  };

  // Timing run
  size_t first_job = tb.monitor().jobs().size();
  for (int round = 0; round <= rounds; round++) tb.send(surgery_packet(tb, shot, round));
  tb.drain("records of the timing run");
  tb.model().take_jobs();
  if (!opt.loopback) {
    // Seed 225 at d = 7: marked jobs 3766 and 4111 cycles (3.7 times the limit), the others at most 129
    std::map<std::pair<int, int>, uint64_t> cycles = job_cycles(tb, first_job, d);
    if (cycles.size() != 6) tb.fail("timing run: the phase monitor did not see six jobs");
    for (const auto &entry : cycles) {
      bool overrun = is_marked(entry.first);
      printf("INFO %s: type %d, first round %d: %llu cycles of load and grow%s\n", opt.name.c_str(),
             entry.first.first, entry.first.second, (unsigned long long)entry.second, overrun ? ", marked" : "");
      char text[160];
      snprintf(text, sizeof text, "timing run: job of type %d from round %d took %llu cycles, %s", entry.first.first,
               entry.first.second, (unsigned long long)entry.second,
               overrun ? "below twice the watchdog" : "above half the watchdog");
      tb.check(overrun ? entry.second >= 2 * limit : entry.second <= limit / 2, text);
    }
  }
  tb.check(seen[0].merged == 1 && seen[0].merged_corr == 1 && seen[0].watchdogs == 0,
           "timing run: expected one MERGED record with CORR 1 and no watchdog");

  // Watchdog run
  tb.wait_idle();
  tb.write_ok(kRegWatchdog, limit, "WATCHDOG at its minimum");
  tb.config().watchdog = limit;
  tb.update_model_config();
  for (const auto &job : marked) tb.model().mark_watchdog(1, job.first, job.second);
  for (int round = 0; round <= rounds; round++) tb.send(surgery_packet(tb, shot, round));
  tb.drain("records of the watchdog run");

  std::vector<JobTrace> jobs = tb.model().take_jobs();
  const JobTrace *job = committing_job(jobs, measured, merge, d);
  tb.check(job != nullptr && job->watchdog && job->first_round == d,
           "watchdog run: the job that commits t_m is not the marked one");
  char text[160];
  snprintf(text, sizeof text, "watchdog run: MERGED records %d, ROUND %d, RAW %d, CORR %d, expected RAW %d and CORR 1",
           seen[1].merged, seen[1].merged_round, seen[1].merged_raw, seen[1].merged_corr, raw);
  tb.check(seen[1].merged == 1 && seen[1].merged_round == merge && seen[1].merged_raw == raw &&
               seen[1].merged_corr == 1,
           text);
  snprintf(text, sizeof text, "watchdog run: %d WATCHDOG ERROR records, expected 2", seen[1].watchdogs);
  tb.check(seen[1].watchdogs == 2, text);
  if (!opt.loopback)
    tb.check(read(tb, kRegCntErrors) == tb.model_counters().errors, "CNT_ERRORS differs from the model");

  // Clean experiment
  tb.wait_idle();
  tb.write_ok(kRegWatchdog, opt.watchdog, "WATCHDOG back to the test limit");
  tb.config().watchdog = opt.watchdog;
  tb.update_model_config();
  SurgeryShot clean = sampler.sample(rounds, merge, split);
  for (int round = 0; round <= rounds; round++) tb.send(surgery_packet(tb, clean, round));
  tb.drain("records of the clean experiment");
  tb.check(seen[2].merged == 1 && seen[2].watchdogs == 0, "clean experiment: expected one MERGED record, no watchdog");
  tb.watch_records(nullptr);
  return 0;
}

const int kTouchedEntries = 768;

// Random O outcomes in every round, so that an O window holds more defects than the load's touched list
// and the peeler finds its start points by the overflow scan. The M outcomes stay noiseless, so with M
// as the basis every LOGICAL and MERGED result must match the sampler's truth. With --merge-round the
// experiments merge there and split d rounds later.
int test_surgery_scan_overflow(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = surgery_rounds(tb);
  int other = 1 - measured_type(opt.merge_xx);
  int merge = opt.merge_round;
  int split = merge >= 0 ? merge + d : -1;
  if (opt.basis == other) tb.fail("the scan overflow test needs the measured type as basis");
  if (merge >= 0 && (merge < 1 || split > rounds - 1)) tb.fail("no room for d merged rounds after --merge-round");
  start_two_patches(tb, d, rounds, opt.basis, opt.merge_xx);
  tb.model().trace_jobs(true);
  SurgerySampler sampler(d, opt.basis, opt.merge_xx, noise_of(opt.noise), 0.0, opt.seed);
  std::vector<SurgeryPlaquette> lattice = surgery_lattice(d, opt.merge_xx);
  TruthCheck truth(tb);

  for (int experiment = 0; experiment < opt.shots; experiment++) {
    SurgeryShot shot = sampler.sample_faults(rounds, merge, split, {});
    for (int round = 0; round < rounds; round++)
      for (size_t n = 0; n < lattice.size(); n++)
        if (!lattice[n].measured) shot.outcome[round][n] = uint8_t(tb.rng()() & 1);
    tb.run_until([&] { return tb.source_pending() <= 1; }, "ingress to take the previous experiment");
    send_surgery_shot(tb, truth, shot);
  }
  tb.drain("records of the dense experiments");

  // O windows over the touched list, by the model
  int overflowed = 0;
  for (const JobTrace &job : tb.model().take_jobs()) {
    if (job.type != other) continue;
    int listed = 0;
    for (size_t k = 0; k < job.window.events.size(); k++)
      if (job.window.events[k] || (k < job.window.erasures.size() && job.window.erasures[k])) listed++;
    bool over = listed > kTouchedEntries;
    if (over) overflowed++;
    printf("INFO %s: SEQ %u, O window from round %d, %d layers, load lists %d%s\n", opt.name.c_str(), job.seq,
           job.first_round, job.window.layers, listed, over ? ", over the touched list" : "");
  }

  // O jobs of the block
  int peeled = 0;
  const std::vector<JobPhases> &jobs = tb.monitor().jobs();
  for (size_t n = 0; n < jobs.size(); n++) {
    const JobPhases &job = jobs[n];
    if (job.type != other) continue;
    auto cycles = [&](int phase) {
      return job.seen[phase] ? (unsigned long long)(job.done[phase] - job.start[phase]) : 0ull;
    };
    if (job.committed && job.seen[kPhasePeel]) peeled++;
    printf("INFO %s: O job %zu: load %llu, grow %llu, peel %llu cycles%s\n", opt.name.c_str(), n, cycles(kPhaseLoad),
           cycles(kPhaseGrow), cycles(kPhasePeel), job.committed ? "" : ", not committed");
  }

  cover(tb, overflowed > 0, std::to_string(overflowed) + " O windows over the touched list");
  cover(tb, peeled >= overflowed, std::to_string(peeled) + " committed O jobs with a peel");
  if (!opt.loopback) {
    uint32_t fallback = read(tb, kRegCntFallback);
    printf("INFO %s: CNT_FALLBACK %u\n", opt.name.c_str(), fallback);
    char text[96];
    snprintf(text, sizeof text, "CNT_FALLBACK %u below the %d O windows over the touched list", fallback,
             overflowed);
    tb.check(fallback >= uint32_t(overflowed), text);
  }
  finish_clean(tb, truth);
  return 0;
}

// MERGE and SPLIT refused with BAD_KIND by the mem build and by the lsx build in one-patch mode
int test_surgery_bad_kind(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = d + 3;
  start(tb, d, rounds, opt.basis);
  if (opt.lsx)
    write_merge_cfg(tb, 1, false);
  else
    tb.write_refused(kRegMergeCfg, kMergeCfgXx | kMergeCfgTwoPatches, "MERGE_CFG in the mem build");
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  TruthCheck truth(tb);

  struct Case {
    const char *name;
    int kind;
    int round;
    int rounds_before;  // packets of the experiment sent first, 0 for none
  } cases[] = {
      {"MERGE with no experiment", kPacketMerge, 1, 0},   {"SPLIT with no experiment", kPacketSplit, 2, 0},
      {"MERGE in round 1", kPacketMerge, 1, 1},           {"MERGE in round 2", kPacketMerge, 2, 2},
      {"SPLIT after BULK", kPacketSplit, 3, 3},          {"MERGE at R", kPacketMerge, rounds, rounds},
      {"SPLIT out of order", kPacketSplit, 5, 2},
  };
  for (const Case &c : cases) {
    Shot shot = sampler.sample(rounds);
    if (c.rounds_before > 0) {
      tb.send_shot(shot.outcome, shot.erasure, shot.readout, -1, c.rounds_before - 1);
      truth.started(nullptr);
    }
    int errors_before = truth.errors_seen();
    TxPacket packet;
    int round = std::min(c.round, rounds - 1);
    packet.beats = make_stab_packet(d, c.kind, c.round, shot.outcome[round], shot.erasure[round]);
    tb.send(packet);
    tb.drain(std::string("ERROR and ABORT records of ") + c.name);
    if (truth.errors_seen() != errors_before + 1 || truth.last_error() != kErrorBadKind) {
      char text[160];
      snprintf(text, sizeof text, "%s: last error code %d after %d ERROR records, expected BAD_KIND", c.name,
               truth.last_error(), truth.errors_seen() - errors_before);
      tb.fail(text);
    }
    send_quiet_shot(tb, sampler);
    truth.started(nullptr);
    tb.drain(std::string("experiment after ") + c.name);
  }
  if (!opt.loopback)
    tb.check(read(tb, kRegCntErrors) == tb.model_counters().errors, "CNT_ERRORS differs from the model");
  return 0;
}

}  // namespace

bool run_surgery(Testbench &tb, const std::string &test, int &result) {
  if (test == "surgery_bad_kind") {
    result = test_surgery_bad_kind(tb);
    return true;
  }
  if (test.rfind("surgery_", 0) != 0) return false;
  if (!tb.options().lsx) tb.fail("two-patch tests run on the lsx build");
  if (test == "surgery_random") result = test_surgery_random(tb);
  else if (test == "surgery_consecutive") result = test_surgery_consecutive(tb);
  else if (test == "surgery_phases") result = test_surgery_phases(tb);
  else if (test == "surgery_seam_error") result = test_surgery_seam_error(tb);
  else if (test == "surgery_strip") result = test_surgery_strip(tb);
  else if (test == "surgery_abort") result = test_surgery_abort(tb);
  else if (test == "surgery_soft_reset") result = test_surgery_soft_reset(tb);
  else if (test == "surgery_headers") result = test_surgery_headers(tb);
  else if (test == "surgery_header_limits") result = test_surgery_header_limits(tb);
  else if (test == "surgery_erased_seam") result = test_surgery_erased_seam(tb);
  else if (test == "surgery_watchdog") result = test_surgery_watchdog(tb);
  else if (test == "surgery_watchdog_seam") result = test_surgery_watchdog_seam(tb);
  else if (test == "surgery_scan_overflow") result = test_surgery_scan_overflow(tb);
  else return false;
  return true;
}

}  // namespace mq
