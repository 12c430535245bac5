// Tests of a soft reset or abort that meets a packet or a record
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "mq_surgery.h"
#include "mq_tests.h"

namespace mq {

namespace {

constexpr uint32_t kIrqSoftResetDone = 1u << 3;

const char *const kPacketNames[] = {"FIRST", "BULK", "FINAL", "MERGE", "SPLIT", "ABORT"};

std::string header_text(uint64_t header) { return describe_record(Record{header}); }

std::string packet_name(const Packet &beats) {
  int kind = int(beats[0].data & 0xF);
  return kind <= kPacketAbort ? kPacketNames[kind] : "KIND " + std::to_string(kind);
}

// Record starts, ingress TLAST beats, CTRL.SOFT_RESET writes and irq, as the ports show them. After an
// aborting packet's TLAST beat only ERROR and ABORT may start, and after a soft reset write nothing,
// until the next FIRST header is taken.
class PortWatch {
 public:
  struct Start {
    uint64_t cycle;
    uint64_t header;
  };

  explicit PortWatch(Testbench &tb) : tb_(tb) { tb.watch_cycles([this](uint64_t cycle) { sample(cycle); }); }
  ~PortWatch() { tb_.watch_cycles(nullptr); }

  void arm_abort() { armed_ = kAbort; }
  void arm_soft_reset() { armed_ = kSoftReset; }
  void expect_sink_ready() { ready_cycle_ = 0; }
  void expect_irq() { irq_cycle_ = 0; }

  const std::vector<Start> &starts() const { return starts_; }
  bool stopped() const { return stop_ != kNone; }
  uint64_t stop_cycle() const { return stop_cycle_; }
  bool stop_met_header() const { return stop_met_header_; }
  bool stop_met_record() const { return stop_met_record_; }
  uint64_t last_tlast() const { return tlast_cycle_; }
  uint64_t sink_ready_cycle() const { return ready_cycle_; }
  uint64_t irq_cycle() const { return irq_cycle_; }

 private:
  enum Stop { kNone, kAbort, kSoftReset };

  void sample(uint64_t cycle) {
    Vmq_top &dut = tb_.dut();

    // record master
    if (dut.m_axis_tvalid && !in_record_ && !presented_) {
      presented_ = true;
      starts_.push_back(Start{cycle, dut.m_axis_tdata});
      judge(cycle, dut.m_axis_tdata);
    }
    if (dut.m_axis_tvalid && dut.m_axis_tready) {
      presented_ = false;
      in_record_ = !dut.m_axis_tlast;
    }
    if (dut.m_axis_tready && ready_cycle_ == 0) ready_cycle_ = cycle;
    if (dut.irq && irq_cycle_ == 0) irq_cycle_ = cycle;

    // ingress
    if (dut.s_axis_tvalid && dut.s_axis_tready) {
      bool header = !in_packet_;
      if (header && (dut.s_axis_tdata & 0xF) == kPacketFirst && stop_ != kNone) stop_ = kNone;
      in_packet_ = !dut.s_axis_tlast;
      if (dut.s_axis_tlast) {
        tlast_cycle_ = cycle;
        if (armed_ == kAbort) begin_stop(kAbort, cycle);
      }
    }

    // APB
    bool write_done = dut.s_apb_psel && dut.s_apb_penable && dut.s_apb_pready && dut.s_apb_pwrite;
    if (write_done && (dut.s_apb_paddr & 0xFFC) == kRegCtrl && (dut.s_apb_pwdata & 1) && dut.s_apb_pstrb == 0xF &&
        !dut.s_apb_pslverr && armed_ == kSoftReset)
      begin_stop(kSoftReset, cycle);
  }

  void begin_stop(Stop stop, uint64_t cycle) {
    stop_ = stop;
    armed_ = kNone;
    stop_cycle_ = cycle;
    stop_met_header_ = presented_;
    stop_met_record_ = in_record_;
  }

  // A header first presented in the stop cycle itself started in time
  void judge(uint64_t cycle, uint64_t header) {
    if (stop_ == kNone || cycle <= stop_cycle_) return;
    int kind = record_kind(header);
    if (stop_ == kAbort && (kind == kRecordError || kind == kRecordAbort)) return;
    char text[256];
    snprintf(text, sizeof text, " first presented on m_axis %llu cycles after %s in cycle %llu, where %s",
             (unsigned long long)(cycle - stop_cycle_),
             stop_ == kAbort ? "the aborting packet's TLAST beat was taken" : "the CTRL.SOFT_RESET write completed",
             (unsigned long long)stop_cycle_,
             stop_ == kAbort ? "only ERROR and ABORT may start" : "no record may start");
    tb_.fail(header_text(header) + text);
  }

