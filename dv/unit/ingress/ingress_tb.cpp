// Ingress and history of the lsx build in two-patch mode. Packets come from the
// model's packet builders and the lattice-surgery sampler, and the expected
// history layers are computed here from surgery_lattice and the event rules of
// the lattice-surgery build.
#include <cstdio>
#include <string>
#include <vector>

#include "Vingress_tb.h"
#include "mq_graph.h"
#include "mq_model.h"
#include "mq_surgery.h"
#include "tb_util.h"

namespace {

constexpr int kVpl = 132;
constexpr int kSlots = 11;
constexpr int kPatchSlots = 5;
constexpr int kErrBadKind = 3;
constexpr int kErrBadRound = 4;
constexpr int kErrNoFirst = 5;
constexpr int kErrBadMerge = 7;

enum Mode { kSplit, kFirstMerged, kMerged, kFirstSplit };

struct Layer {
  std::vector<uint8_t> events = std::vector<uint8_t>(kVpl, 0);
  std::vector<uint8_t> erasures = std::vector<uint8_t>(kVpl, 0);
};

// Expected layers of one experiment, by the rules of the lattice-surgery build
class Expected {
 public:
  Expected(int d, int merge_xx, int basis) : d_(d), basis_(basis), measured_(merge_xx ? 0 : 1) {
    lattice_ = mq::surgery_lattice(d, merge_xx);
    last_.assign(lattice_.size(), 0);
    strip_.assign(d, 0);
  }

  int stride(int type) const { return type == measured_ ? kSlots : kPatchSlots; }
  int measured() const { return measured_; }

  bool live(int type, int u, int s) const {
    if (type == measured_) return u <= d_ && s < d_;
    return u <= 2 * d_ + 1 && s <= (d_ - 3) / 2;
  }

  // Events and erasures of a stabilizer round, and its number of events
  void round(int kind, int round, const mq::Packet& packet, Layer layer[2], int& defects) {
    const std::vector<uint64_t> payload = payload_of(packet);
    Mode mode = merged_ ? kMerged : kSplit;
    if (kind == mq::kPacketMerge) {
      mode = kFirstMerged;
      merged_ = true;
      raw_ = 0;
    } else if (kind == mq::kPacketSplit) {
      mode = kFirstSplit;
      merged_ = false;
      split_seen_ = true;
      const int beat = mq::surgery_stab_beats(d_);
      for (int r = 0; r < d_; ++r) strip_[r] = static_cast<uint8_t>((payload[beat] >> r) & 1);
    }
    layer[0] = Layer();
    layer[1] = Layer();
    defects = 0;
    const bool merged_round = mode == kFirstMerged || mode == kMerged;
    for (size_t n = 0; n < lattice_.size(); ++n) {
      const mq::SurgeryPlaquette& plaquette = lattice_[n];
      if (plaquette.patch == 2 && !merged_round) continue;
      const int outcome = static_cast<int>((payload[(2 * n) / 64] >> ((2 * n) % 64)) & 1);
      const int erased = static_cast<int>((payload[(2 * n + 1) / 64] >> ((2 * n + 1) % 64)) & 1);
      int event;
      if (round == 0) {
        event = plaquette.type == basis_ ? outcome : 0;
      } else if (plaquette.patch == 2 && mode == kFirstMerged) {
        event = 0;
        raw_ ^= outcome;
      } else {
        event = outcome ^ last_[n];
        if (plaquette.seam_o && mode == kFirstSplit)
          for (int q : plaquette.corner)
            if (q >= 2 * d_ * d_) event ^= strip_[q - 2 * d_ * d_];
      }
      last_[n] = static_cast<uint8_t>(outcome);
      const int index = plaquette.u * stride(plaquette.type) + plaquette.s;
      layer[plaquette.type].events[index] = static_cast<uint8_t>(event);
      layer[plaquette.type].erasures[index] = static_cast<uint8_t>(erased);
      defects += event;
    }
  }

