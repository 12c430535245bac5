#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "mq_lattice.h"
#include "mq_sampler.h"
#include "mq_weights.h"
#include "mq_tests.h"

namespace mq {

Noise noise_of(const std::string &name) {
  if (name == "cc" || name == "code-capacity") return Noise::CodeCapacity;
  if (name == "phen" || name == "phenomenological") return Noise::Phenomenological;
  if (name == "circuit") return Noise::Circuit;
  throw TestFailure("unknown noise model " + name);
}

int rounds_for(Testbench &tb, int shot) {
  const Options &opt = tb.options();
  if (opt.rounds == "sweep") return 1 + shot % (3 * opt.d);
  if (opt.rounds == "random") return 1 + int(tb.rng()() % (3 * opt.d));
  int rounds = atoi(opt.rounds.c_str());
  if (rounds < 1 || rounds > 65535) throw TestFailure("bad rounds policy " + opt.rounds);
  return rounds;
}

uint32_t read(Testbench &tb, uint32_t addr) {
  ApbResult result = tb.apb_read(addr);
  if (result.slverr) {
    char text[64];
    snprintf(text, sizeof text, "read 0x%03x answered PSLVERR", addr);
    tb.fail(text);
  }
  return result.rdata;
}

// The job watchdog is set below the harness stall limit, so a hung job shows up as a WATCHDOG error record.
void start(Testbench &tb, int d, int rounds, int basis) {
  tb.reset(8);
  tb.wait_init_done();
  tb.configure(d, rounds, basis);
  tb.write_ok(kRegWatchdog, tb.options().watchdog, "WATCHDOG");
  tb.config().watchdog = tb.options().watchdog;
  tb.update_model_config();
}

void set_rounds(Testbench &tb, int rounds) {
  if (tb.config().rounds == rounds) return;
  tb.wait_idle();
  tb.write_ok(kRegRounds, rounds, "ROUNDS between experiments");
  tb.config().rounds = rounds;
  tb.update_model_config();
}

void set_basis(Testbench &tb, int basis) {
  if (tb.config().basis == basis) return;
  tb.wait_idle();
  tb.write_ok(kRegBasis, basis, "BASIS between experiments");
  tb.config().basis = basis;
  tb.update_model_config();
}

Layers zeros(int rounds, int width) { return Layers(rounds, std::vector<uint8_t>(width, 0)); }

void send_quiet_shot(Testbench &tb, Sampler &sampler, int last_round) {
  Shot shot = sampler.sample(tb.config().rounds);
  tb.send_shot(shot.outcome, shot.erasure, shot.readout, shot.true_observable, last_round);
}

// counters after clean traffic. An abort stops the job in flight, so after one
// the number of completed windows depends on timing and is not compared.
void check_counters(Testbench &tb, bool windows_known) {
  if (tb.options().loopback) return;
  // BUSY falls once the last record is out and the last job is cleared. A
  // clear after a touched-list overflow sweeps the whole window, so we allow
  // one sweep of the largest build.
  const uint64_t busy_lag = 6000;
  uint64_t last = tb.last_record_cycle();
  while (read(tb, kRegStatus) & kStatusBusy)
    if (tb.cycle() - last > busy_lag) tb.fail("STATUS.BUSY still 1 6000 cycles after the last record was sent");
  printf("INFO %s: STATUS.BUSY read 0 %llu cycles after the last record\n", tb.options().name.c_str(),
         (unsigned long long)(tb.cycle() - last));

  struct Expect {
    uint32_t addr;
    uint32_t value;
    const char *name;
  } expects[] = {
      {kRegCntRounds, tb.model_counters().rounds, "CNT_ROUNDS"},
      {kRegCntDefects, tb.model_counters().defects, "CNT_DEFECTS"},
      {kRegCntWindows, tb.model_counters().windows, "CNT_WINDOWS"},
      {kRegCntErrors, tb.model_counters().errors, "CNT_ERRORS"},
      {kRegCntAborts, tb.model_counters().aborts, "CNT_ABORTS"},
  };
  for (const Expect &expect : expects) {
    if (!windows_known && expect.addr == kRegCntWindows) continue;
    uint32_t value = read(tb, expect.addr);
    if (value != expect.value) {
      char text[128];
      snprintf(text, sizeof text, "%s: expected %u, observed %u", expect.name, expect.value, value);
      tb.fail(text);
    }
  }
}

void report_window_cycles(Testbench &tb) {
  printf("STAT %s: max_window_cycles=%u fallback=%u\n", tb.options().name.c_str(), read(tb, kRegMaxWindowCycles),
         read(tb, kRegCntFallback));
}

void cover(Testbench &tb, bool condition, const std::string &text) {
  printf("COVER %s: %s %s\n", tb.options().name.c_str(), text.c_str(), condition ? "hit" : "missed");
  if (!condition) tb.fail("cover: " + text);
}

void wait_soft_reset(Testbench &tb) {
  for (int poll = 0;; poll++) {
    if (!(read(tb, kRegCtrl) & 1)) break;
    if (poll > 20000) tb.fail("CTRL.SOFT_RESET never cleared");
    tb.run(8);
  }
  tb.soft_reset_finished();
}

void write_merge_cfg(Testbench &tb, int merge_xx, bool two_patches) {
  uint32_t value = (merge_xx ? kMergeCfgXx : 0) | (two_patches ? kMergeCfgTwoPatches : 0);
  tb.write_ok(kRegMergeCfg, value, "MERGE_CFG");
  tb.config().merge_xx = merge_xx;
  tb.config().two_patches = two_patches;
  tb.update_model_config();
}

void for_each_surgery_weight(int d, int merge_xx, const std::function<void(int, int, int, int, int)> &visit) {
  for (int type = 0; type < 2; type++) {
    bool measured = type == (merge_xx ? 0 : 1);
    for (int cls = 0; cls < 3; cls++)
      for (int kind = 0; kind < 3; kind++) {
        int rows, columns;
        if (kind == kKindTime) {
          rows = measured ? d + 1 : 2 * d + 2;
          columns = measured ? d : (d - 1) / 2;
        } else {
          rows = measured ? d : 2 * d + 1;
          columns = measured ? 2 * d + 1 : d;
        }
        for (int a = 0; a < rows; a++)
          for (int b = 0; b < columns; b++) visit(type, cls, kind, a, b);
      }
  }
}

namespace {

// random shots from the sampler
int test_random(Testbench &tb) {
  const Options &opt = tb.options();
  start(tb, opt.d, rounds_for(tb, 0), opt.basis);
  if (opt.weights == "random") tb.randomize_weights();
  if (opt.weights == "noise")
    tb.load_weights(integer_weights(edge_probabilities(opt.d, opt.basis, noise_of(opt.noise), opt.p), opt.d));
  Sampler sampler(opt.d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);

  for (int shot = 0; shot < opt.shots; shot++) {
    int rounds = shot == 0 ? tb.config().rounds : rounds_for(tb, shot);
    set_rounds(tb, rounds);
    tb.run_until([&] { return tb.source_pending() <= 1; }, "ingress to take the previous shot");
    send_quiet_shot(tb, sampler);
  }
  tb.drain("records of the last shot");
  tb.check(tb.logical_records() == opt.shots, "LOGICAL record count differs from the shot count");
  check_counters(tb);
  report_window_cycles(tb);
  return 0;
}

// FIRST header right behind FINAL under output backpressure
int test_back_to_back(Testbench &tb) {
  test_random(tb);
  if (tb.first_waits() == 0) tb.fail("cover: no FIRST header had to wait for the previous experiment's records");
  return 0;
}

// lone defect on a weighted chain to the boundary
int test_pass_step(Testbench &tb, bool erased) {
  const Options &opt = tb.options();
  int d = opt.d;
  if (d < 5) tb.fail("pass-step test needs d >= 5");
  Lattice lattice(d);
  start(tb, d, 3 * d, 0);
  tb.fill_weights(10);

  struct Case {
    int type;
    bool erased;
    int rounds;
    int layer;
  } cases[] = {{0, false, 3 * d, 2}, {0, true, 3 * d, 2}, {1, false, 3 * d, 2},         {1, true, 3 * d, 2},
               {0, false, 4, 2},     {0, true, 4, 2},     {1, false, 2 * d + 1, 2 * d - 1}, {1, true, 2 * d + 1, 2 * d - 1}};

  for (const Case &c : cases) {
    if (c.erased != erased) continue;
    set_basis(tb, c.type);
    set_rounds(tb, c.rounds);
    tb.wait_idle();

    // chain a = (3, 3), b = (2, 2), c = (1, 1) in the local frame, all in the layer's class
    int cls = c.layer == 0 ? 0 : 1;
    for (int k = 0; k < 3; k++)
      for (int kind = 0; kind < 3; kind++) {
        int rows = kind == 1 ? d + 1 : d;
        int columns = kind == 1 ? (d - 1) / 2 : d;
        for (int a = 0; a < rows; a++)
          for (int b = 0; b < columns; b++)
            if (tb.config().weights.w[c.type][k][kind][a][b] != 10) tb.write_weight(c.type, k, kind, a, b, 10);
      }
    tb.write_weight(c.type, cls, 0, 2, 2, 2);
    tb.write_weight(c.type, cls, 0, 1, 1, 1);
    tb.write_weight(c.type, cls, 0, 0, 0, 4);
    tb.update_model_config();

    int ancillas = lattice.ancillas();
    Layers outcome = zeros(c.rounds, ancillas);
    Layers erasure = zeros(c.rounds, ancillas);
    int defect = lattice.detector_ancilla(c.type, 3, 1);
    int neighbour = lattice.detector_ancilla(c.type, 2, 0);
    for (int layer = c.layer; layer < c.rounds; layer++) outcome[layer][defect] = 1;
    if (c.erased) erasure[c.layer][neighbour] = 1;
    std::vector<uint8_t> readout(d * d, 0);
    readout[lattice.qubit_global(c.type, 2, 2)] = 1;
    readout[lattice.qubit_global(c.type, 1, 1)] = 1;
    readout[lattice.qubit_global(c.type, 0, 0)] = 1;
    tb.send_shot(outcome, erasure, readout, 0);
    tb.drain("pass-step records");
  }
  return 0;
}

// defects at the four corner detectors of both types in the top layer of window 0
int test_corners(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 3 * d + 1;
  Lattice lattice(d);
  start(tb, d, rounds, opt.basis);
  if (opt.weights == "random") tb.randomize_weights();

  int top = 2 * d - 1;
  int last_slot = (d - 3) / 2;
  int corners[4][2] = {{1, 0}, {0, last_slot}, {d, 0}, {d - 1, last_slot}};
  for (int shape = 0; shape < 3; shape++) {
    Layers outcome = zeros(rounds, lattice.ancillas());
    Layers erasure = zeros(rounds, lattice.ancillas());
    for (int type = 0; type < 2; type++)
      for (auto &corner : corners) {
        int n = lattice.detector_ancilla(type, corner[0], corner[1]);
        if (n < 0) tb.fail("corner detector outside the lattice");
        int until = shape == 0 ? top + 1 : rounds;
        for (int layer = top; layer < until; layer++) outcome[layer][n] = 1;
        if (shape == 2) erasure[top][n] = 1;
      }
    tb.send_shot(outcome, erasure, std::vector<uint8_t>(d * d, 0), -1);
    tb.drain("corner records");
  }
  return 0;
}

// rst_n in mid-traffic, then APB and a header in the first cycle after it
int test_reset(Testbench &tb) {
  const Options &opt = tb.options();
  start(tb, opt.d, 2 * opt.d + 1, opt.basis);
  tb.randomize_weights();
  Sampler sampler(opt.d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  send_quiet_shot(tb, sampler);
  send_quiet_shot(tb, sampler);
  tb.run_until([&] { return tb.records_received() >= 3; }, "first records");
  tb.run_until([&] { return tb.source_mid_packet() || tb.source_idle(); }, "a packet in progress");
  tb.reset(6);

  // first cycle after reset
  Sampler small(3, 0, noise_of(opt.noise), opt.p, opt.seed + 1);
  Shot shot = small.sample(6);
  long sent_before = tb.packets_sent();
  tb.send_shot(shot.outcome, shot.erasure, shot.readout, shot.true_observable);
  tb.source_present_now();
  uint64_t released = tb.cycle();
  ApbResult id = tb.apb_read(kRegId);
  tb.check(id.cycle == released + 1, "ID read after reset did not complete in the first access phase");
  tb.check(!id.slverr && id.rdata == 0x4D510100, "ID read after reset returned a wrong value");
  ApbResult frame = tb.apb_read(kRegFrameData);
  tb.check(frame.cycle == released + 3, "FRAME_DATA read right after reset took a wait state");
  tb.check(!frame.slverr && frame.rdata == 0, "FRAME_DATA right after reset not 0 or refused");

  // reset values, read while the sweep runs
  struct Reset {
    uint32_t addr;
    uint32_t value;
  } values[] = {{kRegCntRounds, 0}, {kRegCntDefects, 0},     {kRegCntWindows, 0},    {kRegMaxWindowCycles, 0},
                {kRegCntErrors, 0}, {kRegCntFallback, 0},    {kRegCntAborts, 0},     {kRegCtrl, 0},
                {kRegIrqEnable, 0}, {kRegIrqStatus, 0},      {kRegDistance, 3},      {kRegRounds, 6},
                {kRegBasis, 0},     {kRegBacklogLimit, 3},   {kRegMergeCfg, 0},      {kRegWatchdog, 0x40000},
                {kRegWeightAddr, 0}, {kRegFrameSelect, 0}};
  for (const Reset &value : values) tb.expect_read(value.addr, value.value, "reset value after rst_n");
  for (int poll = 0;; poll++) {
    uint32_t status = read(tb, kRegStatus);
    if (!(status & kStatusInitBusy)) break;
    tb.check(tb.packets_sent() == sent_before, "s_axis_tready high while STATUS.INIT_BUSY is 1");
    if (poll > 20000) tb.fail("STATUS.INIT_BUSY never cleared after rst_n");
    tb.run(16);
  }
  tb.expect_read(kRegWeightData, 2, "weight after rst_n");
  tb.drain("records of the experiment after reset");

  // normal operation at the configured distance
  tb.wait_idle();
  tb.configure(opt.d, 2 * opt.d + 1, opt.basis);
  send_quiet_shot(tb, sampler);
  tb.drain("records after reconfiguration");
  return 0;
}

// the next FIRST header is already waiting, and must not pass before the soft reset is done
void soft_reset_wait(Testbench &tb, long packets_before) {
  for (int poll = 0;; poll++) {
    // STATUS first: once SOFT_RESET_BUSY reads 0, a later CTRL read must read 0 too
    uint32_t status = read(tb, kRegStatus);
    uint32_t ctrl = read(tb, kRegCtrl);
    if (!(ctrl & 1)) break;
    tb.check(status & kStatusSoftResetBusy, "STATUS.SOFT_RESET_BUSY 0 before CTRL.SOFT_RESET reads 0");
    tb.check(tb.packets_sent() == packets_before, "FIRST header accepted while CTRL.SOFT_RESET reads 1");
    if (poll > 20000) tb.fail("CTRL.SOFT_RESET never cleared");
    tb.run(8);
  }
  tb.soft_reset_finished();
  tb.check(read(tb, kRegIrqStatus) & 8, "IRQ_STATUS.SOFT_RESET_DONE not set after soft reset");
  tb.write_ok(kRegIrqStatus, 8, "IRQ_STATUS clear");
  tb.check(!(read(tb, kRegIrqStatus) & 8), "IRQ_STATUS.SOFT_RESET_DONE not cleared by write 1");
}

void check_kept(Testbench &tb, uint32_t rounds_before) {
  tb.wait_idle();
  const Config &cfg = tb.config();
  tb.expect_read(kRegDistance, cfg.d, "DISTANCE kept over soft reset");
  tb.expect_read(kRegRounds, cfg.rounds, "ROUNDS kept over soft reset");
  tb.check(read(tb, kRegCntRounds) >= rounds_before, "CNT_ROUNDS cleared by soft reset");
  for (int k = 0; k < 4; k++) {
    int a = k % cfg.d, b = (3 * k + 1) % cfg.d;
    uint32_t addr = uint32_t(b) | uint32_t(a) << 5 | uint32_t(k % 3) << 12 | uint32_t(k & 1) << 14;
    tb.write_ok(kRegWeightAddr, addr, "WEIGHT_ADDR");
    tb.expect_read(kRegWeightData, cfg.weights.w[k & 1][k % 3][0][a][b], "weight kept over soft reset");
  }
}

// soft reset while the ingress is inside a BULK packet
int test_soft_reset_ingress(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  start(tb, d, 2 * d + 2, opt.basis);
  tb.randomize_weights();
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  send_quiet_shot(tb, sampler);
  tb.drain("reference shot");

  long sent = tb.packets_sent();
  send_quiet_shot(tb, sampler);
  tb.run_until([&] { return tb.packets_sent() >= sent + d + 1; }, "rounds before the soft reset");
  tb.source_pause_after_beats(1);
  tb.run_until([&] { return tb.source_paused(); }, "a BULK header");
  uint32_t rounds_before = read(tb, kRegCntRounds);

  tb.soft_reset_started();
  tb.source_flush_queued();
  tb.write_ok(kRegCtrl, 1, "CTRL.SOFT_RESET");
  tb.source_resume();
  tb.run_until([&] { return tb.source_idle(); }, "ingress to discard the rest of the packet");
  long packets_before = tb.packets_sent();
  send_quiet_shot(tb, sampler);
  soft_reset_wait(tb, packets_before);

  tb.drain("experiment after soft reset");
  check_kept(tb, rounds_before);
  return 0;
}

void stall_mid_record(Testbench &tb) {
  tb.sink_stall_after_header(true);
  tb.run_until([&] { return (tb.sink_stalled() && tb.sink_mid_record()) || tb.drained(); }, "a record to stall");
  tb.sink_stall_after_header(false);
  if (!tb.sink_stalled()) tb.fail("cover: every record was out before the output could be stalled");
}

// soft reset while the record master holds a stalled record
int test_soft_reset_output(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  start(tb, d, 3 * d, opt.basis);
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  send_quiet_shot(tb, sampler);
  tb.run_until([&] { return tb.source_idle(); }, "ingress to take the shot");
  stall_mid_record(tb);
  uint32_t rounds_before = read(tb, kRegCntRounds);

  tb.soft_reset_started();
  tb.write_ok(kRegCtrl, 1, "CTRL.SOFT_RESET");
  long packets_before = tb.packets_sent();
  send_quiet_shot(tb, sampler);
  tb.run(200);
  tb.check(read(tb, kRegCtrl) & 1, "CTRL.SOFT_RESET reads 0 while a record is still being sent");
  tb.sink_stall(false);
  soft_reset_wait(tb, packets_before);

  tb.drain("experiment after soft reset");
  check_kept(tb, rounds_before);
  return 0;
}

// ABORT header while a record is stalled mid-way
int test_abort_stall(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  start(tb, d, 3 * d, opt.basis);
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  send_quiet_shot(tb, sampler, 2 * d);
  tb.run_until([&] { return tb.source_idle(); }, "ingress to take the rounds");
  stall_mid_record(tb);

  TxPacket abort_packet;
  abort_packet.beats = make_abort_packet();
  tb.send(abort_packet);
  tb.run(300);
  printf("COVER %s: abort_taken_during_stall=%d\n", opt.name.c_str(), tb.source_idle() ? 1 : 0);
  tb.sink_stall(false);
  tb.drain("records after the ABORT");

  send_quiet_shot(tb, sampler);
  tb.drain("experiment after the ABORT");
  return 0;
}

Packet truncate(Packet packet) {
  if (packet.size() > 1) packet.pop_back();
  packet.back().last = true;
  return packet;
}

Packet extend(Packet packet, Testbench &tb, int extra) {
  packet.back().last = false;
  for (int k = 0; k < extra; k++) packet.push_back(Beat{tb.rng()() & ~uint64_t(0xF), k == extra - 1});
  return packet;
}

// truncated or over-long rounds, each followed by ABORT and a new experiment
int test_malformed_rounds(Testbench &tb, bool longer) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 2 * d + 1;
  start(tb, d, rounds, opt.basis);
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);