  Testbench &tb_;
  std::vector<Start> starts_;
  bool presented_ = false;
  bool in_record_ = false;
  bool in_packet_ = false;
  Stop armed_ = kNone;
  Stop stop_ = kNone;
  uint64_t stop_cycle_ = 0;
  bool stop_met_header_ = false;
  bool stop_met_record_ = false;
  uint64_t tlast_cycle_ = 0;
  uint64_t ready_cycle_ = 0;
  uint64_t irq_cycle_ = 0;
};

// Packets of whole experiments at the configured d and R, in one patch or two
class Source {
 public:
  explicit Source(Testbench &tb)
      : tb_(tb),
        sampler_(tb.options().d, tb.options().basis, noise_of(tb.options().noise), tb.options().p, tb.options().seed),
        surgery_(tb.options().d, tb.options().basis, tb.options().merge_xx, noise_of(tb.options().noise),
                 tb.options().p, tb.options().seed) {}

  // Rounds 0 to R. Without a merge round, two patches merge and split at random rounds.
  std::vector<TxPacket> experiment(int merge = -1, int split = -1) { return make(merge, split, -1); }

  // One patch, with the outcomes of one stabilizer type held at their round 0 values and no erasure
  // there, so that the jobs of that type find no defect and correct nothing
  std::vector<TxPacket> experiment_quiet(int type) { return make(-1, -1, type); }

  void send_all(const std::vector<TxPacket> &packets) {
    for (const TxPacket &packet : packets) tb_.send(packet);
  }

 private:
  std::vector<TxPacket> make(int merge, int split, int quiet) {
    const Config &cfg = tb_.config();
    int d = cfg.d;
    int rounds = cfg.rounds;
    std::vector<TxPacket> packets(size_t(rounds) + 1);
    if (!cfg.two_patches) {
      Shot shot = sampler_.sample(rounds);
      if (quiet >= 0) hold_type(shot, d, quiet);
      for (int round = 0; round < rounds; round++)
        packets[round].beats = make_stab_packet(d, round == 0 ? kPacketFirst : kPacketBulk, round, shot.outcome[round],
                                                shot.erasure[round]);
      packets[rounds].beats = make_final_packet(d, rounds, shot.readout);
    } else {
      if (merge < 0) {
        merge = 1 + int(tb_.rng()() % uint64_t(rounds - 2));
        split = merge + 1 + int(tb_.rng()() % uint64_t(rounds - 1 - merge));
      }
      SurgeryShot shot = surgery_.sample(rounds, merge, split);
      for (int round = 0; round < rounds; round++) {
        int kind = round == 0       ? kPacketFirst
                   : round == merge ? kPacketMerge
                   : round == split ? kPacketSplit
                                    : kPacketBulk;
        packets[round].beats =
            make_surgery_stab_packet(d, kind, round, shot.outcome[round], shot.erasure[round], shot.strip);
      }
      packets[rounds].beats = make_surgery_final_packet(d, rounds, shot.readout);
    }
    packets[0].starts_experiment = true;
    return packets;
  }

  static void hold_type(Shot &shot, int d, int type) {
    std::vector<Plaquette> ancillas = plaquettes(d);
    for (size_t n = 0; n < ancillas.size(); n++) {
      if (ancillas[n].type != type) continue;
      for (size_t round = 0; round < shot.outcome.size(); round++) {
        shot.outcome[round][n] = shot.outcome[0][n];
        shot.erasure[round][n] = 0;
      }
    }
  }