  // Final layer of the basis type and the raw parities of A and B
  void final_round(const mq::Packet& packet, Layer& layer, int raw[2], int& defects) {
    const std::vector<uint64_t> payload = payload_of(packet);
    auto readout = [&](int q) { return static_cast<int>((payload[q / 64] >> (q % 64)) & 1); };
    layer = Layer();
    defects = 0;
    for (size_t n = 0; n < lattice_.size(); ++n) {
      const mq::SurgeryPlaquette& plaquette = lattice_[n];
      if (plaquette.type != basis_ || plaquette.patch == 2) continue;
      int parity = last_[n];
      for (int q : plaquette.split_corner)
        if (q >= 0) parity ^= readout(q);
      layer.events[plaquette.u * stride(plaquette.type) + plaquette.s] = static_cast<uint8_t>(parity);
      defects += parity;
    }
    raw[0] = raw[1] = 0;
    for (int r = 0; r < d_; ++r) {
      if (basis_ == measured_) {
        raw[0] ^= readout(mq::surgery_qubit(d_, r, 0));
        raw[1] ^= readout(mq::surgery_qubit(d_, r, d_ + 1));
      }
    }
    if (basis_ != measured_) {
      for (int c = 0; c < d_; ++c) raw[0] ^= readout(mq::surgery_qubit(d_, d_ - 1, c));
      for (int c = d_ + 1; c <= 2 * d_; ++c) raw[1] ^= readout(mq::surgery_qubit(d_, d_ - 1, c));
      if (split_seen_) raw[1] ^= strip_[d_ - 1];
    }
  }

  int merged_raw() const { return raw_; }

 private:
  static std::vector<uint64_t> payload_of(const mq::Packet& packet) {
    std::vector<uint64_t> payload;
    for (size_t i = 1; i < packet.size(); ++i) payload.push_back(packet[i].data);
    payload.push_back(0);
    return payload;
  }

  int d_;
  int basis_;
  int measured_;
  std::vector<mq::SurgeryPlaquette> lattice_;
  std::vector<uint8_t> last_;
  std::vector<uint8_t> strip_;
  bool merged_ = false;
  bool split_seen_ = false;
  int raw_ = 0;
};

struct Pulses {
  int round_done = 0;
  int final_done = 0;
  int aborts = 0;
  int error_code = 0;
  int error_round = 0;
  int raw_parity = 0;
  int rounds = 0;
  int defects = 0;
};

class IngressBench : public Bench<Vingress_tb> {
 public:
  IngressBench(int argc, char** argv)
      : Bench("ingress", argc, argv, 50000000), random_(11) {}

  Vingress_tb& dut() { return top(); }
  std::mt19937_64& random() { return random_; }

  void idle_inputs() {
    dut().s_axis_tvalid = 0;
    dut().s_axis_tlast = 0;
    dut().hrd_valid = 0;
    dut().htg_valid = 0;
    dut().hcm_valid = 0;
    dut().hist_flush = 0;
    dut().soft_reset_req = 0;
  }

  void reset() {
    idle_inputs();
    dut().cfg_two_patches = 1;
    dut().cfg_merge_xx = 1;
    dut().cfg_distance = 3;
    dut().cfg_rounds = 6;
    dut().cfg_basis = 0;
    dut().rst_n = 0;
    step();
    step();
    dut().rst_n = 1;
    step();
  }

  void tick() {
    step();
    if (dut().ing_round_done) ++pulses_.round_done;
    if (dut().ing_final_done) {
      ++pulses_.final_done;
      pulses_.raw_parity = dut().ing_raw_parity;
    }
    if (dut().ing_abort) {
      ++pulses_.aborts;
      pulses_.error_code = dut().ing_error_code;
      pulses_.error_round = dut().ing_error_round;
    }
    if (dut().ev_round) ++pulses_.rounds;
    if (dut().ev_defects) pulses_.defects += dut().ev_defects_count;
  }

