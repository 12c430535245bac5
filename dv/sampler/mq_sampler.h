// Pauli-frame sampler of the rotated surface code memory experiment
#ifndef MQ_SAMPLER_H
#define MQ_SAMPLER_H

#include <cstdint>
#include <random>
#include <vector>

namespace mq {

enum class Noise { CodeCapacity, Phenomenological, Circuit };

struct Shot {
  std::vector<std::vector<uint8_t>> outcome;  // [round][ancilla n] raw measurement outcomes
  std::vector<std::vector<uint8_t>> erasure;  // [round][ancilla n]
  std::vector<uint8_t> readout;               // [data qubit q] final readout in the basis
  int true_observable;                        // prepared logical value, drawn per shot
};

// Plaquette n of the controller order, in global coordinates
struct Plaquette {
  int i, j;
  int type;                 // 0 X, 1 Z
  int corner[4];            // data qubit q of NW, NE, SW, SE, or -1
};
std::vector<Plaquette> plaquettes(int d);

// Data qubits of the logical cut of a basis (column 0 for X, row d - 1 for Z)
std::vector<int> logical_cut(int d, int basis);

// Explicit faults for deterministic shots (unit tests)
struct Fault {
  enum Kind { DataX, DataZ, Measure, Readout } kind;
  int round;   // data faults act before this round, R for after the last round
  int index;   // data qubit q or ancilla n
};
Shot shot_from_faults(int d, int basis, int rounds, const std::vector<Fault> &faults, int logical = 0);

// Fault locations of the circuit. draw() returns the Pauli applied there: bit 0 X and bit 1 Z of
// the first qubit, bits 2 and 3 of the second, or a single flip bit for Reset, Measure and Readout.
class CircuitNoise {
 public:
  enum Location { Reset, Data, Pair, Measure, Readout };
  virtual ~CircuitNoise() = default;
  virtual int draw(Location location, int data_qubit) = 0;
};

// Noisy memory circuit with the CNOT orders of the decoder (X ancillas NW, NE, SW, SE and
// Z ancillas NW, SW, NE, SE). Outcomes are XORed with reference (per ancilla n).
Shot run_circuit(int d, int basis, int rounds, CircuitNoise &noise, const std::vector<uint8_t> &reference,
                 int logical);

class Sampler {
 public:
  Sampler(int d, int basis, Noise noise, double p, uint64_t seed);

  Shot sample(int rounds);

  // Probability that an ancilla is flagged as erased in a round (its outcome is then random)
  void set_erasure(double probability);
  // Code-capacity and phenomenological modes: an erased ancilla also gives each of its data
  // qubits a random Pauli before that round, the case for which erased space edges are free
  void set_erasure_spread(bool spread);
  // Draw the prepared logical value at random (default) or keep it 0
  void set_random_logical(bool random);

 private:
  void sample_simple(int rounds, Shot &shot);
  void sample_circuit(int rounds, Shot &shot);
  bool coin(double probability);
  void randomize_readout(Shot &shot);

  int d_;
  int basis_;
  Noise noise_;
  double p_;
  double erasure_ = 0.0;
  bool erasure_spread_ = false;
  bool random_logical_ = true;
  std::vector<Plaquette> plaquettes_;
  std::vector<uint8_t> reference_;  // per ancilla, persistent through the rounds
  std::mt19937_64 rng_;
};

}  // namespace mq

#endif
