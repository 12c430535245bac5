// Shared helpers of the model self-tests
#ifndef MQ_CHECK_H
#define MQ_CHECK_H

#include <cstdio>
#include <sstream>
#include <string>
#include <vector>

#include "../../sampler/mq_sampler.h"
#include "../../sampler/mq_surgery.h"
#include "../mq_model.h"

namespace mq {

class Check {
 public:
  explicit Check(const std::string &name) : name_(name) {}

  // Keeps the first reason only, and counts the rest
  void fail(const std::string &reason) {
    if (verbose_) std::printf("fail: %s\n", reason.c_str());
    if (failures_++ == 0) reason_ = reason;
  }
  void set_verbose(bool verbose) { verbose_ = verbose; }
  bool ok() const { return failures_ == 0; }

  int finish() const {
    if (ok()) {
      std::printf("PASS %s\n", name_.c_str());
      return 0;
    }
    std::printf("FAIL %s: %s", name_.c_str(), reason_.c_str());
    if (failures_ > 1) std::printf(" (and %d more)", failures_ - 1);
    std::printf("\n");
    return 1;
  }

 private:
  std::string name_;
  std::string reason_;
  int failures_ = 0;
  bool verbose_ = false;
};

template <typename... Args>
std::string format(const Args &...args) {
  std::ostringstream stream;
  (stream << ... << args);
  return stream.str();
}

// Whole experiment of one shot: FIRST, BULK..., FINAL
inline std::vector<Packet> shot_packets(int d, const Shot &shot) {
  std::vector<Packet> packets;
  const int rounds = static_cast<int>(shot.outcome.size());
  for (int round = 0; round < rounds; ++round)
    packets.push_back(make_stab_packet(d, round == 0 ? kPacketFirst : kPacketBulk, round, shot.outcome[round],
                                       shot.erasure[round]));
  packets.push_back(make_final_packet(d, rounds, shot.readout));
  return packets;
}

inline std::vector<Record> run_shot(Model &model, int d, const Shot &shot) {
  for (const Packet &packet : shot_packets(d, shot)) model.push(packet);
  return model.take_records();
}

// Whole two-patch experiment of one shot, with MERGE and SPLIT in their rounds
inline std::vector<Packet> surgery_packets(int d, const SurgeryShot &shot) {
  std::vector<Packet> packets;
  const int rounds = static_cast<int>(shot.outcome.size());
  for (int round = 0; round < rounds; ++round) {
    int kind = round == 0 ? kPacketFirst : kPacketBulk;
    if (round == shot.merge_round) kind = kPacketMerge;
    if (round == shot.split_round) kind = kPacketSplit;
    packets.push_back(make_surgery_stab_packet(d, kind, round, shot.outcome[round], shot.erasure[round], shot.strip));
  }
  packets.push_back(make_surgery_final_packet(d, rounds, shot.readout));
  return packets;
}

inline const Record *find_logical(const std::vector<Record> &records) {
  for (const Record &record : records)
    if (decode_header(record[0]).kind == kRecordLogical) return &record;
  return nullptr;
}

inline std::string describe(const Record &record) {
  const RecordHeader header = decode_header(record[0]);
  return format("{kind ", header.kind, " type ", header.type, " round ", header.round, " code ", header.code,
                " seq ", header.seq, " outcome ", header.outcome, "}");
}

}  // namespace mq

#endif
