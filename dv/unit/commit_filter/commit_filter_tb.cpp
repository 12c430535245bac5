// Commit filter of the lsx build against the model's commit rules, on the
// corrections of random one-patch and two-patch windows
#include <climits>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "../../model/mq_graph.h"
#include "Vcommit_filter_tb.h"
#include "tb_util.h"

namespace {

constexpr int kNotSeen = 23;  // MQ_LAYERS + 1 at D_MAX = 11
constexpr int kLayerMask = 0x3F;
constexpr int kWindows = 1500;

struct Flip {
  int round, qubit, cut;
  bool operator!=(const Flip &other) const {
    return round != other.round || qubit != other.qubit || cut != other.cut;
  }
};

struct Toggle {
  int layer, row, slot;
  bool operator!=(const Toggle &other) const {
    return layer != other.layer || row != other.row || slot != other.slot;
  }
};

// One job as the window manager describes it
struct Job {
  mq::Window window;
  bool two_patches = false;
  int basis = 0;
  int commit = 0;        // layers committed, cm
  int merge = kNotSeen;  // window layer of t_m, -1 below the window
  int split = kNotSeen;
};

struct Coverage {
  long edges = 0, reversed = 0, flips = 0, toggles = 0, corr = 0;
  long merge_edges = 0, merge_down_toggles = 0, seam_flips = 0, seam_end = 0;
  long cut_a = 0, cut_b = 0, strip_flips = 0, one_patch_windows = 0;
};

Coverage coverage;

int layer_mode(int layer, int merge, int split) {
  if (layer == merge) return mq::kModeFirstMerged;
  if (layer == split) return mq::kModeFirstSplit;
  if (merge != kNotSeen && layer > merge && layer < split) return mq::kModeMerged;
  return mq::kModeSplit;
}

int reverse_dir(int dir) {
  static const int kReverse[mq::kDirections] = {mq::kDirSE,  mq::kDirSW,  mq::kDirNE,  mq::kDirNW,  mq::kDirUP,
                                                 mq::kDirDN,  mq::kDirUSE, mq::kDirUSW, mq::kDirDNE, mq::kDirDNW};
  return kReverse[dir];
}

// The commit rules of the lattice-surgery build, as the model's job applies them
void expected_commit(const Job &job, const mq::Edge &edge, std::vector<Flip> &flips, std::vector<Toggle> &toggles,
                     int &corr) {
  const mq::Window &window = job.window;
  const mq::Geometry geometry = mq::window_geometry(window);
  const int d = window.d;
  int fl = 0, fu = 0, fs = 0;
  mq::BoundaryKind kind = mq::kNotBoundary;
  mq::neighbour_kind(window, edge.layer, edge.row, edge.slot, edge.dir, fl, fu, fs, kind);
  const bool down = edge.dir == mq::kDirDN || edge.dir == mq::kDirDNW || edge.dir == mq::kDirDNE;
  const int lower = edge.layer - (down ? 1 : 0);
  if (lower >= job.commit) return;
  if (kind == mq::kBoundaryMerge) {
    ++corr;
    ++coverage.merge_edges;
  }
  if (kind == mq::kBoundarySeamEnd) ++coverage.seam_end;

  auto flip = [&](int a, int b) {
    int cut = 0;
    if (window.type == job.basis) {
      if (!job.two_patches) cut = b == 0 ? 1 : 0;
      else if (window.measured) cut = b == 0 ? 1 : b == d + 1 ? 2 : 0;
      else if (b == 0) cut = a < d ? 1 : 2;
    }
    const int qubit = geometry.raster(window.type, a, b);
    flips.push_back(Flip{lower, qubit, cut});
    if (cut & 1) ++coverage.cut_a;
    if (cut & 2) ++coverage.cut_b;
    if (job.two_patches && qubit >= 2 * d * d) ++coverage.strip_flips;
    int r, c;
    geometry.global(a, b, r, c);
    const bool before_merge = job.merge == kNotSeen || lower < job.merge;
    if (window.measured && before_merge && (c == d - 1 || c == d + 1)) {
      ++corr;
      ++coverage.seam_flips;
    }
  };
  auto toggle = [&](int row, int slot) { toggles.push_back(Toggle{lower + 1, row, slot}); };

  int a = 0, b = 0;
  switch (edge.dir) {
    case mq::kDirNW: case mq::kDirNE: case mq::kDirSW: case mq::kDirSE:
      geometry.data_qubit(edge.row, edge.slot, edge.dir, a, b);
      flip(a, b);
      break;
    case mq::kDirUP:
      if (!edge.boundary && lower + 1 == job.commit) toggle(edge.row, edge.slot);
      break;
    case mq::kDirDN:
      if (lower + 1 == job.commit) {
        toggle(edge.row, edge.slot);
        if (kind == mq::kBoundaryMerge) ++coverage.merge_down_toggles;
      }
      break;
    case mq::kDirDNW: case mq::kDirDNE:
      geometry.data_qubit(edge.row, edge.slot, edge.dir, a, b);
      flip(a, b);
      if (lower + 1 == job.commit) toggle(edge.row, edge.slot);
      break;
    default:
      geometry.data_qubit(edge.row, edge.slot, edge.dir, a, b);
      flip(a, b);
      if (!edge.boundary && lower + 1 == job.commit) toggle(fu, fs);
      break;
  }
}

class FilterBench : public Bench<Vcommit_filter_tb> {
 public:
  FilterBench(int argc, char **argv) : Bench("commit_filter", argc, argv, 50000000), random_(11) {}

