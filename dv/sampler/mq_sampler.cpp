#include "mq_sampler.h"

namespace mq {

// Lattice

std::vector<Plaquette> plaquettes(int d) {
  std::vector<Plaquette> result;
  auto qubit = [d](int r, int c) { return (r >= 0 && r < d && c >= 0 && c < d) ? r * d + c : -1; };
  for (int i = 0; i <= d; ++i)
    for (int j = 0; j <= d; ++j) {
      const int type = (i + j) % 2 == 0 ? 0 : 1;
      const bool inner = i >= 1 && i <= d - 1 && j >= 1 && j <= d - 1;
      const bool x_edge = type == 0 && (i == 0 || i == d) && j >= 1 && j <= d - 1;
      const bool z_edge = type == 1 && (j == 0 || j == d) && i >= 1 && i <= d - 1;
      if (!(inner || x_edge || z_edge)) continue;
      result.push_back({i, j, type, {qubit(i - 1, j - 1), qubit(i - 1, j), qubit(i, j - 1), qubit(i, j)}});
    }
  return result;
}

std::vector<int> logical_cut(int d, int basis) {
  std::vector<int> cut;
  for (int k = 0; k < d; ++k) cut.push_back(basis == 0 ? k * d : (d - 1) * d + k);
  return cut;
}

// Operator that flips the logical readout and commutes with the basis stabilizers
// (a Z string on row 0 for the X basis, an X string on column 0 for the Z basis)
static std::vector<int> logical_flip(int d, int basis) {
  std::vector<int> flip;
  for (int k = 0; k < d; ++k) flip.push_back(basis == 0 ? k : k * d);
  return flip;
}

// Outcome of plaquette from the data frame: X plaquettes see Z errors and Z plaquettes X errors
static int syndrome(const Plaquette &plaquette, const std::vector<uint8_t> &x_frame,
                    const std::vector<uint8_t> &z_frame) {
  int parity = 0;
  for (int q : plaquette.corner)
    if (q >= 0) parity ^= plaquette.type == 0 ? z_frame[q] : x_frame[q];
  return parity;
}

Shot shot_from_faults(int d, int basis, int rounds, const std::vector<Fault> &faults, int logical) {
  const std::vector<Plaquette> lattice = plaquettes(d);
  std::vector<uint8_t> x_frame(d * d, 0), z_frame(d * d, 0);
  Shot shot;
  shot.true_observable = logical;

  auto apply_data = [&](int round) {
    for (const Fault &fault : faults) {
      if (fault.round != round) continue;
      if (fault.kind == Fault::DataX) x_frame[fault.index] ^= 1;
      if (fault.kind == Fault::DataZ) z_frame[fault.index] ^= 1;
    }
  };

  for (int round = 0; round < rounds; ++round) {
    apply_data(round);
    std::vector<uint8_t> outcome(lattice.size(), 0);
    for (size_t n = 0; n < lattice.size(); ++n) outcome[n] = static_cast<uint8_t>(syndrome(lattice[n], x_frame, z_frame));
    for (const Fault &fault : faults)
      if (fault.kind == Fault::Measure && fault.round == round) outcome[fault.index] ^= 1;
    shot.outcome.push_back(outcome);
    shot.erasure.emplace_back(lattice.size(), 0);
  }

  apply_data(rounds);
  shot.readout.assign(d * d, 0);
  for (int q = 0; q < d * d; ++q) shot.readout[q] = basis == 0 ? z_frame[q] : x_frame[q];
  if (logical)
    for (int q : logical_flip(d, basis)) shot.readout[q] ^= 1;
  for (const Fault &fault : faults)
    if (fault.kind == Fault::Readout) shot.readout[fault.index] ^= 1;
  return shot;
}

// Sampler

Sampler::Sampler(int d, int basis, Noise noise, double p, uint64_t seed)
    : d_(d), basis_(basis), noise_(noise), p_(p), plaquettes_(plaquettes(d)), rng_(seed) {}

void Sampler::set_erasure(double probability) { erasure_ = probability; }

void Sampler::set_erasure_spread(bool spread) { erasure_spread_ = spread; }

void Sampler::set_random_logical(bool random) { random_logical_ = random; }

bool Sampler::coin(double probability) {
  if (probability <= 0.0) return false;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
}

Shot Sampler::sample(int rounds) {
  Shot shot;
  shot.true_observable = random_logical_ ? static_cast<int>(coin(0.5)) : 0;

  // The basis type starts deterministic, the other type from a random reference
  reference_.assign(plaquettes_.size(), 0);
  for (size_t n = 0; n < plaquettes_.size(); ++n)
    if (plaquettes_[n].type != basis_) reference_[n] = static_cast<uint8_t>(coin(0.5));

  if (noise_ == Noise::Circuit)
    sample_circuit(rounds, shot);
  else
    sample_simple(rounds, shot);
  return shot;
}

void Sampler::sample_simple(int rounds, Shot &shot) {
  const int qubits = d_ * d_;
  std::vector<uint8_t> x_frame(qubits, 0), z_frame(qubits, 0);
  const bool phenomenological = noise_ == Noise::Phenomenological;

  for (int round = 0; round < rounds; ++round) {
    if (phenomenological || round == 0)
      for (int q = 0; q < qubits; ++q) {
        x_frame[q] ^= static_cast<uint8_t>(coin(p_));
        z_frame[q] ^= static_cast<uint8_t>(coin(p_));
      }

    std::vector<uint8_t> outcome(plaquettes_.size()), erasure(plaquettes_.size(), 0);
    for (size_t n = 0; n < plaquettes_.size(); ++n) {
      erasure[n] = static_cast<uint8_t>(coin(erasure_));
      if (!erasure[n] || !erasure_spread_) continue;
      for (int q : plaquettes_[n].corner)
        if (q >= 0) {
          x_frame[q] ^= static_cast<uint8_t>(coin(0.5));
          z_frame[q] ^= static_cast<uint8_t>(coin(0.5));
        }
    }
    for (size_t n = 0; n < plaquettes_.size(); ++n) {
      int bit = reference_[n] ^ syndrome(plaquettes_[n], x_frame, z_frame);
      if (phenomenological) bit ^= static_cast<int>(coin(p_));
      if (erasure[n]) bit = static_cast<int>(coin(0.5));
      outcome[n] = static_cast<uint8_t>(bit);
    }
    shot.outcome.push_back(outcome);
    shot.erasure.push_back(erasure);
  }

  shot.readout.assign(qubits, 0);
  for (int q = 0; q < qubits; ++q)
    shot.readout[q] = static_cast<uint8_t>((basis_ == 0 ? z_frame[q] : x_frame[q]) ^ coin(phenomenological ? p_ : 0.0));
  if (shot.true_observable)
    for (int q : logical_flip(d_, basis_)) shot.readout[q] ^= 1;
  randomize_readout(shot);
}

// Circuit

Shot run_circuit(int d, int basis, int rounds, CircuitNoise &noise, const std::vector<uint8_t> &reference,
                 int logical) {
  const std::vector<Plaquette> lattice = plaquettes(d);
  const int qubits = d * d;
  const int ancillas = static_cast<int>(lattice.size());
  std::vector<uint8_t> x_frame(qubits, 0), z_frame(qubits, 0);
  std::vector<uint8_t> ancilla_x(ancillas), ancilla_z(ancillas);
  Shot shot;
  shot.true_observable = logical;

  // Corner order per layer: X ancillas NW, NE, SW, SE and Z ancillas NW, SW, NE, SE
  static const int kOrder[2][4] = {{0, 1, 2, 3}, {0, 2, 1, 3}};

  auto apply = [](int pauli, uint8_t &x, uint8_t &z) {
    x ^= static_cast<uint8_t>(pauli & 1);
    z ^= static_cast<uint8_t>((pauli >> 1) & 1);
  };

  for (int round = 0; round < rounds; ++round) {
    // Ancilla reset with its flip, data noise before the round
    for (int n = 0; n < ancillas; ++n) {
      ancilla_x[n] = 0;
      ancilla_z[n] = 0;
      const uint8_t flip = static_cast<uint8_t>(noise.draw(CircuitNoise::Reset, -1) & 1);
      if (lattice[n].type == 0)
        ancilla_z[n] = flip;
      else
        ancilla_x[n] = flip;
    }
    for (int q = 0; q < qubits; ++q) apply(noise.draw(CircuitNoise::Data, q), x_frame[q], z_frame[q]);

    // Four CNOT layers
    for (int layer = 0; layer < 4; ++layer)
      for (int n = 0; n < ancillas; ++n) {
        const Plaquette &plaquette = lattice[n];
        const int q = plaquette.corner[kOrder[plaquette.type][layer]];
        if (q < 0) continue;
        if (plaquette.type == 0) {
          x_frame[q] ^= ancilla_x[n];
          ancilla_z[n] ^= z_frame[q];
        } else {
          ancilla_x[n] ^= x_frame[q];
          z_frame[q] ^= ancilla_z[n];
        }
        const int pauli = noise.draw(CircuitNoise::Pair, q);
        apply(pauli, x_frame[q], z_frame[q]);
        apply(pauli >> 2, ancilla_x[n], ancilla_z[n]);
      }

    // Measurement with its flip
    std::vector<uint8_t> outcome(ancillas);
    for (int n = 0; n < ancillas; ++n) {
      int bit = reference[n] ^ (lattice[n].type == 0 ? ancilla_z[n] : ancilla_x[n]);
      bit ^= noise.draw(CircuitNoise::Measure, -1) & 1;
      outcome[n] = static_cast<uint8_t>(bit);
    }
    shot.outcome.push_back(outcome);
    shot.erasure.emplace_back(ancillas, 0);
  }

  shot.readout.assign(qubits, 0);
  for (int q = 0; q < qubits; ++q) {
    const int bit = (basis == 0 ? z_frame[q] : x_frame[q]) ^ (noise.draw(CircuitNoise::Readout, q) & 1);
    shot.readout[q] = static_cast<uint8_t>(bit);
  }
  if (logical)
    for (int q : logical_flip(d, basis)) shot.readout[q] ^= 1;
  return shot;
}

namespace {

class RandomNoise : public CircuitNoise {
 public:
  RandomNoise(double p, std::mt19937_64 &rng) : p_(p), rng_(rng) {}
  int draw(Location location, int) override {
    if (p_ <= 0.0 || std::uniform_real_distribution<double>(0.0, 1.0)(rng_) >= p_) return 0;
    if (location == Data) return std::uniform_int_distribution<int>(1, 3)(rng_);
    if (location == Pair) return std::uniform_int_distribution<int>(1, 15)(rng_);
    return 1;
  }

 private:
  double p_;
  std::mt19937_64 &rng_;
};

}  // namespace

void Sampler::sample_circuit(int rounds, Shot &shot) {
  RandomNoise noise(p_, rng_);
  const int logical = shot.true_observable;
  shot = run_circuit(d_, basis_, rounds, noise, reference_, logical);
  for (int round = 0; round < rounds; ++round)
    for (size_t n = 0; n < plaquettes_.size(); ++n)
      if (coin(erasure_)) {
        shot.erasure[round][n] = 1;
        shot.outcome[round][n] = static_cast<uint8_t>(coin(0.5));
      }
  randomize_readout(shot);
}

// The other type's stabilizers leave single readout bits random, so we multiply in a random
// set of them, which keeps every parity the decoder uses.
void Sampler::randomize_readout(Shot &shot) {
  for (const Plaquette &plaquette : plaquettes_) {
    if (plaquette.type == basis_ || !coin(0.5)) continue;
    for (int q : plaquette.corner)
      if (q >= 0) shot.readout[q] ^= 1;
  }
}

}  // namespace mq
