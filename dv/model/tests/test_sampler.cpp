// Sampler and weight derivation: quiet shots decode to the prepared value, circuit faults
// map onto the graph, and the circuit and erasure modes decode better at d = 5 than at d = 3
#include <set>

#include "../../sampler/mq_weights.h"
#include "mq_check.h"

using namespace mq;

namespace {

double logical_rate(Check &check, int d, int basis, Noise noise, double p, double erasure, int shots, uint64_t seed,
                    bool hide_flags = false) {
  const int rounds = 2 * d;
  Config config;
  config.d = d;
  config.rounds = rounds;
  config.basis = basis;
  config.weights = integer_weights(edge_probabilities(d, basis, noise, p), d);
  Model model(config);
  Sampler sampler(d, basis, noise, p, seed);
  sampler.set_erasure(erasure);
  sampler.set_erasure_spread(true);
  int errors = 0;
  for (int shot_index = 0; shot_index < shots; ++shot_index) {
    Shot shot = sampler.sample(rounds);
    if (hide_flags)
      for (auto &round_flags : shot.erasure) round_flags.assign(round_flags.size(), 0);
    const std::vector<Record> records = run_shot(model, d, shot);
    const Record *logical = find_logical(records);
    if (!logical) {
      check.fail("no LOGICAL record");
      return 1.0;
    }
    if (decode_header((*logical)[0]).outcome != shot.true_observable) ++errors;
  }
  return static_cast<double>(errors) / shots;
}

}  // namespace

int main() {
  Check check("model_sampler");

  // Quiet shots: no flips, and the outcome is the prepared value
  for (Noise noise : {Noise::CodeCapacity, Noise::Phenomenological, Noise::Circuit})
    for (int d : {3, 5})
      for (int basis : {0, 1}) {
        Config config;
        config.d = d;
        config.rounds = 3 * d;
        config.basis = basis;
        Model model(config);
        Sampler sampler(d, basis, noise, 0.0, 5);
        int ones = 0;
        for (int shot_index = 0; shot_index < 20; ++shot_index) {
          const Shot shot = sampler.sample(config.rounds);
          ones += shot.true_observable;
          for (const Record &record : run_shot(model, d, shot)) {
            const RecordHeader header = decode_header(record[0]);
            if (header.kind == kRecordLogical && header.outcome != shot.true_observable)
              check.fail(format("quiet shot d ", d, " basis ", basis, ": wrong outcome"));
            if (header.kind == kRecordFrame)
              for (size_t i = 1; i < record.size(); ++i)
                if (record[i]) check.fail(format("quiet shot d ", d, " basis ", basis, ": flips"));
            if (header.kind != kRecordLogical && header.kind != kRecordFrame) check.fail("quiet shot: bad record");
          }
        }
        if (ones == 0 || ones == 20) check.fail("prepared logical value is not random");
      }

  // The CNOT orders never touch a data qubit twice in one layer
  static const int kOrder[2][4] = {{0, 1, 2, 3}, {0, 2, 1, 3}};
  for (int d : {3, 5, 7, 17}) {
    const std::vector<Plaquette> lattice = plaquettes(d);
    if (static_cast<int>(lattice.size()) != d * d - 1) check.fail(format("d ", d, ": plaquette count"));
    for (int layer = 0; layer < 4; ++layer) {
      std::set<int> used;
      for (const Plaquette &plaquette : lattice) {
        const int q = plaquette.corner[kOrder[plaquette.type][layer]];
        if (q >= 0 && !used.insert(q).second) check.fail(format("d ", d, ": qubit ", q, " twice in layer ", layer));
      }
    }
  }

  // Circuit faults land on the graph: diagonal edges appear on inner qubits only
  {
    const int d = 5;
    const EdgeProbabilities table = edge_probabilities(d, 0, Noise::Circuit, 0.001);
    for (int type = 0; type < 2; ++type) {
      const Geometry geometry(d);
      for (int a = 0; a < d; ++a)
        for (int b = 0; b < d; ++b) {
          if (table.p[type][kClassBulk][kKindSpace][a][b] <= 0.0)
            check.fail(format("circuit: type ", type, " qubit (", a, ", ", b, ") has no bulk space probability"));
          const bool inner = b >= 1 && b <= d - 2;
          const double diag = table.p[type][kClassBulk][kKindDiag][a][b];
          if (!inner && diag > 0.0) check.fail("circuit: diagonal probability on a boundary qubit");
        }
      double diag_total = 0.0;
      for (int a = 0; a < d; ++a)
        for (int b = 0; b < d; ++b) diag_total += table.p[type][kClassBulk][kKindDiag][a][b];
      if (diag_total <= 0.0) check.fail(format("circuit: type ", type, " has no diagonal edges"));
      for (int u = 0; u <= d; ++u)
        for (int s = 0; s < geometry.slots; ++s)
          if (table.p[type][kClassBulk][kKindTime][u][s] <= 0.0) check.fail("circuit: bulk time edge missing");
    }
  }

  // Circuit noise and erasures decode better at d = 5. The erasures also hit the data qubits
  // of the erased ancilla, the case the zero weights of erased space edges stand for.
  struct Mode {
    Noise noise;
    double p;
    double erasure;
    const char *name;
  };
  for (const Mode &mode : {Mode{Noise::Circuit, 0.003, 0.0, "circuit p = 0.3 %"},
                           Mode{Noise::Phenomenological, 0.002, 0.005, "phenomenological p = 0.2 % with 0.5 % erasure"},
                           Mode{Noise::CodeCapacity, 0.03, 0.0, "code capacity p = 3 %"}}) {
    const double small = logical_rate(check, 3, 0, mode.noise, mode.p, mode.erasure, 8000, 71);
    const double large = logical_rate(check, 5, 0, mode.noise, mode.p, mode.erasure, 8000, 72);
    std::printf("%s: d = 3 %.4f, d = 5 %.4f\n", mode.name, small, large);
    if (!(large < small)) check.fail(format(mode.name, ": d = 5 not better than d = 3"));
  }

  // Erasure flags must help
  const double flagged = logical_rate(check, 3, 0, Noise::Phenomenological, 0.002, 0.005, 3000, 81);
  const double hidden = logical_rate(check, 3, 0, Noise::Phenomenological, 0.002, 0.005, 3000, 81, true);
  std::printf("erasure flags at d = 3: used %.4f, hidden %.4f\n", flagged, hidden);
  if (!(flagged < hidden)) check.fail("erasure flags do not help");

  return check.finish();
}
