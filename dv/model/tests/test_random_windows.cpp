// Random windows: every correction's boundary equals the defect set
#include <algorithm>
#include <random>

#include "mq_check.h"

using namespace mq;

int main() {
  Check check("model_random_windows");
  std::mt19937_64 rng(20261220);
  auto uniform = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
  auto chance = [&](double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; };

  const int windows = 4000;
  long edges_checked = 0;
  long passes = 0;
  long steps = 0;
  for (int trial = 0; trial < windows; ++trial) {
    const int d = 3 + 2 * uniform(0, 3);
    const Geometry geometry(d);
    Window window;
    window.d = d;
    window.type = uniform(0, 1);
    window.layers = uniform(1, 2 * d);
    window.top_open = chance(0.5);
    window.first = chance(0.3);
    window.final = !window.top_open && chance(0.5);
    const int count = window.layers * geometry.per_layer;
    const double density = std::uniform_real_distribution<double>(0.0, 0.3)(rng);
    const double erased = chance(0.3) ? 0.1 : 0.0;
    for (int x = 0; x < count; ++x) {
      window.events.push_back(static_cast<uint8_t>(chance(density)));
      window.erasures.push_back(static_cast<uint8_t>(chance(erased)));
    }

    // Half of the first windows are the other type's, with an open bottom and a quiet layer 0
    if (window.first && !window.final && trial % 2 == 1) {
      window.bottom_open = true;
      std::fill(window.events.begin(), window.events.begin() + geometry.per_layer, 0);
    }

    WeightTable weights;
    FloatWeightTable real;
    const bool unit = chance(0.2);
    for (int cls = 0; cls < 3; ++cls)
      for (int kind = 0; kind < 3; ++kind)
        for (int i = 0; i <= d; ++i)
          for (int j = 0; j < d; ++j) {
            weights.w[window.type][cls][kind][i][j] = static_cast<uint8_t>(unit ? 1 : uniform(0, 15));
            real.w[window.type][cls][kind][i][j] = unit ? 1.0 : std::uniform_real_distribution<double>(0.0, 8.0)(rng);
          }

    const WindowResult result = decode_window(window, weights);
    const FloatWindowResult real_result = decode_window_float(window, real);
    edges_checked += static_cast<long>(result.correction.size());

    if (edge_boundary(window, result.correction) != window.events)
      check.fail(format("window ", trial, " (d ", d, ", ", window.layers, " layers): boundary differs from defects"));
    if (edge_boundary(window, real_result.correction) != window.events)
      check.fail(format("window ", trial, ": real-weight boundary differs from defects"));

    // The pass rule of the growth engine gives the unit-step result
    const WindowResult by_passes = decode_window_by_passes(window, weights);
    if (by_passes.radius != result.radius || by_passes.grown != result.grown ||
        by_passes.correction != result.correction)
      check.fail(format("window ", trial, ": pass rule differs from unit steps"));
    if (by_passes.steps > result.steps) check.fail(format("window ", trial, ": more passes than steps"));
    passes += by_passes.steps;
    steps += result.steps;

    // Nothing reaches layer 0 under an open bottom
    if (window.bottom_open)
      for (int x = 0; x < geometry.per_layer && x < count; ++x)
        if (result.radius[x] != 0) check.fail(format("window ", trial, ": layer 0 joined a cluster under an open bottom"));

    // Naming an edge from its other end and back gives the canonical name
    for (const Edge &edge : result.grown) {
      if (edge.boundary) continue;
      int fl, fu, fs;
      bool boundary;
      neighbour(window, edge.layer, edge.row, edge.slot, edge.dir, fl, fu, fs, boundary);
      const Edge reverse{fl, fu, fs, edge.dir < 4 ? 3 - edge.dir : (edge.dir == kDirUP ? kDirDN : 15 - edge.dir), false};
      if (!(canonical(window, reverse) == edge) || !(canonical(window, edge) == edge))
        check.fail(format("window ", trial, ": canonical name of an edge"));
    }

    // Corrections run over grown edges only, and radii stay in range
    for (const Edge &edge : result.correction)
      if (!std::binary_search(result.grown.begin(), result.grown.end(), edge))
        check.fail(format("window ", trial, ": correction edge not grown"));
    for (uint8_t radius : result.radius)
      if (radius > kRadiusMax) check.fail(format("window ", trial, ": radius above 15"));
  }

  if (edges_checked == 0) check.fail("no correction edges at all");
  std::printf("%ld unit steps, %ld passes\n", steps, passes);
  return check.finish();
}
