// Frame reader, peel order, large clusters, aborts in the peel and the final readout at every phase
#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <numeric>
#include <set>
#include <string>
#include <vector>

#include "mq_graph.h"
#include "mq_surgery.h"
#include "mq_tests.h"

namespace mq {

namespace {

constexpr int kGroupQubits = 16;
constexpr int kSearchList = 1022;

const char *const kPhaseNames[] = {"load", "grow", "peel", "clear"};
const char *const kTypeNames[] = {"X", "Z"};

std::string hex(uint32_t value) {
  char text[16];
  snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// groups FRAME_SELECT accepts: ceil(Q / 16) for the build's widest mode at D_MAX
int frame_groups(const Testbench &tb) { return tb.options().lsx ? (2 * 11 * 11 + 11 + 15) / 16 : (17 * 17 + 15) / 16; }

int frame_qubits(const Config &cfg) { return cfg.two_patches ? 2 * cfg.d * cfg.d + cfg.d : cfg.d * cfg.d; }

// Pauli frame as the testbench sees it, kept two ways: from the payload beats at their handshake
// cycle, and from the model's FRAME records in the order the block sent each type's records.
class FrameTracker {
 public:
  explicit FrameTracker(Testbench &tb) : tb_(tb), groups_(frame_groups(tb)) {
    clear();
    tb.watch_beats([this](uint64_t cycle, size_t index, uint64_t data, uint64_t header) {
      beat(cycle, index, data, header);
    });
    tb.watch_headers([this](uint64_t cycle, uint64_t header, bool starts) { ingress_header(cycle, header, starts); });
    tb.watch_expected([this](const std::vector<Record> &records) { expected(records); });
    tb.watch_records([this](const Record &record) { observed(record); });
  }
  ~FrameTracker() {
    tb_.watch_beats(nullptr);
    tb_.watch_headers(nullptr);
    tb_.watch_expected(nullptr);
    tb_.watch_records(nullptr);
  }

  // rst_n and soft reset
  void clear() {
    for (int type = 0; type < 2; type++) {
      sent_[type].assign(size_t(groups_ * kGroupQubits), 0);
      model_[type].assign(size_t(groups_ * kGroupQubits), 0);
      queue_[type].clear();
    }
    before_clear_[0] = sent_[0];
    before_clear_[1] = sent_[1];
    log_.clear();
    clear_cycle_ = 0;
  }

  // ingress headers for the test body too
  void also_watch_headers(const std::function<void(uint64_t, uint64_t)> &watcher) { header_watcher_ = watcher; }

  // Stall the sink after every FRAME and LOGICAL record, for check_all
  void stall_after_records(bool on) { stall_ = on; }
  bool check_due() const { return due_; }

  // Every group read over APB against the model's frame, with the sink held
  void check_all(const std::string &when) {
    due_ = false;
    for (int group = 0; group < groups_; group++) {
      tb_.write_ok(kRegFrameSelect, uint32_t(group), "FRAME_SELECT");
      ApbResult result = tb_.apb_read(kRegFrameData);
      uint32_t model = word(model_, group);
      if (result.slverr || result.rdata != model) {
        tb_.fail("FRAME_DATA of group " + std::to_string(group) + " " + when + ": expected " + hex(model) +
                 " from the model, observed " + hex(result.rdata) + (result.slverr ? " with PSLVERR" : ""));
      }
      if (word(sent_, group) != model) tb_.fail("frame of the sent beats differs from the model's frame " + when);
    }
    checks_++;
    tb_.write_ok(kRegFrameSelect, uint32_t(selected_), "FRAME_SELECT back");
  }

  // One read of the selected group against the beats taken before its access phase
  void check_read(const ApbResult &result, const std::string &when) {
    uint32_t before = 0, after = 0;
    expected_at(selected_, result.cycle, before, after);
    if (result.slverr || (result.rdata != before && result.rdata != after)) {
      std::string expect = hex(before) + (before != after ? " or " + hex(after) : "");
      tb_.fail("FRAME_DATA of group " + std::to_string(selected_) + " " + when + ": expected " + expect +
               ", observed " + hex(result.rdata) + (result.slverr ? " with PSLVERR" : ""));
    }
    reads_++;
    bool same_cycle = false, previous_cycle = false;
    for (const Logged &entry : log_) {
      same_cycle = same_cycle || entry.cycle == result.cycle;
      previous_cycle = previous_cycle || entry.cycle + 1 == result.cycle;
    }
    reads_same_cycle_ += same_cycle ? 1 : 0;
    reads_previous_cycle_ += previous_cycle ? 1 : 0;
    if (same_cycle && word_with_beats(selected_, result.cycle, true) != before) reads_same_cycle_changed_++;
  }

  void select(int group) {
    tb_.write_ok(kRegFrameSelect, uint32_t(group), "FRAME_SELECT");
    selected_ = group;
  }
  int selected() const { return selected_; }
  uint32_t model_word(int group) const { return word(model_, group); }
  uint32_t sent_word(int group) const { return word(sent_, group); }
  int first_nonzero_group() const {
    for (int group = 0; group < groups_; group++)
      if (word(model_, group) != 0) return group;
    return -1;
  }
  uint64_t first_cycle() const { return clear_cycle_; }
  long checks() const { return checks_; }
  long reads() const { return reads_; }
  long reads_same_cycle() const { return reads_same_cycle_; }
  long reads_same_cycle_changed() const { return reads_same_cycle_changed_; }
  long reads_previous_cycle() const { return reads_previous_cycle_; }
  long frame_beats() const { return frame_beats_; }

 private:
  struct Logged {
    uint64_t cycle;
    int type;
    size_t index;
    uint64_t data;
  };

  int qubits() const { return frame_qubits(tb_.config()); }

  static void apply(std::vector<uint8_t> &frame, size_t index, uint64_t data, int qubits) {
    for (int bit = 0; bit < 64; bit++) {
      int qubit = 64 * int(index - 1) + bit;
      if ((data >> bit) & 1 && qubit < qubits && size_t(qubit) < frame.size()) frame[size_t(qubit)] ^= 1;
    }
  }

  uint32_t word(const std::vector<uint8_t> (&frame)[2], int group) const {
    uint32_t value = 0;
    for (int k = 0; k < kGroupQubits; k++) {
      size_t qubit = size_t(group * kGroupQubits + k);
      if (int(qubit) >= qubits()) break;
      value |= uint32_t(frame[0][qubit]) << k | uint32_t(frame[1][qubit]) << (16 + k);
    }
    return value;
  }

  // the word with the beats of cycles at or after the access phase taken out, or kept
  uint32_t word_with_beats(int group, uint64_t access, bool keep_same_cycle) const {
    std::vector<uint8_t> frame[2] = {sent_[0], sent_[1]};
    for (const Logged &entry : log_)
      if (entry.cycle > access || (entry.cycle == access && !keep_same_cycle))
        apply(frame[entry.type], entry.index, entry.data, qubits());
    return word(frame, group);
  }

  // A FIRST handshake in the access cycle itself may or may not have cleared the frame yet
  void expected_at(int group, uint64_t access, uint32_t &before, uint32_t &after) const {
    if (clear_cycle_ >= access) {
      before = word(before_clear_, group);
      after = clear_cycle_ == access ? word_with_beats(group, access, false) : before;
      return;
    }
    before = after = word_with_beats(group, access, false);
  }

  void beat(uint64_t cycle, size_t index, uint64_t data, uint64_t header) {
    if (index == 0 || record_kind(header) != kRecordFrame) return;
    int type = record_type(header);
    apply(sent_[type], index, data, qubits());
    log_.push_back(Logged{cycle, type, index, data});
    while (!log_.empty() && log_.front().cycle + 64 < cycle) log_.pop_front();
    frame_beats_++;
  }

  void ingress_header(uint64_t cycle, uint64_t header, bool starts) {
    if (header_watcher_) header_watcher_(cycle, header);
    if ((header & 0xF) != kPacketFirst || !starts) return;
    before_clear_[0] = sent_[0];
    before_clear_[1] = sent_[1];
    for (int type = 0; type < 2; type++) {
      std::fill(sent_[type].begin(), sent_[type].end(), 0);
      std::fill(model_[type].begin(), model_[type].end(), 0);
    }
    log_.clear();
    clear_cycle_ = cycle;
  }

  void expected(const std::vector<Record> &records) {
    for (const Record &record : records)
      if (record_kind(record[0]) == kRecordFrame) queue_[record_type(record[0])].push_back(record);
  }

  // The scoreboard has matched this record already, so the front of the model's queue is its twin.
  void observed(const Record &record) {
    int kind = record_kind(record[0]);
    if (kind == kRecordFrame) {
      int type = record_type(record[0]);
      if (queue_[type].empty()) tb_.fail("FRAME record with no model FRAME record of its type outstanding");
      const Record &model = queue_[type].front();
      for (size_t index = 1; index < model.size(); index++) apply(model_[type], index, model[index], qubits());
      queue_[type].pop_front();
    }
    if (kind == kRecordAbort) {
      queue_[0].clear();
      queue_[1].clear();
    }
    if (stall_ && (kind == kRecordFrame || kind == kRecordLogical)) {
      tb_.sink_stall(true);
      due_ = true;
    }
  }

  Testbench &tb_;
  std::function<void(uint64_t, uint64_t)> header_watcher_;
  int groups_;
  std::vector<uint8_t> sent_[2];
  std::vector<uint8_t> model_[2];
  std::vector<uint8_t> before_clear_[2];
  std::deque<Record> queue_[2];
  std::deque<Logged> log_;
  uint64_t clear_cycle_ = 0;
  int selected_ = 0;
  bool stall_ = false;
  bool due_ = false;
  long checks_ = 0;
  long reads_ = 0;
  long reads_same_cycle_ = 0;
  long reads_same_cycle_changed_ = 0;
  long reads_previous_cycle_ = 0;
  long frame_beats_ = 0;
};

bool all_out(Testbench &tb) { return tb.drained() && !tb.sink_mid_record() && !tb.apb_busy(); }

// Until every record is out, with the whole frame read at each stall
void drain_checking_frame(Testbench &tb, FrameTracker &frame, const std::string &what) {
  frame.stall_after_records(true);
  uint64_t start = tb.cycle();
  while (!all_out(tb) || frame.check_due()) {
    if (frame.check_due()) {
      frame.check_all("after record " + std::to_string(tb.records_received()) + " (" + what + ")");
      tb.sink_stall(false);
      continue;
    }
    tb.tick();
    if (tb.cycle() - start > 4 * tb.options().stall_limit) tb.fail("timeout waiting for " + what);
  }
  frame.stall_after_records(false);
}

// Until every record is out, with FRAME_DATA reads at random gaps and a random group now and then
void drain_reading_frame(Testbench &tb, FrameTracker &frame, int groups_used, const std::string &what) {
  uint64_t start = tb.cycle();
  while (!all_out(tb)) {
    tb.run(tb.rng()() % 4);
    if (tb.rng()() % 8 == 0) frame.select(int(tb.rng()() % uint64_t(groups_used)));
    frame.check_read(tb.apb_read(kRegFrameData), "while records stream (" + what + ")");
    if (tb.cycle() - start > 4 * tb.options().stall_limit) tb.fail("timeout waiting for " + what);
  }
}

// experiments of either mode
class Experiments {
 public:
  explicit Experiments(Testbench &tb)
      : tb_(tb),
        sampler_(tb.options().d, tb.options().basis, noise_of(tb.options().noise), tb.options().p, tb.options().seed),
        surgery_(tb.options().d, tb.options().basis, tb.options().merge_xx, noise_of(tb.options().noise),
                 tb.options().p, tb.options().seed) {}

  void configure(int rounds) {
    const Options &opt = tb_.options();
    start(tb_, opt.d, rounds, opt.basis);
    if (!opt.lsx) return;
    write_merge_cfg(tb_, opt.merge_xx, true);
  }

  // One experiment at the configured R, the two-patch one with a merge and split at random rounds
  void send() {
    int rounds = tb_.config().rounds;
    if (!tb_.config().two_patches) {
      send_quiet_shot(tb_, sampler_);
      return;
    }
    int d = tb_.config().d;
    int merge = 1 + int(tb_.rng()() % uint64_t(rounds - 2));
    int split = merge + 1 + int(tb_.rng()() % uint64_t(rounds - 1 - merge));
    SurgeryShot shot = surgery_.sample(rounds, merge, split);
    for (int round = 0; round <= rounds; round++) {
      TxPacket packet;
      if (round == rounds) {
        packet.beats = make_surgery_final_packet(d, rounds, shot.readout);
      } else {
        int kind = round == 0       ? kPacketFirst
                   : round == merge ? kPacketMerge
                   : round == split ? kPacketSplit
                                    : kPacketBulk;
        packet.beats = make_surgery_stab_packet(d, kind, round, shot.outcome[round], shot.erasure[round], shot.strip);
        packet.starts_experiment = round == 0;
      }
      tb_.send(packet);
    }
  }

 private:
  Testbench &tb_;
  Sampler sampler_;
  SurgerySampler surgery_;
};

bool frame_nonzero(const FrameTracker &frame) { return frame.first_nonzero_group() >= 0; }

// FRAME_SELECT, FRAME_DATA and the frame they show, in one patch (mem) or two patches (lsx)
int test_frame_reader(Testbench &tb) {
  const Options &opt = tb.options();
  const std::string &name = opt.name;
  int d = opt.d;
  int rounds = 3 * d;
  int groups = frame_groups(tb);
  Experiments experiments(tb);
  experiments.configure(rounds);
  FrameTracker frame(tb);
  int used = (frame_qubits(tb.config()) + kGroupQubits - 1) / kGroupQubits;
  printf("INFO %s: %d qubits in %d groups, FRAME_SELECT takes %d groups\n", name.c_str(), frame_qubits(tb.config()),
         used, groups);

  // select range
  tb.expect_read(kRegFrameSelect, 0, "FRAME_SELECT reset value");
  tb.expect_read(kRegFrameData, 0, "FRAME_DATA after rst_n");
  tb.write_ok(kRegFrameSelect, uint32_t(groups - 1), "largest GROUP");
  tb.expect_read(kRegFrameSelect, uint32_t(groups - 1), "largest GROUP read back");
  tb.write_refused(kRegFrameSelect, uint32_t(groups), "first GROUP out of range");
  tb.write_refused(kRegFrameSelect, 31, "GROUP 31");
  tb.expect_read(kRegFrameSelect, uint32_t(groups - 1), "FRAME_SELECT kept after a refused write");
  tb.write_refused(kRegFrameSelect, 2, "FRAME_SELECT with PSTRB 4'b0001", 0x1);
  tb.expect_read(kRegFrameSelect, uint32_t(groups - 1), "FRAME_SELECT kept after a partial strobe");
  tb.write_ok(kRegFrameSelect, 0xFFFFFFE0u | 2u, "GROUP 2 with every reserved bit set");
  tb.expect_read(kRegFrameSelect, 2, "reserved bits of FRAME_SELECT read 0");
  tb.write_refused(kRegFrameData, 0, "FRAME_DATA is read-only");
  frame.select(0);

  // whole frame after every FRAME and LOGICAL record
  for (int shot = 0; shot < 3; shot++) {
    experiments.send();
    drain_checking_frame(tb, frame, "experiment " + std::to_string(shot));
  }
  cover(tb, frame_nonzero(frame), "frame not all zero after an experiment");

  // FRAME_SELECT while BUSY, then random reads under backpressure
  experiments.send();
  for (int poll = 0; !(read(tb, kRegStatus) & kStatusBusy); poll++) {
    if (poll > 20000) tb.fail("STATUS.BUSY never rose after a FIRST header");
    tb.run(4);
  }
  frame.select(used - 1);
  tb.check(read(tb, kRegStatus) & kStatusBusy, "STATUS.BUSY fell around the FRAME_SELECT write");
  tb.expect_read(kRegFrameSelect, uint32_t(used - 1), "FRAME_SELECT written while BUSY");
  tb.write_refused(kRegFrameSelect, uint32_t(groups), "GROUP out of range while BUSY");
  drain_reading_frame(tb, frame, used, "experiment under backpressure");
  for (int shot = 0; shot < 4; shot++) {
    experiments.send();
    drain_reading_frame(tb, frame, used, "experiment under backpressure");
  }
  printf("INFO %s: %ld random reads, %ld FRAME payload beats, %ld reads in the cycle after a beat, %ld in the cycle "
         "of a beat (%ld of them where the beat changes the word)\n",
         name.c_str(), frame.reads(), frame.frame_beats(), frame.reads_previous_cycle(), frame.reads_same_cycle(),
         frame.reads_same_cycle_changed());
  cover(tb, frame.reads_same_cycle_changed() > 0, "read in the cycle of a FRAME beat that changes its word");
  cover(tb, frame.reads_previous_cycle() > 0, "read in the cycle after a FRAME beat");

  // cleared by an accepted FIRST
  int group = frame.first_nonzero_group();
  for (int shot = 0; group < 0 && shot < 8; shot++) {
    experiments.send();
    tb.drain("experiment with a frame");
    group = frame.first_nonzero_group();
  }
  cover(tb, group >= 0, "frame not all zero before a FIRST header");
  frame.select(group);
  uint64_t old_first = frame.first_cycle();
  experiments.send();
  bool read_right_after = false;
  while (frame.first_cycle() == old_first || tb.cycle() < frame.first_cycle() + 4) {
    ApbResult result = tb.apb_read(kRegFrameData);
    frame.check_read(result, "around a FIRST header");
    uint64_t first = frame.first_cycle();
    if (first != old_first && result.cycle > first && result.cycle <= first + 2)
      read_right_after = read_right_after || (result.rdata == 0 && !result.slverr);
    if (tb.cycle() - old_first > 4 * opt.stall_limit) tb.fail("timeout waiting for the FIRST header");
  }
  cover(tb, read_right_after, "FRAME_DATA read 0 within two cycles of the FIRST handshake");
  drain_checking_frame(tb, frame, "experiment after the FIRST check");

  // cleared by soft reset
  long records_before = tb.records_received();
  experiments.send();
  tb.run_until([&] { return (tb.records_received() >= records_before + 3 && frame_nonzero(frame)) || all_out(tb); },
               "FRAME records before the soft reset");
  group = frame.first_nonzero_group();
  cover(tb, group >= 0 && !all_out(tb), "frame not all zero while records go out before a soft reset");
  frame.select(group);

  // A header still waiting when the soft reset ends would meet an idle ingress, so the source
  // holds inside a packet, or has nothing left.
  tb.source_pause_after_beats(1);
  tb.run_until([&] { return tb.source_paused() || tb.source_idle(); }, "a packet in progress");
  tb.source_pause_after_beats(0);
  tb.soft_reset_started();
  tb.source_flush_queued();
  tb.write_ok(kRegCtrl, 1, "CTRL.SOFT_RESET");
  tb.source_resume();
  wait_soft_reset(tb);
  tb.write_ok(kRegIrqStatus, 8, "IRQ_STATUS clear");
  frame.clear();
  tb.expect_read(kRegFrameData, 0, "FRAME_DATA right after the soft reset");
  frame.check_all("after the soft reset");
  experiments.send();
  drain_checking_frame(tb, frame, "experiment after the soft reset");

  // cleared by rst_n
  group = frame.first_nonzero_group();
  for (int shot = 0; group < 0 && shot < 8; shot++) {
    experiments.send();
    tb.drain("experiment with a frame");
    group = frame.first_nonzero_group();
  }
  cover(tb, group >= 0, "frame not all zero before rst_n");
  frame.select(group);
  tb.reset(5);
  frame.clear();
  uint64_t released = tb.cycle();
  tb.apb_mark();
  tb.apb_post(kRegFrameData, false, 0);
  tb.apb_post(kRegFrameSelect, false, 0);
  tb.run_until([&] { return !tb.apb_busy(); }, "APB reads after rst_n");
  tb.check(tb.apb_completed(0).cycle == released + 1, "FRAME_DATA read after rst_n took a wait state");
  tb.check(!tb.apb_completed(0).slverr && tb.apb_completed(0).rdata == 0, "FRAME_DATA not 0 right after rst_n");
  tb.check(!tb.apb_completed(1).slverr && tb.apb_completed(1).rdata == 0, "FRAME_SELECT not 0 right after rst_n");
  tb.wait_init_done();
  experiments.configure(rounds);
  frame.check_all("after rst_n");
  experiments.send();
  drain_checking_frame(tb, frame, "experiment after rst_n");
  printf("INFO %s: %ld whole-frame checks\n", name.c_str(), frame.checks());
  return 0;
}

// Search order of the BFS from root over grown edges, with the parent of each detector
std::vector<std::pair<int, int>> search_order(const Window &window, const std::set<std::pair<int, int>> &grown,
                                              int root) {
  Geometry geometry = window_geometry(window);
  std::vector<std::pair<int, int>> order{{root, -1}};
  std::set<int> seen{root};
  for (size_t next = 0; next < order.size(); next++) {
    int at = order[next].first;
    int l = at / geometry.per_layer, u = (at / geometry.slots) % geometry.rows, s = at % geometry.slots;
    for (int dir = 0; dir < kDirections; dir++) {
      int fl, fu, fs;
      bool boundary;
      if (!neighbour(window, l, u, s, dir, fl, fu, fs, boundary) || boundary) continue;
      int far = geometry.address(fl, fu, fs);
      if (!grown.count({std::min(at, far), std::max(at, far)}) || seen.count(far)) continue;
      seen.insert(far);
      order.push_back({far, at});
    }
  }
  return order;
}

std::set<std::pair<int, int>> grown_pairs(const Window &window, const WindowResult &result) {
  Geometry geometry = window_geometry(window);
  std::set<std::pair<int, int>> pairs;
  for (const Edge &edge : result.grown) {
    int fl, fu, fs;
    bool boundary;
    if (!neighbour(window, edge.layer, edge.row, edge.slot, edge.dir, fl, fu, fs, boundary) || boundary) continue;
    int near = geometry.address(edge.layer, edge.row, edge.slot), far = geometry.address(fl, fu, fs);
    pairs.insert({std::min(near, far), std::max(near, far)});
  }
  return pairs;
}

void set_space_weight(Testbench &tb, int type, int u, int s, int dir, int weight) {
  int a, b;
  if (!Geometry(tb.config().d).data_qubit(u, s, dir, a, b)) tb.fail("stimulus names a direction without a qubit");
  for (int cls = 0; cls < 3; cls++) tb.write_weight(type, cls, kKindSpace, a, b, weight);
}

void fill_type(Testbench &tb, int type, int weight) {
  int d = tb.config().d;
  for (int cls = 0; cls < 3; cls++)
    for (int kind = 0; kind < 3; kind++) {
      int rows = kind == kKindTime ? d + 1 : d;
      int columns = kind == kKindTime ? (d - 1) / 2 : d;
      for (int a = 0; a < rows; a++)
        for (int b = 0; b < columns; b++)
          if (tb.config().weights.w[type][cls][kind][a][b] != weight) tb.write_weight(type, cls, kind, a, b, weight);
    }
}

// A step in one ancilla's outcome from round layer on gives one event of the other type at layer
void step(Testbench &tb, Layers &outcome, int type, int layer, int u, int s) {
  int n = Lattice(tb.config().d).detector_ancilla(type, u, s);
  if (n < 0) tb.fail("stimulus names a detector outside the lattice");
  for (size_t round = size_t(layer); round < outcome.size(); round++) outcome[round][n] ^= 1;
}

// Cluster r, a, b, c with search parents -, r, r, a and defects r and c, in the other type's window 0
int test_peel_pending_parent(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  if (d < 5) tb.fail("peel_pending_parent needs d >= 5");
  int rounds = 2 * d + 1;
  int layer = 2;
  start(tb, d, rounds, opt.basis);
  tb.model().trace_jobs(true);
  Geometry geometry(d);
  Lattice lattice(d);

  // r = (2, 0), a = its SW (3, 0) and b = its SE (3, 1) in one layer, and c reached from a by its
  // SE space edge or by its USE diagonal. Only r-a, r-b and a-c weigh 1, so one step joins the four
  // and the even cluster stops.
  struct Placement {
    const char *name;
    int c_layer;
    int a_to_c;
  } placements[] = {{"space", layer, kDirSE}, {"diagonal", layer + 1, kDirUSE}};
  int root = geometry.address(layer, 2, 0), a = geometry.address(layer, 3, 0), b = geometry.address(layer, 3, 1);

  for (const Placement &placement : placements)
    for (int basis : {opt.basis, 1 - opt.basis}) {
      set_basis(tb, basis);
      int type = 1 - basis;
      tb.wait_idle();
      fill_type(tb, type, 15);
      set_space_weight(tb, type, 2, 0, kDirSW, 1);
      set_space_weight(tb, type, 2, 0, kDirSE, 1);
      if (placement.a_to_c == kDirSE) {
        set_space_weight(tb, type, 3, 0, kDirSE, 1);
      } else {
        int qubit_a, qubit_b;
        geometry.data_qubit(3, 0, kDirUSE, qubit_a, qubit_b);
        for (int cls = 0; cls < 3; cls++) tb.write_weight(type, cls, kKindDiag, qubit_a, qubit_b, 1);
      }
      tb.update_model_config();

      int c = geometry.address(placement.c_layer, 4, 0);
      std::vector<std::pair<int, int>> wanted{{root, -1}, {a, root}, {b, root}, {c, a}};
      std::vector<Edge> correction{Edge{layer, 2, 0, kDirSW, false}, Edge{layer, 3, 0, placement.a_to_c, false}};
      std::sort(correction.begin(), correction.end());

      Layers outcome = zeros(rounds, lattice.ancillas());
      step(tb, outcome, type, layer, 2, 0);
      step(tb, outcome, type, placement.c_layer, 4, 0);
      tb.send_shot(outcome, zeros(rounds, lattice.ancillas()), std::vector<uint8_t>(d * d, 0), -1);
      tb.drain("records of the peel-order shot");

      std::vector<JobTrace> jobs = tb.model().take_jobs();
      const JobTrace *job = nullptr;
      for (const JobTrace &item : jobs)
        if (item.type == type && item.first_round == 0) job = &item;
      if (job == nullptr) tb.fail("the model ran no window-0 job of the other type");
      WindowResult result = decode_window(job->window, tb.config().weights);
      std::vector<std::pair<int, int>> order = search_order(job->window, grown_pairs(job->window, result), root);
      std::string prefix = std::string("type ") + kTypeNames[type] + ", c by " + placement.name + ": ";
      cover(tb, order == wanted, prefix + "search order r, a, b, c with parents -, r, r, a");
      std::vector<Edge> model = job->correction;
      std::sort(model.begin(), model.end());
      cover(tb, model == correction, prefix + "correction (c, a) and (a, r) with no boundary path");
    }
  return 0;
}

// Union of the grown edges and the defects, largest component
int largest_cluster(const Window &window, const WindowResult &result) {
  Geometry geometry = window_geometry(window);
  std::vector<int> parent(window.events.size());
  std::iota(parent.begin(), parent.end(), 0);
  std::function<int(int)> root = [&](int x) {
    if (parent[size_t(x)] != x) parent[size_t(x)] = root(parent[size_t(x)]);
    return parent[size_t(x)];
  };
  std::vector<uint8_t> member(window.events.size(), 0);
  for (size_t k = 0; k < window.events.size(); k++) member[k] = window.events[k];
  for (const auto &pair : grown_pairs(window, result)) {
    member[size_t(pair.first)] = member[size_t(pair.second)] = 1;
    parent[size_t(root(pair.first))] = root(pair.second);
  }
  for (const Edge &edge : result.grown) member[size_t(geometry.address(edge.layer, edge.row, edge.slot))] = 1;
  std::map<int, int> size;
  int largest = 0;
  for (size_t k = 0; k < member.size(); k++)
    if (member[k]) largest = std::max(largest, ++size[root(int(k))]);
  return largest;
}

// Random outcomes on every detector of one type for rounds 1 to 12, held afterwards
int test_peel_large_cluster(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 2 * d;
  int burst_rounds = 12;
  Lattice lattice(d);
  start(tb, d, rounds, opt.basis);
  tb.model().trace_jobs(true);

  // The other type first, so the basis type's final layer stays quiet in the first shot
  for (int shot = 0; shot < 2; shot++) {
    int type = shot == 0 ? 1 - opt.basis : opt.basis;
    Layers outcome = zeros(rounds, lattice.ancillas());
    for (int u = 0; u <= d; u++)
      for (int s = 0; s < lattice.slots(); s++) {
        int n = lattice.detector_ancilla(type, u, s);
        for (int round = 1; round < rounds; round++)
          outcome[round][n] = round <= burst_rounds ? uint8_t(tb.rng()() & 1) : outcome[burst_rounds][n];
      }
    tb.send_shot(outcome, zeros(rounds, lattice.ancillas()), std::vector<uint8_t>(d * d, 0), -1);
    tb.drain("records of the dense shot");

    std::vector<JobTrace> jobs = tb.model().take_jobs();
    const JobTrace *job = nullptr;
    for (const JobTrace &item : jobs)
      if (item.type == type && item.first_round == 0) job = &item;
    if (job == nullptr) tb.fail("the model ran no window-0 job of the burst type");
    int size = largest_cluster(job->window, decode_window(job->window, tb.config().weights));
    printf("INFO %s: type %s window 0, largest cluster %d detectors, search list %d entries\n", opt.name.c_str(),
           kTypeNames[type], size, kSearchList);
    cover(tb, size > 1100, std::string("type ") + kTypeNames[type] + " cluster of more than 1,100 detectors");
  }
  uint32_t fallback = read(tb, kRegCntFallback);
  printf("INFO %s: CNT_FALLBACK %u\n", opt.name.c_str(), fallback);
  return 0;
}

// Phase of the job of one type running at cycle, -1 when none runs
int phase_at(const std::vector<JobPhases> &jobs, size_t first, int type, uint64_t cycle) {
  for (size_t k = first; k < jobs.size(); k++) {
    const JobPhases &job = jobs[k];
    if (job.type != type || job.start[kPhaseLoad] > cycle) continue;
    uint64_t end = job.seen[kPhaseClear] ? job.done[kPhaseClear] : job.abandoned ? job.abandon_cycle : UINT64_MAX;
    if (cycle > end) continue;
    int phase = kPhaseLoad;
    for (int p = kPhaseGrow; p < kPhases; p++)
      if (job.start[p] > 0 && job.start[p] >= job.start[kPhaseLoad] && job.start[p] <= cycle) phase = p;
    return phase;
  }
  return -1;
}

// Interval of a phase of the first job of a type after first, relative to anchor
bool phase_span(const std::vector<JobPhases> &jobs, size_t first, int type, int phase, uint64_t anchor,
                int64_t &begin, int64_t &end) {
  for (size_t k = first; k < jobs.size(); k++) {
    const JobPhases &job = jobs[k];
    if (job.type != type || !job.seen[phase] || job.abandoned) continue;
    begin = int64_t(job.start[phase]) - int64_t(anchor);
    end = int64_t(job.done[phase]) - int64_t(anchor);
    return true;
  }
  return false;
}

// Round packets of one sample, one every period cycles from now, the FINAL included when whole
void send_paced(Testbench &tb, const Shot &shot, int period, bool whole) {
  int d = tb.config().d;
  int rounds = int(shot.outcome.size());
  uint64_t release = tb.cycle();
  for (int round = 0; round <= rounds; round++) {
    if (round == rounds && !whole) break;
    TxPacket packet;
    if (round == rounds) {
      packet.beats = make_final_packet(d, rounds, shot.readout);
    } else {
      packet.beats = make_stab_packet(d, round == 0 ? kPacketFirst : kPacketBulk, round, shot.outcome[round],
                                      shot.erasure[round]);
      packet.starts_experiment = round == 0;
    }
    packet.release = release + uint64_t(round) * uint64_t(period);
    tb.send(packet);
  }
}

// ABORT timed into the peel of window 0's two jobs while rounds still arrive
int test_abort_peel_sweep(Testbench &tb) {
  const Options &opt = tb.options();
  const std::string &name = opt.name;
  int d = opt.d;
  int rounds = 3 * d;
  int ready_round = 2 * d - 1;
  start(tb, d, rounds, opt.basis);
  FrameTracker frame(tb);
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  uint64_t ready = 0;
  uint64_t abort_cycle = 0;
  frame.also_watch_headers([&](uint64_t cycle, uint64_t header) {
    if ((header & 0xF) == kPacketBulk && int((header >> 8) & 0xFFFF) == ready_round) ready = cycle;
    if ((header & 0xF) == kPacketAbort) abort_cycle = cycle;
  });

  // The rounds after window 0 are spread over both peels, so the ABORT meets them in flight.
  int period = 40;
  {
    Shot shot = sampler.sample(rounds);
    size_t first = tb.monitor().jobs().size();
    send_paced(tb, shot, period, true);
    tb.drain("calibration experiment");
    tb.wait_idle();
    int64_t latest = 0;
    for (int type = 0; type < 2; type++) {
      int64_t begin, end;
      if (!phase_span(tb.monitor().jobs(), first, type, kPhasePeel, ready, begin, end))
        tb.fail("no window-0 peel in the calibration experiment");
      latest = std::max(latest, end);
    }
    period = std::max<int>(period, int((latest + 200) / (rounds - ready_round)));
    printf("INFO %s: peels of window 0 end %lld cycles after it became ready, one round per %d cycles\n",
           name.c_str(), (long long)latest, period);
  }

  int in_peel[2] = {0, 0}, elsewhere = 0;
  int pairs = 0;
  auto abort_pair = [&](int type, int step, int steps) {
    // whole experiment, which also times the peel of this sample
    Shot shot = sampler.sample(rounds);
    size_t first = tb.monitor().jobs().size();
    send_paced(tb, shot, period, true);
    tb.drain("experiment " + std::to_string(pairs));
    tb.wait_idle();
    frame.check_all("after experiment " + std::to_string(pairs));
    int64_t begin, end;
    if (!phase_span(tb.monitor().jobs(), first, type, kPhasePeel, ready, begin, end))
      tb.fail("no window-0 peel of the swept type in the whole experiment");

    // The same sample without its FINAL packet, aborted at a point of that peel. The model ends an
    // experiment at its FINAL, so a later ABORT would find none there.
    int64_t aim = -8 + (end - begin + 16) * step / steps;
    first = tb.monitor().jobs().size();
    ready = 0;
    abort_cycle = 0;
    send_paced(tb, shot, period, false);
    tb.run_until([&] { return ready > 0; }, "window 0 to become ready");
    tb.run_until([&] { return int64_t(tb.cycle()) >= int64_t(ready) + begin + aim; }, "the abort offset");
    bool in_flight = !tb.source_idle();
    tb.source_flush_queued();
    TxPacket abort_packet;
    abort_packet.beats = make_abort_packet();
    tb.send(abort_packet);
    tb.run_until([&] { return abort_cycle > 0; }, "the ABORT header");
    tb.drain("records after the ABORT");
    tb.wait_idle();
    frame.check_all("after the ABORT record");

    int phase = phase_at(tb.monitor().jobs(), first, type, abort_cycle);
    if (phase == kPhasePeel && in_flight) in_peel[type]++;
    else elsewhere++;
    printf("INFO %s: ABORT aimed %lld cycles into the peel of type %s (%lld long), taken at %lld, in %s%s\n",
           name.c_str(), (long long)aim, kTypeNames[type], (long long)(end - begin),
           (long long)(int64_t(abort_cycle) - int64_t(ready) - begin), phase < 0 ? "no job" : kPhaseNames[phase],
           in_flight ? ", rounds in flight" : "");
    pairs++;
  };

  // sweep over both types' peels, then aim again at a type that no ABORT met in its peel
  int steps = std::max(1, opt.shots / 2 - 1);
  for (int pair = 0; pair < opt.shots; pair++) abort_pair(pair % 2 == 0 ? opt.basis : 1 - opt.basis, pair / 2, steps);
  for (int type = 0; type < 2; type++)
    for (int attempt = 1; attempt <= 6 && in_peel[type] == 0; attempt++) abort_pair(type, attempt, 7);

  Shot shot = sampler.sample(rounds);
  send_paced(tb, shot, period, true);
  drain_checking_frame(tb, frame, "last experiment");
  printf("INFO %s: aborts in the peel under traffic, type X %d, type Z %d, elsewhere %d\n", name.c_str(),
         in_peel[0], in_peel[1], elsewhere);
  cover(tb, in_peel[0] > 0, "abort in the peel of an X job");
  cover(tb, in_peel[1] > 0, "abort in the peel of a Z job");
  tb.check(read(tb, kRegCntAborts) == tb.model_counters().aborts, "CNT_ABORTS differs from the model");
  return 0;
}

// FINAL packet timed into every phase of window 0's jobs and after them. With R = 2d + 1 the basis
// type's load is over before round 2d is in, so R = 2d, whose window 0 is ready at the last round,
// reaches that load.
int test_final_every_phase(Testbench &tb) {
  const Options &opt = tb.options();
  const std::string &name = opt.name;
  int d = opt.d;
  start(tb, d, 2 * d + 1, opt.basis);
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  uint64_t ready = 0, final_cycle = 0;
  tb.watch_headers([&](uint64_t cycle, uint64_t header, bool) {
    int kind = int(header & 0xF);
    if (kind == kPacketBulk && int((header >> 8) & 0xFFFF) == 2 * d - 1) ready = cycle;
    if (kind == kPacketFinal) final_cycle = cycle;
  });

  // hits[type][phase], and idle in hits[0][kPhases]
  int hits[2][kPhases + 1] = {};
  auto run_shot = [&](const Shot &shot, int64_t offset) {
    int rounds = int(shot.outcome.size());
    set_rounds(tb, rounds);
    size_t first = tb.monitor().jobs().size();
    ready = final_cycle = 0;
    int index = tb.send_shot(shot.outcome, shot.erasure, shot.readout, shot.true_observable, rounds - 1);
    tb.run_until([&] { return ready > 0; }, "window 0 to become ready");
    TxPacket final_packet;
    final_packet.beats = make_final_packet(d, rounds, shot.readout);
    final_packet.shot = index;
    final_packet.release = uint64_t(std::max<int64_t>(int64_t(ready) + offset, 0));
    tb.send(final_packet);
    tb.drain("records of the shot");
    tb.wait_idle();
    bool running = false;
    for (int type = 0; type < 2; type++) {
      int phase = phase_at(tb.monitor().jobs(), first, type, final_cycle);
      if (phase >= 0) hits[type][phase]++;
      running = running || phase >= 0;
    }
    if (!running) hits[0][kPhases]++;
    return first;
  };

  // calibration shot with the FINAL long after both jobs
  Shot base = sampler.sample(2 * d + 1);
  size_t first = run_shot(base, 20000);
  int64_t span_begin[2][kPhases], span_end[2][kPhases];
  int64_t last = 0;
  for (int type = 0; type < 2; type++) {
    printf("INFO %s: window 0 of type %s from its ready cycle:", name.c_str(), kTypeNames[type]);
    for (int phase = 0; phase < kPhases; phase++) {
      if (!phase_span(tb.monitor().jobs(), first, type, phase, ready, span_begin[type][phase], span_end[type][phase]))
        tb.fail(std::string("no ") + kPhaseNames[phase] + " phase of type " + kTypeNames[type] + " in window 0");
      last = std::max(last, span_end[type][phase]);
      printf(" %s %lld to %lld", kPhaseNames[phase], (long long)span_begin[type][phase],
             (long long)span_end[type][phase]);
    }
    printf("\n");
  }

  // sweep over the calibrated sample and fresh samples, then aim at the phases still missed
  for (int shot = 0; shot < opt.shots; shot++) {
    int64_t offset = (last + 100) * shot / std::max(1, opt.shots - 1);
    run_shot(shot % 2 == 0 ? base : sampler.sample(2 * d + 1), offset);
  }
  for (int type = 0; type < 2; type++)
    for (int phase = 0; phase < kPhases; phase++)
      for (int attempt = 0; attempt < 6 && hits[type][phase] == 0; attempt++) {
        int64_t length = span_end[type][phase] - span_begin[type][phase];
        run_shot(base, span_begin[type][phase] + length * (attempt + 1) / 7);
      }
  Shot short_base = sampler.sample(2 * d);
  for (int offset = 0; offset <= 64 && hits[opt.basis][kPhaseLoad] == 0; offset += 2) run_shot(short_base, offset);

  for (int type = 0; type < 2; type++) {
    printf("INFO %s: FINAL in a type %s job (%s):", name.c_str(), kTypeNames[type],
           type == opt.basis ? "basis" : "other");
    for (int phase = 0; phase < kPhases; phase++) printf(" %s %d", kPhaseNames[phase], hits[type][phase]);
    printf("\n");
  }
  printf("INFO %s: FINAL with no job running %d\n", name.c_str(), hits[0][kPhases]);
  for (int type = 0; type < 2; type++)
    for (int phase = 0; phase < kPhases; phase++)
      cover(tb, hits[type][phase] > 0, std::string("FINAL in the ") + kPhaseNames[phase] + " of a type " +
                                           kTypeNames[type] + " job");
  cover(tb, hits[0][kPhases] > 0, "FINAL with no job running");
  check_counters(tb, false);
  return 0;
}

}  // namespace

bool run_release(Testbench &tb, const std::string &test, int &result) {
  if (test == "frame_reader") result = test_frame_reader(tb);
  else if (test == "peel_pending_parent") result = test_peel_pending_parent(tb);
  else if (test == "peel_large_cluster") result = test_peel_large_cluster(tb);
  else if (test == "abort_peel_sweep") result = test_abort_peel_sweep(tb);
  else if (test == "final_every_phase") result = test_final_every_phase(tb);
  else return false;
  return true;
}

}  // namespace mq