  int bad_rounds[] = {d + 1, 0, rounds, 1};
  for (int bad : bad_rounds) {
    Shot shot = sampler.sample(rounds);
    if (bad > 0) tb.send_shot(shot.outcome, shot.erasure, shot.readout, shot.true_observable, bad - 1);
    TxPacket packet;
    if (bad == rounds)
      packet.beats = make_final_packet(d, rounds, shot.readout);
    else
      packet.beats = make_stab_packet(d, bad == 0 ? kPacketFirst : kPacketBulk, bad, shot.outcome[bad], shot.erasure[bad]);
    packet.beats = longer ? extend(packet.beats, tb, 1 + int(tb.rng()() % 3)) : truncate(packet.beats);
    tb.send(packet);
    TxPacket abort_packet;
    abort_packet.beats = make_abort_packet();
    tb.send(abort_packet);
    tb.drain("ERROR and ABORT records");
    send_quiet_shot(tb, sampler);
    tb.drain("experiment after the error");
  }
  tb.check(read(tb, kRegCntErrors) == tb.model_counters().errors, "CNT_ERRORS differs from the model");
  return 0;
}

// other malformed packets, each followed by a new experiment
int test_malformed_kinds(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = d + 2;
  start(tb, d, rounds, opt.basis);
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);

  for (int scenario = 0; scenario < 7; scenario++) {
    Shot shot = sampler.sample(rounds);
    std::vector<uint8_t> erasure(d * d - 1, 0);
    TxPacket packet;
    switch (scenario) {
      case 0:  // KIND above 5
        tb.send_shot(shot.outcome, shot.erasure, shot.readout, -1, 1);
        packet.beats = make_stab_packet(d, kPacketBulk, 2, shot.outcome[2], erasure);
        packet.beats[0].data = (packet.beats[0].data & ~uint64_t(0xF)) | (6 + tb.rng()() % 10);
        break;
      case 1:  // MERGE
        tb.send_shot(shot.outcome, shot.erasure, shot.readout, -1, 1);
        packet.beats = make_stab_packet(d, kPacketMerge, 2, shot.outcome[2], erasure);
        break;
      case 2:  // SPLIT
        packet.beats = make_stab_packet(d, kPacketSplit, 0, shot.outcome[0], erasure);
        break;
      case 3:  // BULK out of order
        tb.send_shot(shot.outcome, shot.erasure, shot.readout, -1, 1);
        packet.beats = make_stab_packet(d, kPacketBulk, 3, shot.outcome[3], erasure);
        break;
      case 4:  // FIRST during an experiment
        tb.send_shot(shot.outcome, shot.erasure, shot.readout, -1, 2);
        packet.beats = make_stab_packet(d, kPacketFirst, 0, shot.outcome[0], erasure);
        break;
      case 5:  // FINAL not at R
        tb.send_shot(shot.outcome, shot.erasure, shot.readout, -1, rounds - 2);
        packet.beats = make_final_packet(d, rounds - 1, shot.readout);
        break;
      default:  // BULK with no experiment
        packet.beats = make_stab_packet(d, kPacketBulk, 1, shot.outcome[1], erasure);
        break;
    }
    tb.send(packet);
    tb.drain("ERROR and ABORT records");
    send_quiet_shot(tb, sampler);
    tb.drain("experiment after the error");
  }
  return 0;
}

