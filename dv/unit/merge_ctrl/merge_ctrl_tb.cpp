// Directed test of mq_merge_ctrl at D_MAX = 11 against the header table and
// the layer, CORR and MERGED rules of the two-patch design
#include <cstdio>
#include <string>

#include "Vmerge_ctrl_tb.h"
#include "tb_util.h"

namespace {

constexpr int kLayers = 22;  // MQ_LAYERS at D_MAX = 11
constexpr int kLayerBits = 6;
constexpr int kNotSeen = kLayers + 1;

constexpr int kFirst = 0;
constexpr int kBulk = 1;
constexpr int kFinal = 2;
constexpr int kMerge = 3;
constexpr int kSplit = 4;
constexpr int kAbort = 5;

enum State { kStateSplit, kStateMerged, kStateAfter };

const char* state_name(State state) {
  return state == kStateSplit ? "split" : state == kStateMerged ? "merged" : "after split";
}

// Window layer of a round seen from a commit line, clamped to -1 .. 23, as an
// unsigned field of kLayerBits
int layer_field(long round, long line) {
  long difference = round - line;
  if (difference < -1) difference = -1;
  if (difference > kNotSeen) difference = kNotSeen;
  return int(difference & ((1 << kLayerBits) - 1));
}

class MergeBench : public Bench<Vmerge_ctrl_tb> {
 public:
  MergeBench(int argc, char** argv) : Bench("merge_ctrl", argc, argv, 2000000) {}

  Vmerge_ctrl_tb& dut() { return top(); }

  void idle_inputs() {
    dut().hd_valid = 0;
    dut().hd_kind = 0;
    dut().hd_round = 0;
    dut().hd_accept = 0;
    dut().ing_first = 0;
    dut().ing_seam_valid = 0;
    dut().ing_seam_parity = 0;
    dut().cf_corr = 0;
    dut().mc_merged_taken = 0;
    dut().mc_clear = 0;
  }

  void reset() {
    idle_inputs();
    dut().cfg_two_patches = 1;
    dut().cfg_merge_xx = 1;
    dut().cfg_rounds = 10;
    dut().line_x = 0;
    dut().line_z = 0;
    dut().job_measured = 0;
    dut().job_merge_layer = kNotSeen;
    dut().job_commit_layers = 11;
    dut().rst_n = 0;
    step();
    step();
    dut().rst_n = 1;
    step();
  }

  void tick() {
    step();
    idle_inputs();
  }

  void expect(bool ok, const std::string& what) {
    if (!ok) fail(what + " at cycle " + std::to_string(cycle()));
  }

  // hd_bad_merge for a header under check, read before the clock edge
  bool header_bad(int kind, int round) {
    dut().hd_valid = 1;
    dut().hd_kind = kind;
    dut().hd_round = round;
    dut().eval();
    bool bad = dut().hd_bad_merge;
    dut().hd_valid = 0;
    dut().eval();
    return bad;
  }