  void expect(bool ok, const std::string& what) {
    if (!ok) fail(what + " at cycle " + std::to_string(cycle()));
  }

  Pulses take_pulses() {
    Pulses pulses = pulses_;
    pulses_ = Pulses();
    return pulses;
  }

  void configure(int d, int rounds, int basis, int merge_xx, int two_patches) {
    for (int i = 0; i < 4; ++i) tick();
    dut().cfg_distance = d;
    dut().cfg_rounds = rounds;
    dut().cfg_basis = basis;
    dut().cfg_merge_xx = merge_xx;
    dut().cfg_two_patches = two_patches;
    dut().hist_flush = 1;
    tick();
    dut().hist_flush = 0;
    tick();
    take_pulses();
  }

  // Sends every beat, then waits for the packet's done or abort pulse
  void send(const mq::Packet& packet) {
    for (const mq::Beat& beat : packet) {
      dut().s_axis_tvalid = 1;
      dut().s_axis_tdata = beat.data;
      dut().s_axis_tlast = beat.last;
      for (int wait = 0;; ++wait) {
        const bool fire = dut().s_axis_tready;
        tick();
        if (fire) break;
        if (wait > 20000) {
          fail("beat not taken");
          return;
        }
      }
      dut().s_axis_tvalid = 0;
      dut().s_axis_tlast = 0;
    }
    for (int wait = 0; wait < 5000; ++wait) {
      if (pulses_.round_done + pulses_.final_done + pulses_.aborts > 0) break;
      tick();
    }
    for (int i = 0; i < 3; ++i) tick();
  }

  void read_layer(int type, int layer, Layer& result) {
    dut().hrd_valid = 1;
    dut().hrd_type = type;
    dut().hrd_layer = layer;
    tick();
    dut().hrd_valid = 0;
    for (int wait = 0; !dut().hrd_rvalid; ++wait) {
      tick();
      if (wait > 4) {
        fail("history read without hrd_rvalid");
        return;
      }
    }
    // A layer is wider than the 128 bits of a Word, so we read the words
    for (int bit = 0; bit < kVpl; ++bit) {
      result.events[bit] = static_cast<uint8_t>((dut().hrd_events[bit / 32] >> (bit % 32)) & 1);
      result.erasures[bit] = static_cast<uint8_t>((dut().hrd_erasures[bit / 32] >> (bit % 32)) & 1);
    }
  }

  void toggle(int type, int layer, int row, int slot) {
    while (!dut().htg_ready) tick();
    dut().htg_valid = 1;
    dut().htg_type = type;
    dut().htg_layer = layer;
    dut().htg_row = row;
    dut().htg_slot = slot;
    tick();
    dut().htg_valid = 0;
    for (int i = 0; i < 3; ++i) tick();
  }

  void commit(int type, int layers) {
    dut().hcm_valid = 1;
    dut().hcm_type = type;
    dut().hcm_layers = layers;
    tick();
    dut().hcm_valid = 0;
    tick();
  }

  int layers(int type) { return type == 0 ? top().hist_layers_x : top().hist_layers_z; }

