// Cycle-driven testbench around the build top
#pragma once
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vmq_top.h"
#include "mq_model.h"
#include "mq_monitor.h"
#include "mq_scoreboard.h"
#include "verilated.h"

namespace mq {

// register map
enum : uint32_t {
  kRegId = 0x000,
  kRegBuild = 0x004,
  kRegCtrl = 0x008,
  kRegStatus = 0x00C,
  kRegIrqEnable = 0x010,
  kRegIrqStatus = 0x014,
  kRegDistance = 0x020,
  kRegRounds = 0x024,
  kRegBasis = 0x028,
  kRegBacklogLimit = 0x02C,
  kRegMergeCfg = 0x030,
  kRegWatchdog = 0x034,
  kRegWeightAddr = 0x040,
  kRegWeightData = 0x044,
  kRegFrameSelect = 0x048,
  kRegFrameData = 0x04C,
  kRegCntRounds = 0x080,
  kRegCntDefects = 0x084,
  kRegCntWindows = 0x088,
  kRegMaxWindowCycles = 0x08C,
  kRegCntErrors = 0x090,
  kRegCntFallback = 0x094,
  kRegCntAborts = 0x098,
};

enum : uint32_t {
  kStatusBusy = 1u << 0,
  kStatusHistFull = 1u << 1,
  kStatusBacklogHigh = 1u << 2,
  kStatusInitBusy = 1u << 3,
  kStatusAborting = 1u << 4,
  kStatusSoftResetBusy = 1u << 5,
};

// MERGE_CFG fields
constexpr uint32_t kMergeCfgXx = 1u << 0;
constexpr uint32_t kMergeCfgTwoPatches = 1u << 1;

struct Options {
  std::string name = "unnamed";
  std::string test = "random";
  uint64_t seed = 1;
  int d = 3;
  int basis = 0;
  std::string noise = "cc";
  double p = 0.02;
  int shots = 10;
  std::string rounds = "6";
  int backpressure = 0;  // percent of cycles with m_axis_tready low
  int gap = 0;           // percent of cycles with a TVALID gap
  std::string weights = "uniform";
  int merge_xx = 1;        // two-patch tests: 1 XX merge, 0 ZZ merge
  int truth_limit = 10;    // two-patch tests: percent of results allowed to differ from the sampler's truth
  int merge_round = -1;    // two-patch tests that take it: round of the MERGE packet, -1 for none
  uint64_t stall_limit = 100000;
  uint32_t watchdog = 0x10000;
  int period = 0;          // cycles between round packets, 0 for back to back
  long total_rounds = 0;   // perf: stop after this many rounds
  bool shots_given = false;
  bool lsx = false;
  bool loopback = false;   // the model's records stand in for the block's, to check a test's own logic
  bool verbose = false;
  int argc = 0;
  char **argv = nullptr;
};

struct TestFailure : std::runtime_error {
  explicit TestFailure(const std::string &text) : std::runtime_error(text) {}
};

struct ApbResult {
  uint32_t rdata = 0;
  bool slverr = false;
  uint64_t cycle = 0;
};

struct TxPacket {
  Packet beats;
  bool starts_experiment = false;
  bool to_model = true;
  int shot = -1;
  uint64_t release = 0;  // earliest cycle of the header beat
};

struct ShotInfo {
  int true_observable = -1;
  int rounds = 0;
  uint64_t final_cycle = 0;
  int64_t latency = -1;
};

class Testbench {
 public:
  explicit Testbench(const Options &options);
  ~Testbench();

  const Options &options() const { return opt_; }
  std::mt19937_64 &rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }
  Vmq_top &dut() { return *dut_; }

  // clock and reset
  void tick();
  void run(uint64_t cycles);
  void run_until(const std::function<bool()> &done, const std::string &what, uint64_t limit = 0);
  void reset(int cycles = 8);
  [[noreturn]] void fail(const std::string &text);
  void check(bool condition, const std::string &text) {
    if (!condition) fail(text);
  }

  // APB master
  ApbResult apb_read(uint32_t addr);
  ApbResult apb_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  void apb_post(uint32_t addr, bool write, uint32_t data, uint8_t strb = 0xF);
  bool apb_busy() const { return apb_state_ != kApbIdle || !apb_queue_.empty(); }
  void apb_mark() {
    apb_log_.clear();
    apb_logging_ = true;
  }
  ApbResult apb_completed(size_t index) const;
  void write_ok(uint32_t addr, uint32_t data, const std::string &what);
  void write_refused(uint32_t addr, uint32_t data, const std::string &what, uint8_t strb = 0xF);
  void expect_read(uint32_t addr, uint32_t value, const std::string &what);
  void wait_init_done();
  void wait_idle();

  // configuration mirrored into the model
  Config &config() { return cfg_; }
  void configure(int d, int rounds, int basis);
  void write_weight(int type, int cls, int kind, int index_a, int index_b, int weight);
  void fill_weights(int weight);
  void randomize_weights();
  void load_weights(const WeightTable &table);
  void new_model();
  void update_model_config();