  Vcommit_filter_tb &dut() { return top(); }
  std::mt19937_64 &random() { return random_; }

  void reset() {
    dut().rst_n = 0;
    dut().discard = 0;
    dut().ce_valid = 0;
    dut().fl_ready = 1;
    dut().htg_ready = 1;
    step();
    step();
    dut().rst_n = 1;
    step();
  }

  void expect(bool ok, const std::string &what) {
    if (!ok) fail(what + " at cycle " + std::to_string(cycle()));
  }

  // Feed one job's edges with random output stalls and compare every output
  void run(const Job &job, const std::vector<mq::Edge> &edges, const std::vector<Flip> &flips,
           const std::vector<Toggle> &toggles, int corr, const std::string &name) {
    const mq::Window &window = job.window;
    dut().cfg_distance = window.d;
    dut().cfg_basis = job.basis;
    dut().cfg_two_patches = job.two_patches;
    dut().job_type = window.type;
    dut().job_measured = window.measured;
    dut().job_merge_layer = job.merge & kLayerMask;
    dut().job_split_layer = job.split & kLayerMask;
    dut().job_layers = window.layers;
    dut().job_top_open = window.top_open;
    dut().job_bottom_open = window.bottom_open;
    dut().job_commit_layers = job.commit;

    std::deque<mq::Edge> queue(edges.begin(), edges.end());
    size_t flip_index = 0, toggle_index = 0;
    int corr_seen = 0;
    const int stall = static_cast<int>(random_() % 4);
    for (int idle = 0; idle < 4 && !failed();) {
      dut().ce_valid = !queue.empty() && (random_() % 4 != 0);
      if (!queue.empty()) {
        dut().ce_layer = queue.front().layer;
        dut().ce_row = queue.front().row;
        dut().ce_slot = queue.front().slot;
        dut().ce_dir = queue.front().dir;
      }
      dut().fl_ready = static_cast<int>(random_() % 4) >= stall;
      dut().htg_ready = static_cast<int>(random_() % 4) >= stall;
      dut().eval();

      if (dut().fl_valid && dut().fl_ready) {
        const Flip got{dut().fl_round, dut().fl_qubit, dut().fl_cut};
        if (flip_index >= flips.size()) {
          expect(false, name + ": extra flip round " + std::to_string(got.round) + " qubit " +
                            std::to_string(got.qubit));
        } else if (got != flips[flip_index]) {
          const Flip &want = flips[flip_index];
          expect(false, name + ": flip " + std::to_string(flip_index) + " round/qubit/cut " +
                            std::to_string(got.round) + "/" + std::to_string(got.qubit) + "/" +
                            std::to_string(got.cut) + ", want " + std::to_string(want.round) + "/" +
                            std::to_string(want.qubit) + "/" + std::to_string(want.cut));
        }
        expect(dut().fl_type == window.type, name + ": flip type");
        ++flip_index;
      }
      if (dut().htg_valid && dut().htg_ready) {
        const Toggle got{dut().htg_layer, dut().htg_row, dut().htg_slot};
        if (toggle_index >= toggles.size()) {
          expect(false, name + ": extra toggle");
        } else if (got != toggles[toggle_index]) {
          const Toggle &want = toggles[toggle_index];
          expect(false, name + ": toggle " + std::to_string(toggle_index) + " layer/row/slot " +
                            std::to_string(got.layer) + "/" + std::to_string(got.row) + "/" +
                            std::to_string(got.slot) + ", want " + std::to_string(want.layer) + "/" +
                            std::to_string(want.row) + "/" + std::to_string(want.slot));
        }
        expect(dut().htg_type == window.type, name + ": toggle type");
        ++toggle_index;
      }
      if (dut().cf_corr) ++corr_seen;
      const bool edge_taken = dut().ce_valid && dut().ce_ready;

      step();
      if (edge_taken) queue.pop_front();
      idle = (queue.empty() && dut().filter_empty) ? idle + 1 : 0;
    }
    dut().ce_valid = 0;
    expect(flip_index == flips.size(), name + ": " + std::to_string(flips.size() - flip_index) + " flips missing");
    expect(toggle_index == toggles.size(),
           name + ": " + std::to_string(toggles.size() - toggle_index) + " toggles missing");
    expect(corr_seen == corr,
           name + ": " + std::to_string(corr_seen) + " CORR pulses, want " + std::to_string(corr));
  }

