// Edge weights derived from a noise model
#ifndef MQ_WEIGHTS_H
#define MQ_WEIGHTS_H

#include "../model/mq_graph.h"
#include "mq_sampler.h"

namespace mq {

// Flip probability of every edge, same indexing as WeightTable. Entries the noise model
// never excites are 0.
struct EdgeProbabilities {
  double p[2][3][3][32][32];
  EdgeProbabilities();
};

EdgeProbabilities edge_probabilities(int d, int basis, Noise noise, double p);

// 4-bit weights: round(scale * ln((1 - p) / p)) clamped to 0..15. Edges that the noise never
// excites count as twice the largest excited weight, and one scale for the whole table maps
// that value to 15. Excited edges therefore land between 0 and about 8.
WeightTable integer_weights(const EdgeProbabilities &probabilities, int d);
double integer_weight_scale(const EdgeProbabilities &probabilities, int d);

// Real weights ln((1 - p) / p) with the same treatment of never-excited edges, unscaled
FloatWeightTable float_weights(const EdgeProbabilities &probabilities, int d);

}  // namespace mq

#endif
