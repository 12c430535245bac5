#include "mq_tb.h"

#include <algorithm>
#include <cstdio>

#include "Vmq_top__Dpi.h"

#if VM_COVERAGE
#include <unistd.h>

#include <cstdlib>

#include "verilated_cov.h"
#endif

namespace mq {

static Testbench *monitor_target = nullptr;

Testbench::Testbench(const Options &options)
    : opt_(options), rng_(options.seed), port_rng_(options.seed ^ 0x9E3779B97F4A7C15ull) {
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(int(options.seed % 0x7FFFFFFF) + 1);
  if (options.argc > 0) context_->commandArgs(options.argc, options.argv);
  dut_ = std::make_unique<Vmq_top>(context_.get(), "top");
  dut_->clk = 0;
  dut_->rst_n = 0;
  dut_->s_axis_tvalid = 0;
  dut_->m_axis_tready = 0;
  dut_->s_apb_psel = 0;
  dut_->s_apb_penable = 0;
  new_model();
  monitor_target = this;
}

Testbench::~Testbench() {
  monitor_target = nullptr;
  dut_->final();
#if VM_COVERAGE
  // Coverage builds write one data file per run, named by test and process
  // under MQ_COVERAGE_DIR, or Verilator's own coverage.dat without it.
  const char *folder = std::getenv("MQ_COVERAGE_DIR");
  if (folder == nullptr || *folder == 0)
    context_->coveragep()->write(context_->coverageFilename());
  else
    context_->coveragep()->write(std::string(folder) + "/" + opt_.name + "_" + std::to_string(getpid()) + ".dat");
#endif
}

void Testbench::fail(const std::string &text) {
  char where[64];
  snprintf(where, sizeof where, "cycle %llu: ", (unsigned long long)cycle_);
  throw TestFailure(where + text);
}

void Testbench::tick() {
  dut_->clk = 0;
  drive();
  dut_->eval();
  sample();
  dut_->clk = 1;
  dut_->eval();
  context_->timeInc(1);
  cycle_++;
}

void Testbench::run(uint64_t cycles) {
  for (uint64_t k = 0; k < cycles; k++) tick();
}

void Testbench::run_until(const std::function<bool()> &done, const std::string &what, uint64_t limit) {
  if (limit == 0) limit = 50 * opt_.stall_limit;
  uint64_t start = cycle_;
  while (!done()) {
    tick();
    if (cycle_ - start > limit) {
      char text[96];
      snprintf(text, sizeof text, "timeout after %llu cycles waiting for ", (unsigned long long)limit);
      fail(text + what);
    }
  }
}

void Testbench::reset(int cycles) {
  in_reset_ = true;
  reset_edges_ = 0;
  source_queue_.clear();
  source_beat_ = 0;
  source_valid_ = false;
  source_paused_ = false;
  first_waiting_ = false;
  sink_record_.clear();
  sink_held_ = false;
  sink_header_seen_ = false;
  apb_queue_.clear();
  apb_current_.reset();
  apb_state_ = kApbIdle;
  board_.clear();
  purge_pending_ = false;
  monitor_.reset();
  run(cycles);
  in_reset_ = false;
  cfg_ = Config();
  new_model();
}

// pin drive, clock low
void Testbench::drive() {
  dut_->rst_n = in_reset_ ? 0 : 1;

  // AXI4-Stream lets TVALID rise only after a clock edge with reset high, so
  // the first cycle out of reset keeps it low and a forced beat comes next.
  if (in_reset_ || reset_released_) {
    source_valid_ = false;
  } else if (!source_valid_ && !source_queue_.empty() && !source_paused_ &&
             (source_beat_ > 0 || source_queue_.front().release <= cycle_)) {
    bool gap = opt_.gap > 0 && int(port_rng_() % 100) < opt_.gap;
    if (!gap || source_force_) source_valid_ = true;
    source_force_ = false;
  } else {
    source_force_ = false;
  }
  reset_released_ = in_reset_;
  if (source_valid_) {
    const Beat &beat = source_queue_.front().beats[source_beat_];
    dut_->s_axis_tdata = beat.data;
    dut_->s_axis_tlast = beat.last;
  } else {
    dut_->s_axis_tdata = port_rng_();
    dut_->s_axis_tlast = port_rng_() & 1;
  }
  dut_->s_axis_tvalid = source_valid_;

  if (in_reset_)
    sink_ready_ = false;
  else
    sink_ready_ = !sink_stall_ && !(opt_.backpressure > 0 && int(port_rng_() % 100) < opt_.backpressure);
  dut_->m_axis_tready = sink_ready_;

  if (!in_reset_ && apb_state_ == kApbIdle && !apb_queue_.empty()) {
    apb_current_ = apb_queue_.front();
    apb_queue_.pop_front();
    apb_state_ = kApbSetup;
    apb_prot_ = port_rng_() & 7;
  }
  dut_->s_apb_psel = apb_state_ != kApbIdle;
  dut_->s_apb_penable = apb_state_ == kApbAccess;
  // PPROT is random per transfer and held through it, as APB4 asks
  dut_->s_apb_pprot = apb_state_ != kApbIdle ? apb_prot_ : (port_rng_() & 7);
  if (apb_current_ && apb_state_ != kApbIdle) {
    dut_->s_apb_pwrite = apb_current_->write;
    dut_->s_apb_paddr = apb_current_->addr;
    dut_->s_apb_pwdata = apb_current_->data;
    // APB4 keeps PSTRB low in read transfers
    dut_->s_apb_pstrb = apb_current_->write ? apb_current_->strb : 0;
  } else {
    dut_->s_apb_pwrite = port_rng_() & 1;
    dut_->s_apb_paddr = port_rng_() & 0xFFF;
    dut_->s_apb_pwdata = uint32_t(port_rng_());
    dut_->s_apb_pstrb = port_rng_() & 0xF;
  }
}

// handshakes and protocol checks, just before the rising edge
void Testbench::sample() {
  if (in_reset_) {
    reset_edges_++;
    if (reset_edges_ > 1) {
      check(!dut_->s_axis_tready, "s_axis_tready high while rst_n is low");
      check(!dut_->m_axis_tvalid, "m_axis_tvalid high while rst_n is low");
      check(!dut_->s_apb_pready, "s_apb_pready high while rst_n is low");
    }
    return;
  }
  bool progress = false;

  // APB
  bool apb_write_access = dut_->s_apb_psel && dut_->s_apb_penable && dut_->s_apb_pwrite;
  if (apb_state_ == kApbAccess) {
    if (dut_->s_apb_pready) {
      apb_current_->result.rdata = dut_->s_apb_prdata;
      apb_current_->result.slverr = dut_->s_apb_pslverr;
      apb_current_->result.cycle = cycle_;
      apb_current_->done = true;
      apb_current_.reset();
      apb_state_ = kApbIdle;
      progress = true;
    } else if ((apb_current_->addr & 0xFFC) != kRegWeightData) {
      char text[96];
      snprintf(text, sizeof text, "APB wait state on address 0x%03x", apb_current_->addr);
      fail(text);
    }
  } else if (apb_state_ == kApbSetup) {
    apb_state_ = kApbAccess;
  }

  // record sink
  bool valid = dut_->m_axis_tvalid;
  uint64_t data = dut_->m_axis_tdata;
  bool last = dut_->m_axis_tlast;
  if (sink_held_) {
    check(valid, "m_axis_tvalid dropped before its handshake");
    check(data == sink_held_data_ && last == sink_held_last_, "m_axis_tdata or m_axis_tlast changed while stalled");
  }
  if (valid && sink_record_.empty() && !sink_header_seen_) {
    sink_header_seen_ = true;
    if (record_kind(data) == kRecordLogical) {
      auto found = shot_of_seq_.size() > size_t(record_seq(data)) ? shot_of_seq_[record_seq(data)] : -1;
      if (found >= 0 && shots_[found].latency < 0 && shots_[found].final_cycle > 0)
        shots_[found].latency = int64_t(cycle_ - shots_[found].final_cycle);
    }
  }
  if (valid && sink_ready_) {
    progress = true;
    sink_held_ = false;
    sink_record_.push_back(data);
    if (beat_watcher_ && !opt_.loopback) beat_watcher_(cycle_, sink_record_.size() - 1, data, sink_record_[0]);
    if (sink_record_.size() == 1 && sink_stall_armed_ && !last) {
      sink_stall_ = true;
      sink_stall_armed_ = false;
    }
    if (last) {
      Record record;
      record.swap(sink_record_);
      sink_header_seen_ = false;
      if (!opt_.loopback) record_received(record);
    }
  } else if (valid) {
    sink_held_ = true;
    sink_held_data_ = data;
    sink_held_last_ = last;
  } else {
    sink_held_ = false;
  }
  if (purge_pending_ && sink_record_.empty()) {
    board_.purge_optional();
    purge_pending_ = false;
  }

  // ingress, after the sink so that a record ending in this cycle counts as sent
  if (source_valid_ && source_first_valid_ == 0) source_first_valid_ = cycle_;
  if (source_valid_ && !dut_->s_axis_tready) source_stall_cycles_++;
  if (source_valid_) {
    TxPacket &packet = source_queue_.front();
    bool header = source_beat_ == 0;
    int kind = int(packet.beats[source_beat_].data & 0xF);
    if (header && kind == kPacketFirst && apb_write_access && dut_->s_axis_tready)
      fail("s_axis_tready high at a FIRST header during an APB write access phase");
    if (dut_->s_axis_tready) {
      progress = true;
      if (header && header_watcher_) header_watcher_(cycle_, packet.beats[0].data, packet.starts_experiment);
      if (header && kind == kPacketFirst && packet.starts_experiment) {
        if (board_.mandatory_outstanding() > 0)
          fail("FIRST header accepted while a record of the previous experiment is outstanding: " +
               board_.first_outstanding());
        if (first_waiting_) first_waits_++;
      }
      first_waiting_ = false;
      source_beat_++;
      source_valid_ = false;
      if (source_pause_beats_ > 0 && source_beat_ == source_pause_beats_ && packet.beats.size() > source_beat_) {
        source_paused_ = true;
        source_pause_beats_ = 0;
      }
      if (source_beat_ == packet.beats.size()) {
        TxPacket done = packet;
        source_queue_.pop_front();
        source_beat_ = 0;
        packet_sent(done);
      }
    } else if (header && kind == kPacketFirst && packet.starts_experiment && board_.mandatory_outstanding() > 0) {
      first_waiting_ = true;
    }
  }

  if (cycle_watcher_) cycle_watcher_(cycle_);

  // watchdog
  bool pending = !source_queue_.empty() || board_.mandatory_outstanding() > 0 || apb_busy();
  bool scheduled = !source_queue_.empty() && source_beat_ == 0 && source_queue_.front().release > cycle_;
  if (progress || !pending || source_paused_ || sink_stall_ || scheduled)
    idle_cycles_ = 0;
  else if (++idle_cycles_ > opt_.stall_limit) {
    char text[128];
    snprintf(text, sizeof text, "no progress for %llu cycles, %zu packets unsent, records outstanding: ",
             (unsigned long long)opt_.stall_limit, source_queue_.size());
    fail(text + board_.summary());
  }
}

void Testbench::packet_sent(const TxPacket &packet) {
  packets_sent_++;
  int kind = int(packet.beats[0].data & 0xF);
  if (opt_.verbose) {
    printf("  %8llu  in  kind=%d round=%d", (unsigned long long)cycle_, kind, int((packet.beats[0].data >> 8) & 0xFFFF));
    for (size_t k = 1; k < packet.beats.size(); k++) printf(" %016llx", (unsigned long long)packet.beats[k].data);
    printf("%s\n", packet.to_model ? "" : " (discarded)");
  }
  if (packet.starts_experiment) epoch_++;
  if (!packet.to_model) return;

  int round = int((packet.beats[0].data >> 8) & 0xFFFF);
  if (packet.starts_experiment) monitor_.start_experiment(cfg_.d, cfg_.basis, cfg_.rounds);
  if (kind == kPacketFirst || kind == kPacketBulk || kind == kPacketMerge || kind == kPacketSplit)
    monitor_.round_received(cycle_, round);
  if (kind == kPacketFinal) monitor_.final_received(cycle_);

  model_->push(packet.beats);
  std::vector<Record> records = model_->take_records();
  if (expected_watcher_) expected_watcher_(records);
  if (packet.shot >= 0 && kind == kPacketFinal) {
    shots_[packet.shot].final_cycle = cycle_;
    if (shot_of_seq_.size() < 0x10000) shot_of_seq_.assign(0x10000, -1);
    for (const Record &record : records)
      if (record_kind(record[0]) == kRecordLogical) shot_of_seq_[record_seq(record[0])] = packet.shot;
  }
  std::string error = board_.expect(records, epoch_, cfg_.basis);
  if (!error.empty()) fail(error);
  if (opt_.loopback)
    for (const Record &record : records) record_received(record);
}

void Testbench::record_received(const Record &record) {
  records_received_++;
  last_record_cycle_ = cycle_;
  if (opt_.verbose) printf("  %8llu  %s\n", (unsigned long long)cycle_, describe_record(record).c_str());
  std::string error = board_.observe(record);
  if (!error.empty()) fail(error);
  if (record_watcher_) record_watcher_(record);
  if (record_kind(record[0]) == kRecordLogical) {
    logical_records_++;
    int seq = record_seq(record[0]);
    int shot = shot_of_seq_.size() > size_t(seq) ? shot_of_seq_[seq] : -1;
    if (shot >= 0 && shots_[shot].true_observable >= 0 && record_outcome(record[0]) != shots_[shot].true_observable)
      logical_errors_++;
  }
}

// APB master
void Testbench::apb_post(uint32_t addr, bool write, uint32_t data, uint8_t strb) {
  auto op = std::make_shared<ApbOp>();
  op->addr = addr;
  op->write = write;
  op->data = data;
  op->strb = strb;
  apb_queue_.push_back(op);
  if (apb_logging_) apb_log_.push_back(op);
}

ApbResult Testbench::apb_completed(size_t index) const {
  if (index >= apb_log_.size() || !apb_log_[index]->done)
    throw TestFailure("APB access " + std::to_string(index) + " after the mark has not completed");
  return apb_log_[index]->result;
}

ApbResult Testbench::apb_read(uint32_t addr) {
  apb_post(addr, false, 0);
  auto op = apb_queue_.back();
  run_until([&] { return op->done; }, "APB read");
  return op->result;
}

ApbResult Testbench::apb_write(uint32_t addr, uint32_t data, uint8_t strb) {
  apb_post(addr, true, data, strb);
  auto op = apb_queue_.back();
  run_until([&] { return op->done; }, "APB write");
  return op->result;
}

void Testbench::write_ok(uint32_t addr, uint32_t data, const std::string &what) {
  ApbResult result = apb_write(addr, data);
  if (result.slverr) {
    char text[96];
    snprintf(text, sizeof text, "write 0x%03x <= 0x%08x answered PSLVERR (", addr, data);
    fail(text + what + ")");
  }
}

void Testbench::write_refused(uint32_t addr, uint32_t data, const std::string &what, uint8_t strb) {
  ApbResult result = apb_write(addr, data, strb);
  if (!result.slverr) {
    char text[112];
    snprintf(text, sizeof text, "write 0x%03x <= 0x%08x strb %x not refused, expected PSLVERR (", addr, data, strb);
    fail(text + what + ")");
  }
}

void Testbench::expect_read(uint32_t addr, uint32_t value, const std::string &what) {
  ApbResult result = apb_read(addr);
  if (result.slverr || result.rdata != value) {
    char text[128];
    snprintf(text, sizeof text, "read 0x%03x: expected 0x%08x, observed 0x%08x%s (", addr, value, result.rdata,
             result.slverr ? " with PSLVERR" : "");
    fail(text + what + ")");
  }
}

void Testbench::wait_init_done() {
  for (int poll = 0;; poll++) {
    if (!(apb_read(kRegStatus).rdata & kStatusInitBusy)) return;
    if (poll > 20000) fail("STATUS.INIT_BUSY never cleared");
    run(16);
  }
}

void Testbench::drain(const std::string &what) {
  run_until([&] { return drained() && !sink_mid_record() && !apb_busy(); }, what, 4 * opt_.stall_limit);
}

void Testbench::wait_idle() {
  drain("records before reconfiguration");
  // A loopback run also waits out the block's own error handling, which the model does not share
  uint32_t wait_mask = kStatusBusy | (opt_.loopback ? uint32_t(kStatusAborting) : 0u);
  if (opt_.loopback) run(64);
  for (int poll = 0;; poll++) {
    if (!(apb_read(kRegStatus).rdata & wait_mask)) return;
    if (poll > 20000) fail("STATUS.BUSY stays 1 after the last record");
    run(8);
  }
}

// configuration
void Testbench::configure(int d, int rounds, int basis) {
  write_ok(kRegDistance, d, "DISTANCE");
  write_ok(kRegRounds, rounds, "ROUNDS");
  write_ok(kRegBasis, basis, "BASIS");
  cfg_.d = d;
  cfg_.rounds = rounds;
  cfg_.basis = basis;
  update_model_config();
}

void Testbench::new_model() {
  model_ = std::make_unique<Model>(cfg_);
  shot_of_seq_.clear();
}

void Testbench::update_model_config() {
  if (model_->experiment_running()) fail("configuration changed during an experiment");
  model_->config() = cfg_;
}

void Testbench::write_weight(int type, int cls, int kind, int index_a, int index_b, int weight) {
  uint32_t addr = uint32_t(index_b) | uint32_t(index_a) << 5 | uint32_t(kind) << 10 | uint32_t(cls) << 12 |
                  uint32_t(type) << 14;
  write_ok(kRegWeightAddr, addr, "WEIGHT_ADDR");
  write_ok(kRegWeightData, uint32_t(weight), "WEIGHT_DATA");
  cfg_.weights.w[type][cls][kind][index_a][index_b] = uint8_t(weight);
}

static void for_each_weight(int d, const std::function<void(int, int, int, int, int)> &visit) {
  for (int type = 0; type < 2; type++)
    for (int cls = 0; cls < 3; cls++)
      for (int kind = 0; kind < 3; kind++) {
        int rows = kind == 1 ? d + 1 : d;
        int columns = kind == 1 ? (d - 1) / 2 : d;
        for (int a = 0; a < rows; a++)
          for (int b = 0; b < columns; b++) visit(type, cls, kind, a, b);
      }
}

void Testbench::fill_weights(int weight) {
  for_each_weight(cfg_.d, [&](int type, int cls, int kind, int a, int b) { write_weight(type, cls, kind, a, b, weight); });
  update_model_config();
}

void Testbench::load_weights(const WeightTable &table) {
  for_each_weight(cfg_.d, [&](int type, int cls, int kind, int a, int b) {
    int weight = table.w[type][cls][kind][a][b] & 15;
    if (weight != cfg_.weights.w[type][cls][kind][a][b]) write_weight(type, cls, kind, a, b, weight);
  });
  update_model_config();
}

void Testbench::randomize_weights() {
  for_each_weight(cfg_.d, [&](int type, int cls, int kind, int a, int b) {
    write_weight(type, cls, kind, a, b, int(rng_() % 16));
  });
  update_model_config();
}

// ingress
void Testbench::send(const TxPacket &packet) {
  source_queue_.push_back(packet);
  if (pace_period_ > 0) {
    source_queue_.back().release = std::max(pace_next_, cycle_);
    pace_next_ = source_queue_.back().release + uint64_t(pace_period_);
  }
}

void Testbench::source_flush_queued() {
  if (source_queue_.empty()) return;
  if (source_beat_ > 0 || source_valid_) {
    TxPacket current = source_queue_.front();
    source_queue_.clear();
    source_queue_.push_back(current);
  } else {
    source_queue_.clear();
  }
}

int Testbench::send_shot(const std::vector<std::vector<uint8_t>> &outcome,
                         const std::vector<std::vector<uint8_t>> &erasure, const std::vector<uint8_t> &readout,
                         int true_observable, int last_round) {
  int rounds = int(outcome.size());
  int d = cfg_.d;
  int shot = int(shots_.size());
  shots_.push_back(ShotInfo{true_observable, rounds, 0, -1});
  int stop = last_round >= 0 ? std::min(last_round, rounds - 1) : rounds - 1;
  for (int round = 0; round <= stop; round++) {
    TxPacket packet;
    packet.beats = make_stab_packet(d, round == 0 ? kPacketFirst : kPacketBulk, round, outcome[round], erasure[round]);
    packet.starts_experiment = round == 0;
    packet.shot = shot;
    send(packet);
  }
  if (last_round >= 0) return shot;
  TxPacket final_packet;
  final_packet.beats = make_final_packet(d, rounds, readout);
  final_packet.shot = shot;
  send(final_packet);
  return shot;
}

// soft reset bookkeeping
void Testbench::soft_reset_started() {
  // A FIRST header already taken has used up its SEQ, so the model sees the beats sent so far
  // and then a closing beat that ends its discard.
  bool partial = !source_queue_.empty() && source_beat_ > 0 && source_queue_.front().to_model;
  if (partial) {
    const Packet &beats = source_queue_.front().beats;
    model_->push(Packet(beats.begin(), beats.begin() + long(source_beat_)));
    std::vector<Record> records = model_->take_records();
    std::string error = board_.expect(records, epoch_, cfg_.basis);
    if (!error.empty()) fail(error);
    if (opt_.loopback)
      for (const Record &record : records) record_received(record);
  }
  if (!source_queue_.empty() && (source_beat_ > 0 || source_valid_)) {
    source_queue_.front().to_model = false;
    source_queue_.front().starts_experiment = false;
  }
  board_.make_outstanding_optional();
  model_->soft_reset();
  if (partial) {
    model_->push(Packet{Beat{0, true}});
    model_->take_records();
  }
}

void Testbench::soft_reset_finished() {
  purge_pending_ = true;
  monitor_.reset();
}

std::vector<uint64_t> Testbench::reaction_cycles() const {
  std::vector<uint64_t> cycles;
  for (const ShotInfo &shot : shots_)
    if (shot.latency >= 0) cycles.push_back(uint64_t(shot.latency));
  return cycles;
}

void Testbench::print_statistics() {
  int64_t low = -1, high = -1, total = 0, count = 0;
  for (const ShotInfo &shot : shots_) {
    if (shot.latency < 0) continue;
    low = low < 0 ? shot.latency : std::min(low, shot.latency);
    high = std::max(high, shot.latency);
    total += shot.latency;
    count++;
  }
  printf("STAT %s: shots=%zu logical=%ld logical_errors=%ld reaction_cycles(min/mean/max)=%lld/%.1f/%lld "
         "records=%ld dropped=%ld first_waits=%ld logical_ahead=%ld cycles=%llu\n",
         opt_.name.c_str(), shots_.size(), logical_records_, logical_errors_, (long long)low,
         count ? double(total) / double(count) : 0.0, (long long)high, board_.matched(), board_.dropped(),
         first_waits_, board_.preempted(), (unsigned long long)cycle_);
}

}  // namespace mq

void mq_phase_event(int code, int job, int value) {
  if (mq::monitor_target != nullptr) mq::monitor_target->phase_event(code, job, value);
}
