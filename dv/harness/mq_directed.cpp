#include <algorithm>
#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <tuple>

#include "mq_graph.h"
#include "mq_tests.h"

namespace mq {

namespace {

const int kTouchedEntries = 768;

// A step in one ancilla's outcome gives one event at layer. The basis type also gets one in the
// final layer, because the readout is all zero.
void step(Testbench &tb, Layers &outcome, int type, int layer, int u, int s) {
  Lattice lattice(tb.config().d);
  int n = lattice.detector_ancilla(type, u, s);
  if (n < 0) tb.fail("stimulus names a detector outside the lattice");
  for (size_t round = size_t(layer); round < outcome.size(); round++) outcome[round][n] ^= 1;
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
  tb.update_model_config();
}

void set_every_class(Testbench &tb, int type, int kind, int a, int b, int weight) {
  for (int cls = 0; cls < 3; cls++) tb.write_weight(type, cls, kind, a, b, weight);
  tb.update_model_config();
}

// local data qubit of a direction
void qubit_of(Testbench &tb, int u, int s, int dir, int &a, int &b) {
  Geometry geometry(tb.config().d);
  if (!geometry.data_qubit(u, s, dir, a, b)) tb.fail("stimulus names a direction without a data qubit");
}

const JobTrace *find_job(const std::vector<JobTrace> &jobs, int type, int first_round) {
  for (const JobTrace &job : jobs)
    if (job.type == type && job.first_round == first_round) return &job;
  return nullptr;
}

const JobTrace &job_of(Testbench &tb, const std::vector<JobTrace> &jobs, int type, int first_round) {
  const JobTrace *job = find_job(jobs, type, first_round);
  if (job == nullptr) {
    char text[96];
    snprintf(text, sizeof text, "the model ran no job of type %d from round %d", type, first_round);
    tb.fail(text);
  }
  return *job;
}

int count_if_edges(const JobTrace &job, const std::function<bool(const Edge &)> &test) {
  int count = 0;
  for (const Edge &edge : job.correction) count += test(edge) ? 1 : 0;
  return count;
}

// every layer freed exactly once
void check_commit_lines(Testbench &tb) {
  const Config &cfg = tb.config();
  Monitor &monitor = tb.monitor();
  if (monitor.commit_line(cfg.basis) != cfg.rounds + 1 || monitor.commit_line(1 - cfg.basis) != cfg.rounds) {
    char text[128];
    snprintf(text, sizeof text, "commit pulses freed %d basis and %d other layers, expected %d and %d",
             monitor.commit_line(cfg.basis), monitor.commit_line(1 - cfg.basis), cfg.rounds + 1, cfg.rounds);
    tb.fail(text);
  }
}

// chain across the commit line of window 0
int test_carry_chain(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 3 * d + 1;
  start(tb, d, rounds, opt.basis);
  tb.model().trace_jobs(true);

  // The diagonal from the first defect and the time edges of the second defect's detector are the
  // only cheap edges, so the pair has one shortest chain and it crosses the line.
  int u = 2 * (d / 4) + 1;
  int s = (d - 3) / 4;
  Layers outcome = zeros(rounds, Lattice(d).ancillas());
  for (int type = 0; type < 2; type++) {
    fill_type(tb, type, 8);
    int a, b;
    qubit_of(tb, u, s, kDirUSE, a, b);
    set_every_class(tb, type, kKindTime, u + 1, s, 1);
    set_every_class(tb, type, kKindDiag, a, b, 1);
    step(tb, outcome, type, d - 2, u, s);
    step(tb, outcome, type, d + 1, u + 1, s);
  }
  tb.send_shot(outcome, zeros(rounds, Lattice(d).ancillas()), std::vector<uint8_t>(d * d, 0), -1);
  tb.drain("carry-chain records");
  check_commit_lines(tb);

  std::vector<JobTrace> jobs = tb.model().take_jobs();
  Geometry geometry(d);
  for (int type = 0; type < 2; type++) {
    const JobTrace &first = job_of(tb, jobs, type, 0);
    const JobTrace &second = job_of(tb, jobs, type, d);
    int committed_flips = count_if_edges(first, [&](const Edge &edge) {
      return edge.layer < d && edge.dir != kDirUP && edge.dir != kDirDN;
    });
    int dropped = count_if_edges(first, [&](const Edge &edge) { return edge.layer >= d; });
    bool carried = second.window.events[geometry.address(0, u + 1, s)] != 0;
    std::string prefix = "type " + std::to_string(type) + " ";
    cover(tb, committed_flips > 0, prefix + "partial correction committed below the line");
    cover(tb, dropped > 0, prefix + "part of the chain dropped above the line");
    cover(tb, carried, prefix + "carried defect at the bottom of window 1");
  }
  return 0;
}

// corner cluster at both boundaries
int test_time_space_corner(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int last_slot = (d - 3) / 2;
  start(tb, d, 3 * d + 1, opt.basis);
  tb.model().trace_jobs(true);

  // The UP edge and the time boundary cost 1 and the corner's space-boundary edges 2, so the
  // defect one layer below the top reaches both boundaries in the second step.
  struct Corner {
    int u, s, first_dir, second_dir;
  } corners[2] = {{1, 0, kDirNW, kDirSW}, {d - 1, last_slot, kDirNE, kDirSE}};
  for (int type = 0; type < 2; type++) {
    fill_type(tb, type, 6);
    for (const Corner &corner : corners) {
      set_every_class(tb, type, kKindTime, corner.u, corner.s, 1);
      int a, b;
      qubit_of(tb, corner.u, corner.s, corner.first_dir, a, b);
      set_every_class(tb, type, kKindSpace, a, b, 2);
      qubit_of(tb, corner.u, corner.s, corner.second_dir, a, b);
      set_every_class(tb, type, kKindSpace, a, b, 2);
    }
  }

  // ordinary window
  int rounds = 3 * d + 1;
  int ancillas = Lattice(d).ancillas();
  Layers outcome = zeros(rounds, ancillas);
  for (int type = 0; type < 2; type++) step(tb, outcome, type, 2 * d - 2, corners[0].u, corners[0].s);
  tb.send_shot(outcome, zeros(rounds, ancillas), std::vector<uint8_t>(d * d, 0), -1);
  tb.drain("records of the ordinary-window corner");

  // other type's last window
  rounds = 2 * d + 3;
  set_rounds(tb, rounds);
  outcome = zeros(rounds, ancillas);
  step(tb, outcome, 1 - opt.basis, rounds - 2, corners[1].u, corners[1].s);
  step(tb, outcome, opt.basis, rounds - 2, corners[1].u, corners[1].s);
  tb.send_shot(outcome, zeros(rounds, ancillas), std::vector<uint8_t>(d * d, 0), -1);
  tb.drain("records of the last-window corner");

  std::vector<JobTrace> jobs = tb.model().take_jobs();
  auto touches_both = [&](const JobTrace &job, int layer) {
    WindowResult result = decode_window(job.window, tb.config().weights);
    bool space = false, time = false;
    for (const Edge &edge : result.grown) {
      if (!edge.boundary) continue;
      if (edge.dir == kDirUP && edge.layer == job.window.layers - 1) time = true;
      if (edge.dir <= kDirSE && edge.layer >= layer) space = true;
    }
    return space && time;
  };
  for (int type = 0; type < 2; type++) {
    const JobTrace &ordinary = job_of(tb, jobs, type, 0);
    cover(tb, touches_both(ordinary, 2 * d - 2),
          "type " + std::to_string(type) + " corner cluster at the top of window 0 touches both boundaries");
  }
  const JobTrace *last = nullptr;
  for (const JobTrace &job : jobs)
    if (job.last && job.type == 1 - opt.basis && job.first_round == d) last = &job;
  if (last == nullptr) tb.fail("the model ran no last window of the other type from round d");
  cover(tb, last->window.top_open && touches_both(*last, last->window.layers - 2),
        "corner cluster at the top of the other type's last window touches both boundaries");
  return 0;
}

// ingress ahead of a dense first window
int test_backlog_burst(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 5 * d;
  int burst_rounds = d;
  Lattice lattice(d);
  start(tb, d, rounds, opt.basis);
  tb.write_ok(kRegBacklogLimit, uint32_t(d), "BACKLOG_LIMIT at d");
  tb.config().backlog_limit = d;
  tb.update_model_config();
  tb.write_ok(kRegIrqEnable, 1, "IRQ_ENABLE.BACKLOG");
  // The burst was sized for whole-edge steps, so every weight is 1 unless the noise gives them
  if (opt.weights == "noise")
    tb.load_weights(integer_weights(edge_probabilities(d, opt.basis, noise_of(opt.noise), opt.p), d));
  else
    tb.fill_weights(1);

  // Burst over the upper rows of the basis type only. The engine runs the basis type's job of a
  // window first, so a burst in both types fills the other type's history and stalls the ingress
  // before the basis type's backlog, which is the one BACKLOG_LIMIT watches, can reach d.
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  Shot shot = sampler.sample(rounds);
  int rows = (d + 1) / 2;
  for (int u = 1; u <= rows; u++)
    for (int s = 0; s < lattice.slots(); s++) {
      int n = lattice.detector_ancilla(opt.basis, u, s);
      for (int round = 1; round < rounds; round++)
        shot.outcome[round][n] = round <= burst_rounds ? uint8_t(tb.rng()() & 1) : shot.outcome[burst_rounds][n];
    }
  tb.send_shot(shot.outcome, shot.erasure, shot.readout, shot.true_observable);

  bool status_seen = false, irq_seen = false, stalled_full = false;
  while (!tb.drained()) {
    bool full = tb.monitor().backlog() == d + 1;
    uint64_t stalls = tb.source_stall_cycles();
    uint32_t status = read(tb, kRegStatus);
    status_seen |= (status & kStatusBacklogHigh) != 0;
    irq_seen |= tb.dut().irq != 0;
    tb.run(16);
    stalled_full |= full && tb.monitor().backlog() == d + 1 && tb.source_stall_cycles() > stalls + 16;
    if (tb.monitor().backlog() > d + 1) tb.fail("backlog above d + 1 layers");
  }
  tb.drain("records of the burst");
  check_commit_lines(tb);
  check_counters(tb);
  uint32_t irq_status = read(tb, kRegIrqStatus);

  printf("INFO %s: largest backlog %d layers, ingress stalled %llu cycles with TVALID high\n", opt.name.c_str(),
         tb.monitor().max_backlog(), (unsigned long long)tb.source_stall_cycles());
  cover(tb, tb.monitor().max_backlog() >= d, "backlog reached BACKLOG_LIMIT");
  tb.check(status_seen, "STATUS.BACKLOG_HIGH never read 1 while the backlog was at BACKLOG_LIMIT");
  tb.check(irq_status & 1, "IRQ_STATUS.BACKLOG not set after the backlog reached BACKLOG_LIMIT");
  tb.check(irq_seen, "irq never high with IRQ_STATUS.BACKLOG enabled");
  tb.check(stalled_full, "s_axis_tready never held a beat while the history was full");
  tb.write_ok(kRegIrqStatus, 1, "IRQ_STATUS.BACKLOG clear");
  tb.run(2);
  tb.check(!tb.dut().irq, "irq high after IRQ_STATUS.BACKLOG was cleared");
  return 0;
}

// every port in the first cycle after each reset
int test_first_cycle_access(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);