// first experiment after rst_n, with the ingress data path still in its random initial state
int test_reset_state(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = rounds_for(tb, 0);
  Lattice lattice(d);
  start(tb, d, rounds, opt.basis);

  // In the X basis the final parity of global row 0 reads data row -1, so a
  // stale bit there would show up as a final-layer event.
  Layers quiet = zeros(rounds, lattice.ancillas());
  tb.send_shot(quiet, quiet, std::vector<uint8_t>(d * d, 0), 0);
  tb.drain("records of the first experiment");
  tb.check(tb.logical_records() == 1, "no LOGICAL record for the first experiment");

  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  for (int shot = 1; shot < opt.shots; shot++) {
    set_rounds(tb, rounds_for(tb, shot));
    send_quiet_shot(tb, sampler);
  }
  tb.drain("records of the later experiments");
  tb.check(tb.logical_records() == opt.shots, "LOGICAL record count differs from the shot count");
  check_counters(tb);
  return 0;
}

// FINAL cut short in its readout, then a clean experiment
int test_truncated_final(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  if (d * d <= 128) tb.fail("truncated FINAL test needs three readout beats, d >= 13");
  int rounds = rounds_for(tb, 0);
  Lattice lattice(d);
  start(tb, d, rounds, opt.basis);
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  Layers quiet = zeros(rounds, lattice.ancillas());
  std::vector<uint8_t> clean(d * d, 0);

  // Dropping the last beat stops the walk inside a data row, so readout bits
  // of that row are left in the data row register.
  for (int pass = 0; pass < 2; pass++) {
    std::vector<uint8_t> readout = pass == 0 ? std::vector<uint8_t>(d * d, 1) : sampler.sample(rounds).readout;
    tb.send_shot(quiet, quiet, clean, -1, rounds - 1);
    TxPacket packet;
    packet.beats = truncate(make_final_packet(d, rounds, readout));
    tb.send(packet);
    tb.drain("ERROR record of the truncated FINAL");

    tb.send_shot(quiet, quiet, clean, 0);
    tb.drain("records of the clean experiment");
  }
  tb.check(tb.logical_records() == 2, "LOGICAL record count differs from the clean experiments");
  check_counters(tb);
  return 0;
}