 private:
  std::mt19937_64 random_;
};

int pick(std::mt19937_64 &random, int low, int high) {
  return low + static_cast<int>(random() % static_cast<uint64_t>(high - low + 1));
}

// A random job: role, window kind, merge and split layers around the commit line
Job make_job(std::mt19937_64 &random) {
  static const int kDistances[] = {3, 5, 7, 9, 11};
  Job job;
  mq::Window &window = job.window;
  window.d = kDistances[random() % 5];
  const int d = window.d;
  job.two_patches = random() % 8 != 0;
  job.basis = static_cast<int>(random() % 2);
  const int merge_xx = static_cast<int>(random() % 2);
  window.two_patches = job.two_patches;
  if (job.two_patches) {
    window.measured = random() % 3 != 0;
    const int measured_type = merge_xx ? 0 : 1;
    window.type = window.measured ? measured_type : 1 - measured_type;
  } else {
    window.type = static_cast<int>(random() % 2);
  }

  // ordinary, last or first window
  const int shape = static_cast<int>(random() % 6);
  window.layers = 2 * d;
  job.commit = d;
  window.top_open = true;
  if (shape == 0) {
    window.layers = pick(random, d, 2 * d);
    job.commit = window.layers;
    window.final = window.type == job.basis;
    window.top_open = !window.final;
  } else if (shape == 1) {
    window.first = true;
    window.bottom_open = window.type != job.basis;
  }

  if (job.two_patches) {
    const int lowest = window.first ? 1 : -1;
    switch (random() % 6) {
      case 0: job.merge = kNotSeen; break;
      case 1: job.merge = job.commit - 1; break;
      case 2: job.merge = job.commit; break;
      case 3: job.merge = window.first ? 1 : -1; break;
      default: job.merge = pick(random, lowest, window.layers); break;
    }
    if (job.merge != kNotSeen) {
      const int choice = static_cast<int>(random() % 4);
      if (choice == 0) job.split = kNotSeen;
      else if (choice == 1) job.split = job.merge + 1;
      else job.split = pick(random, job.merge + 1, window.layers + 1);
      if (job.merge == -1 && random() % 8 == 0) job.split = -1;
    }
    for (int l = 0; l < window.layers; ++l)
      window.modes.push_back(static_cast<uint8_t>(layer_mode(l, job.merge, job.split)));
  } else {
    ++coverage.one_patch_windows;
  }
  return job;
}

// Events from random errors, so that every syndrome can be matched, and
// erasures on measured detectors
void make_syndrome(std::mt19937_64 &random, Job &job) {
  mq::Window &window = job.window;
  const mq::Geometry geometry = mq::window_geometry(window);
  const int size = window.layers * geometry.per_layer;
  window.events.assign(size, 0);
  window.erasures.assign(size, 0);
  const int seam = geometry.seam_slot();
  for (int l = 0; l < window.layers; ++l)
    for (int u = 0; u < geometry.rows; ++u)
      for (int s = 0; s < geometry.slots; ++s) {
        const int mode = window.modes.empty() ? mq::kModeSplit : window.modes[l];
        const bool merged = mode == mq::kModeFirstMerged || mode == mq::kModeMerged;
        if (s == seam && !merged) continue;
        if (random() % 16 == 0) window.erasures[geometry.address(l, u, s)] = 1;
      }

  const int errors = pick(random, 1, 4 + size / 60);
  for (int n = 0; n < errors; ++n) {
    int l = pick(random, 0, window.layers - 1);
    int u = pick(random, 0, geometry.rows - 1);
    int s = pick(random, 0, geometry.slots - 1);
    // half of the M errors sit next to the seam and the merge round
    if (window.measured && job.merge != kNotSeen && random() % 2 == 0) {
      l = std::min(window.layers - 1, std::max(0, job.merge + pick(random, -1, 2)));
      s = std::min(geometry.slots - 1, std::max(0, seam + pick(random, -1, 1)));
    }
    const int dir = pick(random, 0, mq::kDirections - 1);
    int fl = 0, fu = 0, fs = 0;
    mq::BoundaryKind kind = mq::kNotBoundary;
    if (!mq::neighbour_kind(window, l, u, s, dir, fl, fu, fs, kind)) continue;
    window.events[geometry.address(l, u, s)] ^= 1;
    if (kind == mq::kNotBoundary) window.events[geometry.address(fl, fu, fs)] ^= 1;
  }
}

void random_weights(std::mt19937_64 &random, mq::WeightTable &weights) {
  for (auto &type : weights.w)
    for (auto &layer_class : type)
      for (auto &kind : layer_class)
        for (auto &row : kind)
          for (auto &entry : row) entry = static_cast<uint8_t>(pick(random, 1, 5));
}

}  // namespace

