// Two-patch mode of the lsx build: merged parity and both logical outcomes against the sampler's truth,
// with no noise, with single faults near the seam, and at low circuit noise
#include <cstdlib>

#include "mq_check.h"

using namespace mq;

namespace {

struct Result {
  int merged = -1;  // -1 without a MERGED record
  int merged_corr = 0;
  int logical[2] = {-1, -1};
  bool flips = false;  // any FRAME bit set
  std::vector<Record> frames;
};

// Runs one shot and checks the record stream's structure; returns the reported results
Result run_checked(Check &check, Model &model, const Config &cfg, const SurgeryShot &shot, const std::string &label) {
  const int d = cfg.d;
  const int rounds = static_cast<int>(shot.outcome.size());
  const int measured = cfg.merge_xx ? 0 : 1;
  for (const Packet &packet : surgery_packets(d, shot)) model.push(packet);
  model.trace_jobs(true);
  const std::vector<Record> records = model.take_records();
  Result result;
  int next_round[2] = {0, 0};
  int logicals = 0;
  for (const Record &record : records) {
    const RecordHeader header = decode_header(record[0]);
    switch (header.kind) {
      case kRecordFrame:
        if (header.round != next_round[header.type]) check.fail(format(label, ": FRAME round out of order"));
        next_round[header.type] = header.round + 1;
        if (static_cast<int>(record.size()) != 1 + surgery_frame_beats(d)) check.fail(format(label, ": FRAME length"));
        for (size_t beat = 1; beat < record.size(); ++beat) result.flips = result.flips || record[beat] != 0;
        result.frames.push_back(record);
        break;
      case kRecordMerged:
        if (result.merged >= 0) check.fail(format(label, ": second MERGED record"));
        if (header.type != measured || header.round != shot.merge_round)
          check.fail(format(label, ": MERGED header ", describe(record)));
        if (header.outcome != (header.raw ^ header.corr)) check.fail(format(label, ": MERGED OUTCOME"));
        // Sent by the job of the measured type that commits round t_m, before its FRAME records
        if (next_round[measured] > shot.merge_round) check.fail(format(label, ": MERGED after its job's FRAMEs"));
        result.merged = header.outcome;
        result.merged_corr = header.corr;
        break;
      case kRecordLogical:
        if (header.patch != logicals) check.fail(format(label, ": LOGICAL of patch ", header.patch, " out of order"));
        if (header.outcome != (header.raw ^ header.corr)) check.fail(format(label, ": LOGICAL OUTCOME"));
        if (logicals < 2) result.logical[logicals] = header.outcome;
        ++logicals;
        break;
      default:
        check.fail(format(label, ": unexpected record ", describe(record)));
    }
  }
  if (logicals != 2) check.fail(format(label, ": ", logicals, " LOGICAL records"));
  if (next_round[cfg.basis] != rounds + 1 || next_round[1 - cfg.basis] != rounds)
    check.fail(format(label, ": missing FRAME records"));
  if ((shot.merge_round >= 0) != (result.merged >= 0)) check.fail(format(label, ": MERGED record missing or extra"));

  // Every job's correction has exactly the window's events as its boundary
  for (const JobTrace &job : model.take_jobs()) {
    const std::vector<uint8_t> boundary = edge_boundary(job.window, job.correction);
    for (size_t x = 0; x < boundary.size(); ++x)
      if (boundary[x] != (job.window.events[x] & 1)) {
        check.fail(format(label, ": correction boundary differs from the events, type ", job.type, " window ",
                          job.first_round));
        break;
      }
  }
  model.trace_jobs(false);
  return result;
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

// After a merge in the basis of O each patch's outcome alone is random, and only their sum is decided
bool matches(const Config &cfg, const Result &result, const SurgeryShot &shot) {
  if (shot.merge_round >= 0 && result.merged != shot.true_merged) return false;
  if (shot.merge_round >= 0 && cfg.basis != (cfg.merge_xx ? 0 : 1))
    return (result.logical[0] ^ result.logical[1]) == (shot.true_logical[0] ^ shot.true_logical[1]);
  return result.logical[0] == shot.true_logical[0] && result.logical[1] == shot.true_logical[1];
}

// The sampler's truth follows the prepared values where the physics fixes it
void check_truth(Check &check, const Config &cfg, const SurgeryShot &shot, const std::string &label) {
  const bool measured_basis = cfg.basis == (cfg.merge_xx ? 0 : 1);
  const int sum = shot.prepared[0] ^ shot.prepared[1];
  if (measured_basis || shot.merge_round < 0) {
    if (shot.true_logical[0] != shot.prepared[0] || shot.true_logical[1] != shot.prepared[1])
      check.fail(format(label, ": sampler truth differs from the prepared values"));
  } else if ((shot.true_logical[0] ^ shot.true_logical[1]) != sum) {
    check.fail(format(label, ": sampler truth of A + B differs from the prepared sum"));
  }
  if (measured_basis && shot.merge_round >= 0 && shot.true_merged != sum)
    check.fail(format(label, ": sampler merged parity differs from the prepared sum"));
}

void noiseless(Check &check) {
  struct Case {
    int rounds, merge, split;
  };
  int shots = 0;
  for (int d : {3, 5, 7, 11}) {
    const std::vector<Case> cases = {{3 * d, d, 2 * d},        {2 * d + 3, 1, 2},       {3, 1, 2},
                                     {4 * d, 2 * d - 1, 3 * d}, {2 * d, d + 1, 2 * d - 1}, {2 * d, -1, -1},
                                     {3 * d + 1, 2 * d, 2 * d + 1}};
    for (int merge_xx = 0; merge_xx < 2; ++merge_xx)
      for (int basis = 0; basis < 2; ++basis)
        for (const Case &item : cases) {
          const Config cfg = surgery_config(d, basis, merge_xx, item.rounds);
          Model model(cfg);
          SurgerySampler sampler(d, basis, merge_xx, Noise::Phenomenological, 0.0, 1000 + shots);
          for (int repeat = 0; repeat < 3; ++repeat, ++shots) {
            const SurgeryShot shot = sampler.sample(item.rounds, item.merge, item.split);
            const std::string label = format("noiseless d ", d, merge_xx ? " XX" : " ZZ", " basis ", basis, " R ",
                                             item.rounds, " merge ", item.merge, " split ", item.split);
            check_truth(check, cfg, shot, label);
            const Result result = run_checked(check, model, cfg, shot, label);
            if (!matches(cfg, result, shot)) check.fail(format(label, ": result differs from the truth"));
            if (result.flips || result.merged_corr) check.fail(format(label, ": flips with no noise"));
          }
        }
  }
  std::printf("noiseless: %d shots\n", shots);
}

// Rows near the top, the middle and the bottom of the seam at larger d, every row at d = 3 and 5
std::vector<int> fault_rows(int d) {
  if (d <= 5) {
    std::vector<int> rows;
    for (int r = 0; r < d; ++r) rows.push_back(r);
    return rows;
  }
  return {0, 1, d / 2, d - 2, d - 1};
}

void single_faults(Check &check) {
  int shots = 0, wrong = 0;
  for (int d : {3, 5, 7, 11}) {
    const int rounds = 3 * d + 1, merge = d, split = 2 * d;
    const std::vector<int> times = {merge - 1, merge, merge + 1, split - 1, split, split + 1};
    for (int merge_xx = 0; merge_xx < 2; ++merge_xx)
      for (int basis = 0; basis < 2; ++basis) {
        if (d > 5 && basis != merge_xx) continue;
        const Config cfg = surgery_config(d, basis, merge_xx, rounds);
        Model model(cfg);
        SurgerySampler sampler(d, basis, merge_xx, Noise::Phenomenological, 0.0, 7 + d + 2 * merge_xx + basis);
        const std::vector<SurgeryPlaquette> lattice = surgery_lattice(d, merge_xx);
        const std::vector<int> rows = fault_rows(d);
        auto near_row = [&](int i) {
          for (int r : rows)
            if (i == r || i == r + 1) return true;
          return false;
        };
        std::vector<SurgeryFault> faults;
        for (int round : times) {
          for (int r : rows)
            for (int c = d - 2; c <= d + 2; ++c) {
              const bool strip = c == d;
              if (strip && (round < merge || round >= split)) continue;
              faults.push_back({SurgeryFault::DataX, round, surgery_qubit(d, r, c)});
              faults.push_back({SurgeryFault::DataZ, round, surgery_qubit(d, r, c)});
            }
          for (size_t n = 0; n < lattice.size(); ++n)
            if (lattice[n].j >= d - 1 && lattice[n].j <= d + 2 && near_row(lattice[n].i))
              faults.push_back({SurgeryFault::Measure, round, static_cast<int>(n)});
        }
        for (int r : rows) {
          faults.push_back({SurgeryFault::StripReadout, split, r});
          faults.push_back({SurgeryFault::StripPrep, merge, r});
          faults.push_back({SurgeryFault::Readout, rounds, surgery_qubit(d, r, d - 1)});
          faults.push_back({SurgeryFault::Readout, rounds, surgery_qubit(d, r, d + 1)});
        }
        for (const SurgeryFault &fault : faults) {
          const SurgeryShot shot = sampler.sample_faults(rounds, merge, split, {fault});
          const std::string label = format("d ", d, merge_xx ? " XX" : " ZZ", " basis ", basis, " fault ",
                                           static_cast<int>(fault.kind), " round ", fault.round, " index ", fault.index);
          check_truth(check, cfg, shot, label);
          const Result result = run_checked(check, model, cfg, shot, label);
          ++shots;
          if (!matches(cfg, result, shot)) {
            ++wrong;
            check.fail(format(label, ": merged ", result.merged, " truth ", shot.true_merged, ", logical ",
                              result.logical[0], result.logical[1], " truth ", shot.true_logical[0],
                              shot.true_logical[1]));
          }
        }
      }
  }
  std::printf("single faults near the seam: %d shots, %d wrong\n", shots, wrong);
}

// Every tenth circuit fault location at d = 5, each with every Pauli
void circuit_faults(Check &check) {
  const int d = 5, rounds = 3 * d + 1, merge = d, split = 2 * d;
  int shots = 0, wrong = 0;
  for (int merge_xx = 0; merge_xx < 2; ++merge_xx) {
    const int basis = merge_xx ? 0 : 1;
    const Config cfg = surgery_config(d, basis, merge_xx, rounds);
    Model model(cfg);
    SurgerySampler sampler(d, basis, merge_xx, Noise::Circuit, 0.0, 40 + merge_xx);
    const std::vector<int> locations = sampler.circuit_locations(rounds, merge, split);
    for (size_t location = merge_xx; location < locations.size(); location += 10)
      for (int pauli = 1; pauli <= locations[location]; ++pauli) {
        const SurgeryShot shot = sampler.sample_circuit_fault(rounds, merge, split, static_cast<int>(location), pauli);
        const std::string label = format("circuit fault d ", d, merge_xx ? " XX" : " ZZ", " location ", location,
                                         " Pauli ", pauli);
        const Result result = run_checked(check, model, cfg, shot, label);
        ++shots;
        if (!matches(cfg, result, shot)) {
          ++wrong;
          check.fail(format(label, ": result differs from the truth"));
        }
      }
  }
  std::printf("single circuit faults at d = 5: %d shots, %d wrong\n", shots, wrong);
}

// A data error between the CNOTs of an A or B plaquette and a seam M plaquette in the last merged round
// is seen only by the A or B plaquette, and its seam-end diagonal must flip exactly that qubit
void seam_end(Check &check) {
  struct Case {
    int r, c, step;
  };
  const int d = 3, rounds = 9, merge = 2, split = 6, basis_round = split - 1;
  // A's (2, 2) is touched by seam (3, 3) at step 1 and by A (2, 2) at step 4, B's (1, 4) by seam (2, 4)
  // at step 2 and by B (1, 5) at step 3
  const Case cases[] = {{2, 2, 1}, {1, 4, 2}};
  for (int merge_xx = 0; merge_xx < 2; ++merge_xx) {
    const int measured = merge_xx ? 0 : 1;
    for (const Case &item : cases) {
      const Config cfg = surgery_config(d, measured, merge_xx, rounds);
      Model model(cfg);
      SurgerySampler sampler(d, measured, merge_xx, Noise::Circuit, 0.0, 90 + merge_xx);
      sampler.set_random_logical(false);
      const int qubit = surgery_qubit(d, item.r, item.c);
      const SurgeryFault fault{merge_xx ? SurgeryFault::DataZ : SurgeryFault::DataX, basis_round, qubit, item.step};
      const SurgeryShot shot = sampler.sample_faults(rounds, merge, split, {fault});
      const std::string label = format("seam end d ", d, merge_xx ? " XX" : " ZZ", " qubit (", item.r, ", ", item.c,
                                       ") after step ", item.step, " of round ", basis_round);
      check_truth(check, cfg, shot, label);
      const Result result = run_checked(check, model, cfg, shot, label);
      if (result.merged != 0 || result.logical[0] != 0 || result.logical[1] != 0)
        check.fail(format(label, ": merged ", result.merged, ", logical ", result.logical[0], result.logical[1],
                          ", expected 0, 00"));
      for (const Record &record : result.frames) {
        const RecordHeader header = decode_header(record[0]);
        const bool target = header.type == measured && header.round == basis_round;
        for (size_t beat = 1; beat < record.size(); ++beat) {
          const uint64_t expected = target && static_cast<int>(beat - 1) == qubit / 64 ? 1ULL << (qubit % 64) : 0;
          if (record[beat] != expected)
            check.fail(format(label, ": FRAME type ", header.type, " round ", header.round, " beat ", beat - 1,
                              " is ", record[beat], ", expected ", expected));
        }
      }
    }
  }
  std::printf("seam-end diagonals: 4 directed shots\n");
}

// Merges of one and two rounds, with single faults whose merged parity no decoder can get right. The
// results follow the cases worked in the specification, not the sampler's truth.
void short_merges(Check &check) {
  const int d = 3, rounds = 9, merge = 3;
  const std::vector<SurgeryPlaquette> lattice = surgery_lattice(d, 1);
  int seam = -1;
  for (size_t n = 0; n < lattice.size(); ++n)
    if (lattice[n].patch == 2 && lattice[n].i == 1) seam = static_cast<int>(n);
  const int corner = surgery_qubit(d, 0, 2);
  struct Case {
    int split;
    SurgeryFault fault;
    int corr;
    bool right;
  };
  const Case cases[] = {
      {merge + 1, {SurgeryFault::Measure, merge, seam}, 0, false},
      {merge + 1, {SurgeryFault::DataZ, merge, corner, 1}, 1, false},
      {merge + 1, {SurgeryFault::DataZ, merge, corner, 0}, 1, true},
      {merge + 2, {SurgeryFault::Measure, merge + 1, seam}, 1, false},
  };
  for (const Case &item : cases) {
    const Config cfg = surgery_config(d, 0, 1, rounds);
    Model model(cfg);
    SurgerySampler sampler(d, 0, 1, Noise::Circuit, 0.0, 95);
    const SurgeryShot shot = sampler.sample_faults(rounds, merge, item.split, {item.fault});
    const std::string label = format("short merge d 3 XX, merge ", merge, " split ", item.split, ", fault ",
                                     static_cast<int>(item.fault.kind), " round ", item.fault.round, " index ",
                                     item.fault.index, " step ", item.fault.step);
    check_truth(check, cfg, shot, label);
    const Result result = run_checked(check, model, cfg, shot, label);
    if (result.logical[0] != shot.true_logical[0] || result.logical[1] != shot.true_logical[1])
      check.fail(format(label, ": a logical outcome differs from the truth"));
    if (result.merged_corr != item.corr || (result.merged == shot.true_merged) != item.right)
      check.fail(format(label, ": CORR ", result.merged_corr, ", merged parity ", result.merged, " against truth ",
                        shot.true_merged));
  }
  std::printf("short merges: 4 directed shots\n");
}

// Weights for a noise model with only some edge kinds excited: those get 4 and the others 15
void set_weights(Config &cfg, bool time, bool diagonal) {
  for (auto &type : cfg.weights.w)
    for (auto &cls : type)
      for (int kind = 0; kind < 3; ++kind)
        for (auto &row : cls[kind])
          for (uint8_t &entry : row) {
            const bool excited = kind == kKindSpace || (kind == kKindTime && time) || (kind == kKindDiag && diagonal);
            entry = excited ? 4 : 15;
          }
}

// Phenomenological noise with weights that leave out the diagonals, which that noise never excites:
// the merged parity's error rate must fall with distance
void falls_with_distance(Check &check) {
  double previous = 1.0;
  for (int d : {3, 5, 7}) {
    const int rounds = 3 * d, merge = d, split = 2 * d, shots = 2000;
    Config cfg = surgery_config(d, 0, 1, rounds);
    set_weights(cfg, true, false);
    Model model(cfg);
    SurgerySampler sampler(d, 0, 1, Noise::Phenomenological, 0.01, 500 + d);
    int merged_wrong = 0;
    for (int shot_index = 0; shot_index < shots; ++shot_index) {
      const SurgeryShot shot = sampler.sample(rounds, merge, split);
      const Result result = run_checked(check, model, cfg, shot, format("phenomenological d ", d));
      merged_wrong += result.merged != shot.true_merged;
    }
    const double rate = static_cast<double>(merged_wrong) / shots;
    std::printf("phenomenological p = 1 %%, d = %d, XX merge: merged parity wrong in %d of %d shots (%.4f)\n", d,
                merged_wrong, shots, rate);
    if (rate >= previous) check.fail(format("merged parity error rate does not fall from d = ", d - 2, " to ", d));
    previous = rate;
  }
}

// Code-capacity noise on the patches at round 0 and on the strip at its preparation, with weights that
// leave out the time and diagonal edges
void code_capacity(Check &check) {
  double previous = 1.0;
  for (int d : {3, 7}) {
    const int rounds = 3 * d, merge = d, split = 2 * d, shots = 1000;
    Config cfg = surgery_config(d, 1, 0, rounds);
    set_weights(cfg, false, false);
    Model model(cfg);
    SurgerySampler sampler(d, 1, 0, Noise::CodeCapacity, 0.02, 700 + d);
    int wrong = 0;
    for (int shot_index = 0; shot_index < shots; ++shot_index) {
      const SurgeryShot shot = sampler.sample(rounds, merge, split);
      const Result result = run_checked(check, model, cfg, shot, format("code capacity d ", d));
      wrong += !matches(cfg, result, shot);
    }
    const double rate = static_cast<double>(wrong) / shots;
    std::printf("code capacity p = 2 %%, d = %d, ZZ merge: merged parity or an outcome wrong in %d of %d shots "
                "(%.4f)\n", d, wrong, shots, rate);
    if (rate >= previous) check.fail(format("code-capacity error rate does not fall from d = 3 to 7"));
    previous = rate;
  }
}

void circuit_noise(Check &check, int shots_per_case) {
  for (int d : {3, 5}) {
    const int rounds = 3 * d, merge = d, split = 2 * d;
    for (int merge_xx = 0; merge_xx < 2; ++merge_xx) {
      const int basis = merge_xx ? 0 : 1;  // basis M, so the merged parity has a fixed truth
      const Config cfg = surgery_config(d, basis, merge_xx, rounds);
      Model model(cfg);
      SurgerySampler sampler(d, basis, merge_xx, Noise::Circuit, 0.001, 300 + d + merge_xx);
      int merged_wrong = 0, logical_wrong = 0;
      for (int shot_index = 0; shot_index < shots_per_case; ++shot_index) {
        const SurgeryShot shot = sampler.sample(rounds, merge, split);
        const std::string label = format("circuit d ", d, merge_xx ? " XX" : " ZZ", " shot ", shot_index);
        check_truth(check, cfg, shot, label);
        const Result result = run_checked(check, model, cfg, shot, label);
        merged_wrong += result.merged != shot.true_merged;
        logical_wrong += !matches(cfg, result, shot) && result.merged == shot.true_merged;
      }
      const double rate = static_cast<double>(merged_wrong) / shots_per_case;
      std::printf("circuit p = 0.1 %%, d = %d, %s merge, rounds %d to %d merged: merged parity wrong in %d of %d "
                  "shots (%.4f), a logical outcome wrong in %d\n",
                  d, merge_xx ? "XX" : "ZZ", merge, split - 1, merged_wrong, shots_per_case, rate, logical_wrong);
      if (rate > 0.05) check.fail(format("circuit d ", d, ": merged parity error rate ", rate, " above 0.05"));
    }
  }
}

}  // namespace

int main(int argc, char **argv) {
  Check check("model_surgery");
  if (argc > 2) check.set_verbose(true);
  const int shots = argc > 1 ? std::atoi(argv[1]) : 1000;
  noiseless(check);
  seam_end(check);
  short_merges(check);
  single_faults(check);
  circuit_faults(check);
  falls_with_distance(check);
  code_capacity(check);
  circuit_noise(check, shots);
  return check.finish();
}
