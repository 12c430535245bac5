#include "mq_monitor.h"

#include <algorithm>

namespace mq {

Percentiles percentiles(std::vector<uint64_t> values) {
  Percentiles result;
  if (values.empty()) return result;
  std::sort(values.begin(), values.end());
  double total = 0;
  for (uint64_t value : values) total += double(value);
  result.count = long(values.size());
  result.mean = total / double(values.size());

  // nearest rank
  auto rank = [&](int percent) {
    size_t index = (size_t(percent) * values.size() + 99) / 100;
    return values[std::max<size_t>(index, 1) - 1];
  };
  result.p50 = rank(50);
  result.p99 = rank(99);
  result.p100 = values.back();
  return result;
}

void Monitor::event(uint64_t cycle, int code, int type, int value) {
  if (code == kEventToggleWait) {
    toggle_waits_.push_back(cycle);
    return;
  }
  if (code == kEventLoadStart) {
    JobPhases job;
    job.type = type;
    jobs_.push_back(job);
  }
  if (jobs_.empty()) return;
  JobPhases &job = jobs_.back();

  switch (code) {
    case kEventLoadStart:
    case kEventGrowStart:
    case kEventPeelStart:
    case kEventClearStart:
      job.start[code / 2] = cycle;
      break;
    case kEventLoadDone:
    case kEventGrowDone:
    case kEventPeelDone:
    case kEventClearDone:
      job.done[code / 2] = cycle;
      job.seen[code / 2] = true;
      break;
    case kEventAbandon:
      job.abandoned = true;
      job.abandon_cycle = cycle;
      break;
    case kEventCommit:
      job.committed = true;
      break;
    default:
      break;
  }

  // The n-th committed job of a type belongs to the n-th window since reset.
  if (code == kEventCommit) {
    commit_line_[type] += value;
    pending_window_ = commits_[type]++;
    pending_type_ = type;
    update_backlog();
  }
  if (code == kEventClearDone && pending_window_ >= 0) {
    if (pending_window_ < long(windows_.size())) {
      windows_[pending_window_].end[pending_type_] = cycle;
      windows_[pending_window_].ended[pending_type_] = true;
    }
    pending_window_ = -1;
  }
}

void Monitor::start_experiment(int d, int basis, int rounds) {
  d_ = d;
  basis_ = basis;
  rounds_ = rounds;
  received_ = 0;
  commit_line_[0] = commit_line_[1] = 0;
}

void Monitor::round_received(uint64_t cycle, int round) {
  received_ = round + 1;
  int above = round + 1 - 2 * d_;
  if (above >= 0 && above % d_ == 0 && round <= rounds_ - 1) {
    WindowTimes window;
    window.ready = cycle;
    windows_.push_back(window);
  }
  update_backlog();
}

void Monitor::final_received(uint64_t cycle) {
  received_ = rounds_ + 1;
  WindowTimes window;
  window.ready = cycle;
  window.last = true;
  windows_.push_back(window);
  update_backlog();
}

void Monitor::reset() {
  received_ = 0;
  commit_line_[0] = commit_line_[1] = 0;
  commits_[0] = commits_[1] = 0;
  pending_window_ = -1;
  windows_.clear();
}

int Monitor::backlog() const { return std::max(0, received_ - (commit_line_[basis_] + 2 * d_)); }

void Monitor::update_backlog() { max_backlog_ = std::max(max_backlog_, backlog()); }

long Monitor::uncommitted() const {
  long count = 0;
  for (const JobPhases &job : jobs_) count += job.committed ? 0 : 1;
  return count;
}

std::vector<uint64_t> Monitor::window_cycles() const {
  std::vector<uint64_t> cycles;
  for (const WindowTimes &window : windows_)
    if (window.ended[0] && window.ended[1]) cycles.push_back(std::max(window.end[0], window.end[1]) - window.ready);
  return cycles;
}

std::vector<uint64_t> Monitor::phase_cycles(int phase) const {
  std::vector<uint64_t> cycles;
  for (const JobPhases &job : jobs_)
    if (job.committed && !job.abandoned && job.seen[phase]) cycles.push_back(job.done[phase] - job.start[phase]);
  return cycles;
}

}  // namespace mq