// WEIGHT_ADDR ranges of both roles in two-patch mode at d = 11, first for an XX
// merge (X measured) and then for a ZZ merge. Leaves the lsx build in one-patch
// XX mode at d = 3 with WEIGHT_ADDR on the stored TIME entry (Z, FINAL, 3, 0).
template <typename WeightAddr>
void check_role_ranges(Testbench &tb, WeightAddr weight_addr) {
  const int d = 11;
  tb.write_ok(kRegDistance, d, "DISTANCE 11");
  struct Range {
    int measured;
    int kind;
    int a;
    int b;
    bool ok;
    const char *what;
  } ranges[] = {
      {1, 0, d - 1, 2 * d, true, "measured SPACE a = d - 1, b = 2d"},
      {1, 0, d, 0, false, "measured SPACE a = d"},
      {1, 0, 0, 2 * d + 1, false, "measured SPACE b = 2d + 1"},
      {1, 2, d - 1, 2 * d, true, "measured DIAG a = d - 1, b = 2d"},
      {1, 2, d, 2 * d, false, "measured DIAG a = d"},
      {1, 2, 0, 2 * d + 1, false, "measured DIAG b = 2d + 1"},
      {1, 1, d, d - 1, true, "measured TIME u = d, s = d - 1"},
      {1, 1, d + 1, 0, false, "measured TIME u = d + 1"},
      {1, 1, 0, d, false, "measured TIME s = d"},
      {0, 0, 2 * d, d - 1, true, "other SPACE a = 2d, b = d - 1"},
      {0, 0, 2 * d + 1, 0, false, "other SPACE a = 2d + 1"},
      {0, 0, 0, d, false, "other SPACE b = d"},
      {0, 2, 2 * d, d - 1, true, "other DIAG a = 2d, b = d - 1"},
      {0, 2, 2 * d + 1, 0, false, "other DIAG a = 2d + 1"},
      {0, 2, 2 * d, d, false, "other DIAG b = d"},
      {0, 1, 2 * d + 1, (d - 3) / 2, true, "other TIME u = 2d + 1, s = (d - 3) / 2"},
      {0, 1, 2 * d + 2, 0, false, "other TIME u = 2d + 2"},
      {0, 1, 0, (d - 3) / 2 + 1, false, "other TIME s above (d - 3) / 2"},
  };
  for (int merge_xx : {1, 0}) {
    tb.write_ok(kRegMergeCfg, 2u | uint32_t(merge_xx), "MERGE_CFG with TWO_PATCHES");
    int measured_type = merge_xx ? 0 : 1;
    for (const Range &range : ranges) {
      int type = range.measured ? measured_type : 1 - measured_type;
      std::string what = std::string(merge_xx ? "XX " : "ZZ ") + range.what;
      for (int cls = 0; cls < 3; cls++) {
        uint32_t addr = weight_addr(type, cls, range.kind, range.a, range.b);
        if (range.ok)
          tb.write_ok(kRegWeightAddr, addr, "WEIGHT_ADDR " + what);
        else
          tb.write_refused(kRegWeightAddr, addr, "WEIGHT_ADDR " + what);
      }
    }
    tb.write_refused(kRegWeightAddr, weight_addr(measured_type, 3, 0, 0, 0), "two-patch WEIGHT_ADDR class 3");
    tb.write_refused(kRegWeightAddr, weight_addr(measured_type, 0, 3, 0, 0), "two-patch WEIGHT_ADDR kind 3");
  }

  // An entry of the measured X at b = 20 leaves the range when the merge turns
  // to ZZ or TWO_PATCHES is cleared, and WEIGHT_DATA answers PSLVERR and 0.
  tb.write_ok(kRegMergeCfg, 3, "MERGE_CFG XX with TWO_PATCHES");
  tb.write_ok(kRegWeightAddr, weight_addr(0, 1, 0, 0, 20), "WEIGHT_ADDR measured X, b = 20");
  for (uint32_t merge_cfg : {2u, 1u, 0u}) {
    tb.write_ok(kRegMergeCfg, merge_cfg, "MERGE_CFG");
    ApbResult stale = tb.apb_read(kRegWeightData);
    tb.check(stale.slverr, "WEIGHT_DATA read outside the role range without PSLVERR");
    tb.check(stale.rdata == 0, "WEIGHT_DATA read outside the role range not 0");
    tb.write_refused(kRegWeightData, 4, "WEIGHT_DATA outside the role range");
  }
  tb.expect_read(kRegWeightAddr, weight_addr(0, 1, 0, 0, 20), "WEIGHT_ADDR kept");

  tb.write_ok(kRegMergeCfg, 1, "MERGE_CFG XX");
  tb.write_ok(kRegWeightAddr, weight_addr(1, 2, 1, 3, 0), "WEIGHT_ADDR back");
  tb.write_ok(kRegDistance, 3, "DISTANCE 3");
}