 private:
  Pulses pulses_;
  std::mt19937_64 random_;
};

const char* type_name(int type) { return type == 0 ? "X" : "Z"; }

// Compares the newest layer of a type with the expected one over the live graph
void check_layer(IngressBench& bench, const Expected& expected, int type, const Layer& want,
                 const std::string& where) {
  const int held = bench.layers(type);
  if (held < 1) {
    bench.fail(where + ": no " + type_name(type) + " layer in the history");
    return;
  }
  Layer got;
  bench.read_layer(type, held - 1, got);
  const int stride = expected.stride(type);
  for (int u = 0; u * stride < kVpl; ++u)
    for (int s = 0; s < stride; ++s) {
      if (!expected.live(type, u, s)) continue;
      const int bit = u * stride + s;
      if (got.events[bit] != want.events[bit] || got.erasures[bit] != want.erasures[bit]) {
        bench.fail(where + ": " + type_name(type) + " (u " + std::to_string(u) + ", s " + std::to_string(s) +
                   ") event " + std::to_string(got.events[bit]) + " erasure " + std::to_string(got.erasures[bit]) +
                   ", expected " + std::to_string(want.events[bit]) + " and " + std::to_string(want.erasures[bit]));
        return;
      }
    }
}

// Flips one live detector of the newest layer twice through the toggle port
void check_toggle(IngressBench& bench, const Expected& expected, int type, const std::string& where) {
  const int held = bench.layers(type);
  if (held < 1) return;
  const int d = bench.dut().cfg_distance;
  const int rows = type == expected.measured() ? d + 1 : 2 * d + 2;
  const int slots = type == expected.measured() ? d : (d - 1) / 2;
  const int row = static_cast<int>(bench.random()() % rows);
  const int slot = static_cast<int>(bench.random()() % slots);
  const int bit = row * expected.stride(type) + slot;
  Layer before;
  Layer after;
  bench.read_layer(type, held - 1, before);
  bench.toggle(type, held - 1, row, slot);
  bench.read_layer(type, held - 1, after);
  for (int index = 0; index < kVpl; ++index) {
    const bool flipped = before.events[index] != after.events[index];
    if (flipped != (index == bit) || before.erasures[index] != after.erasures[index]) {
      bench.fail(where + ": toggle of " + type_name(type) + " (u " + std::to_string(row) + ", s " +
                 std::to_string(slot) + ") changed bit " + std::to_string(index));
      return;
    }
  }
  bench.toggle(type, held - 1, row, slot);
}

struct Experiment {
  int d;
  int merge_xx;
  int basis;
  int rounds;
  int merge_round;
  int split_round;
  bool random_strip;
  bool random_outcomes;
  uint64_t seed;
};

void run_experiment(IngressBench& bench, const Experiment& experiment) {
  const int d = experiment.d;
  const std::string name = std::string(experiment.merge_xx ? "XX" : "ZZ") + " d " + std::to_string(d) + " basis " +
                           std::to_string(experiment.basis) + " merge " + std::to_string(experiment.merge_round) +
                           " split " + std::to_string(experiment.split_round);
  mq::SurgerySampler sampler(d, experiment.basis, experiment.merge_xx, mq::Noise::Phenomenological, 0.03,
                             experiment.seed);
  mq::SurgeryShot shot = sampler.sample(experiment.rounds, experiment.merge_round, experiment.split_round);
  std::mt19937_64& random = bench.random();
  if (experiment.random_strip)
    for (uint8_t& bit : shot.strip) bit = static_cast<uint8_t>(random() & 1);
  if (experiment.random_outcomes)
    for (int r = 0; r < experiment.rounds; ++r) {
      for (uint8_t& bit : shot.outcome[r]) bit = static_cast<uint8_t>(random() & 1);
      for (uint8_t& bit : shot.erasure[r]) bit = static_cast<uint8_t>((random() % 5) == 0);
    }

  bench.configure(d, experiment.rounds, experiment.basis, experiment.merge_xx, 1);
  Expected expected(d, experiment.merge_xx, experiment.basis);
  for (int round = 0; round < experiment.rounds && !bench.failed(); ++round) {
    int kind = mq::kPacketBulk;
    if (round == 0) kind = mq::kPacketFirst;
    if (round == experiment.merge_round) kind = mq::kPacketMerge;
    if (round == experiment.split_round) kind = mq::kPacketSplit;
    const mq::Packet packet =
        mq::make_surgery_stab_packet(d, kind, round, shot.outcome[round], shot.erasure[round],
                                     kind == mq::kPacketSplit ? shot.strip : std::vector<uint8_t>());
    Layer want[2];
    int defects = 0;
    expected.round(kind, round, packet, want, defects);
    bench.send(packet);
    const Pulses pulses = bench.take_pulses();
    const std::string where = name + " round " + std::to_string(round);
    bench.expect(pulses.round_done == 1 && pulses.aborts == 0,
                 where + ": no ing_round_done, " + std::to_string(pulses.aborts) + " aborts, error code " +
                     std::to_string(pulses.error_code));
    bench.expect(pulses.rounds == 1, where + ": ev_round not raised once");
    bench.expect(pulses.defects == defects, where + ": " + std::to_string(pulses.defects) + " defects counted, " +
                                                std::to_string(defects) + " expected");
    if (kind == mq::kPacketMerge)
      bench.expect(bench.dut().mc_raw == expected.merged_raw(), where + ": RAW differs from the seam outcomes");
    bench.expect(bench.dut().mc_merged == (round >= experiment.merge_round && experiment.merge_round >= 0 &&
                                           (experiment.split_round < 0 || round < experiment.split_round)),
                 where + ": merge state");
    for (int type = 0; type < 2; ++type) {
      check_layer(bench, expected, type, want[type], where);
      if (round % 3 == 1) check_toggle(bench, expected, type, where);
      // Keep a few layers so that reads cross the ring's wrap
      if (bench.layers(type) > 2 * d) bench.commit(type, 2);
    }
  }

  const mq::Packet final_packet = mq::make_surgery_final_packet(d, experiment.rounds, shot.readout);
  Layer want;
  int raw[2];
  int defects = 0;
  expected.final_round(final_packet, want, raw, defects);
  bench.send(final_packet);
  const Pulses pulses = bench.take_pulses();
  const std::string where = name + " final";
  bench.expect(pulses.final_done == 1 && pulses.aborts == 0, where + ": no ing_final_done");
  bench.expect(pulses.raw_parity == (raw[0] | (raw[1] << 1)),
               where + ": raw parities " + std::to_string(pulses.raw_parity) + ", expected " +
                   std::to_string(raw[0] | (raw[1] << 1)));
  bench.expect(pulses.defects == defects, where + ": defect count");
  check_layer(bench, expected, experiment.basis, want, where);
}

// Header checks. Each case starts an experiment, sends the rounds before the
// header under test, and expects its abort with the error code and round.
void run_header_case(IngressBench& bench, int two_patches, const std::vector<int>& kinds, int code,
                     const std::string& name) {
  const int d = 3;
  const int rounds = 6;
  bench.configure(d, rounds, 0, 1, two_patches);
  std::vector<uint8_t> zeros(2 * d * d + d, 0);
  for (size_t index = 0; index < kinds.size() && !bench.failed(); ++index) {
    const int kind = kinds[index];
    const int round = kind == mq::kPacketFinal ? rounds : static_cast<int>(index);
    mq::Packet packet;
    if (kind == mq::kPacketFinal)
      packet = two_patches ? mq::make_surgery_final_packet(d, round, zeros) : mq::make_final_packet(d, round, zeros);
    else if (two_patches)
      packet = mq::make_surgery_stab_packet(d, kind, round, zeros, zeros, zeros);
    else
      packet = mq::make_stab_packet(d, kind, round, zeros, zeros);
    // One-patch mode still takes the SPLIT packet's strip beat in its length
    bench.send(packet);
    const Pulses pulses = bench.take_pulses();
    const bool last = index + 1 == kinds.size();
    const std::string where = name + ", packet " + std::to_string(index);
    if (!last) {
      bench.expect(pulses.aborts == 0 && pulses.round_done == 1, where + ": refused");
      continue;
    }
    bench.expect(pulses.aborts == 1, where + ": not refused");
    bench.expect(pulses.error_code == code, where + ": error code " + std::to_string(pulses.error_code) +
                                                ", expected " + std::to_string(code));
    bench.expect(pulses.error_round == round, where + ": error round");
  }
  bench.expect(!bench.dut().mc_merged, name + ": merge state left after the abort");
}

}  // namespace