  void accept(int kind, int round) {
    dut().hd_valid = 1;
    dut().hd_kind = kind;
    dut().hd_round = round;
    dut().hd_accept = 1;
    tick();
  }

};

// Expected BAD_MERGE of the header table
bool expected_bad(State state, int kind, int round, int rounds) {
  switch (kind) {
    case kMerge:
      return state != kStateSplit || round == rounds - 1;
    case kSplit:
      return state != kStateMerged;
    case kFinal:
      return state == kStateMerged;
    default:
      return false;
  }
}

void check_table(MergeBench& bench, State state, int rounds) {
  for (int kind = 0; kind < 16; ++kind) {
    for (int round : {0, 1, 2, rounds / 2, rounds - 2, rounds - 1, rounds, 65535}) {
      if (round < 0) continue;
      bool bad = bench.header_bad(kind, round);
      bool want = expected_bad(state, kind, round, rounds);
      bench.expect(bad == want, std::string("BAD_MERGE of kind ") + std::to_string(kind) + " round " +
                                    std::to_string(round) + " while " + state_name(state) + " is " +
                                    std::to_string(bad));
    }
  }
  bench.dut().hd_kind = kMerge;
  bench.dut().hd_round = rounds - 1;
  bench.dut().eval();
  bench.expect(!bench.dut().hd_bad_merge, "BAD_MERGE without hd_valid");
}

void check_layers(MergeBench& bench, long merge_round, long split_round) {
  const long lines[] = {0, 1, 2, 3, 11, 22};
  for (long base : {merge_round, split_round}) {
    if (base < 0) continue;
    for (long offset = -kLayers - 4; offset <= kLayers + 4; ++offset) {
      long line_x = base + offset;
      long line_z = base - offset;
      if (line_x < 0 || line_z < 0 || line_x >= (1 << 17) || line_z >= (1 << 17)) continue;
      bench.dut().line_x = line_x;
      bench.dut().line_z = line_z;
      bench.tick();
      int merge_x = merge_round < 0 ? kNotSeen : layer_field(merge_round, line_x);
      int merge_z = merge_round < 0 ? kNotSeen : layer_field(merge_round, line_z);
      int split_x = split_round < 0 ? kNotSeen : layer_field(split_round, line_x);
      int split_z = split_round < 0 ? kNotSeen : layer_field(split_round, line_z);
      std::string at = " at lines " + std::to_string(line_x) + " and " + std::to_string(line_z);
      bench.expect(bench.dut().merge_layer_x == merge_x, "merge_layer_x" + at);
      bench.expect(bench.dut().merge_layer_z == merge_z, "merge_layer_z" + at);
      bench.expect(bench.dut().split_layer_x == split_x, "split_layer_x" + at);
      bench.expect(bench.dut().split_layer_z == split_z, "split_layer_z" + at);
    }
  }
  for (long line : lines) {
    bench.dut().line_x = line;
    bench.dut().line_z = line;
    bench.tick();
    int merge = merge_round < 0 ? kNotSeen : layer_field(merge_round, line);
    bench.expect(bench.dut().merge_layer_x == merge, "merge_layer_x at line " + std::to_string(line));
  }
  bench.dut().line_x = 0;
  bench.dut().line_z = 0;
  bench.tick();
}

// mc_merged_due over every job_merge_layer and job_commit_layers
void check_due(MergeBench& bench, bool merge_seen, bool sent, const std::string& where) {
  for (int measured = 0; measured < 2; ++measured)
    for (int layer = -1; layer <= kNotSeen; ++layer)
      for (int commit = 1; commit <= kLayers; ++commit) {
        bench.dut().job_measured = measured;
        bench.dut().job_merge_layer = layer & ((1 << kLayerBits) - 1);
        bench.dut().job_commit_layers = commit;
        bench.dut().eval();
        bool want = measured && merge_seen && !sent && layer >= 0 && layer <= commit - 1;
        bench.expect(bench.dut().mc_merged_due == want,
                     "mc_merged_due " + where + " with layer " + std::to_string(layer) + " of " +
                         std::to_string(commit) + " measured " + std::to_string(measured));
      }
  bench.dut().job_measured = 0;
  bench.dut().job_merge_layer = kNotSeen;
  bench.dut().job_commit_layers = 11;
  bench.dut().eval();
}

void expect_restart(MergeBench& bench, const std::string& how) {
  bench.expect(!bench.dut().mc_merged, "merged after " + how);
  bench.expect(!bench.dut().mc_raw && !bench.dut().mc_corr, "RAW or CORR kept after " + how);
  bench.tick();
  bench.expect(bench.dut().merge_layer_x == kNotSeen && bench.dut().split_layer_z == kNotSeen,
               "layers not cleared after " + how);
  bench.expect(!bench.header_bad(kMerge, 3), "MERGE refused after " + how);
  bench.expect(bench.header_bad(kSplit, 3), "SPLIT taken after " + how);
}

// Merge at round 4 and split at round 7, with RAW, CORR and the MERGED record
void run_experiment(MergeBench& bench, int raw, int corr_pulses, bool send_merged) {
  bench.accept(kFirst, 0);
  bench.dut().ing_first = 1;
  bench.tick();
  bench.accept(kBulk, 1);
  bench.accept(kMerge, 4);
  bench.dut().ing_seam_valid = 1;
  bench.dut().ing_seam_parity = raw;
  bench.tick();
  for (int pulse = 0; pulse < corr_pulses; ++pulse) {
    bench.dut().cf_corr = 1;
    bench.tick();
  }
  bench.accept(kSplit, 7);
  if (send_merged) {
    bench.dut().job_measured = 1;
    bench.dut().job_merge_layer = 1;
    bench.dut().job_commit_layers = 3;
    bench.dut().mc_merged_taken = 1;
    bench.dut().eval();
    bench.expect(bench.dut().mc_merged_due, "MERGED not due in the job that commits t_m");
    bench.tick();
    bench.dut().eval();
    bench.expect(!bench.dut().mc_merged_due, "MERGED due again after it was taken");
    bench.dut().job_measured = 0;
    bench.dut().job_merge_layer = kNotSeen;
  }
}

}  // namespace

