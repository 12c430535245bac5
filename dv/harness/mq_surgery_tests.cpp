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

constexpr uint32_t kMergeCfgXx = 1u << 0;
constexpr uint32_t kMergeCfgTwoPatches = 1u << 1;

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

void write_merge_cfg(Testbench &tb, int merge_xx, bool two_patches) {
  uint32_t value = (merge_xx ? kMergeCfgXx : 0) | (two_patches ? kMergeCfgTwoPatches : 0);
  tb.write_ok(kRegMergeCfg, value, "MERGE_CFG");
  tb.config().merge_xx = merge_xx;
  tb.config().two_patches = two_patches;
  tb.update_model_config();
}

// Weight entries of the two-patch ranges, in each type's role
void for_each_surgery_weight(int d, int merge_xx, const std::function<void(int, int, int, int, int)> &visit) {
  for (int type = 0; type < 2; type++) {
    bool measured = type == measured_type(merge_xx);
    for (int cls = 0; cls < 3; cls++)
      for (int kind = 0; kind < 3; kind++) {
        int rows, columns;
        if (kind == kKindTime) {
          rows = measured ? d + 1 : 2 * d + 2;
          columns = measured ? d : (d - 1) / 2;
        } else {
          rows = measured ? d : 2 * d + 1;
          columns = measured ? 2 * d + 1 : d;
        }
        for (int a = 0; a < rows; a++)
          for (int b = 0; b < columns; b++) visit(type, cls, kind, a, b);
      }
  }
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

void finish_clean(Testbench &tb, TruthCheck &truth) {
  tb.drain("records of the last shot");
  truth.finish(tb.options().truth_limit);
  check_counters(tb);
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
  finish_clean(tb, truth);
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
  tb.source_pause_after_header(true);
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

// every illegal header sequence of two-patch mode, each followed by a clean experiment
int test_surgery_headers(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  const int F = kPacketFirst, B = kPacketBulk, M = kPacketMerge, S = kPacketSplit, X = kPacketFinal;
  const int short_split = -1;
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
      {"SPLIT without its strip beat", 6, {{F, 0}, {M, 1}, {short_split, 2}}, kErrorEarlyTlast},
  };
  start_two_patches(tb, d, 6, opt.basis, opt.merge_xx);
  SurgerySampler sampler(d, opt.basis, opt.merge_xx, noise_of(opt.noise), opt.p, opt.seed);
  TruthCheck truth(tb);
  int ancillas = 2 * d * d + d - 1;
  for (const HeaderCase &c : cases) {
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
      } else if (kind == short_split) {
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
  truth.finish(opt.truth_limit);
  if (!opt.loopback)
    tb.check(read(tb, kRegCntErrors) == tb.model_counters().errors, "CNT_ERRORS differs from the model");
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
  else return false;
  return true;
}

}  // namespace mq
