// Pauli-frame sampler of the lattice-surgery experiment of the lsx build's two-patch mode
#ifndef MQ_SURGERY_H
#define MQ_SURGERY_H

#include <cstdint>
#include <random>
#include <vector>

#include "../model/mq_graph.h"
#include "mq_sampler.h"

namespace mq {

struct SurgeryShot {
  std::vector<std::vector<uint8_t>> outcome;  // [round][ancilla n of surgery_lattice()]
  std::vector<std::vector<uint8_t>> erasure;
  std::vector<uint8_t> strip;                 // strip readout of the split round, by row
  std::vector<uint8_t> readout;               // final readout of the 2d^2 patch qubits
  int merge_round = -1;
  int split_round = -1;
  int prepared[2] = {0, 0};                   // prepared logical values of A and B
  int true_merged = 0;                        // noiseless XOR of the seam M outcomes of the merge round
  int true_logical[2] = {0, 0};               // noiseless value of each patch's reported outcome
};

// Explicit faults. DataX and DataZ act on a two-patch data index before the given round (R for after
// the last one), Measure flips ancilla n in a round, StripReadout flips strip row index in the split
// round, StripPrep prepares strip row index in the wrong O eigenstate, Readout flips a final readout.
// A DataX or DataZ fault with step 1 to 3 acts after that CNOT layer of its round instead, which only
// circuit noise resolves.
struct SurgeryFault {
  enum Kind { DataX, DataZ, Measure, StripReadout, StripPrep, Readout } kind;
  int round;
  int index;
  int step = 0;
};

class SurgerySampler {
 public:
  SurgerySampler(int d, int basis, int merge_xx, Noise noise, double p, uint64_t seed);

  // merge_round -1 for two patches without a merge
  SurgeryShot sample(int rounds, int merge_round, int split_round);
  // Noiseless circuit with these faults, with random stabilizer outcomes and logical values
  SurgeryShot sample_faults(int rounds, int merge_round, int split_round, const std::vector<SurgeryFault> &faults);

  void set_random_logical(bool random) { random_logical_ = random; }

  // Circuit noise with exactly one fault: the given Pauli (as CircuitNoise::draw numbers it) at the
  // given fault location, counted in circuit order. circuit_locations() gives the number of locations
  // and, per location, how many Paulis it has (1, 3 or 15).
  SurgeryShot sample_circuit_fault(int rounds, int merge_round, int split_round, int location, int pauli);
  std::vector<int> circuit_locations(int rounds, int merge_round, int split_round);
  // Circuit faults drawn in the last shot
  int faults_drawn() const { return faults_drawn_; }

 private:
  SurgeryShot run(int rounds, int merge_round, int split_round, const std::vector<SurgeryFault> &faults,
                  double p);
  bool coin(double probability);

  int d_;
  int basis_;
  int measured_;  // type M
  Noise noise_;
  double p_;
  bool random_logical_ = true;
  int fault_location_ = -1;  // one-fault mode when 0 or more
  int fault_pauli_ = 0;
  int location_ = 0;
  int faults_drawn_ = 0;
  std::vector<int> *census_ = nullptr;
  std::vector<SurgeryPlaquette> lattice_;
  std::mt19937_64 rng_;
};

}  // namespace mq

#endif