int main(int argc, char** argv) {
  MergeBench bench(argc, argv);
  auto& dut = bench.dut();
  bench.reset();

  // Reset state
  bench.expect(!dut.mc_merged && !dut.mc_raw && !dut.mc_corr && !dut.mc_merged_due, "outputs after reset");
  bench.expect(dut.merge_layer_x == kNotSeen && dut.merge_layer_z == kNotSeen && dut.split_layer_x == kNotSeen &&
                   dut.split_layer_z == kNotSeen,
               "layers after reset");

  // Header table in every state, R = 10
  check_table(bench, kStateSplit, 10);
  check_layers(bench, -1, -1);
  check_due(bench, false, false, "while split");
  bench.accept(kBulk, 1);
  bench.accept(kFinal, 10);
  bench.expect(!dut.mc_merged, "BULK or FINAL moved the state");
  bench.accept(kMerge, 4);
  bench.expect(dut.mc_merged && dut.mc_merge_round == 4, "MERGE at round 4 not taken");
  check_table(bench, kStateMerged, 10);
  check_layers(bench, 4, -1);
  check_due(bench, true, false, "while merged");
  bench.accept(kBulk, 5);
  bench.expect(dut.mc_merged, "BULK ended the merge");
  bench.accept(kSplit, 7);
  bench.expect(!dut.mc_merged && dut.mc_merge_round == 4, "SPLIT at round 7 not taken");
  check_table(bench, kStateAfter, 10);
  check_layers(bench, 4, 7);
  check_due(bench, true, false, "after the split");

  // Headers under check but refused by an earlier ingress check never move
  // the state.
  dut.ing_first = 1;
  bench.tick();
  for (int kind : {kMerge, kSplit, kMerge}) {
    for (int index = 0; index < 3; ++index) {
      dut.hd_valid = 1;
      dut.hd_kind = kind;
      dut.hd_round = 5;
      bench.tick();
    }
    bench.expect(!dut.mc_merged, "header without hd_accept moved the state");
  }
  check_table(bench, kStateSplit, 10);
  bench.accept(kMerge, 4);
  for (int index = 0; index < 3; ++index) {
    dut.hd_valid = 1;
    dut.hd_kind = kSplit;
    dut.hd_round = 5;
    bench.tick();
  }
  bench.expect(dut.mc_merged, "SPLIT without hd_accept ended the merge");
  bench.accept(kSplit, 7);

  // A second MERGE or SPLIT accepted by mistake does not move the state.
  bench.accept(kMerge, 8);
  bench.accept(kSplit, 9);
  bench.expect(!dut.mc_merged && dut.mc_merge_round == 4, "refused header moved the state");
  check_table(bench, kStateAfter, 10);

  // BAD_MERGE at R - 1 for other R, which the unit takes a cycle late
  for (int rounds : {1, 2, 3, 5, 23, 1000, 65535}) {
    dut.ing_first = 1;
    dut.cfg_rounds = rounds;
    bench.tick();
    bench.tick();
    check_table(bench, kStateSplit, rounds);
  }
  dut.cfg_rounds = 10;
  bench.tick();

  // Rounds far from the line and lines far up the experiment
  dut.ing_first = 1;
  dut.cfg_rounds = 65535;
  bench.tick();
  bench.tick();
  bench.accept(kMerge, 40000);
  check_layers(bench, 40000, -1);
  bench.accept(kSplit, 65530);
  check_layers(bench, 40000, 65530);
  dut.ing_first = 1;
  dut.cfg_rounds = 10;
  bench.tick();
  bench.tick();

  // Consecutive MERGE and SPLIT rounds, and a merge in round 1 and R - 2
  for (int merge_round : {1, 8}) {
    dut.ing_first = 1;
    bench.tick();
    bench.expect(!bench.header_bad(kMerge, merge_round), "MERGE refused at round " + std::to_string(merge_round));
    bench.accept(kMerge, merge_round);
    bench.accept(kSplit, merge_round + 1);
    bench.expect(!dut.mc_merged && dut.mc_merge_round == merge_round, "MERGE and SPLIT on consecutive rounds");
    check_layers(bench, merge_round, merge_round + 1);
  }

  // CORR pulses, one per cycle and with gaps
  dut.ing_first = 1;
  bench.tick();
  bench.accept(kMerge, 3);
  int corr = 0;
  std::mt19937_64 random(91);
  for (int index = 0; index < 400; ++index) {
    bool pulse = (random() % 3) != 0;
    dut.cf_corr = pulse;
    dut.hd_valid = (random() % 2) != 0;
    dut.hd_kind = kBulk;
    dut.hd_round = 4 + index % 4;
    dut.hd_accept = dut.hd_valid && (random() % 2) != 0;
    corr ^= int(pulse);
    bench.tick();
    bench.expect(dut.mc_corr == corr, "CORR after " + std::to_string(index + 1) + " cycles of pulses");
  }

  // RAW takes the last seam parity
  for (int parity : {1, 0, 1}) {
    dut.ing_seam_valid = 1;
    dut.ing_seam_parity = parity;
    bench.tick();
    bench.expect(dut.mc_raw == parity, "RAW after the seam parity");
    dut.ing_seam_parity = !parity;
    bench.tick();
    bench.expect(dut.mc_raw == parity, "RAW changed without ing_seam_valid");
  }

  // MERGED record once per experiment, cleared by FIRST
  for (int raw : {1, 0}) {
    run_experiment(bench, raw, 3, true);
    bench.expect(dut.mc_raw == raw && dut.mc_corr == 1 && dut.mc_merge_round == 4, "MERGED fields");
    check_due(bench, true, true, "after the MERGED record");
  }

  // Clear by abort and by soft reset (both reach the unit as mc_clear) and by
  // FIRST, while merged, after the split and after the MERGED record
  for (int how = 0; how < 3; ++how) {
    const char* name = how == 0 ? "abort" : how == 1 ? "soft reset" : "FIRST";
    for (int stop = 0; stop < 3; ++stop) {
      if (stop == 0) {
        dut.ing_first = 1;
        bench.tick();
        bench.accept(kMerge, 5);
        dut.ing_seam_valid = 1;
        dut.ing_seam_parity = 1;
        dut.cf_corr = 1;
        bench.tick();
        bench.expect(dut.mc_merged && dut.mc_raw && dut.mc_corr, "merged with RAW and CORR set");
      } else {
        run_experiment(bench, 1, 1, stop == 2);
      }
      if (how == 2)
        dut.ing_first = 1;
      else
        dut.mc_clear = 1;
      bench.tick();
      expect_restart(bench, std::string(name) + " from stop " + std::to_string(stop));
      check_due(bench, false, false, std::string("after ") + name);
    }
  }

  // A MERGE undone by the abort of its own packet
  dut.ing_first = 1;
  bench.tick();
  bench.accept(kMerge, 2);
  dut.mc_clear = 1;
  bench.tick();
  expect_restart(bench, "abort of the MERGE packet");

  // One-patch mode flags nothing and keeps the split state
  dut.cfg_two_patches = 0;
  dut.ing_first = 1;
  bench.tick();
  for (int kind = 0; kind < 16; ++kind)
    for (int round : {1, 8, 9, 10})
      bench.expect(!bench.header_bad(kind, round), "BAD_MERGE in one-patch mode");
  bench.accept(kMerge, 3);
  bench.accept(kSplit, 4);
  bench.expect(!dut.mc_merged, "MERGE moved the state in one-patch mode");
  bench.accept(kMerge, 5);
  bench.expect(!dut.mc_merged, "MERGE moved the state in one-patch mode");
  bench.expect(!bench.header_bad(kFinal, 10), "FINAL flagged in one-patch mode");
  bench.tick();
  bench.expect(dut.merge_layer_x == kNotSeen, "merge layer set in one-patch mode");
  check_due(bench, false, false, "in one-patch mode");
  bench.accept(kAbort, 0);

  std::printf("INFO merge_ctrl: %llu cycles\n", static_cast<unsigned long long>(bench.cycle()));
  return bench.finish();
}