int main(int argc, char** argv) {
  IngressBench bench(argc, argv);
  bench.reset();

  using mq::kPacketBulk;
  using mq::kPacketFinal;
  using mq::kPacketFirst;
  using mq::kPacketMerge;
  using mq::kPacketSplit;

  // XX and ZZ merges at every size, both bases, with merge and split apart
  uint64_t seed = 100;
  for (int d : {3, 5, 7, 11})
    for (int merge_xx : {1, 0})
      for (int basis : {0, 1}) {
        const int rounds = d + 4;
        run_experiment(bench, {d, merge_xx, basis, rounds, 2, rounds - 2, false, d == 5, seed++});
        if (bench.failed()) return bench.finish();
      }

  // Merge and split on consecutive rounds, a random strip readout, no merge at all
  for (int merge_xx : {1, 0}) {
    run_experiment(bench, {5, merge_xx, 1 - merge_xx, 8, 3, 4, true, false, seed++});
    run_experiment(bench, {7, merge_xx, merge_xx, 9, 1, 2, true, true, seed++});
    run_experiment(bench, {11, merge_xx, 1 - merge_xx, 6, 4, 5, true, true, seed++});
    run_experiment(bench, {3, merge_xx, 1 - merge_xx, 7, -1, -1, false, true, seed++});
    run_experiment(bench, {9, merge_xx, 1 - merge_xx, 7, 1, 6, true, false, seed++});
    if (bench.failed()) return bench.finish();
  }

  // Every BAD_MERGE case of the header table, and the checks ahead of it
  run_header_case(bench, 1, {kPacketFirst, kPacketBulk, kPacketBulk, kPacketBulk, kPacketBulk, kPacketMerge},
                  kErrBadMerge, "MERGE at R - 1");
  run_header_case(bench, 1, {kPacketFirst, kPacketMerge, kPacketMerge}, kErrBadMerge, "MERGE while merged");
  run_header_case(bench, 1, {kPacketFirst, kPacketMerge, kPacketSplit, kPacketMerge}, kErrBadMerge,
                  "MERGE after a split");
  run_header_case(bench, 1, {kPacketFirst, kPacketSplit}, kErrBadMerge, "SPLIT while split");
  run_header_case(bench, 1, {kPacketFirst, kPacketMerge, kPacketSplit, kPacketSplit}, kErrBadMerge,
                  "SPLIT after a split");
  run_header_case(bench, 1,
                  {kPacketFirst, kPacketBulk, kPacketBulk, kPacketBulk, kPacketMerge, kPacketBulk, kPacketFinal},
                  kErrBadMerge, "FINAL while merged");
  run_header_case(bench, 1, {kPacketMerge}, kErrNoFirst, "MERGE with no experiment");
  run_header_case(bench, 1, {kPacketFirst, kPacketBulk, kPacketBulk, kPacketBulk, kPacketBulk, kPacketBulk,
                             kPacketMerge},
                  kErrBadRound, "MERGE at R");

  // One-patch mode refuses MERGE and SPLIT with BAD_KIND
  run_header_case(bench, 0, {kPacketFirst, kPacketMerge}, kErrBadKind, "MERGE in one-patch mode");
  run_header_case(bench, 0, {kPacketFirst, kPacketBulk, kPacketSplit}, kErrBadKind, "SPLIT in one-patch mode");
  run_header_case(bench, 0, {kPacketMerge}, kErrBadKind, "MERGE in one-patch mode, no experiment");

  // A merge after the refused headers still works
  run_experiment(bench, {5, 1, 0, 7, 2, 4, true, false, seed++});

  std::printf("INFO ingress: %llu cycles\n", static_cast<unsigned long long>(bench.cycle()));
  return bench.finish();
}