// register map, reset values and refused writes
int test_registers(Testbench &tb) {
  const Options &opt = tb.options();
  int d_max = opt.lsx ? 11 : 17;
  tb.reset(8);

  uint32_t build = uint32_t(d_max) | (opt.lsx ? 0x100u : 0u);
  struct Reset {
    uint32_t addr;
    uint32_t value;
  } values[] = {{kRegId, 0x4D510100}, {kRegBuild, build},         {kRegCtrl, 0},          {kRegIrqEnable, 0},
                {kRegIrqStatus, 0},   {kRegDistance, 3},          {kRegRounds, 6},        {kRegBasis, 0},
                {kRegBacklogLimit, 3}, {kRegMergeCfg, 0},         {kRegWatchdog, 0x40000}, {kRegWeightAddr, 0},
                {kRegCntRounds, 0},   {kRegCntDefects, 0},        {kRegCntWindows, 0},    {kRegMaxWindowCycles, 0},
                {kRegCntErrors, 0},   {kRegCntFallback, 0},       {kRegCntAborts, 0}};
  for (const Reset &value : values) tb.expect_read(value.addr, value.value, "reset value");
  tb.check((read(tb, kRegStatus) & ~kStatusInitBusy) == 0, "STATUS reset value");
  tb.check(!tb.dut().irq, "irq high after reset");
  tb.expect_read(kRegWeightData, 2, "weight reset value");
  tb.wait_init_done();

  // unmapped addresses and partial strobes
  uint32_t holes[] = {0x018, 0x01C, 0x038, 0x050, 0x07C, 0x09C, 0x100, 0xFFC};
  for (uint32_t hole : holes) {
    tb.check(tb.apb_read(hole).slverr, "read of an unmapped address without PSLVERR");
    tb.write_refused(hole, 0xFFFFFFFF, "unmapped address");
  }
  uint8_t strobes[] = {0x0, 0x1, 0x3, 0x7, 0xE, 0x8};
  for (uint8_t strobe : strobes) tb.write_refused(kRegDistance, 5, "partial PSTRB", strobe);
  tb.expect_read(kRegDistance, 3, "DISTANCE after refused writes");

  // DISTANCE and BACKLOG_LIMIT limits
  uint32_t bad_distances[] = {0, 1, 2, 4, 16, uint32_t(d_max + 1), uint32_t(d_max + 2), 63};
  for (uint32_t value : bad_distances) tb.write_refused(kRegDistance, value, "DISTANCE out of range");
  tb.expect_read(kRegDistance, 3, "DISTANCE after refused writes");
  tb.write_refused(kRegBacklogLimit, 0, "BACKLOG_LIMIT 0");
  tb.write_refused(kRegBacklogLimit, 4, "BACKLOG_LIMIT above d");
  tb.expect_read(kRegBacklogLimit, 3, "BACKLOG_LIMIT after refused writes");
  tb.write_ok(kRegDistance, 5, "DISTANCE 5");
  tb.write_ok(kRegBacklogLimit, 5, "BACKLOG_LIMIT equal to d");
  tb.write_refused(kRegBacklogLimit, 6, "BACKLOG_LIMIT above d");
  tb.write_refused(kRegDistance, 3, "DISTANCE below BACKLOG_LIMIT");
  tb.expect_read(kRegDistance, 5, "DISTANCE after refused write");
  tb.write_ok(kRegBacklogLimit, 2, "BACKLOG_LIMIT 2");
  tb.write_ok(kRegDistance, d_max, "DISTANCE at D_MAX");
  tb.write_ok(kRegDistance, 3, "DISTANCE 3");
  tb.write_ok(kRegBacklogLimit, 3, "BACKLOG_LIMIT 3");

  // WATCHDOG and MERGE_CFG
  tb.write_refused(kRegWatchdog, 1023, "WATCHDOG below 1024");
  tb.write_refused(kRegWatchdog, 0, "WATCHDOG 0");
  tb.write_ok(kRegWatchdog, 1024, "WATCHDOG 1024");
  tb.expect_read(kRegWatchdog, 1024, "WATCHDOG");
  tb.write_ok(kRegWatchdog, 0x40000, "WATCHDOG");
  if (opt.lsx) {
    tb.write_ok(kRegMergeCfg, 3, "MERGE_CFG XX and TWO_PATCHES");
    tb.expect_read(kRegMergeCfg, 3, "MERGE_CFG");
    tb.write_ok(kRegMergeCfg, 2, "MERGE_CFG ZZ and TWO_PATCHES");
    tb.expect_read(kRegMergeCfg, 2, "MERGE_CFG");
    tb.write_ok(kRegMergeCfg, 0xFFFFFFFD, "MERGE_CFG with reserved bits");
    tb.expect_read(kRegMergeCfg, 1, "MERGE_CFG keeps bits 1:0");
  } else {
    for (uint32_t value : {1u, 2u, 3u}) tb.write_refused(kRegMergeCfg, value, "MERGE_CFG in the mem build");
    tb.expect_read(kRegMergeCfg, 0, "MERGE_CFG after refused writes");
  }

  // WEIGHT_ADDR limits at d = 3
  auto weight_addr = [](int type, int cls, int kind, int a, int b) {
    return uint32_t(b) | uint32_t(a) << 5 | uint32_t(kind) << 10 | uint32_t(cls) << 12 | uint32_t(type) << 14;
  };
  tb.write_refused(kRegWeightAddr, weight_addr(0, 3, 0, 0, 0), "WEIGHT_ADDR class 3");
  tb.write_refused(kRegWeightAddr, weight_addr(0, 0, 3, 0, 0), "WEIGHT_ADDR kind 3");
  tb.write_refused(kRegWeightAddr, weight_addr(1, 1, 0, 3, 0), "WEIGHT_ADDR a = d");
  tb.write_refused(kRegWeightAddr, weight_addr(1, 1, 2, 0, 3), "WEIGHT_ADDR b = d");
  tb.write_refused(kRegWeightAddr, weight_addr(0, 2, 1, 4, 0), "WEIGHT_ADDR u above d");
  tb.write_refused(kRegWeightAddr, weight_addr(0, 2, 1, 0, 1), "WEIGHT_ADDR s above (d - 3) / 2");
  tb.expect_read(kRegWeightAddr, 0, "WEIGHT_ADDR after refused writes");
  tb.write_ok(kRegWeightAddr, weight_addr(1, 2, 1, 3, 0), "WEIGHT_ADDR u = d");
  tb.write_ok(kRegWeightData, 0xFFFFFFF7, "WEIGHT_DATA");
  tb.expect_read(kRegWeightData, 7, "WEIGHT_DATA keeps bits 3:0");
  tb.write_ok(kRegWeightAddr, weight_addr(1, 2, 2, 2, 2), "WEIGHT_ADDR DIAG");
  tb.expect_read(kRegWeightData, 2, "untouched weight");
  tb.write_ok(kRegWeightAddr, weight_addr(1, 2, 1, 3, 0), "WEIGHT_ADDR back");
  tb.expect_read(kRegWeightData, 7, "stored weight");
  tb.config().weights.w[1][2][1][3][0] = 7;

  // WEIGHT_DATA checks WEIGHT_ADDR again against the DISTANCE of its access
  tb.write_ok(kRegDistance, d_max, "DISTANCE at D_MAX");
  tb.write_ok(kRegWeightAddr, weight_addr(0, 1, 0, d_max - 1, d_max - 2), "WEIGHT_ADDR at D_MAX");
  tb.write_ok(kRegWeightData, 9, "WEIGHT_DATA at D_MAX");
  tb.write_ok(kRegDistance, 5, "DISTANCE 5");
  ApbResult stale = tb.apb_read(kRegWeightData);
  tb.check(stale.slverr, "WEIGHT_DATA read with an out-of-range WEIGHT_ADDR without PSLVERR");
  tb.check(stale.rdata == 0, "WEIGHT_DATA read with an out-of-range WEIGHT_ADDR not 0");
  tb.write_refused(kRegWeightData, 4, "WEIGHT_DATA with an out-of-range WEIGHT_ADDR");
  tb.write_ok(kRegDistance, d_max, "DISTANCE at D_MAX");
  tb.expect_read(kRegWeightData, 9, "weight after refused WEIGHT_DATA accesses");
  tb.write_ok(kRegWeightAddr, weight_addr(1, 2, 1, 3, 0), "WEIGHT_ADDR back");
  tb.write_ok(kRegDistance, 3, "DISTANCE 3");
  tb.config().weights.w[0][1][0][d_max - 1][d_max - 2] = 9;
  tb.update_model_config();
  if (opt.lsx) check_role_ranges(tb, weight_addr);

  // read-only registers ignore writes
  for (uint32_t addr : {kRegId, kRegBuild, kRegStatus, kRegCntRounds}) {
    uint32_t before = read(tb, addr);
    ApbResult result = tb.apb_write(addr, ~before);
    printf("INFO %s: write to read-only 0x%03x answered pslverr=%d\n", opt.name.c_str(), addr, result.slverr);
    tb.check(read(tb, addr) == before, "write changed a read-only register");
  }

  // writes refused while BUSY
  tb.configure(3, 4, 0);
  tb.write_ok(kRegIrqEnable, 0xF, "IRQ_ENABLE");
  Sampler sampler(3, 0, Noise::CodeCapacity, 0.05, opt.seed);
  Shot shot = sampler.sample(4);
  tb.send_shot(shot.outcome, shot.erasure, shot.readout, shot.true_observable, 1);
  tb.run_until([&] { return tb.source_idle(); }, "first rounds");
  tb.check(read(tb, kRegStatus) & kStatusBusy, "STATUS.BUSY 0 during an experiment");
  tb.write_refused(kRegDistance, 5, "DISTANCE while BUSY");
  tb.write_refused(kRegRounds, 8, "ROUNDS while BUSY");
  tb.write_refused(kRegBasis, 1, "BASIS while BUSY");
  tb.write_refused(kRegBacklogLimit, 2, "BACKLOG_LIMIT while BUSY");
  tb.write_refused(kRegWatchdog, 4096, "WATCHDOG while BUSY");
  tb.write_refused(kRegMergeCfg, 2, "MERGE_CFG while BUSY");
  tb.write_refused(kRegWeightAddr, 1, "WEIGHT_ADDR while BUSY");
  tb.write_refused(kRegWeightData, 3, "WEIGHT_DATA while BUSY");
  tb.expect_read(kRegRounds, 4, "ROUNDS after refused write");
  tb.expect_read(kRegMergeCfg, opt.lsx ? 1 : 0, "MERGE_CFG after refused write");
  tb.expect_read(kRegWeightData, 7, "weight after refused write");

  // rest of the experiment, then DONE interrupt
  for (int round = 2; round < 4; round++) {
    TxPacket packet;
    packet.beats = make_stab_packet(3, kPacketBulk, round, shot.outcome[round], shot.erasure[round]);
    tb.send(packet);
  }
  TxPacket final_packet;
  final_packet.beats = make_final_packet(3, 4, shot.readout);
  tb.send(final_packet);
  tb.wait_idle();
  uint32_t status = read(tb, kRegIrqStatus);
  tb.check(status & 2, "IRQ_STATUS.DONE not set after a LOGICAL record");
  tb.check(tb.dut().irq, "irq low with IRQ_STATUS.DONE set and enabled");
  tb.write_ok(kRegIrqEnable, 0x0, "IRQ_ENABLE");
  tb.run(2);
  tb.check(!tb.dut().irq, "irq high with every interrupt disabled");
  tb.write_ok(kRegIrqStatus, 0xF, "IRQ_STATUS clear");
  tb.expect_read(kRegIrqStatus, 0, "IRQ_STATUS after write 1");
  tb.expect_read(kRegCntRounds, 5, "CNT_ROUNDS after one experiment");

  // ERROR interrupt and counters
  tb.write_ok(kRegIrqEnable, 0x4, "IRQ_ENABLE");
  TxPacket stray;
  stray.beats = make_stab_packet(3, kPacketBulk, 1, shot.outcome[1], shot.erasure[1]);
  tb.send(stray);
  tb.wait_idle();
  tb.check(read(tb, kRegIrqStatus) & 4, "IRQ_STATUS.ERROR not set after an ERROR record");
  tb.run(2);
  tb.check(tb.dut().irq, "irq low with IRQ_STATUS.ERROR set and enabled");
  tb.expect_read(kRegCntErrors, 1, "CNT_ERRORS after NO_FIRST");
  tb.expect_read(kRegCntAborts, 1, "CNT_ABORTS after NO_FIRST");
  tb.write_ok(kRegIrqStatus, 0x4, "IRQ_STATUS clear");
  tb.run(2);
  tb.check(!tb.dut().irq, "irq high after IRQ_STATUS was cleared");

  // CLEAR_COUNTERS
  tb.write_ok(kRegCtrl, 2, "CTRL.CLEAR_COUNTERS");
  tb.expect_read(kRegCtrl, 0, "CTRL after CLEAR_COUNTERS");
  for (uint32_t addr : {kRegCntRounds, kRegCntDefects, kRegCntWindows, kRegCntErrors, kRegCntAborts})
    tb.expect_read(addr, 0, "counter after CLEAR_COUNTERS");
  tb.expect_read(kRegBuild, build, "BUILD");
  return 0;
}

