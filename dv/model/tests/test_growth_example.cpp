// Growth example of the decoder specification (radii 7, 5 and 4) and a detector that stops growing
#include <cstring>

#include "mq_check.h"

using namespace mq;

int main() {
  Check check("model_growth_example");

  // One layer of the X graph at d = 7, closed at the top, so only space edges exist.
  // a = (3, 3), b = (4, 2), c = (5, 1) in (u, v), joined by SW edges; c has its SW boundary.
  const int d = 7;
  const Geometry geometry(d);
  WeightTable weights;
  std::memset(weights.w, 10, sizeof(weights.w));
  weights.w[0][kClassBulk][kKindSpace][3][2] = 2;  // (a, b)
  weights.w[0][kClassBulk][kKindSpace][4][1] = 1;  // (b, c)
  weights.w[0][kClassBulk][kKindSpace][5][0] = 4;  // boundary of c

  Window window;
  window.d = d;
  window.type = 0;
  window.layers = 1;
  window.top_open = false;
  window.events.assign(geometry.per_layer, 0);
  window.erasures.assign(geometry.per_layer, 0);
  const int a = geometry.address(0, 3, geometry.slot(3, 3));
  const int b = geometry.address(0, 4, geometry.slot(4, 2));
  const int c = geometry.address(0, 5, geometry.slot(5, 1));
  window.events[a] = 1;

  const WindowResult result = decode_window(window, weights);
  if (result.radius[a] != 7 || result.radius[b] != 5 || result.radius[c] != 4)
    check.fail(format("radii ", int(result.radius[a]), ", ", int(result.radius[b]), ", ", int(result.radius[c]),
                      " instead of 7, 5, 4"));
  if (result.steps != 7) check.fail(format(result.steps, " steps instead of 7"));
  for (int x = 0; x < geometry.per_layer; ++x)
    if (x != a && x != b && x != c && result.radius[x] != 0) check.fail(format("detector ", x, " grew"));

  // The correction is the path a, b, c and the boundary edge of c
  const std::vector<Edge> expected = {
      {3, 3, geometry.slot(3, 3), kDirSW, false},
      {4, 4, geometry.slot(4, 2), kDirSW, false},
      {5, 5, geometry.slot(5, 1), kDirSW, true},
  };
  std::vector<Edge> named;
  for (const Edge &edge : expected) named.push_back({0, edge.row, edge.slot, edge.dir, edge.boundary});
  if (result.correction != named) check.fail(format(result.correction.size(), " correction edges, not the path"));
  if (result.grown != named) check.fail(format(result.grown.size(), " grown edges instead of 3"));

  // Same example with real weights
  FloatWeightTable float_table;
  for (int cls = 0; cls < 3; ++cls)
    for (int kind = 0; kind < 3; ++kind)
      for (int i = 0; i < 32; ++i)
        for (int j = 0; j < 32; ++j) float_table.w[0][cls][kind][i][j] = weights.w[0][cls][kind][i][j];
  const FloatWindowResult real = decode_window_float(window, float_table);
  if (real.correction != named) check.fail("real-weight correction differs");

  // A detector whose edges are all grown keeps its radius while its cluster grows on
  WeightTable ring;
  std::memset(ring.w, 10, sizeof(ring.w));
  for (int qa = 2; qa <= 3; ++qa)
    for (int qb = 2; qb <= 3; ++qb) ring.w[0][kClassBulk][kKindSpace][qa][qb] = 1;
  const WindowResult frozen = decode_window(window, ring);
  if (frozen.radius[a] != 1) check.fail(format("ringed defect at radius ", int(frozen.radius[a]), " instead of 1"));
  if (frozen.steps < 3) check.fail(format("ringed cluster stopped after ", frozen.steps, " steps"));
  const WindowResult frozen_passes = decode_window_by_passes(window, ring);
  if (frozen_passes.radius != frozen.radius || frozen_passes.grown != frozen.grown)
    check.fail("pass rule differs from unit steps on the ringed defect");

  return check.finish();
}
