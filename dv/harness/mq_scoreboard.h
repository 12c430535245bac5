// Record scoreboard: per-class comparison against the model
#pragma once
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "mq_model.h"

namespace mq {

inline int record_kind(uint64_t header) { return int(header & 0xF); }
inline int record_type(uint64_t header) { return int((header >> 4) & 1); }
inline int record_round(uint64_t header) { return int((header >> 8) & 0xFFFF); }
inline int record_code(uint64_t header) { return int((header >> 24) & 0xFF); }
inline int record_seq(uint64_t header) { return int((header >> 32) & 0xFFFF); }
inline int record_outcome(uint64_t header) { return int((header >> 48) & 1); }

std::string describe_record(const Record &record);

struct Expected {
  Record record;
  int epoch = 0;
  bool optional = false;
  // LOGICAL, MERGED and a watchdog ERROR: FRAME records of the ordering type (basis, measured, or the
  // type of the job that ended) due before it
  int order_type = 0;
  int order_frames_before = 0;
  int other_frames_before = 0;
  bool merged_first = false;  // LOGICAL sent by the job that also sends the MERGED record
};

class Scoreboard {
 public:
  // returns an error text, empty when the record is accepted
  std::string expect(const std::vector<Record> &records, int epoch, int basis);
  std::string observe(const Record &record);

  void make_outstanding_optional();
  void purge_optional();
  void clear();

  int mandatory_outstanding() const;
  bool outstanding_before(int epoch) const;
  std::string first_outstanding() const;
  std::string summary() const;
  long matched() const { return matched_; }
  long dropped() const { return dropped_; }
  long preempted() const { return preempted_; }

 private:
  static int record_class(const Record &record);
  int watchdog_class(const Record &record) const;

  // X FRAME, Z FRAME, MERGED, the other records, and the watchdog ERROR records of X jobs and of Z
  // jobs. MERGED has its own queue because its job and the basis type's last job may finish in either
  // order. A watchdog ERROR follows its own job's FRAME records, and the basis type's last job may
  // overtake that job, so these go by the job's type. Their TYPE field is always 0, so an observed one
  // is matched to the queue whose head it equals.
  static constexpr int kQueues = 6;
  static constexpr int kWatchdogQueue = 4;
  std::deque<Expected> queue_[kQueues];
  std::map<int, int> merged_received_;
  std::map<int, int> basis_of_epoch_;
  std::map<int, int> frames_expected_[2];
  std::map<int, int> frames_received_[2];
  long matched_ = 0;
  long dropped_ = 0;
  long preempted_ = 0;
};

}  // namespace mq
