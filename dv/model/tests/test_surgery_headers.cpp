// Header sequences of the two-patch mode: every legal and illegal case of the interface's table
#include "mq_check.h"

using namespace mq;

namespace {

constexpr int kD = 3;

Config two_patch_config(int rounds) {
  Config cfg;
  cfg.d = kD;
  cfg.rounds = rounds;
  cfg.two_patches = true;
  cfg.merge_xx = 1;
  return cfg;
}

// Quiet rounds at d = 3, in the two-patch layout
Packet stab(int kind, int round) {
  const std::vector<uint8_t> zeros(2 * kD * kD + kD - 1, 0);
  return make_surgery_stab_packet(kD, kind, round, zeros, zeros, std::vector<uint8_t>(kD, 0));
}
Packet final_packet(int round) { return make_surgery_final_packet(kD, round, std::vector<uint8_t>(2 * kD * kD, 0)); }

struct Step {
  int kind;  // packet kind, or -1 for the FINAL readout
  int round;
};

// Pushes the steps and returns the records of the last one
std::vector<Record> run(Model &model, const std::vector<Step> &steps) {
  std::vector<Record> records;
  for (const Step &step : steps) {
    model.push(step.kind == kPacketFinal ? final_packet(step.round) : stab(step.kind, step.round));
    records = model.take_records();
  }
  return records;
}

// The last packet must end the experiment with this error code, or pass when code is 0
void expect(Check &check, const std::string &label, int rounds, const std::vector<Step> &steps, int code,
            bool two_patches = true) {
  Config cfg = two_patch_config(rounds);
  cfg.two_patches = two_patches;
  Model model(cfg);
  const std::vector<Record> records = run(model, steps);
  int error = 0, aborts = 0, merged = 0, logicals = 0;
  for (const Record &record : records) {
    const RecordHeader header = decode_header(record[0]);
    if (header.kind == kRecordError) error = header.code;
    if (header.kind == kRecordAbort) ++aborts;
    if (header.kind == kRecordMerged) ++merged;
    if (header.kind == kRecordLogical) ++logicals;
    if (header.kind == kRecordFrame && static_cast<int>(record.size()) != 1 + surgery_frame_beats(kD) && two_patches)
      check.fail(format(label, ": FRAME length ", record.size()));
  }
  if (error != code) check.fail(format(label, ": error code ", error, " instead of ", code));
  if (code != 0 && aborts != 1) check.fail(format(label, ": ", aborts, " ABORT records"));
  if (code != 0 && model.experiment_running()) check.fail(format(label, ": experiment still running"));
  if (code == 0 && steps.back().kind == kPacketFinal && logicals != (two_patches ? 2 : 1))
    check.fail(format(label, ": ", logicals, " LOGICAL records"));
}

}  // namespace

int main() {
  Check check("model_surgery_headers");
  const int F = kPacketFirst, B = kPacketBulk, M = kPacketMerge, S = kPacketSplit, X = kPacketFinal;

  // Legal sequences
  expect(check, "merge and split on consecutive rounds", 4, {{F, 0}, {M, 1}, {S, 2}, {B, 3}, {X, 4}}, 0);
  expect(check, "merge at R - 2, split at R - 1", 4, {{F, 0}, {B, 1}, {M, 2}, {S, 3}, {X, 4}}, 0);
  expect(check, "long merge", 6, {{F, 0}, {M, 1}, {B, 2}, {B, 3}, {S, 4}, {B, 5}, {X, 6}}, 0);
  expect(check, "no merge", 3, {{F, 0}, {B, 1}, {B, 2}, {X, 3}}, 0);

  // Illegal sequences
  expect(check, "MERGE in one-patch mode", 4, {{F, 0}, {M, 1}}, kErrorBadKind, false);
  expect(check, "SPLIT in one-patch mode", 4, {{F, 0}, {S, 1}}, kErrorBadKind, false);
  expect(check, "MERGE with no experiment", 4, {{M, 0}}, kErrorNoFirst);
  expect(check, "SPLIT with no experiment", 4, {{S, 1}}, kErrorNoFirst);
  expect(check, "MERGE at round 0 during an experiment", 4, {{F, 0}, {M, 0}}, kErrorBadRound);
  expect(check, "MERGE out of order", 4, {{F, 0}, {M, 2}}, kErrorBadRound);
  expect(check, "SPLIT at R", 4, {{F, 0}, {M, 1}, {B, 2}, {B, 3}, {S, 4}}, kErrorBadRound);
  expect(check, "MERGE in the last round", 4, {{F, 0}, {B, 1}, {B, 2}, {M, 3}}, kErrorBadMerge);
  expect(check, "MERGE while merged", 5, {{F, 0}, {M, 1}, {M, 2}}, kErrorBadMerge);
  expect(check, "second merge", 6, {{F, 0}, {M, 1}, {S, 2}, {M, 3}}, kErrorBadMerge);
  expect(check, "SPLIT while split", 4, {{F, 0}, {S, 1}}, kErrorBadMerge);
  expect(check, "FINAL while merged", 3, {{F, 0}, {M, 1}, {B, 2}, {X, 3}}, kErrorBadMerge);
  expect(check, "FINAL not at R while merged", 4, {{F, 0}, {M, 1}, {B, 2}, {X, 3}}, kErrorBadRound);

  // A SPLIT packet without its strip readout beat ends early
  {
    Model model(two_patch_config(4));
    model.push(stab(F, 0));
    model.push(stab(M, 1));
    Packet split = stab(S, 2);
    split.pop_back();
    split.back().last = true;
    model.push(split);
    int error = 0;
    for (const Record &record : model.take_records())
      if (decode_header(record[0]).kind == kRecordError) error = decode_header(record[0]).code;
    if (error != kErrorEarlyTlast) check.fail(format("short SPLIT: error code ", error));
  }

  // The MERGED record comes before the FRAME records of the measured type's job that commits round
  // t_m, and the LOGICAL records of A and B before those of the last job
  {
    Model model(two_patch_config(9));
    std::vector<Record> all;
    for (const Step &step : std::vector<Step>{{F, 0}, {B, 1}, {B, 2}, {M, 3}, {B, 4}, {S, 5}, {B, 6}, {B, 7}, {B, 8}, {X, 9}}) {
      model.push(step.kind == kPacketFinal ? final_packet(step.round) : stab(step.kind, step.round));
      for (Record &record : model.take_records()) all.push_back(record);
    }
    std::string order;
    for (const Record &record : all) {
      const RecordHeader header = decode_header(record[0]);
      if (header.kind == kRecordMerged) order += format("M", header.round, " ");
      if (header.kind == kRecordLogical) order += format("L", header.patch, " ");
      if (header.kind == kRecordFrame && header.type == 0) order += format("X", header.round, " ");
    }
    // X windows commit rounds 0 to 2, 3 to 5 (with t_m = 3) and 6 to 9 (the last)
    const std::string want = "X0 X1 X2 M3 X3 X4 X5 L0 L1 X6 X7 X8 X9 ";
    if (order != want) check.fail(format("record order ", order, "instead of ", want));
  }
  return check.finish();
}
