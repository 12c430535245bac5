// Geometry functions of the lsx build against the model, at every odd d from 3 to 11
#include <cstdio>
#include <vector>

#include "../../model/mq_graph.h"
#include "Vgeometry_tb.h"
#include "tb_util.h"

namespace {

constexpr int kLayersMax = 22;  // MQ_LAYERS of the lsx build
constexpr int kVpl = 132;       // MQ_VPL
constexpr int kWideSlots = 11;  // MQ_SLOTS, the row stride of M
constexpr int kPatchSlots = 5;  // MQ_PATCH_SLOTS
constexpr int kAddrMask = (1 << 12) - 1;

struct Role {
  const char *name;
  bool two_patches;
  int type;
  bool measured;
};

constexpr Role kRoles[] = {
    {"one patch X", false, 0, false},
    {"one patch Z", false, 1, false},
    {"M of XX", true, 0, true},
    {"O of XX", true, 1, false},
    {"M of ZZ", true, 1, true},
    {"O of ZZ", true, 0, false},
};

struct Counts {
  long edges = 0;
  long merge_edges = 0;
  long far_erased = 0;
  long qubits = 0;
  long mode_checks = 0;
  long errors = 0;
};

Counts counts;

void fail(const char *what, int d, const Role &role, int l, int u, int s, int dir, long got, long want) {
  if (++counts.errors <= 20)
    std::printf("MISMATCH %s: d=%d %s l=%d u=%d s=%d dir=%d got %ld want %ld\n", what, d, role.name, l, u, s, dir,
                got, want);
}

int signed6(int value) { return value & 0x3F; }

// Mode of a round from the merge and split rounds, as the model's rounds take them (-1: not seen)
int round_mode(int round, int merge_round, int split_round) {
  if (round == merge_round) return mq::kModeFirstMerged;
  if (round == split_round) return mq::kModeFirstSplit;
  if (merge_round >= 0 && round > merge_round && (split_round < 0 || round < split_round)) return mq::kModeMerged;
  return mq::kModeSplit;
}

int clamp_layer(int round, int line) {
  if (round < 0) return kLayersMax + 1;
  const int layer = round - line;
  if (layer < -1) return -1;
  if (layer > kLayersMax + 1) return kLayersMax + 1;
  return layer;
}

void check_layer_modes(Vgeometry_tb &tb, int d) {
  const int rounds = 4 * d;
  for (int merge_round = -1; merge_round < rounds; ++merge_round)
    for (int split_round = -1; split_round < rounds; ++split_round) {
      if (split_round >= 0 && (merge_round < 0 || split_round <= merge_round)) continue;
      for (int line = 0; line < rounds; ++line) {
        tb.merge_layer = signed6(clamp_layer(merge_round, line));
        tb.split_layer = signed6(clamp_layer(split_round, line));
        const int height = 2 * d;
        for (int l = 0; l < height; ++l) {
          tb.layer = l;
          tb.eval();
          for (int offset = -1; offset <= 1; ++offset) {
            // the layers below 0 and above the window are never asked for
            if (l + offset < 0 || l + offset >= height) continue;
            const int want = round_mode(line + l + offset, merge_round, split_round);
            const int got = (tb.layer_modes >> (2 * (offset + 1))) & 3;
            ++counts.mode_checks;
            if (got != want && ++counts.errors <= 20)
              std::printf("MISMATCH modes: d=%d t_m=%d t_s=%d line=%d l=%d offset=%d got %d want %d\n", d,
                          merge_round, split_round, line, l, offset, got, want);
          }
        }
      }
    }
}

void check_edges(Vgeometry_tb &tb, int d, const Role &role, const mq::Window &window) {
  const mq::Geometry geometry = mq::window_geometry(window);
  const int stride = role.measured ? kWideSlots : kPatchSlots;
  tb.layers = window.layers;
  tb.top_open = window.top_open;
  tb.bottom_open = window.bottom_open;
  for (int l = 0; l < window.layers; ++l) {
    auto mode = [&](int layer) {
      // layers outside the window take every mode in turn, which must not matter
      if (layer < 0 || layer >= window.layers) return (layer + l + window.layers) & 3;
      return window.modes.empty() ? 0 : static_cast<int>(window.modes[layer]);
    };
    tb.layer = l;
    tb.modes = mode(l - 1) | (mode(l) << 2) | (mode(l + 1) << 4);
    for (int u = 0; u < geometry.rows; ++u)
      for (int s = 0; s < geometry.slots; ++s) {
        tb.row = u;
        tb.slot = s;
        const int self = l * kVpl + u * stride + s;
        for (int dir = 0; dir < mq::kDirections; ++dir) {
          tb.dir = dir;
          tb.eval();
          if (dir == 0 && tb.vaddr != self) fail("vaddr", d, role, l, u, s, dir, tb.vaddr, self);

          int fl = 0, fu = 0, fs = 0;
          mq::BoundaryKind kind = mq::kNotBoundary;
          const bool exists = mq::neighbour_kind(window, l, u, s, dir, fl, fu, fs, kind);
          const int neighbour = tb.neighbour;
          const bool got_exists = (neighbour >> 13) & 1;
          const bool got_boundary = (neighbour >> 12) & 1;
          const bool got_merge = (neighbour >> 11) & 1;
          const int step = (neighbour >> 9) & 3;
          const int far_row = (neighbour >> 4) & 31;
          const int far_slot = neighbour & 15;
          const bool replaces = exists && (kind == mq::kBoundaryMerge || kind == mq::kBoundaryBottom);

          if (got_exists != exists) {
            fail("exists", d, role, l, u, s, dir, got_exists, exists);
            continue;
          }
          if (tb.far_erased != replaces) fail("far erased", d, role, l, u, s, dir, tb.far_erased, replaces);
          if (!exists) continue;
          ++counts.edges;
          if (kind == mq::kBoundaryMerge) ++counts.merge_edges;
          if (replaces) ++counts.far_erased;
          if (got_boundary != (kind != mq::kNotBoundary))
            fail("boundary", d, role, l, u, s, dir, got_boundary, kind != mq::kNotBoundary);
          if (got_merge != (kind == mq::kBoundaryMerge))
            fail("merge", d, role, l, u, s, dir, got_merge, kind == mq::kBoundaryMerge);
          if (kind == mq::kNotBoundary || replaces) {
            const int far_layer = l + (step == 3 ? -1 : step);
            if (far_layer != fl) fail("far layer", d, role, l, u, s, dir, far_layer, fl);
            if (far_row != fu) fail("far row", d, role, l, u, s, dir, far_row, fu);
            if (far_slot != fs) fail("far slot", d, role, l, u, s, dir, far_slot, fs);
            const int far = fl * kVpl + fu * stride + fs;
            if (((self + tb.far_offset) & kAddrMask) != far)
              fail("far offset", d, role, l, u, s, dir, (self + tb.far_offset) & kAddrMask, far);
          }
        }
      }
  }
}

void check_qubits(Vgeometry_tb &tb, int d, const Role &role, const mq::Geometry &geometry) {
  for (int u = 0; u < geometry.rows; ++u)
    for (int s = 0; s < geometry.slots; ++s)
      for (int dir = 0; dir < mq::kDirections; ++dir) {
        int a, b;
        if (!geometry.data_qubit(u, s, dir, a, b)) continue;
        tb.row = u;
        tb.slot = s;
        tb.dir = dir;
        tb.eval();
        const int want = geometry.raster(role.type, a, b);
        ++counts.qubits;
        if (tb.qubit != want) fail("qubit", d, role, 0, u, s, dir, tb.qubit, want);
      }
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Vgeometry_tb tb{context.get()};

  for (int d = 3; d <= 11; d += 2) {
    tb.distance = d;
    tb.square = d * d;
    check_layer_modes(tb, d);
    for (const Role &role : kRoles) {
      tb.two_patches = role.two_patches;
      tb.graph_type = role.type;
      tb.measured = role.measured;
      mq::Window window;
      window.d = d;
      window.type = role.type;
      window.two_patches = role.two_patches;
      window.measured = role.measured;
      check_qubits(tb, d, role, mq::window_geometry(window));

      // every mode of up to three layers, one patch with every layer split
      for (int layers = 1; layers <= 3; ++layers) {
        window.layers = layers;
        const int assignments = role.two_patches ? 1 << (2 * layers) : 1;
        for (int code = 0; code < assignments; ++code) {
          window.modes.clear();
          if (role.two_patches)
            for (int l = 0; l < layers; ++l) window.modes.push_back(static_cast<uint8_t>((code >> (2 * l)) & 3));
          for (int ends = 0; ends < 4; ++ends) {
            window.top_open = ends & 1;
            window.bottom_open = (ends >> 1) & 1;
            check_edges(tb, d, role, window);
          }
        }
      }
    }
  }

  tb.final();
#if VM_COVERAGE
  write_coverage(*context, "geometry");
#endif

  std::printf("geometry: %ld edges, %ld merge-boundary, %ld with the far erased bit, %ld qubits, %ld modes, %ld "
              "errors\n",
              counts.edges, counts.merge_edges, counts.far_erased, counts.qubits, counts.mode_checks, counts.errors);
  if (counts.errors != 0 || counts.merge_edges == 0 || counts.far_erased == 0) {
    std::printf("FAIL geometry\n");
    return 1;
  }
  std::printf("PASS geometry\n");
  return 0;
}
