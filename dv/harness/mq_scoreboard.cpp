#include "mq_scoreboard.h"

#include <cstdio>

namespace mq {

std::string describe_record(const Record &record) {
  if (record.empty()) return "empty record";
  static const char *const names[] = {"KIND0", "FRAME", "LOGICAL", "ABORT", "ERROR", "MERGED"};
  uint64_t header = record[0];
  int kind = record_kind(header);
  char text[160];
  snprintf(text, sizeof text, "%s type=%d patch=%d round=%d code=%d seq=%d out=%d raw=%d corr=%d hdr=%016llx",
           kind <= 5 ? names[kind] : "KIND?", record_type(header), int((header >> 5) & 1), record_round(header),
           record_code(header),
           record_seq(header), record_outcome(header), int((header >> 49) & 1), int((header >> 50) & 1),
           (unsigned long long)header);
  std::string out = text;
  if (record.size() > 1) {
    out += " payload=";
    for (size_t k = record.size() - 1; k >= 1; k--) {
      snprintf(text, sizeof text, "%016llx", (unsigned long long)record[k]);
      out += text;
      if (k > 1) out += "_";
    }
  }
  return out;
}

int Scoreboard::record_class(const Record &record) {
  int kind = record_kind(record[0]);
  if (kind == kRecordFrame) return record_type(record[0]);
  return kind == kRecordMerged ? 2 : 3;
}

static bool is_watchdog_error(const Record &record) {
  return record_kind(record[0]) == kRecordError && record_code(record[0]) == kErrorWatchdog;
}

// The watchdog queue whose head the observed record equals, the one whose job has sent all its FRAME
// records first
int Scoreboard::watchdog_class(const Record &record) const {
  int fallback = -1;
  for (int type = 0; type < 2; type++) {
    const std::deque<Expected> &queue = queue_[kWatchdogQueue + type];
    if (queue.empty()) continue;
    if (fallback < 0) fallback = kWatchdogQueue + type;
    const Expected &head = queue.front();
    if (head.record == record && frames_received_[type].count(head.epoch) &&
        frames_received_[type].at(head.epoch) == head.order_frames_before)
      return kWatchdogQueue + type;
  }
  for (int type = 0; type < 2; type++) {
    const std::deque<Expected> &queue = queue_[kWatchdogQueue + type];
    if (!queue.empty() && queue.front().record == record) return kWatchdogQueue + type;
  }
  return fallback < 0 ? kWatchdogQueue : fallback;
}

std::string Scoreboard::expect(const std::vector<Record> &records, int epoch, int basis) {
  basis_of_epoch_[epoch] = basis;

  // an abort drops every record the block has not started
  bool aborts = false;
  for (const Record &record : records)
    if (!record.empty() && record_kind(record[0]) == kRecordAbort) aborts = true;
  if (aborts) make_outstanding_optional();

  bool merged_in_batch = false;
  int last_frame_type = -1;
  for (const Record &record : records) {
    if (record.empty()) return "model gave an empty record";
    Expected entry;
    entry.record = record;
    entry.epoch = epoch;
    int kind = record_kind(record[0]);
    bool kept = kind == kRecordAbort || (kind == kRecordError && record_code(record[0]) != 6);
    entry.optional = aborts && !kept;
    if (kind == kRecordFrame) frames_expected_[record_type(record[0])][epoch]++;
    if (kind == kRecordLogical || kind == kRecordMerged) {
      entry.order_type = kind == kRecordLogical ? basis : record_type(record[0]);
      entry.order_frames_before = frames_expected_[entry.order_type][epoch];
      entry.other_frames_before = frames_expected_[1 - entry.order_type][epoch];
    }
    // A job that commits round t_m and is the basis type's last sends MERGED before LOGICAL
    if (kind == kRecordMerged && record_type(record[0]) == basis) merged_in_batch = true;
    if (kind == kRecordLogical) entry.merged_first = merged_in_batch;
    if (kind == kRecordFrame) last_frame_type = record_type(record[0]);
    if (is_watchdog_error(record) && last_frame_type >= 0) {
      entry.order_type = last_frame_type;
      entry.order_frames_before = frames_expected_[last_frame_type][epoch];
      queue_[kWatchdogQueue + last_frame_type].push_back(entry);
      continue;
    }
    queue_[record_class(record)].push_back(entry);
  }
  return "";
}

std::string Scoreboard::observe(const Record &record) {
  if (record.empty()) return "empty record";
  std::deque<Expected> &queue = queue_[is_watchdog_error(record) ? watchdog_class(record) : record_class(record)];

  // skipped optional records never come later
  if (!queue.empty() && queue.front().optional && queue.front().record != record) {
    while (!queue.empty() && queue.front().optional) {
      queue.pop_front();
      dropped_++;
    }
  }
  if (queue.empty()) return "unexpected record " + describe_record(record);

  Expected entry = queue.front();
  if (entry.record != record)
    return "expected " + describe_record(entry.record) + ", observed " + describe_record(record);
  queue.pop_front();
  matched_++;

  if (outstanding_before(entry.epoch))
    return "record of a later experiment before " + first_outstanding() + ", observed " + describe_record(record);

  int kind = record_kind(record[0]);
  if (kind == kRecordFrame) frames_received_[record_type(record[0])][entry.epoch]++;
  if (kind == kRecordLogical || kind == kRecordMerged) {
    int type = entry.order_type;
    int received = frames_received_[type][entry.epoch];
    if (received != entry.order_frames_before) {
      char text[160];
      snprintf(text, sizeof text, "%s after %d %s-type FRAME records, expected after %d: ",
               kind == kRecordLogical ? "LOGICAL" : "MERGED", received, kind == kRecordLogical ? "basis" : "measured",
               entry.order_frames_before);
      return text + describe_record(record);
    }
    if (kind == kRecordLogical && frames_received_[1 - type][entry.epoch] < entry.other_frames_before) preempted_++;
    if (kind == kRecordLogical && entry.merged_first && merged_received_[entry.epoch] == 0)
      return "LOGICAL before the MERGED record of its job: " + describe_record(record);
    if (kind == kRecordMerged) merged_received_[entry.epoch]++;
  }
  if (is_watchdog_error(record) && entry.order_frames_before > 0) {
    int received = frames_received_[entry.order_type][entry.epoch];
    if (received != entry.order_frames_before) {
      char text[160];
      snprintf(text, sizeof text, "watchdog ERROR after %d FRAME records of its job's type, expected after %d: ",
               received, entry.order_frames_before);
      return text + describe_record(record);
    }
  }
  if (kind == kRecordAbort && !entry.optional) purge_optional();
  return "";
}

void Scoreboard::make_outstanding_optional() {
  for (auto &queue : queue_)
    for (Expected &entry : queue) entry.optional = true;
}

void Scoreboard::purge_optional() {
  for (auto &queue : queue_) {
    std::deque<Expected> kept;
    for (Expected &entry : queue) {
      if (entry.optional)
        dropped_++;
      else
        kept.push_back(entry);
    }
    queue.swap(kept);
  }
}

void Scoreboard::clear() {
  for (auto &queue : queue_) queue.clear();
}

int Scoreboard::mandatory_outstanding() const {
  int count = 0;
  for (const auto &queue : queue_)
    for (const Expected &entry : queue)
      if (!entry.optional) count++;
  return count;
}

bool Scoreboard::outstanding_before(int epoch) const {
  for (const auto &queue : queue_)
    for (const Expected &entry : queue)
      if (!entry.optional && entry.epoch < epoch) return true;
  return false;
}

std::string Scoreboard::first_outstanding() const {
  for (const auto &queue : queue_)
    for (const Expected &entry : queue)
      if (!entry.optional) return describe_record(entry.record);
  return "nothing";
}

std::string Scoreboard::summary() const {
  static const char *const names[] = {"X FRAME", "Z FRAME", "MERGED", "other", "X watchdog", "Z watchdog"};
  std::string text;
  for (int k = 0; k < kQueues; k++) {
    int count = 0;
    const Expected *first = nullptr;
    for (const Expected &entry : queue_[k])
      if (!entry.optional && count++ == 0) first = &entry;
    char part[96];
    if (first)
      snprintf(part, sizeof part, "%s%d %s from round %d seq %d", text.empty() ? "" : ", ", count, names[k],
               record_round(first->record[0]), record_seq(first->record[0]));
    else
      snprintf(part, sizeof part, "%s0 %s", text.empty() ? "" : ", ", names[k]);
    text += part;
  }
  return text;
}

}  // namespace mq
