// Merged parity at d = 7 under single circuit faults, with RAW, CORR and the carried toggles of the measured
// type recomputed from the commit rules of the specification
#include <algorithm>
#include <cstdlib>

#include "mq_check.h"

using namespace mq;

namespace {

struct Result {
  RecordHeader merged{};
  int merged_records = 0;
  int logical[2] = {-1, -1};
  std::vector<Record> frames;  // FRAME records of the measured type
  bool other = false;
};

Result run(Model &model, int d, const SurgeryShot &shot, int measured) {
  for (const Packet &packet : surgery_packets(d, shot)) model.push(packet);
  Result result;
  int logicals = 0;
  for (const Record &record : model.take_records()) {
    const RecordHeader header = decode_header(record[0]);
    if (header.kind == kRecordMerged) {
      result.merged = header;
      ++result.merged_records;
    } else if (header.kind == kRecordLogical && logicals < 2) {
      result.logical[logicals++] = header.outcome;
    } else if (header.kind == kRecordFrame) {
      if (header.type == measured) result.frames.push_back(record);
    } else {
      result.other = true;
    }
  }
  return result;
}

// Seam M plaquette in the M frame, which is the global frame
bool seam_plaquette(int d, int u, int v) { return u >= 0 && u <= d && v == (u % 2 == 0 ? d + 1 : d); }

// Merge-boundary edge by the rule of the specification: a boundary edge whose far plaquette is a seam M
// plaquette in layer t_m
bool merge_boundary(const Geometry &geometry, int d, int lo, int merge, const Edge &edge) {
  if (!edge.boundary) return false;
  const int layer = lo + edge.layer;
  const int u = edge.row;
  const int v = geometry.column(u, edge.slot);
  switch (edge.dir) {
    case kDirNW: return layer == merge && seam_plaquette(d, u - 1, v - 1);
    case kDirNE: return layer == merge && seam_plaquette(d, u - 1, v + 1);
    case kDirSW: return layer == merge && seam_plaquette(d, u + 1, v - 1);
    case kDirSE: return layer == merge && seam_plaquette(d, u + 1, v + 1);
    case kDirDN: return layer == merge + 1 && edge.layer >= 1 && seam_plaquette(d, u, v);
    case kDirDNW: return layer == merge + 1 && edge.layer >= 1 && seam_plaquette(d, u - 1, v - 1);
    case kDirDNE: return layer == merge + 1 && edge.layer >= 1 && seam_plaquette(d, u - 1, v + 1);
    default: return false;
  }
}

int commit_line(const JobTrace &job, int d) {
  return job.last ? job.first_round + job.window.layers : job.first_round + d;
}

// Events that the commit rules carry into the next job's bottom layer
std::vector<uint8_t> carried_toggles(const JobTrace &job, const Geometry &geometry, int d) {
  std::vector<uint8_t> toggles(static_cast<size_t>(geometry.rows * geometry.slots), 0);
  const int line = commit_line(job, d);
  for (const Edge &edge : job.correction) {
    const bool down = edge.dir == kDirDN || edge.dir == kDirDNW || edge.dir == kDirDNE;
    const int lower = job.first_round + edge.layer - (edge.boundary && down ? 1 : 0);
    if (lower + 1 != line) continue;
    if ((edge.dir == kDirUP && !edge.boundary) || (edge.boundary && down))
      toggles[edge.row * geometry.slots + edge.slot] ^= 1;
    if ((edge.dir == kDirUSW || edge.dir == kDirUSE) && !edge.boundary) {
      int fl, fu, fs;
      BoundaryKind kind;
      neighbour_kind(job.window, edge.layer, edge.row, edge.slot, edge.dir, fl, fu, fs, kind);
      toggles[fu * geometry.slots + fs] ^= 1;
    }
  }
  return toggles;
}

struct Tally {
  int shots = 0;
  int merged_wrong = 0;
  int toggle_checks = 0;
  int merge_edges = 0;
  int merge_toggles = 0;
  int pre_merge_flips = 0;
  int unjudged = 0;
};

void check_shot(Check &check, const std::string &label, int d, int merge_xx, int merge, int split, bool judge_truth,
                const SurgeryShot &shot, const Result &result, const std::vector<JobTrace> &jobs, Tally &tally) {
  const int measured = merge_xx ? 0 : 1;
  const std::vector<SurgeryPlaquette> lattice = surgery_lattice(d, merge_xx);
  if (result.other || result.merged_records != 1 || result.logical[1] < 0) {
    check.fail(format(label, ": records missing or unexpected"));
    return;
  }

  int raw = 0;
  for (size_t n = 0; n < lattice.size(); ++n)
    if (lattice[n].patch == 2) raw ^= shot.outcome[merge][n];

  // CORR: committed merge-boundary edges, then committed flips on columns d - 1 and d + 1 before t_m
  int corr = 0;
  std::vector<const JobTrace *> measured_jobs;
  for (const JobTrace &job : jobs) {
    if (job.type != measured) continue;
    measured_jobs.push_back(&job);
    const Geometry geometry = window_geometry(job.window);
    const int line = commit_line(job, d);
    for (const Edge &edge : job.correction)
      if (merge_boundary(geometry, d, job.first_round, merge, edge) && merge < line) {
        corr ^= 1;
        ++tally.merge_edges;
        if (edge.dir >= kDirDN && merge + 1 == line) ++tally.merge_toggles;
      }
  }
  for (const Record &frame : result.frames) {
    const RecordHeader header = decode_header(frame[0]);
    if (header.round >= merge) continue;
    for (int r = 0; r < d; ++r)
      for (int c : {d - 1, d + 1}) {
        const int bit = surgery_qubit(d, r, c);
        if ((frame[1 + bit / 64] >> (bit % 64)) & 1) {
          corr ^= 1;
          ++tally.pre_merge_flips;
        }
      }
  }
  const RecordHeader &merged = result.merged;
  if (merged.round != merge || merged.type != measured || merged.raw != raw || merged.corr != corr ||
      merged.outcome != (raw ^ corr))
    check.fail(format(label, ": MERGED round ", merged.round, " RAW ", merged.raw, " CORR ", merged.corr, " OUTCOME ",
                      merged.outcome, ", rules give RAW ", raw, " CORR ", corr));
  if (!judge_truth) ++tally.unjudged;
  if (judge_truth && merged.outcome != shot.true_merged) {
    ++tally.merged_wrong;
    check.fail(format(label, ": merged parity ", merged.outcome, " truth ", shot.true_merged));
  }

  // Carried toggles of the measured type: the next job's bottom layer is its raw events plus the toggles
  const int rounds = static_cast<int>(shot.outcome.size());
  for (size_t k = 0; k + 1 < measured_jobs.size(); ++k) {
    const JobTrace &job = *measured_jobs[k];
    const JobTrace &next = *measured_jobs[k + 1];
    const int line = commit_line(job, d);
    if (next.first_round != line || line >= rounds) continue;
    const Geometry geometry = window_geometry(next.window);
    const std::vector<uint8_t> toggles = carried_toggles(job, geometry, d);
    for (size_t n = 0; n < lattice.size(); ++n) {
      const SurgeryPlaquette &plaquette = lattice[n];
      if (!plaquette.measured) continue;
      const bool merged_layer = line >= merge && line < split;
      if (plaquette.patch == 2 && !merged_layer) continue;
      int event = shot.outcome[line][n] ^ shot.outcome[line - 1][n];
      if (plaquette.patch == 2 && line == merge) event = 0;
      const int index = plaquette.u * geometry.slots + plaquette.s;
      const int seen = next.window.events[geometry.address(0, plaquette.u, plaquette.s)];
      if (seen != (event ^ toggles[index]))
        check.fail(format(label, ": event of (", plaquette.u, ", ", plaquette.s, ") at the line ", line, " is ", seen,
                          ", rules give ", event ^ toggles[index]));
    }
    ++tally.toggle_checks;
  }
  ++tally.shots;
}

void every_fault(Check &check, int d, int stride) {
  struct Placement {
    int merge;
    int length;
  };
  // t_m below the line, just below it (t_m + 1 on the line) and on it, each with merges of 1 to 4 rounds,
  // and t_s on the line
  std::vector<Placement> placements;
  for (int merge : {d - 2, d - 1, d})
    for (int length = 1; length <= 4; ++length) placements.push_back({merge, length});
  placements.push_back({d - 3, 3});
  for (int merge_xx = 0; merge_xx < 2; ++merge_xx)
    for (int basis = 0; basis < 2; ++basis)
      for (const Placement &placement : placements) {
        const int merge = placement.merge, split = merge + placement.length, rounds = split + d;
        Config cfg;
        cfg.d = d;
        cfg.basis = basis;
        cfg.rounds = rounds;
        cfg.two_patches = true;
        cfg.merge_xx = merge_xx;
        Model model(cfg);
        model.trace_jobs(true);
        SurgerySampler sampler(d, basis, merge_xx, Noise::Circuit, 0.0, 70 + merge + merge_xx);
        const std::vector<int> locations = sampler.circuit_locations(rounds, merge, split);
        // As in surgery_faults, a round-0 fault in the basis of O moves the random merged parity unseen
        const bool measured_basis = basis == (merge_xx ? 0 : 1);
        const size_t first_round_locations = sampler.circuit_locations(1, merge, split).size() - 2 * d * d;
        Tally tally;
        int outcome_wrong = 0;
        for (size_t location = (merge + basis) % stride; location < locations.size(); location += stride)
          for (int pauli = 1; pauli <= locations[location]; ++pauli) {
            const SurgeryShot shot =
                sampler.sample_circuit_fault(rounds, merge, split, static_cast<int>(location), pauli);
            const Result result = run(model, d, shot, merge_xx ? 0 : 1);
            const std::vector<JobTrace> jobs = model.take_jobs();
            const std::string label = format("d ", d, merge_xx ? " XX" : " ZZ", " basis ", basis, " merge ", merge,
                                             " split ", split, " location ", location, " Pauli ", pauli);
            const bool judge = placement.length >= 3 && (measured_basis || location >= first_round_locations);
            check_shot(check, label, d, merge_xx, merge, split, judge, shot, result, jobs, tally);
            const bool right = measured_basis ? result.logical[0] == shot.true_logical[0] &&
                                                    result.logical[1] == shot.true_logical[1]
                                              : (result.logical[0] ^ result.logical[1]) ==
                                                    (shot.true_logical[0] ^ shot.true_logical[1]);
            if (!right) {
              ++outcome_wrong;
              check.fail(format(label, ": logical outcome ", result.logical[0], result.logical[1]));
            }
          }
        std::printf("d %d %s merge, basis %s, t_m %d, t_s %d: %d shots, outcome wrong %d, merged parity wrong %d "
                    "(%d not judged), %d merge-boundary edges (%d toggling the line) and %d pre-merge seam flips "
                    "committed, %d carried layers checked\n",
                    d, merge_xx ? "XX" : "ZZ", basis ? "Z" : "X", merge, split, tally.shots, outcome_wrong,
                    tally.merged_wrong, tally.unjudged, tally.merge_edges, tally.merge_toggles, tally.pre_merge_flips,
                    tally.toggle_checks);
      }
}

// Faults aimed at the merge boundary: a measurement error of every seam ancilla in round t_m, and an M
// error on every qubit of columns d - 1 to d + 1 before round t_m and after each CNOT layer of it. From
// three merged rounds on the merged parity must also equal the truth.
void seam_faults(Check &check, int d) {
  int toggles = 0, edges = 0, shots = 0;
  for (int merge_xx = 0; merge_xx < 2; ++merge_xx)
    for (int basis = 0; basis < 2; ++basis)
      for (int merge : {d - 2, d - 1, d})
        for (int length : {1, 2, 3}) {
          const int split = merge + length, rounds = split + d;
          Config cfg;
          cfg.d = d;
          cfg.basis = basis;
          cfg.rounds = rounds;
          cfg.two_patches = true;
          cfg.merge_xx = merge_xx;
          Model model(cfg);
          model.trace_jobs(true);
          SurgerySampler sampler(d, basis, merge_xx, Noise::Circuit, 0.0, 90 + merge + merge_xx);
          const std::vector<SurgeryPlaquette> lattice = surgery_lattice(d, merge_xx);
          std::vector<SurgeryFault> faults;
          for (size_t n = 0; n < lattice.size(); ++n)
            if (lattice[n].patch == 2) faults.push_back({SurgeryFault::Measure, merge, static_cast<int>(n)});
          const SurgeryFault::Kind pauli = merge_xx ? SurgeryFault::DataZ : SurgeryFault::DataX;
          for (int r = 0; r < d; ++r)
            for (int c = d - 1; c <= d + 1; ++c)
              for (int step = 0; step <= 3; ++step) {
                if (c == d && step == 0) continue;  // the strip is prepared at the start of round t_m
                faults.push_back({pauli, merge, surgery_qubit(d, r, c), step});
              }
          for (const SurgeryFault &fault : faults) {
            const SurgeryShot shot = sampler.sample_faults(rounds, merge, split, {fault});
            const Result result = run(model, d, shot, merge_xx ? 0 : 1);
            const std::vector<JobTrace> jobs = model.take_jobs();
            const std::string label = format("d ", d, merge_xx ? " XX" : " ZZ", " basis ", basis, " merge ", merge,
                                             " split ", split, " fault kind ", fault.kind, " index ", fault.index,
                                             " step ", fault.step);
            Tally tally;
            check_shot(check, label, d, merge_xx, merge, split, length >= 3, shot, result, jobs, tally);
            toggles += tally.merge_toggles;
            edges += tally.merge_edges;
            ++shots;
          }
        }
  std::printf("seam faults at d %d: %d shots, %d merge-boundary edges committed, %d of them toggling the line\n", d,
              shots, edges, toggles);
  if (toggles == 0) check.fail("no merge-boundary edge toggled an event on the commit line");
}

}  // namespace

int main(int argc, char **argv) {
  Check check("model_surgery_corr");
  if (argc > 2) check.set_verbose(true);
  // Every stride-th fault location, 1 for all
  const int stride = argc > 1 ? std::atoi(argv[1]) : 97;
  seam_faults(check, 7);
  every_fault(check, 7, std::max(stride, 1));
  return check.finish();
}