// measurement errors in the last stabilizer round
int test_last_window_open(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  Lattice lattice(d);
  start(tb, d, 1, opt.basis);
  int last_slot = (d - 3) / 2;
  int picks[][3] = {{1 - opt.basis, 1, 0}, {1 - opt.basis, d - 1, last_slot}, {1 - opt.basis, d / 2 + 1, 0},
                    {opt.basis, 2, 0}};
  for (int rounds : {1, 2, d, 2 * d, 2 * d + 1, 3 * d}) {
    set_rounds(tb, rounds);
    for (auto &pick : picks) {
      Layers outcome = zeros(rounds, lattice.ancillas());
      int n = lattice.detector_ancilla(pick[0], pick[1], pick[2]);
      if (n < 0) tb.fail("detector outside the lattice");
      outcome[rounds - 1][n] = 1;
      tb.send_shot(outcome, zeros(rounds, lattice.ancillas()), std::vector<uint8_t>(d * d, 0), 0);
    }
  }
  tb.drain("records of the last shot");
  return 0;
}

// one round-0 measurement error of the other type, away from the space boundary
int test_first_layer_other(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  if (d < 5) tb.fail("first-layer test needs d >= 5");
  int other = 1 - opt.basis;
  Lattice lattice(d);
  start(tb, d, 2, opt.basis);

  // The shots carry no data error, so every FRAME payload must be zero and
  // every LOGICAL outcome the prepared value.
  int logical = 0;
  long other_frames = 0;
  long expected_frames = 0;
  tb.watch_records([&](const Record &record) {
    int kind = record_kind(record[0]);
    if (kind == kRecordLogical && record_outcome(record[0]) != logical)
      tb.fail("LOGICAL outcome differs from the prepared value");
    if (kind != kRecordFrame) return;
    if (record_type(record[0]) == other) other_frames++;
    for (size_t beat = 1; beat < record.size(); beat++)
      if (record[beat] != 0) {
        char text[96];
        snprintf(text, sizeof text, "FRAME flip of type %d in round %d, where the true frame is empty",
                 record_type(record[0]), record_round(record[0]));
        tb.fail(text);
      }
  });

  for (int weighted = 0; weighted < 2; weighted++) {
    if (weighted) {
      tb.wait_idle();
      tb.load_weights(integer_weights(edge_probabilities(d, opt.basis, noise_of(opt.noise), opt.p), d));
    }
    for (int rounds : {2, 2 * d, 3 * d}) {
      set_rounds(tb, rounds);
      for (int u = 0; u <= d; u++)
        for (int s = 0; s < lattice.slots(); s++) {
          int v = lattice.slot_v(u, s);
          if (v < 2 || v > d - 2) continue;
          int n = lattice.detector_ancilla(other, u, s);
          if (n < 0) tb.fail("detector outside the lattice");
          logical = (logical + 1) % 2;
          Shot shot = shot_from_faults(d, opt.basis, rounds, {{Fault::Measure, 0, n}}, logical);
          tb.send_shot(shot.outcome, shot.erasure, shot.readout, logical);
          tb.drain("records of the shot");
          expected_frames += rounds;
        }
    }
  }
  tb.check(expected_frames > 0, "no detector of the other type is two steps from the space boundary");
  tb.check(other_frames == expected_frames, "FRAME record count of the other type differs from the rounds sent");
  tb.watch_records(nullptr);
  return 0;
}