int main(int argc, char **argv) {
  FilterBench bench(argc, argv);
  bench.reset();
  mq::WeightTable weights;

  for (int n = 0; n < kWindows && !bench.failed(); ++n) {
    Job job = make_job(bench.random());
    make_syndrome(bench.random(), job);
    random_weights(bench.random(), weights);
    const std::vector<mq::Edge> correction = mq::decode_window(job.window, weights).correction;

    std::vector<mq::Edge> edges;
    std::vector<Flip> flips;
    std::vector<Toggle> toggles;
    int corr = 0;
    for (const mq::Edge &edge : correction) {
      expected_commit(job, edge, flips, toggles, corr);
      ++coverage.edges;
      // A grown edge can also come named from its far end
      mq::Edge named = edge;
      int fl = 0, fu = 0, fs = 0;
      mq::BoundaryKind kind = mq::kNotBoundary;
      mq::neighbour_kind(job.window, edge.layer, edge.row, edge.slot, edge.dir, fl, fu, fs, kind);
      if (kind == mq::kNotBoundary && bench.random()() % 2 == 0) {
        named = mq::Edge{fl, fu, fs, reverse_dir(edge.dir), false};
        ++coverage.reversed;
      }
      edges.push_back(named);
    }
    coverage.flips += static_cast<long>(flips.size());
    coverage.toggles += static_cast<long>(toggles.size());
    coverage.corr += corr;

    const std::string name = "window " + std::to_string(n) + " (d " + std::to_string(job.window.d) + ", " +
                             (job.two_patches ? (job.window.measured ? "M" : "O") : "one patch") + ", type " +
                             std::to_string(job.window.type) + ", layers " + std::to_string(job.window.layers) +
                             ", commit " + std::to_string(job.commit) + ", t_m " + std::to_string(job.merge) +
                             ", t_s " + std::to_string(job.split) + ")";
    bench.run(job, edges, flips, toggles, corr, name);
  }

  std::printf("INFO commit_filter: %ld edges (%ld named from the far end), %ld flips, %ld toggles, %ld CORR\n",
              coverage.edges, coverage.reversed, coverage.flips, coverage.toggles, coverage.corr);
  std::printf("INFO commit_filter: %ld merge-boundary, %ld merge DN toggles on the line, %ld pre-merge seam column "
              "flips, %ld seam-end, %ld cut A, %ld cut B, %ld strip flips, %ld one-patch windows\n",
              coverage.merge_edges, coverage.merge_down_toggles, coverage.seam_flips, coverage.seam_end,
              coverage.cut_a, coverage.cut_b, coverage.strip_flips, coverage.one_patch_windows);
  if (coverage.merge_edges == 0 || coverage.merge_down_toggles == 0 || coverage.seam_flips == 0 ||
      coverage.seam_end == 0 || coverage.cut_a == 0 || coverage.cut_b == 0 || coverage.strip_flips == 0 ||
      coverage.reversed == 0 || coverage.one_patch_windows == 0)
    bench.fail("a rule of the commit filter was never exercised");
  return bench.finish();
}