  // ingress source
  void send(const TxPacket &packet);
  void pace(int period) { pace_period_ = period; }
  int send_shot(const std::vector<std::vector<uint8_t>> &outcome, const std::vector<std::vector<uint8_t>> &erasure,
                const std::vector<uint8_t> &readout, int true_observable, int last_round = -1);
  size_t source_pending() const { return source_queue_.size(); }
  bool source_idle() const { return source_queue_.empty(); }
  bool source_mid_packet() const { return source_beat_ > 0; }
  // Pause once this many beats of the next longer packet have been taken (0 for no pause)
  void source_pause_after_beats(size_t beats) { source_pause_beats_ = beats; }
  bool source_paused() const { return source_paused_; }
  void source_resume() { source_paused_ = false; }
  void source_flush_queued();
  void source_present_now() { source_force_ = true; }
  void source_mark() { source_first_valid_ = 0; }
  uint64_t source_first_valid() const { return source_first_valid_; }
  uint64_t source_stall_cycles() const { return source_stall_cycles_; }

  // record sink
  void sink_stall(bool stall) { sink_stall_ = stall; }
  void sink_stall_after_header(bool arm) { sink_stall_armed_ = arm; }
  bool sink_mid_record() const { return !sink_record_.empty(); }
  bool sink_stalled() const { return sink_stall_; }
  long records_received() const { return records_received_; }
  // Called with every record after the scoreboard has accepted it
  void watch_records(const std::function<void(const Record &)> &watcher) { record_watcher_ = watcher; }
  uint64_t last_record_cycle() const { return last_record_cycle_; }
  // Called at every record beat handshake with its index in the record and the record's header
  void watch_beats(const std::function<void(uint64_t, size_t, uint64_t, uint64_t)> &watcher) {
    beat_watcher_ = watcher;
  }
  // Called at every ingress header handshake, with whether the packet starts an experiment
  void watch_headers(const std::function<void(uint64_t, uint64_t, bool)> &watcher) { header_watcher_ = watcher; }
  // Called with the model's records of every packet sent
  void watch_expected(const std::function<void(const std::vector<Record> &)> &watcher) { expected_watcher_ = watcher; }
  // Called in every cycle out of reset with the cycle number, where the ports hold that cycle's values
  void watch_cycles(const std::function<void(uint64_t)> &watcher) { cycle_watcher_ = watcher; }

  // scoreboard control
  Scoreboard &scoreboard() { return board_; }
  void soft_reset_started();
  void soft_reset_finished();
  bool drained() const { return board_.mandatory_outstanding() == 0 && source_queue_.empty(); }
  void drain(const std::string &what);

  // statistics
  long logical_records() const { return logical_records_; }
  long first_waits() const { return first_waits_; }
  long packets_sent() const { return packets_sent_; }
  std::vector<uint64_t> reaction_cycles() const;
  const std::vector<ShotInfo> &shots() const { return shots_; }
  Monitor &monitor() { return monitor_; }
  void phase_event(int code, int type, int value) { monitor_.event(cycle_, code, type, value); }
  const Counters &model_counters() const { return model_->counters(); }
  Model &model() { return *model_; }
  void print_statistics();

 private:
  enum ApbState { kApbIdle, kApbSetup, kApbAccess };
  struct ApbOp {
    uint32_t addr;
    bool write;
    uint32_t data;
    uint8_t strb;
    bool done = false;
    ApbResult result;
  };

  void drive();
  void sample();
  void packet_sent(const TxPacket &packet);
  void record_received(const Record &record);

  Options opt_;
  // The port drive of every cycle draws from its own stream, so the stimulus that a test draws
  // from rng_ stays the same when the design's timing changes.
  std::mt19937_64 rng_;
  std::mt19937_64 port_rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmq_top> dut_;
  uint64_t cycle_ = 0;
  uint64_t idle_cycles_ = 0;
  bool in_reset_ = false;
  int reset_edges_ = 0;

  // APB
  std::deque<std::shared_ptr<ApbOp>> apb_queue_;
  std::shared_ptr<ApbOp> apb_current_;
  ApbState apb_state_ = kApbIdle;
  uint8_t apb_prot_ = 0;
  std::vector<std::shared_ptr<ApbOp>> apb_log_;
  bool apb_logging_ = false;

  // source
  std::deque<TxPacket> source_queue_;
  size_t source_beat_ = 0;
  bool source_valid_ = false;
  size_t source_pause_beats_ = 0;
  bool source_paused_ = false;
  bool source_force_ = false;
  bool reset_released_ = false;
  bool first_waiting_ = false;
  uint64_t source_first_valid_ = 0;
  uint64_t source_stall_cycles_ = 0;
  int pace_period_ = 0;
  uint64_t pace_next_ = 0;

  // sink
  Record sink_record_;
  bool sink_ready_ = false;
  bool sink_stall_ = false;
  bool sink_stall_armed_ = false;
  bool sink_held_ = false;
  uint64_t sink_held_data_ = 0;
  bool sink_held_last_ = false;
  bool sink_header_seen_ = false;
  long records_received_ = 0;
  uint64_t last_record_cycle_ = 0;
  std::function<void(const Record &)> record_watcher_;
  std::function<void(uint64_t, size_t, uint64_t, uint64_t)> beat_watcher_;
  std::function<void(uint64_t, uint64_t, bool)> header_watcher_;
  std::function<void(const std::vector<Record> &)> expected_watcher_;
  std::function<void(uint64_t)> cycle_watcher_;

  // model
  Config cfg_;
  std::unique_ptr<Model> model_;
  Scoreboard board_;
  int epoch_ = 0;
  bool purge_pending_ = false;

  // statistics
  Monitor monitor_;
  std::vector<ShotInfo> shots_;
  std::vector<int> shot_of_seq_;
  long logical_errors_ = 0;
  long logical_records_ = 0;
  long first_waits_ = 0;
  long packets_sent_ = 0;
};

int run_test(Testbench &tb);

}  // namespace mq
