// Phenomenological noise at p = 1 %: the logical error rate falls from d = 3 to d = 5
#include "../../sampler/mq_weights.h"
#include "mq_check.h"

using namespace mq;

namespace {

struct Rate {
  int shots = 0;
  int errors = 0;
  double value() const { return shots ? static_cast<double>(errors) / shots : 1.0; }
};

Rate measure(Check &check, int d, int basis, bool real_weights, int shots, uint64_t seed) {
  const int rounds = 10;
  const double p = 0.01;
  Config config;
  config.d = d;
  config.rounds = rounds;
  config.basis = basis;
  const EdgeProbabilities probabilities = edge_probabilities(d, basis, Noise::Phenomenological, p);
  config.weights = integer_weights(probabilities, d);
  Model model(config);
  if (real_weights) model.use_float_weights(float_weights(probabilities, d));

  Sampler sampler(d, basis, Noise::Phenomenological, p, seed);
  Rate rate;
  for (int shot_index = 0; shot_index < shots; ++shot_index) {
    const Shot shot = sampler.sample(rounds);
    const std::vector<Record> records = run_shot(model, d, shot);
    const Record *logical = find_logical(records);
    if (!logical) {
      check.fail(format("d ", d, " shot ", shot_index, ": no LOGICAL record"));
      continue;
    }
    ++rate.shots;
    if (decode_header((*logical)[0]).outcome != shot.true_observable) ++rate.errors;
  }
  return rate;
}

}  // namespace

int main() {
  Check check("model_logical_rate");
  const int shots = 4000;

  for (int basis : {0, 1}) {
    const Rate small = measure(check, 3, basis, false, shots, 11 + basis);
    const Rate large = measure(check, 5, basis, false, shots, 23 + basis);
    std::printf("basis %d integer weights: d = 3 %.4f, d = 5 %.4f\n", basis, small.value(), large.value());
    if (!(large.value() < small.value()))
      check.fail(format("basis ", basis, ": d = 5 rate ", large.value(), " not below d = 3 rate ", small.value()));
  }

  // Real weights for comparison, same seeds
  const Rate small = measure(check, 3, 0, true, shots, 11);
  const Rate large = measure(check, 5, 0, true, shots, 23);
  std::printf("basis 0 real weights: d = 3 %.4f, d = 5 %.4f\n", small.value(), large.value());
  if (!(large.value() < small.value())) check.fail("real weights: d = 5 rate not below d = 3 rate");

  return check.finish();
}