// erasures in one type, defects in the other, so a leaked erased flag changes a later job
int test_erasure_leak(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  Lattice lattice(d);
  int rounds = 3 * d + 1;
  start(tb, d, rounds, opt.basis);
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  for (int shot = 0; shot < opt.shots; shot++) {
    Shot sample = sampler.sample(rounds);
    int erased_type = shot % 2 == 0 ? opt.basis : 1 - opt.basis;
    for (int i = 0; i <= d; i++)
      for (int j = 0; j <= d; j++) {
        int n = lattice.index(i, j);
        if (n < 0) continue;
        bool erased = lattice.plaquette_type(i, j) == erased_type;
        for (int layer = 0; layer < rounds; layer++) {
          sample.erasure[layer][n] = erased && tb.rng()() % 100 < 30;
          if (erased) sample.outcome[layer][n] = 0;
        }
      }
    std::vector<uint8_t> readout(d * d, 0);
    if (erased_type != opt.basis) readout = sample.readout;
    tb.run_until([&] { return tb.source_pending() <= 1; }, "ingress to take the previous shot");
    tb.send_shot(sample.outcome, sample.erasure, readout, -1);
  }
  tb.drain("records of the last shot");
  return 0;
}

// ABORT at a swept delay after window 0 became ready, under output backpressure
int test_abort_phases(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 3 * d;
  start(tb, d, rounds, opt.basis);
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  for (int shot = 0; shot < opt.shots; shot++) {
    send_quiet_shot(tb, sampler, 2 * d);
    tb.run_until([&] { return tb.source_idle(); }, "ingress to take the rounds");
    tb.run(uint64_t(shot) * 2000 / uint64_t(opt.shots));
    TxPacket abort_packet;
    abort_packet.beats = make_abort_packet();
    tb.send(abort_packet);
    tb.drain("records after the ABORT");
  }
  send_quiet_shot(tb, sampler);
  tb.drain("experiment after the aborts");
  tb.check(read(tb, kRegCntAborts) == tb.model_counters().aborts, "CNT_ABORTS differs from the model");
  return 0;
}

