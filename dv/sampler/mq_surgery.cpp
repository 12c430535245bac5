#include "mq_surgery.h"

namespace mq {

SurgerySampler::SurgerySampler(int d, int basis, int merge_xx, Noise noise, double p, uint64_t seed)
    : d_(d), basis_(basis), measured_(merge_xx ? 0 : 1), noise_(noise), p_(p), lattice_(surgery_lattice(d, merge_xx)),
      rng_(seed) {}

bool SurgerySampler::coin(double probability) {
  if (probability <= 0.0) return false;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
}

SurgeryShot SurgerySampler::sample(int rounds, int merge_round, int split_round) {
  return run(rounds, merge_round, split_round, {}, p_);
}

SurgeryShot SurgerySampler::sample_circuit_fault(int rounds, int merge_round, int split_round, int location,
                                                 int pauli) {
  const Noise noise = noise_;
  noise_ = Noise::Circuit;
  fault_location_ = location;
  fault_pauli_ = pauli;
  location_ = 0;
  const SurgeryShot shot = run(rounds, merge_round, split_round, {}, 0.0);
  fault_location_ = -1;
  noise_ = noise;
  return shot;
}

std::vector<int> SurgerySampler::circuit_locations(int rounds, int merge_round, int split_round) {
  std::vector<int> census;
  census_ = &census;
  sample_circuit_fault(rounds, merge_round, split_round, 1 << 30, 0);
  census_ = nullptr;
  return census;
}

SurgeryShot SurgerySampler::sample_faults(int rounds, int merge_round, int split_round,
                                          const std::vector<SurgeryFault> &faults) {
  return run(rounds, merge_round, split_round, faults, 0.0);
}

// Each frame entry carries two bits: bit 0 is the noiseless frame (preparation and the random outcomes
// of the stabilizer state), bit 1 the noise. Every gate acts on both at once, an outcome is their XOR,
// and the noiseless value of a result is bit 0 alone. The reference outcomes are all 0.
SurgeryShot SurgerySampler::run(int rounds, int merge_round, int split_round, const std::vector<SurgeryFault> &faults,
                                double p) {
  const int d = d_;
  const int strip_base = 2 * d * d;
  const int qubits = strip_base + d;
  const int ancillas = static_cast<int>(lattice_.size());
  const bool circuit = noise_ == Noise::Circuit;
  const bool phenomenological = noise_ == Noise::Phenomenological;
  const int other = 1 - measured_;
  std::vector<uint8_t> x(qubits, 0), z(qubits, 0), ancilla_x(ancillas, 0), ancilla_z(ancillas, 0);

  faults_drawn_ = 0;
  SurgeryShot shot;
  shot.merge_round = merge_round;
  shot.split_round = merge_round >= 0 ? split_round : -1;
  shot.strip.assign(d, 0);
  std::vector<uint8_t> strip_truth(d, 0);

  // Pauli of type t (0 X, 1 Z) on one bit of a data qubit
  auto pauli = [&](int q, int type, uint8_t bit) { (type == 0 ? x : z)[q] ^= bit; };
  // Component that flips a measurement of type t
  auto flipping = [&](int q, int type) { return type == 0 ? z[q] : x[q]; };
  auto depolarize = [&](uint8_t &fx, uint8_t &fz, int draw) {
    fx ^= static_cast<uint8_t>((draw & 1) << 1);
    fz ^= static_cast<uint8_t>(((draw >> 1) & 1) << 1);
  };
  auto fault_here = [&](SurgeryFault::Kind kind, int round, int index, int step = 0) {
    for (const SurgeryFault &fault : faults)
      if (fault.kind == kind && fault.round == round && fault.index == index && fault.step == step) return true;
    return false;
  };
  auto draw = [&](int paulis) {
    if (fault_location_ >= 0) {
      if (census_ != nullptr) census_->push_back(paulis);
      return location_++ == fault_location_ ? fault_pauli_ : 0;
    }
    if (!coin(p)) return 0;
    ++faults_drawn_;
    return std::uniform_int_distribution<int>(1, paulis)(rng_);
  };
  auto strip_live = [&](int round) { return merge_round >= 0 && round >= merge_round && round < split_round; };

  // CNOT orders by role: M NW, NE, SW, SE and O NW, SW, NE, SE
  static const int kOrder[2][4] = {{0, 1, 2, 3}, {0, 2, 1, 3}};

  for (int round = 0; round < rounds; ++round) {
    const bool merged = strip_live(round);

    if (round == 0) {
      // Patches in the basis, with a random stabilizer of each qubit and the prepared logical values
      for (int patch = 0; patch < 2; ++patch) {
        shot.prepared[patch] = random_logical_ ? static_cast<int>(coin(0.5)) : 0;
        const int first = patch == 0 ? 0 : d + 1;
        for (int k = 0; k < d; ++k) {
          // The M logical operator is a column, flipped by a row; the O one is a row, flipped by a column
          const int q = basis_ == measured_ ? surgery_qubit(d, 0, first + k) : surgery_qubit(d, k, first);
          if (shot.prepared[patch]) pauli(q, 1 - basis_, 1);
        }
      }
      for (int q = 0; q < strip_base; ++q) {
        if (coin(0.5)) pauli(q, basis_, 1);
        if (noise_ == Noise::CodeCapacity) {
          x[q] ^= static_cast<uint8_t>(coin(p) << 1);
          z[q] ^= static_cast<uint8_t>(coin(p) << 1);
        }
      }
    }

    if (round == merge_round)
      for (int r = 0; r < d; ++r) {
        const int q = strip_base + r;
        x[q] = z[q] = 0;
        if (coin(0.5)) pauli(q, other, 1);
        if (circuit && draw(1)) pauli(q, measured_, 2);
        if (fault_here(SurgeryFault::StripPrep, round, r)) pauli(q, measured_, 2);
        if (noise_ == Noise::CodeCapacity) {
          x[q] ^= static_cast<uint8_t>(coin(p) << 1);
          z[q] ^= static_cast<uint8_t>(coin(p) << 1);
        }
      }

    if (round == shot.split_round)
      for (int r = 0; r < d; ++r) {
        const uint8_t value = flipping(strip_base + r, other);
        int bit = (value & 1) ^ (value >> 1);
        if (phenomenological) bit ^= static_cast<int>(coin(p));
        if (circuit && draw(1)) bit ^= 1;
        if (fault_here(SurgeryFault::StripReadout, round, r)) bit ^= 1;
        shot.strip[r] = static_cast<uint8_t>(bit);
        strip_truth[r] = static_cast<uint8_t>(value & 1);
      }

    // Data noise before the round
    for (int q = 0; q < qubits; ++q) {
      if (q >= strip_base && !merged) continue;
      if (phenomenological) {
        x[q] ^= static_cast<uint8_t>(coin(p) << 1);
        z[q] ^= static_cast<uint8_t>(coin(p) << 1);
      } else if (circuit) {
        depolarize(x[q], z[q], draw(3));
      }
      if (fault_here(SurgeryFault::DataX, round, q)) x[q] ^= 2;
      if (fault_here(SurgeryFault::DataZ, round, q)) z[q] ^= 2;
    }

    std::vector<uint8_t> outcome(ancillas, 0);
    std::vector<uint8_t> truth(ancillas, 0);
    auto present = [&](int n) { return lattice_[n].patch != 2 || merged; };
    auto corners = [&](int n) { return merged ? lattice_[n].corner : lattice_[n].split_corner; };

    if (circuit) {
      for (int n = 0; n < ancillas; ++n) {
        if (!present(n)) continue;
        const int type = lattice_[n].type;
        ancilla_x[n] = ancilla_z[n] = 0;
        if (coin(0.5)) (type == 0 ? ancilla_x : ancilla_z)[n] ^= 1;
        if (draw(1)) (type == 0 ? ancilla_z : ancilla_x)[n] ^= 2;
      }
      for (int layer = 0; layer < 4; ++layer) {
        for (int n = 0; n < ancillas; ++n) {
          if (!present(n)) continue;
          const SurgeryPlaquette &plaquette = lattice_[n];
          const int q = corners(n)[kOrder[plaquette.measured ? 0 : 1][layer]];
          if (q < 0) continue;
          if (plaquette.type == 0) {
            x[q] ^= ancilla_x[n];
            ancilla_z[n] ^= z[q];
          } else {
            ancilla_x[n] ^= x[q];
            z[q] ^= ancilla_z[n];
          }
          const int pair = draw(15);
          depolarize(x[q], z[q], pair);
          depolarize(ancilla_x[n], ancilla_z[n], pair >> 2);
        }

        // Data faults between CNOT layers
        for (int q = 0; q < qubits; ++q) {
          if (fault_here(SurgeryFault::DataX, round, q, layer + 1)) x[q] ^= 2;
          if (fault_here(SurgeryFault::DataZ, round, q, layer + 1)) z[q] ^= 2;
        }
      }
      for (int n = 0; n < ancillas; ++n) {
        if (!present(n)) continue;
        const uint8_t value = lattice_[n].type == 0 ? ancilla_z[n] : ancilla_x[n];
        outcome[n] = static_cast<uint8_t>((value & 1) ^ (value >> 1) ^ (draw(1) ? 1 : 0));
        truth[n] = static_cast<uint8_t>(value & 1);
      }
    } else {
      for (int n = 0; n < ancillas; ++n) {
        if (!present(n)) continue;
        uint8_t value = 0;
        for (int k = 0; k < 4; ++k) {
          const int q = corners(n)[k];
          if (q >= 0) value ^= flipping(q, lattice_[n].type);
        }
        outcome[n] = static_cast<uint8_t>((value & 1) ^ (value >> 1) ^ (phenomenological && coin(p) ? 1 : 0));
        truth[n] = static_cast<uint8_t>(value & 1);
      }
      // The measurement leaves the state in an eigenstate of each plaquette, so a random plaquette
      // operator is a noiseless stabilizer that randomizes every later result it does not commute with
      for (int n = 0; n < ancillas; ++n) {
        if (!present(n) || !coin(0.5)) continue;
        for (int k = 0; k < 4; ++k)
          if (corners(n)[k] >= 0) pauli(corners(n)[k], lattice_[n].type, 1);
      }
    }

    for (int n = 0; n < ancillas; ++n)
      if (fault_here(SurgeryFault::Measure, round, n)) outcome[n] ^= 1;
    if (round == merge_round)
      for (int n = 0; n < ancillas; ++n)
        if (lattice_[n].patch == 2) shot.true_merged ^= truth[n];
    shot.outcome.push_back(outcome);
    shot.erasure.emplace_back(ancillas, 0);
  }

  // Final readout of both patches in the basis
  for (int q = 0; q < strip_base; ++q) {
    if (fault_here(SurgeryFault::DataX, rounds, q)) x[q] ^= 2;
    if (fault_here(SurgeryFault::DataZ, rounds, q)) z[q] ^= 2;
  }
  shot.readout.assign(strip_base, 0);
  std::vector<uint8_t> readout_truth(strip_base, 0);
  for (int q = 0; q < strip_base; ++q) {
    const uint8_t value = flipping(q, basis_);
    int bit = (value & 1) ^ (value >> 1);
    if (phenomenological) bit ^= static_cast<int>(coin(p));
    if (circuit && draw(1)) bit ^= 1;
    if (fault_here(SurgeryFault::Readout, rounds, q)) bit ^= 1;
    shot.readout[q] = static_cast<uint8_t>(bit);
    readout_truth[q] = static_cast<uint8_t>(value & 1);
  }

  // Noiseless value of each patch's cut, with the strip qubit of row d - 1 for B when O crossed it
  for (int patch = 0; patch < 2; ++patch) {
    const int first = patch == 0 ? 0 : d + 1;
    int parity = 0;
    for (int k = 0; k < d; ++k)
      parity ^= readout_truth[basis_ == measured_ ? surgery_qubit(d, k, first) : surgery_qubit(d, d - 1, first + k)];
    if (patch == 1 && basis_ != measured_ && shot.split_round >= 0) parity ^= strip_truth[d - 1];
    shot.true_logical[patch] = parity;
  }
  return shot;
}

}  // namespace mq
