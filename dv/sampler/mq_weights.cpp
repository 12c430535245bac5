#include "mq_weights.h"

#include <algorithm>
#include <cmath>
#include <cstring>

namespace mq {

EdgeProbabilities::EdgeProbabilities() { std::memset(p, 0, sizeof(p)); }

namespace {

// Live index range of one kind
int first_range(int d, int kind) { return kind == kKindTime ? d + 1 : d; }
int second_range(int d, int kind) { return kind == kKindTime ? (d - 1) / 2 : d; }

// Two independent flips on one edge
double combine(double a, double b) { return a + b - 2.0 * a * b; }

void fill(EdgeProbabilities &table, int type, int cls, int kind, int d, double p) {
  for (int i = 0; i < first_range(d, kind); ++i)
    for (int j = 0; j < second_range(d, kind); ++j) table.p[type][cls][kind][i][j] = p;
}

// Calls draw() in circuit order and applies one Pauli at one location
class SingleFault : public CircuitNoise {
 public:
  SingleFault(int target, int pauli) : target_(target), pauli_(pauli) {}
  int draw(Location location, int data_qubit) override {
    if (target_ < 0) {
      locations.push_back(location);
      qubits.push_back(data_qubit);
    }
    return index_++ == target_ ? pauli_ : 0;
  }
  std::vector<Location> locations;
  std::vector<int> qubits;