// final readout at a swept delay after window 0 became ready
int test_preempt(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 2 * d + 1;
  start(tb, d, rounds, opt.basis);
  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  for (int shot = 0; shot < opt.shots; shot++) {
    Shot sample = sampler.sample(rounds);
    int index = tb.send_shot(sample.outcome, sample.erasure, sample.readout, sample.true_observable, rounds - 1);
    tb.run_until([&] { return tb.source_idle(); }, "ingress to take the rounds");
    tb.run(uint64_t(shot) * 1500 / uint64_t(opt.shots));
    TxPacket final_packet;
    final_packet.beats = make_final_packet(d, rounds, sample.readout);
    final_packet.shot = index;
    tb.send(final_packet);
    tb.drain("records of the shot");
  }
  printf("COVER %s: logical_ahead_of_other_type=%ld\n", opt.name.c_str(), tb.scoreboard().preempted());
  if (tb.scoreboard().preempted() == 0) tb.fail("cover: no LOGICAL record came ahead of the other type's earlier FRAME records");
  return 0;
}

// dense first window that runs past the minimum WATCHDOG
// Every WEIGHT_ADDR entry at distance d reads back what was written. Pass k
// writes nibble k of each entry's sequence number to every entry before any
// read, so two entries that share storage differ in at least one pass.
int test_weight_table(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int d_max = opt.lsx ? 11 : 17;
  if (d < 3 || d > d_max || d % 2 == 0) throw TestFailure("weight_table needs an odd d from 3 to D_MAX");
  tb.reset(8);
  tb.wait_init_done();
  tb.write_ok(kRegDistance, d, "DISTANCE");

  // entries
  std::vector<uint32_t> entries;
  for (int type = 0; type < 2; type++)
    for (int cls = 0; cls < 3; cls++)
      for (int kind = 0; kind < 3; kind++) {
        int highs = kind == 1 ? d + 1 : d;
        int lows = kind == 1 ? (d - 1) / 2 : d;
        for (int high = 0; high < highs; high++)
          for (int low = 0; low < lows; low++)
            entries.push_back(uint32_t(low) | uint32_t(high) << 5 | uint32_t(kind) << 10 | uint32_t(cls) << 12 |
                              uint32_t(type) << 14);
      }

  int passes = 1;
  while ((size_t(1) << (4 * passes)) < entries.size()) passes++;
  printf("INFO %s: %zu entries at d = %d, %d passes\n", opt.name.c_str(), entries.size(), d, passes);

  for (int pass = 0; pass < passes; pass++) {
    auto value_of = [&](size_t index) { return uint32_t(index >> (4 * pass)) & 0xF; };

    for (size_t index = 0; index < entries.size(); index++) {
      tb.write_ok(kRegWeightAddr, entries[index], "WEIGHT_ADDR");
      tb.write_ok(kRegWeightData, value_of(index), "WEIGHT_DATA");
    }

    for (size_t index = 0; index < entries.size(); index++) {
      tb.write_ok(kRegWeightAddr, entries[index], "WEIGHT_ADDR");
      ApbResult result = tb.apb_read(kRegWeightData);
      if (result.slverr || result.rdata != value_of(index)) {
        char text[160];
        snprintf(text, sizeof text, "pass %d, WEIGHT_ADDR 0x%04x: wrote %u, read %u%s", pass, entries[index],
                 value_of(index), result.rdata, result.slverr ? " with PSLVERR" : "");
        tb.fail(text);
      }
    }
  }
  return 0;
}

int test_watchdog(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = 3 * d + 1;
  int dense_rounds = d - 1;
  Lattice lattice(d);
  start(tb, d, rounds, opt.basis);
  tb.write_ok(kRegWatchdog, 1024, "WATCHDOG at its minimum");
  tb.config().watchdog = 1024;
  tb.fill_weights(15);
  tb.update_model_config();

  Sampler sampler(d, opt.basis, noise_of(opt.noise), opt.p, opt.seed);
  Shot shot = sampler.sample(rounds);
  for (int layer = 0; layer < dense_rounds; layer++)
    for (int n = 0; n < lattice.ancillas(); n++) shot.outcome[layer][n] = uint8_t(tb.rng()() & 1);

  // Both jobs of window 0 take more than 2048 cycles at this seed, so we tell
  // the model before it decodes them. Windows 1 and 2 stay sparse and finish.
  for (int type = 0; type < 2; type++) tb.model().mark_watchdog(0, type, 0);
  tb.send_shot(shot.outcome, shot.erasure, shot.readout, -1);
  tb.drain("records of the dense experiment");
  uint32_t errors = read(tb, kRegCntErrors);
  if (errors != 2) {
    char text[96];
    snprintf(text, sizeof text, "CNT_ERRORS after the dense experiment: expected 2, observed %u", errors);
    tb.fail(text);
  }

  // A sparse window at d = 7 can itself take close to 1024 cycles, so the
  // second experiment runs at the usual limit.
  tb.wait_idle();
  tb.write_ok(kRegWatchdog, opt.watchdog, "WATCHDOG back to the test limit");
  tb.config().watchdog = opt.watchdog;
  tb.update_model_config();
  send_quiet_shot(tb, sampler);
  tb.drain("records of the quiet experiment");
  tb.check(tb.logical_records() == 2, "LOGICAL record count differs from the shot count");
  check_counters(tb);
  report_window_cycles(tb);
  return 0;
}

}  // namespace

int run_test(Testbench &tb) {
  const std::string &test = tb.options().test;
  if (test == "random") return test_random(tb);
  if (test == "back_to_back") return test_back_to_back(tb);
  if (test == "pass_step") return test_pass_step(tb, false);
  if (test == "pass_step_erased") return test_pass_step(tb, true);
  if (test == "last_window_open") return test_last_window_open(tb);
  if (test == "first_layer_other") return test_first_layer_other(tb);
  if (test == "erasure_leak") return test_erasure_leak(tb);
  if (test == "abort_phases") return test_abort_phases(tb);
  if (test == "preempt") return test_preempt(tb);
  if (test == "corners") return test_corners(tb);
  if (test == "reset") return test_reset(tb);
  if (test == "soft_reset_ingress") return test_soft_reset_ingress(tb);
  if (test == "soft_reset_output") return test_soft_reset_output(tb);
  if (test == "abort_stall") return test_abort_stall(tb);
  if (test == "truncated") return test_malformed_rounds(tb, false);
  if (test == "overlong") return test_malformed_rounds(tb, true);
  if (test == "malformed") return test_malformed_kinds(tb);
  if (test == "reset_state") return test_reset_state(tb);
  if (test == "truncated_final") return test_truncated_final(tb);
  if (test == "registers") return test_registers(tb);
  if (test == "weight_table") return test_weight_table(tb);
  if (test == "watchdog") return test_watchdog(tb);
  if (test == "perf") return test_perf(tb);
  int result = 0;
  if (run_directed(tb, test, result)) return result;
  if (run_surgery(tb, test, result)) return result;
  if (run_release(tb, test, result)) return result;
  if (run_frontier(tb, test, result)) return result;
  if (run_stop(tb, test, result)) return result;
  if (run_port(tb, test, result)) return result;
  throw TestFailure("unknown test " + test);
}

}  // namespace mq
