// Every single circuit fault of the two-patch experiment: no outcome may change, and neither may the
// merged parity once the merge lasts three rounds or more
#include <algorithm>
#include <cstdlib>

#include "mq_check.h"

using namespace mq;

namespace {

struct Outcome {
  int merged = -1;
  int logical[2] = {-1, -1};
  bool other = false;  // any record besides FRAME, MERGED and LOGICAL
};

Outcome run(Model &model, int d, const SurgeryShot &shot) {
  for (const Packet &packet : surgery_packets(d, shot)) model.push(packet);
  Outcome outcome;
  int logicals = 0;
  for (const Record &record : model.take_records()) {
    const RecordHeader header = decode_header(record[0]);
    if (header.kind == kRecordMerged)
      outcome.merged = header.outcome;
    else if (header.kind == kRecordLogical && logicals < 2)
      outcome.logical[logicals++] = header.outcome;
    else if (header.kind != kRecordFrame)
      outcome.other = true;
  }
  return outcome;
}

Config surgery_config(int d, int basis, int merge_xx, int rounds) {
  Config cfg;
  cfg.d = d;
  cfg.basis = basis;
  cfg.rounds = rounds;
  cfg.two_patches = true;
  cfg.merge_xx = merge_xx;
  return cfg;
}

// After a merge in the basis of O only the sum of the two outcomes is decided
bool outcomes_match(const Config &cfg, const Outcome &outcome, const SurgeryShot &shot) {
  if (cfg.basis != (cfg.merge_xx ? 0 : 1))
    return (outcome.logical[0] ^ outcome.logical[1]) == (shot.true_logical[0] ^ shot.true_logical[1]);
  return outcome.logical[0] == shot.true_logical[0] && outcome.logical[1] == shot.true_logical[1];
}

void every_fault(Check &check, int d, int stride) {
  for (int merge_xx = 0; merge_xx < 2; ++merge_xx)
    for (int basis = 0; basis < 2; ++basis)
      for (int length = 1; length <= 4; ++length) {
        // The merge starts just below a commit line, as in the d = 3 review case
        const int merge = d - 1, split = merge + length, rounds = split + d;
        const Config cfg = surgery_config(d, basis, merge_xx, rounds);
        Model model(cfg);
        SurgerySampler sampler(d, basis, merge_xx, Noise::Circuit, 0.0, 60 + d + merge_xx);
        const std::vector<int> locations = sampler.circuit_locations(rounds, merge, split);
        // In the basis of O the merged parity starts random. A fault in round 0 can change that random value
        // without an event, and the sampler's truth does not follow it, so those faults are not judged there.
        const bool measured_basis = basis == (merge_xx ? 0 : 1);
        const size_t first_round_locations = sampler.circuit_locations(1, merge, split).size() - 2 * d * d;
        int shots = 0, merged_wrong = 0, outcome_wrong = 0, unjudged = 0;
        for (size_t location = 0; location < locations.size(); location += stride)
          for (int pauli = 1; pauli <= locations[location]; ++pauli) {
            const SurgeryShot shot =
                sampler.sample_circuit_fault(rounds, merge, split, static_cast<int>(location), pauli);
            const Outcome outcome = run(model, d, shot);
            ++shots;
            const std::string label = format("d ", d, merge_xx ? " XX" : " ZZ", " basis ", basis, " merge ", merge,
                                             " split ", split, " location ", location, " Pauli ", pauli);
            if (outcome.other || outcome.merged < 0 || outcome.logical[1] < 0)
              check.fail(format(label, ": records missing or unexpected"));
            if (!outcomes_match(cfg, outcome, shot)) {
              ++outcome_wrong;
              check.fail(format(label, ": logical outcome ", outcome.logical[0], outcome.logical[1], " truth ",
                                shot.true_logical[0], shot.true_logical[1]));
            }
            if (!measured_basis && location < first_round_locations) {
              ++unjudged;
            } else if (outcome.merged != shot.true_merged) {
              ++merged_wrong;
              if (length >= 3) check.fail(format(label, ": merged parity ", outcome.merged, " truth ", shot.true_merged));
            }
          }
        std::printf("d %d %s merge, basis %s, t_s - t_m = %d: %d shots, outcome wrong %d, merged parity wrong %d%s, "
                    "%d round-0 shots not judged\n", d, merge_xx ? "XX" : "ZZ", basis ? "Z" : "X", length, shots,
                    outcome_wrong, merged_wrong, length < 3 ? " (allowed below 3 rounds)" : "", unjudged);
      }
}

// Boundary edges of one detector over all ten directions
int boundary_edges(const Window &window, int l, int u, int s) {
  int count = 0;
  for (int dir = 0; dir < kDirections; ++dir) {
    int fl, fu, fs;
    bool boundary;
    if (neighbour(window, l, u, s, dir, fl, fu, fs, boundary) && boundary) ++count;
  }
  return count;
}

// Every merge position in a short experiment, every window: at most five boundary edges per detector,
// and at most four on a seam detector
void boundary_count(Check &check) {
  int most = 0, most_seam = 0, windows = 0;
  for (int d : {3, 5}) {
    const int rounds = 2 * d + 3;
    for (int merge_xx = 0; merge_xx < 2; ++merge_xx)
      for (int basis = 0; basis < 2; ++basis)
        for (int merge = 1; merge < rounds - 1; ++merge)
          for (int split = merge + 1; split <= rounds - 1; ++split) {
            const Config cfg = surgery_config(d, basis, merge_xx, rounds);
            Model model(cfg);
            model.trace_jobs(true);
            SurgerySampler sampler(d, basis, merge_xx, Noise::Phenomenological, 0.0, 1);
            run(model, d, sampler.sample(rounds, merge, split));
            for (const JobTrace &job : model.take_jobs()) {
              const Geometry geometry = window_geometry(job.window);
              ++windows;
              for (int l = 0; l < job.window.layers; ++l)
                for (int u = 0; u < geometry.rows; ++u)
                  for (int s = 0; s < geometry.slots; ++s) {
                    const int count = boundary_edges(job.window, l, u, s);
                    const bool seam = s == geometry.seam_slot();
                    most = std::max(most, count);
                    if (seam) most_seam = std::max(most_seam, count);
                    if (count > (seam ? 4 : 5))
                      check.fail(format("d ", d, " merge ", merge, " split ", split, " type ", job.type,
                                        " window ", job.first_round, ": ", count, " boundary edges at (", l, ", ", u,
                                        ", ", s, ")"));
                  }
            }
          }
  }
  std::printf("boundary edges: at most %d per detector and %d per seam detector over %d windows\n", most, most_seam,
              windows);
}

}  // namespace

int main(int argc, char **argv) {
  Check check("model_surgery_faults");
  if (argc > 2) check.set_verbose(true);
  // Every fault location at d = 3; at d = 5 every stride-th location, 1 for all
  const int stride = argc > 1 ? std::atoi(argv[1]) : 7;
  boundary_count(check);
  every_fault(check, 3, 1);
  every_fault(check, 5, std::max(stride, 1));
  return check.finish();
}