  Testbench &tb_;
  Sampler sampler_;
  SurgerySampler surgery_;
};

// CTRL.SOFT_RESET write whose access phase is the cycle after this call
uint64_t post_soft_reset(Testbench &tb) {
  if (tb.apb_busy()) tb.fail("APB master busy where the CTRL.SOFT_RESET write should start");
  tb.apb_post(kRegCtrl, true, 1);
  return tb.cycle() + 1;
}

// soft reset in a stabilizer or readout packet

struct PacketCut {
  int round;     // of the packet cut by the soft reset
  size_t taken;  // beats taken before the write
  int offset;    // cycle in which the rest is first presented, from the write's access phase
};

void cut_packet(Testbench &tb, PortWatch &ports, Source &source, const PacketCut &cut, int merge, int split) {
  const std::string &name = tb.options().name;
  std::vector<TxPacket> packets = source.experiment(merge, split);
  for (int round = 0; round < cut.round; round++) tb.send(packets[round]);
  tb.run_until([&] { return tb.source_idle(); }, "rounds before the cut packet");
  const TxPacket &packet = packets[cut.round];
  if (cut.taken == 0 || cut.taken >= packet.beats.size()) tb.fail("cut outside the packet");
  tb.source_pause_after_beats(cut.taken);
  tb.send(packet);
  tb.run_until([&] { return tb.source_paused(); }, "the first beats of the cut packet");

  // source silent for 20 cycles, then the write, with the rest presented at the offset
  tb.run(20);
  ports.arm_soft_reset();
  ports.expect_irq();
  uint64_t access = post_soft_reset(tb);
  uint64_t present = uint64_t(int64_t(access) + cut.offset);
  if (present < tb.cycle()) tb.fail("rest of the cut packet due before the write starts");
  while (tb.cycle() <= std::max(access, present)) {
    if (tb.cycle() == present) tb.source_resume();
    if (tb.cycle() == access) tb.soft_reset_started();
    tb.tick();
  }
  if (!ports.stopped() || ports.stop_cycle() != access) tb.fail("CTRL.SOFT_RESET write did not complete at once");

  // The beats after the write must be discarded while the soft reset runs, not written into the
  // emptied history when it ends.
  wait_soft_reset(tb);
  tb.run_until([&] { return tb.source_idle(); }, "the rest of the cut packet", 4096);
  if (ports.irq_cycle() == 0) tb.fail("irq low after the soft reset with IRQ_ENABLE.SOFT_RESET_DONE set");
  if (ports.last_tlast() >= ports.irq_cycle()) {
    char text[256];
    snprintf(text, sizeof text,
             "TLAST beat of the cut %s packet taken in cycle %llu, after the soft reset ended (irq high in cycle "
             "%llu); the rest of a packet is discarded during the soft reset",
             packet_name(packet.beats).c_str(), (unsigned long long)ports.last_tlast(),
             (unsigned long long)ports.irq_cycle());
    tb.fail(text);
  }
  printf("INFO %s: %s round %d cut after %zu of %zu beats, rest presented at %+d: TLAST taken at %+lld, soft reset "
         "done at %+lld\n",
         name.c_str(), packet_name(packet.beats).c_str(), cut.round, cut.taken, packet.beats.size(), cut.offset,
         (long long)(int64_t(ports.last_tlast()) - int64_t(access)),
         (long long)(int64_t(ports.irq_cycle()) - int64_t(access)));
  tb.write_ok(kRegIrqStatus, kIrqSoftResetDone, "IRQ_STATUS clear");

  long logical = tb.logical_records();
  source.send_all(source.experiment());
  tb.drain("experiment after the soft reset");
  int expected = tb.config().two_patches ? 2 : 1;
  if (tb.logical_records() != logical + expected) tb.fail("LOGICAL records missing after the soft reset");
}

int test_soft_reset_in_packet(Testbench &tb) {
  const Options &opt = tb.options();
  int d = opt.d;
  int rounds = rounds_for(tb, 0);
  if (rounds < 10) tb.fail("soft reset in packet test needs R >= 10");
  start(tb, d, rounds, opt.basis);
  tb.write_ok(kRegIrqEnable, kIrqSoftResetDone, "IRQ_ENABLE.SOFT_RESET_DONE");
  PortWatch ports(tb);
  Source source(tb);

  size_t stab = size_t(stab_payload_beats(d)) + 1;
  size_t final_beats = size_t(frame_payload_beats(d)) + 1;
  std::vector<PacketCut> cuts = {
      {0, 2, 1},
      {0, 2, 0},
      {0, 2, -1},
      {0, 2, 12},
      {0, 1, 1},
      {0, 1, -1},
      {5, 1, 3},
      {5, 2, 0},
      {5, stab - 1, 30},
      {rounds - 1, stab - 1, 2},
      {rounds, final_beats - 1, 1},
      {rounds, final_beats - 1, 0},
      {rounds, 1, -1},
      {rounds, 1, 6},
  };
  for (const PacketCut &cut : cuts) cut_packet(tb, ports, source, cut, -1, -1);

  if (opt.lsx) {
    tb.wait_idle();
    write_merge_cfg(tb, opt.merge_xx, true);
    int merge = 3, split = rounds - 7;
    size_t wide = size_t(surgery_stab_beats(d)) + 1;
    size_t readout = size_t(surgery_readout_beats(d)) + 1;
    std::vector<PacketCut> surgery_cuts = {
        {merge, 1, 1},
        {merge, 2, 0},
        {merge, wide - 1, -1},
        {merge, wide - 1, 5},
        {merge + 2, 2, 1},
        {split, 1, 2},
        {split, wide - 1, 1},
        {split, wide, 0},
        {split, wide, 20},
        {rounds, readout - 1, 1},
        {0, 2, 1},
    };
    for (const PacketCut &cut : surgery_cuts) cut_packet(tb, ports, source, cut, merge, split);
  }
  return 0;
}

// ABORT or soft reset while the sink holds a record. In the aimed form the other type's jobs have
// no defect, so the next job commits without a flip for the held frame and its FRAME request waits
// behind the held record when the stop starts.

int test_records_meet_stop(Testbench &tb, bool soft_reset, bool request_waiting) {
  const Options &opt = tb.options();
  const std::string &name = opt.name;
  int d = opt.d;
  int rounds = rounds_for(tb, 0);
  int last_round = 2 * d + 1;
  if (last_round >= rounds) tb.fail("records test needs R > 2d + 1");
  start(tb, d, rounds, opt.basis);
  PortWatch ports(tb);
  Source source(tb);
  int most = 55;
  int waiting = 0;
  Monitor &monitor = tb.monitor();

  for (int delay = 0; delay <= most; delay++) {
    std::vector<TxPacket> packets = request_waiting ? source.experiment_quiet(1 - opt.basis) : source.experiment();
    tb.sink_stall(true);
    for (int round = 0; round <= last_round; round++) tb.send(packets[round]);
    size_t seen = ports.starts().size();
    long commits = monitor.commits(0) + monitor.commits(1);
    tb.run_until([&] { return ports.starts().size() > seen; }, "the first record header");
    uint64_t first = ports.starts()[seen].header;
    if (record_kind(first) != kRecordFrame || record_type(first) != opt.basis || record_round(first) != 0)
      tb.fail("first record of the experiment is not the basis type's FRAME of round 0: " + header_text(first));
    tb.run_until([&] { return tb.source_idle(); }, "rounds up to " + std::to_string(last_round));
    tb.run(400);
    if (request_waiting) {
      tb.run_until([&] { return monitor.commits(0) + monitor.commits(1) >= commits + 2; },
                   "the commit of the job after the held record's");
      tb.run(tb.rng()() % 16);
      waiting += ports.starts().size() == seen + 1;
    }

    uint64_t stop = 0;
    ports.expect_sink_ready();
    if (soft_reset) {
      ports.arm_soft_reset();
      tb.soft_reset_started();
      stop = post_soft_reset(tb);
      tb.run_until([&] { return tb.cycle() >= stop + uint64_t(delay); }, "the sink delay");
      tb.sink_stall(false);
    } else {
      ports.arm_abort();
      TxPacket abort_packet;
      abort_packet.beats = make_abort_packet();
      tb.send(abort_packet);
      // Delay 0 opens the sink in the cycle in which the ABORT header is first presented.
      if (delay == 0) tb.sink_stall(false);
      tb.run_until([&] { return ports.stopped(); }, "the ABORT handshake");
      stop = ports.stop_cycle();
      tb.run_until([&] { return tb.cycle() >= stop + uint64_t(delay); }, "the sink delay");
      tb.sink_stall(false);
    }
    tb.run_until([&] { return ports.sink_ready_cycle() > 0; }, "m_axis_tready");
    if (soft_reset) {
      if (!ports.stopped() || ports.stop_cycle() != stop) tb.fail("CTRL.SOFT_RESET write did not complete at once");
      wait_soft_reset(tb);
    }
    tb.drain("records after the stop");

    // the record in flight, then ABORT alone or nothing
    std::vector<PortWatch::Start> after(ports.starts().begin() + long(seen), ports.starts().end());
    size_t count = soft_reset ? 1 : 2;
    bool right = after.size() == count && (soft_reset || record_kind(after[1].header) == kRecordAbort);
    if (!right) {
      std::string text = "records started from the held FRAME record on:";
      for (const PortWatch::Start &entry : after)
        text += " [cycle " + std::to_string(entry.cycle) + "] " + header_text(entry.header);
      tb.fail(text);
    }
    printf("INFO %s: sink opened %+lld cycles from the %s in cycle %llu, %zu records started after it\n", name.c_str(),
           (long long)(int64_t(ports.sink_ready_cycle()) - int64_t(stop)),
           soft_reset ? "CTRL.SOFT_RESET write" : "ABORT handshake", (unsigned long long)stop, after.size() - 1);

    long logical = tb.logical_records();
    source.send_all(source.experiment());
    tb.drain("experiment after the stop");
    if (tb.logical_records() != logical + 1) tb.fail("LOGICAL record missing after the stop");
  }
  if (request_waiting)
    cover(tb, waiting == most + 1, "every stop meets a committed job whose FRAME record has not started");
  tb.check(read(tb, kRegCntAborts) == tb.model_counters().aborts, "CNT_ABORTS differs from the model");
  return 0;
}

// aborting packets at many points of experiments under traffic

Packet early_tlast(Packet beats) {
  beats.pop_back();
  beats.back().last = true;
  return beats;
}

Packet late_tlast(Packet beats, Testbench &tb) {
  beats.back().last = false;
  int extra = 1 + int(tb.rng()() % 3);
  for (int k = 0; k < extra; k++) beats.push_back(Beat{tb.rng()(), k == extra - 1});
  return beats;
}

int test_abort_sweep(Testbench &tb) {
  const Options &opt = tb.options();
  const std::string &name = opt.name;
  int d = opt.d;
  int rounds = rounds_for(tb, 0);
  if (rounds < 2 * d + 2) tb.fail("abort sweep needs R >= 2d + 2");
  start(tb, d, rounds, opt.basis);
  if (opt.lsx) {
    tb.wait_idle();
    write_merge_cfg(tb, opt.merge_xx, true);
  }
  PortWatch ports(tb);
  Source source(tb);

  const char *const variants[] = {"ABORT", "ABORT", "EARLY_TLAST", "LATE_TLAST", "BAD_KIND", "ABORT without TLAST"};
  int met_header = 0, met_record = 0, met_due = 0;
  for (int shot = 0; shot < opt.shots; shot++) {
    std::vector<TxPacket> packets = source.experiment();
    int variant = shot % 6;
    // Three cuts in four come after window 0 is ready, so that records are due.
    int earliest = shot % 4 == 0 ? 2 : 2 * d;
    int cut = earliest + int(tb.rng()() % uint64_t(rounds + 1 - earliest));
    for (int round = 0; round < cut; round++) tb.send(packets[round]);
    tb.run_until([&] { return tb.source_idle(); }, "rounds before the aborting packet");

    // Odd shots aim at the record stream of a ready window, even ones at any point of the jobs.
    if (shot % 2 == 1 && cut >= 2 * d) {
      size_t seen = ports.starts().size();
      tb.run_until([&] { return ports.starts().size() > seen || (tb.drained() && !tb.sink_mid_record()); },
                   "a record of the ready window");
      tb.run(tb.rng()() % 12);
    } else {
      tb.run(tb.rng()() % 1500);
    }

    TxPacket stop;
    const Packet &replaced = packets[cut].beats;
    switch (variant) {
      case 2: stop.beats = early_tlast(replaced); break;
      case 3: stop.beats = late_tlast(replaced, tb); break;
      case 4:
        stop.beats = replaced;
        stop.beats[0].data = (stop.beats[0].data & ~uint64_t(0xF)) | (6 + tb.rng()() % 10);
        break;
      case 5:
        stop.beats = make_abort_packet();
        stop.beats = late_tlast(stop.beats, tb);
        break;
      default: stop.beats = make_abort_packet(); break;
    }
    // One shot in four holds the sink over the abort, so that a header waits there.
    bool hold = shot % 4 == 1;
    tb.sink_stall(hold);
    int due = tb.scoreboard().mandatory_outstanding();
    ports.arm_abort();
    tb.send(stop);
    tb.run_until([&] { return ports.stopped(); }, "the aborting packet's TLAST beat");
    if (hold) tb.run(tb.rng()() % 24);
    tb.sink_stall(false);
    met_header += ports.stop_met_header();
    met_record += ports.stop_met_record();
    met_due += due >= 2;
    printf("INFO %s: %s in place of round %d, TLAST beat taken in cycle %llu%s%s\n", name.c_str(), variants[variant],
           cut, (unsigned long long)ports.stop_cycle(), ports.stop_met_header() ? ", a header waiting" : "",
           ports.stop_met_record() ? ", a record in progress" : "");
    tb.drain("ERROR and ABORT records");

    long logical = tb.logical_records();
    source.send_all(source.experiment());
    tb.drain("experiment after the abort");
    int expected = tb.config().two_patches ? 2 : 1;
    if (tb.logical_records() != logical + expected) tb.fail("LOGICAL records missing after the abort");
  }
  printf("INFO %s: aborts meeting a waiting header %d, a record in progress %d, two or more records due %d\n",
         name.c_str(), met_header, met_record, met_due);
  cover(tb, met_header > 0, "abort taken while a record header waits at the sink");
  cover(tb, met_record > 0, "abort taken while a record is in progress");
  cover(tb, met_due > 0, "abort sent while two or more records of the experiment are due");
  tb.check(read(tb, kRegCntAborts) == tb.model_counters().aborts, "CNT_ABORTS differs from the model");
  tb.check(read(tb, kRegCntErrors) == tb.model_counters().errors, "CNT_ERRORS differs from the model");
  return 0;
}

// A packet that has already failed its checks when a soft reset comes, with its TLAST beat held
// back until the soft reset is over. It must end silently, because the soft reset dropped the
// experiment, and no record may start before the next FIRST header.
int test_soft_reset_bad_header(Testbench &tb) {
  const Options &opt = tb.options();
  const std::string &name = opt.name;
  int d = opt.d;
  int rounds = rounds_for(tb, 0);
  if (rounds < 6) tb.fail("soft reset after a bad header needs R >= 6");
  start(tb, d, rounds, opt.basis);
  PortWatch ports(tb);
  Source source(tb);

  const char *const variants[] = {"BAD_KIND", "BAD_ROUND", "LATE_TLAST"};
  for (int shot = 0; shot < 6; shot++) {
    int variant = shot % 3;
    std::vector<TxPacket> packets = source.experiment();
    int cut = 1 + shot;
    for (int round = 0; round < cut; round++) tb.send(packets[round]);
    tb.run_until([&] { return tb.source_idle(); }, "rounds before the failing packet");

    TxPacket bad = packets[cut];
    if (variant == 0) {
      bad.beats[0].data = (bad.beats[0].data & ~uint64_t(0xF)) | (6 + tb.rng()() % 10);
    } else if (variant == 1) {
      bad.beats[0].data ^= uint64_t(cut + 3) << 8;
    } else {
      bad.beats = late_tlast(bad.beats, tb);
    }

    // everything but the TLAST beat, then the soft reset
    tb.source_pause_after_beats(bad.beats.size() - 1);
    tb.send(bad);
    tb.run_until([&] { return tb.source_paused(); }, "the failing packet up to its TLAST beat");
    tb.run(10 + tb.rng()() % 30);
    ports.arm_soft_reset();
    uint64_t access = post_soft_reset(tb);
    while (tb.cycle() <= access) {
      if (tb.cycle() == access) tb.soft_reset_started();
      tb.tick();
    }
    wait_soft_reset(tb);
    tb.run(20 + tb.rng()() % 40);
    tb.source_resume();
    tb.run_until([&] { return tb.source_idle(); }, "the TLAST beat of the failing packet", 4096);
    tb.run(200);
    printf("INFO %s: %s in round %d, TLAST taken %llu cycles after the write\n", name.c_str(), variants[variant], cut,
           (unsigned long long)(ports.last_tlast() - access));

    long logical = tb.logical_records();
    source.send_all(source.experiment());
    tb.drain("experiment after the soft reset");
    if (tb.logical_records() != logical + 1) tb.fail("LOGICAL record missing after the soft reset");
  }
  tb.check(read(tb, kRegCntAborts) == tb.model_counters().aborts, "CNT_ABORTS differs from the model");
  tb.check(read(tb, kRegCntErrors) == tb.model_counters().errors, "CNT_ERRORS differs from the model");
  return 0;
}

}  // namespace

bool run_stop(Testbench &tb, const std::string &test, int &result) {
  if (test == "stop_soft_reset_in_packet") result = test_soft_reset_in_packet(tb);
  else if (test == "stop_abort_records") result = test_records_meet_stop(tb, false, false);
  else if (test == "stop_soft_reset_records") result = test_records_meet_stop(tb, true, false);
  else if (test == "stop_abort_request_waiting") result = test_records_meet_stop(tb, false, true);
  else if (test == "stop_soft_reset_request_waiting") result = test_records_meet_stop(tb, true, true);
  else if (test == "stop_abort_sweep") result = test_abort_sweep(tb);
  else if (test == "stop_soft_reset_bad_header") result = test_soft_reset_bad_header(tb);
  else return false;
  return true;
}

}  // namespace mq