 private:
  int target_;
  int pauli_;
  int index_ = 0;
};

// Edge probabilities from every single fault of the circuit, read from a short experiment.
// Class FIRST is taken from layer 0, BULK from layer 2 and FINAL from layer 4. Faults that no
// single edge explains are left out, which drops the weight-two hook errors (two detectors two
// rows apart in consecutive layers, a chain of two edges in the graph).
void circuit_probabilities(EdgeProbabilities &table, int d, int basis, double p) {
  const int rounds = 4;
  const Geometry geometry(d);
  const std::vector<uint8_t> reference(geometry.ancillas(), 0);

  SingleFault census(-1, 0);
  run_circuit(d, basis, rounds, census, reference, 0);
  const int location_count = static_cast<int>(census.locations.size());

  std::vector<int> ancilla_type(geometry.ancillas()), ancilla_detector(geometry.ancillas());
  for (int n = 0; n < geometry.ancillas(); ++n) {
    int type, u, s;
    geometry.ancilla(n, type, u, s);
    ancilla_type[n] = type;
    ancilla_detector[n] = u * geometry.slots + s;
  }

  for (int location = 0; location < location_count; ++location) {
    const CircuitNoise::Location kind = census.locations[location];
    const int paulis = kind == CircuitNoise::Data ? 3 : kind == CircuitNoise::Pair ? 15 : 1;
    const double probability = p / paulis;
    const int fault_qubit = census.qubits[location];

    for (int pauli = 1; pauli <= paulis; ++pauli) {
      SingleFault fault(location, pauli);
      const Shot shot = run_circuit(d, basis, rounds, fault, reference, 0);

      for (int type = 0; type < 2; ++type) {
        // Detection events of this type, as the ingress forms them
        Window window;
        window.d = d;
        window.type = type;
        window.layers = type == basis ? rounds + 1 : rounds;
        window.top_open = type != basis;
        window.first = true;
        window.final = type == basis;
        window.events.assign(window.layers * geometry.per_layer, 0);
        for (int round = 0; round < rounds; ++round)
          for (int n = 0; n < geometry.ancillas(); ++n) {
            if (ancilla_type[n] != type) continue;
            int event = round == 0 ? (type == basis ? shot.outcome[0][n] : 0)
                                   : shot.outcome[round][n] ^ shot.outcome[round - 1][n];
            window.events[round * geometry.per_layer + ancilla_detector[n]] = static_cast<uint8_t>(event);
          }
        if (type == basis)
          for (int n = 0; n < geometry.ancillas(); ++n) {
            if (ancilla_type[n] != type) continue;
            int u = ancilla_detector[n] / geometry.slots, s = ancilla_detector[n] % geometry.slots;
            int parity = shot.outcome[rounds - 1][n];
            for (int dir = kDirNW; dir <= kDirSE; ++dir) {
              int a, b;
              if (geometry.data_qubit(u, s, dir, a, b)) parity ^= shot.readout[geometry.raster(type, a, b)];
            }
            window.events[rounds * geometry.per_layer + ancilla_detector[n]] = static_cast<uint8_t>(parity);
          }

        std::vector<int> flipped;
        for (int x = 0; x < static_cast<int>(window.events.size()); ++x)
          if (window.events[x]) flipped.push_back(x);
        if (flipped.empty() || flipped.size() > 2) continue;

        // The upper end names the edge
        const int upper = flipped.back();
        const int l = upper / geometry.per_layer;
        const int u = (upper % geometry.per_layer) / geometry.slots;
        const int s = upper % geometry.slots;
        const int cls = l == 0 ? kClassFirst : l == 2 ? kClassBulk : l == rounds ? kClassFinal : -1;
        if (cls < 0 || (cls == kClassFinal && type != basis)) continue;

        for (int dir = 0; dir < kDirections; ++dir) {
          int fl, fu, fs;
          bool boundary;
          if (!neighbour(window, l, u, s, dir, fl, fu, fs, boundary)) continue;
          if (dir == kDirUP || dir >= kDirUSW) continue;
          int a = 0, b = 0, edge_kind;
          if (flipped.size() == 1) {
            if (!boundary || dir > kDirSE) continue;
            geometry.data_qubit(u, s, dir, a, b);
            if (geometry.raster(type, a, b) != fault_qubit) continue;
            edge_kind = kKindSpace;
          } else {
            if (boundary || geometry.address(fl, fu, fs) != flipped.front()) continue;
            edge_kind = dir <= kDirSE ? kKindSpace : dir == kDirDN ? kKindTime : kKindDiag;
            if (edge_kind == kKindTime) {
              a = u;
              b = s;
            } else {
              geometry.data_qubit(u, s, dir, a, b);
            }
          }
          double &entry = table.p[type][cls][edge_kind][a][b];
          entry = combine(entry, probability);
          break;
        }
      }
    }
  }
}

// Raw weights with never-excited entries at twice the largest excited weight
template <typename Apply>
void raw_weights(const EdgeProbabilities &probabilities, int d, Apply apply) {
  double largest = 0.0;
  for (int type = 0; type < 2; ++type)
    for (int cls = 0; cls < 3; ++cls)
      for (int kind = 0; kind < 3; ++kind)
        for (int i = 0; i < first_range(d, kind); ++i)
          for (int j = 0; j < second_range(d, kind); ++j) {
            const double p = probabilities.p[type][cls][kind][i][j];
            if (p > 0.0) largest = std::max(largest, std::log((1.0 - p) / p));
          }
  const double never = largest > 0.0 ? 2.0 * largest : 1.0;

  for (int type = 0; type < 2; ++type)
    for (int cls = 0; cls < 3; ++cls)
      for (int kind = 0; kind < 3; ++kind)
        for (int i = 0; i < first_range(d, kind); ++i)
          for (int j = 0; j < second_range(d, kind); ++j) {
            const double p = probabilities.p[type][cls][kind][i][j];
            const double raw = p > 0.0 ? std::max(0.0, std::log((1.0 - p) / p)) : never;
            apply(type, cls, kind, i, j, raw, never);
          }
}

}  // namespace

EdgeProbabilities edge_probabilities(int d, int basis, Noise noise, double p) {
  EdgeProbabilities table;
  const int other = 1 - basis;
  switch (noise) {
    case Noise::CodeCapacity:
      fill(table, basis, kClassFirst, kKindSpace, d, p);
      break;
    case Noise::Phenomenological:
      // The other type cannot see data errors before its first round
      fill(table, basis, kClassFirst, kKindSpace, d, p);
      for (int type : {basis, other}) {
        fill(table, type, kClassFirst, kKindTime, d, p);
        fill(table, type, kClassBulk, kKindSpace, d, p);
        fill(table, type, kClassBulk, kKindTime, d, p);
        fill(table, type, kClassFinal, kKindSpace, d, p);
        fill(table, type, kClassFinal, kKindTime, d, p);
      }
      break;
    case Noise::Circuit:
      circuit_probabilities(table, d, basis, p);
      break;
  }
  return table;
}

// The scale maps the never-excited weight (twice the largest excited one) to 15, so the
// most expensive real edge lands near 8 and the table keeps its order with some headroom.
double integer_weight_scale(const EdgeProbabilities &probabilities, int d) {
  double scale = 1.0;
  raw_weights(probabilities, d, [&](int, int, int, int, int, double, double never) { scale = kRadiusMax / never; });
  return scale;
}

WeightTable integer_weights(const EdgeProbabilities &probabilities, int d) {
  WeightTable table;
  const double scale = integer_weight_scale(probabilities, d);
  raw_weights(probabilities, d, [&](int type, int cls, int kind, int i, int j, double raw, double) {
    const long weight = std::lround(scale * raw);
    table.w[type][cls][kind][i][j] = static_cast<uint8_t>(std::min<long>(std::max<long>(weight, 0), kRadiusMax));
  });
  return table;
}

FloatWeightTable float_weights(const EdgeProbabilities &probabilities, int d) {
  FloatWeightTable table;
  raw_weights(probabilities, d, [&](int type, int cls, int kind, int i, int j, double raw, double) {
    table.w[type][cls][kind][i][j] = raw;
  });
  return table;
}

}  // namespace mq
