// Job phases, window times and backlog from the phase monitor
#pragma once
#include <cstdint>
#include <string>
#include <vector>

namespace mq {

// event codes of dv/sva/mq_phase_monitor.sv
enum MonitorEvent {
  kEventLoadStart = 0,
  kEventLoadDone = 1,
  kEventGrowStart = 2,
  kEventGrowDone = 3,
  kEventPeelStart = 4,
  kEventPeelDone = 5,
  kEventClearStart = 6,
  kEventClearDone = 7,
  kEventAbandon = 8,
  kEventCommit = 9,
  kEventToggleWait = 10,
};

enum Phase { kPhaseLoad = 0, kPhaseGrow = 1, kPhasePeel = 2, kPhaseClear = 3, kPhases = 4 };

struct JobPhases {
  int type = 0;
  uint64_t start[kPhases] = {};
  uint64_t done[kPhases] = {};
  bool seen[kPhases] = {};
  bool abandoned = false;
  bool committed = false;
  uint64_t abandon_cycle = 0;
};

struct WindowTimes {
  uint64_t ready = 0;
  uint64_t end[2] = {};
  bool ended[2] = {};
  bool last = false;
};

struct Percentiles {
  long count = 0;
  double mean = 0;
  uint64_t p50 = 0, p99 = 0, p100 = 0;
};

Percentiles percentiles(std::vector<uint64_t> values);

class Monitor {
 public:
  void event(uint64_t cycle, int code, int type, int value);
  void start_experiment(int d, int basis, int rounds);
  void round_received(uint64_t cycle, int round);
  void final_received(uint64_t cycle);
  void reset();

  int backlog() const;
  int max_backlog() const { return max_backlog_; }
  int commit_line(int type) const { return commit_line_[type]; }
  long commits(int type) const { return commits_[type]; }
  long uncommitted() const;
  const std::vector<JobPhases> &jobs() const { return jobs_; }
  const std::vector<WindowTimes> &windows() const { return windows_; }
  // cycles in which a history toggle waits, kept over resets
  const std::vector<uint64_t> &toggle_waits() const { return toggle_waits_; }
  std::vector<uint64_t> window_cycles() const;
  std::vector<uint64_t> phase_cycles(int phase) const;

 private:
  void update_backlog();

  int d_ = 3;
  int basis_ = 0;
  int rounds_ = 0;
  int received_ = 0;
  int commit_line_[2] = {};
  long commits_[2] = {};
  long window_base_ = 0;
  int max_backlog_ = 0;
  long pending_window_ = -1;
  int pending_type_ = 0;
  std::vector<JobPhases> jobs_;
  std::vector<WindowTimes> windows_;
  std::vector<uint64_t> toggle_waits_;
};

}  // namespace mq