  // rst_n under traffic
  start(tb, d, 2 * d + 1, opt.basis);
  send_quiet_shot(tb, sampler);
  send_quiet_shot(tb, sampler);
  tb.run_until([&] { return tb.records_received() >= 2 && tb.source_mid_packet(); }, "traffic before rst_n");
  tb.reset(5);

  uint64_t released = tb.cycle();
  tb.apb_mark();
  tb.source_mark();
  tb.apb_post(kRegRounds, true, 4);
  tb.apb_post(kRegRounds, false, 0);
  tb.apb_post(kRegFrameData, false, 0);
  tb.apb_post(kRegFrameSelect, false, 0);
  tb.config().rounds = 4;
  tb.update_model_config();
  Sampler small(3, 0, noise_of(opt.noise), opt.p, opt.seed + 1);
  Shot shot = small.sample(4);
  tb.send_shot(shot.outcome, shot.erasure, shot.readout, shot.true_observable);
  tb.source_present_now();
  tb.tick();
  tb.check(tb.dut().m_axis_tready, "m_axis_tready low in the first cycle after rst_n");
  tb.run_until([&] { return !tb.apb_busy(); }, "APB accesses after rst_n");
  tb.check(tb.apb_completed(0).cycle == released + 1, "ROUNDS write after rst_n took a wait state");
  tb.check(!tb.apb_completed(0).slverr, "ROUNDS write in the first cycle after rst_n refused");
  tb.check(!tb.apb_completed(1).slverr && tb.apb_completed(1).rdata == 4, "ROUNDS did not read back 4 after rst_n");
  tb.check(tb.apb_completed(2).cycle == released + 5, "FRAME_DATA read after rst_n took a wait state");
  tb.check(!tb.apb_completed(2).slverr && tb.apb_completed(2).rdata == 0, "FRAME_DATA after rst_n not 0 or refused");
  tb.check(!tb.apb_completed(3).slverr && tb.apb_completed(3).rdata == 0, "FRAME_SELECT after rst_n not 0 or refused");
  tb.check(tb.source_first_valid() == released + 1, "s_axis_tvalid was not presented in the first permitted cycle");
  tb.drain("experiment after rst_n");
  tb.wait_idle();

  // soft reset under traffic
  // R = 5d keeps rounds coming after the first records, so the soft reset lands inside a packet.
  tb.configure(d, 5 * d, opt.basis);
  tb.write_ok(kRegIrqEnable, 8, "IRQ_ENABLE.SOFT_RESET_DONE");
  long records_before = tb.records_received();
  send_quiet_shot(tb, sampler);
  tb.run_until([&] { return tb.records_received() >= records_before + 3; }, "records before the soft reset");
  tb.source_pause_after_beats(1);
  tb.run_until([&] { return tb.source_paused() || tb.source_idle(); }, "a packet in progress");
  tb.source_pause_after_beats(0);
  cover(tb, tb.source_paused(), "soft reset inside a packet while records go out");
  tb.soft_reset_started();
  tb.source_flush_queued();
  tb.write_ok(kRegCtrl, 1, "CTRL.SOFT_RESET");
  tb.source_resume();
  tb.run_until([&] { return tb.source_idle(); }, "ingress to discard the rest of the packet");
  long packets_before = tb.packets_sent();
  tb.source_mark();
  send_quiet_shot(tb, sampler);
  tb.run_until([&] { return tb.dut().irq != 0; }, "IRQ_STATUS.SOFT_RESET_DONE");

  // irq rose at the edge that ended the soft reset, so the accesses below start in the next cycle.
  uint64_t done = tb.cycle();
  tb.check(tb.packets_sent() == packets_before && !tb.source_mid_packet(),
           "FIRST header taken before the soft reset ended");
  tb.soft_reset_finished();
  tb.apb_mark();
  tb.apb_post(kRegIrqStatus, true, 8);
  tb.apb_post(kRegCtrl, false, 0);
  tb.apb_post(kRegFrameData, false, 0);
  tb.tick();
  tb.check(tb.dut().m_axis_tready, "m_axis_tready low in the first cycle after the soft reset");
  tb.run_until([&] { return !tb.apb_busy(); }, "APB accesses after the soft reset");
  tb.check(tb.apb_completed(0).cycle == done + 1 && !tb.apb_completed(0).slverr,
           "IRQ_STATUS write after the soft reset refused or delayed");
  tb.check(!tb.apb_completed(1).slverr && tb.apb_completed(1).rdata == 0, "CTRL.SOFT_RESET reads 1 after irq rose");
  tb.check(!tb.apb_completed(2).slverr && tb.apb_completed(2).rdata == 0, "FRAME_DATA after the soft reset not 0 or refused");
  tb.check(tb.source_first_valid() > 0 && tb.source_first_valid() <= done,
           "FIRST header not presented when the soft reset ended");
  tb.run(2);
  tb.check(!tb.dut().irq, "irq high after IRQ_STATUS.SOFT_RESET_DONE was cleared");
  tb.drain("experiment after the soft reset");
  return 0;
}

// lone defects to a boundary
int test_lone_boundary(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 3 * d + 1;
  int ancillas = Lattice(d).ancillas();
  start(tb, d, rounds, opt.basis);
  tb.model().trace_jobs(true);

  // Space boundary. At d = 5 a weighted chain (3, 1), (2, 0), (1, 0) leads to the boundary, and
  // at d = 17 uniform weights put row 8, slot 1 four detectors from it. The defects sit in layer
  // d - 2 because the other type's open bottom would be the nearest boundary in the low layers.
  int u = 3, s = 1;
  int layer = d - 2;
  if (d == 5) {
    for (int type = 0; type < 2; type++) {
      fill_type(tb, type, 10);
      int chain[3][2] = {{3, 1}, {2, 0}, {1, 0}};
      for (auto &link : chain) {
        int a, b;
        qubit_of(tb, link[0], link[1], kDirNW, a, b);
        set_every_class(tb, type, kKindSpace, a, b, 1);
      }
    }
  } else {
    u = 8;
    s = 1;
  }
  Layers outcome = zeros(rounds, ancillas);
  for (int type = 0; type < 2; type++) step(tb, outcome, type, layer, u, s);
  tb.send_shot(outcome, zeros(rounds, ancillas), std::vector<uint8_t>(d * d, 0), -1);
  tb.drain("records of the space-boundary case");
  std::vector<JobTrace> jobs = tb.model().take_jobs();
  for (int type = 0; type < 2; type++) {
    const JobTrace &job = job_of(tb, jobs, type, 0);
    int boundary = count_if_edges(job, [](const Edge &edge) { return edge.boundary && edge.dir <= kDirSE; });
    int links = int(job.correction.size());
    cover(tb, boundary == 1 && links >= 3,
          "type " + std::to_string(type) + " lone defect to the space boundary through " + std::to_string(links) +
              " detectors");
  }

  // Open top. Only the detector's own time edges are cheap, so the defect just below the commit
  // line of window 1 climbs to its top and is carried into the last window. Window 0 would not
  // do, because there the other type's defect goes down to the open bottom.
  tb.wait_idle();
  layer = 2 * d - 2;
  u = d / 2;
  s = (d - 3) / 4;
  for (int type = 0; type < 2; type++) {
    fill_type(tb, type, 15);
    set_every_class(tb, type, kKindTime, u, s, 1);
  }
  outcome = zeros(rounds, ancillas);
  for (int type = 0; type < 2; type++) step(tb, outcome, type, layer, u, s);
  tb.send_shot(outcome, zeros(rounds, ancillas), std::vector<uint8_t>(d * d, 0), -1);
  tb.drain("records of the open-top case");
  check_commit_lines(tb);
  jobs = tb.model().take_jobs();
  for (int type = 0; type < 2; type++) {
    const JobTrace &job = job_of(tb, jobs, type, d);
    int top = count_if_edges(job, [](const Edge &edge) { return edge.boundary && edge.dir == kDirUP; });
    int links = int(job.correction.size());
    cover(tb, top == 1 && links >= 3,
          "type " + std::to_string(type) + " lone defect to the open top through " + std::to_string(links) +
              " detectors");
  }
  return 0;
}

// touched-list burst and a later pair
int test_touched_overflow(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 2 * d;
  int burst_rounds = 10;
  int band = 10;
  Lattice lattice(d);
  Geometry geometry(d);
  start(tb, d, rounds, opt.basis);
  tb.model().trace_jobs(true);
  // the band was sized for whole-edge steps
  tb.fill_weights(1);

  // Both graph types take the burst in turn, the other type first, so the basis type's
  // final layer stays quiet in the first shot.
  int pair_u = d - 3, pair_s = (d - 3) / 2 - 1;
  int pair_layer = d - 3;
  for (int shot = 0; shot < 2; shot++) {
    int type = shot == 0 ? 1 - opt.basis : opt.basis;
    Layers outcome = zeros(rounds, lattice.ancillas());
    for (int u = 0; u < band; u++)
      for (int s = 0; s < lattice.slots(); s++) {
        int n = lattice.detector_ancilla(type, u, s);
        for (int round = 1; round < rounds; round++)
          outcome[round][n] = round <= burst_rounds ? uint8_t(tb.rng()() & 1) : outcome[burst_rounds][n];
      }
    int east = pair_u % 2 == 0 ? pair_s + 1 : pair_s;
    step(tb, outcome, type, pair_layer, pair_u, pair_s);
    step(tb, outcome, type, pair_layer, pair_u + 1, east);
    tb.send_shot(outcome, zeros(rounds, lattice.ancillas()), std::vector<uint8_t>(d * d, 0), -1);
    tb.drain("records of the burst");

    std::vector<JobTrace> jobs = tb.model().take_jobs();
    const JobTrace &job = job_of(tb, jobs, type, 0);
    WindowResult result = decode_window(job.window, tb.config().weights);
    std::set<int> members;
    for (size_t k = 0; k < job.window.events.size(); k++)
      if (job.window.events[k]) members.insert(int(k));
    for (const Edge &edge : result.grown) {
      members.insert(geometry.address(edge.layer, edge.row, edge.slot));
      int fl, fu, fs;
      bool boundary;
      if (neighbour(job.window, edge.layer, edge.row, edge.slot, edge.dir, fl, fu, fs, boundary) && !boundary)
        members.insert(geometry.address(fl, fu, fs));
    }
    Edge pair_edge{pair_layer, pair_u, pair_s, kDirSE, false};
    bool paired = std::find(job.correction.begin(), job.correction.end(), pair_edge) != job.correction.end();
    std::string prefix = "type " + std::to_string(type) + " ";
    cover(tb, int(members.size()) > kTouchedEntries,
          prefix + "burst of " + std::to_string(members.size()) + " cluster detectors over the touched list");
    cover(tb, paired, prefix + "later pair corrected by its own edge");
  }
  uint32_t fallback = read(tb, kRegCntFallback);
  printf("INFO %s: CNT_FALLBACK %u\n", opt.name.c_str(), fallback);
  tb.check(fallback > 0, "cover: CNT_FALLBACK 0 after the touched-list bursts");
  return 0;
}

// erased round 0 under a layer-1 defect of the other type
int test_bottom_erasure(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  if (d < 5) tb.fail("bottom-erasure test needs d >= 5");
  int other = 1 - opt.basis;
  int ancillas = Lattice(d).ancillas();
  Geometry geometry(d);

  // The defect's own TIME entry is 15 and every other edge costs 6, so without the erasure it
  // leaves through DNW at radius 6. An erased far end turns DN or DNE into a weight-0 edge that
  // grows at radius 1 and decides the match.
  int u = 2, s = 0;
  int east = u % 2 == 0 ? s + 1 : s;
  struct Case {
    int dir, erased_u, erased_s;
  } cases[2] = {{kDirDN, u, s}, {kDirDNE, u - 1, east}};
  for (int rounds : {3 * d + 1, 2}) {
    if (rounds == 3 * d + 1) {
      start(tb, d, rounds, opt.basis);
      tb.model().trace_jobs(true);
      for (int type = 0; type < 2; type++) {
        fill_type(tb, type, 6);
        set_every_class(tb, type, kKindTime, u, s, 15);
      }
    } else {
      tb.wait_idle();
      set_rounds(tb, rounds);
    }
    for (const Case &item : cases) {
      Layers outcome = zeros(rounds, ancillas);
      Layers erasure = zeros(rounds, ancillas);
      int n = Lattice(d).detector_ancilla(other, u, s);
      int erased = Lattice(d).detector_ancilla(other, item.erased_u, item.erased_s);
      if (n < 0 || erased < 0) tb.fail("stimulus names a detector outside the lattice");
      outcome[0][n] = 1;
      erasure[0][erased] = 1;
      tb.send_shot(outcome, erasure, std::vector<uint8_t>(d * d, 0), -1);
      tb.drain("records of the bottom-erasure shot");

      std::vector<JobTrace> jobs = tb.model().take_jobs();
      const JobTrace &job = job_of(tb, jobs, other, 0);
      bool matched = job.window.bottom_open && job.window.erasures[geometry.address(0, item.erased_u, item.erased_s)] &&
                     job.correction.size() == 1 && job.correction[0].boundary && job.correction[0].dir == item.dir &&
                     job.correction[0].layer == 1;
      cover(tb, matched,
            std::string(item.dir == kDirDN ? "DN" : "DNE") + " to an erased round 0 matches the defect in " +
                std::to_string(rounds) + " rounds");
    }
  }
  return 0;
}

}  // namespace

bool run_directed(Testbench &tb, const std::string &test, int &result) {
  if (test == "carry_chain") result = test_carry_chain(tb);
  else if (test == "time_space_corner") result = test_time_space_corner(tb);
  else if (test == "backlog_burst") result = test_backlog_burst(tb);
  else if (test == "first_cycle_access") result = test_first_cycle_access(tb);
  else if (test == "lone_boundary") result = test_lone_boundary(tb);
  else if (test == "touched_overflow") result = test_touched_overflow(tb);
  else if (test == "bottom_erasure") result = test_bottom_erasure(tb);
  else return false;
  return true;
}

}  // namespace mq
