#include "mq_graph.h"

#include <algorithm>
#include <cstring>
#include <deque>
#include <limits>
#include <tuple>

namespace mq {

WeightTable::WeightTable() { std::memset(w, 2, sizeof(w)); }

FloatWeightTable::FloatWeightTable() {
  for (auto &type : w)
    for (auto &cls : type)
      for (auto &kind : cls)
        for (auto &row : kind)
          for (double &entry : row) entry = 1.0;
}

bool Edge::operator<(const Edge &other) const {
  return std::tie(layer, row, slot, dir, boundary) <
         std::tie(other.layer, other.row, other.slot, other.dir, other.boundary);
}

bool Edge::operator==(const Edge &other) const {
  return layer == other.layer && row == other.row && slot == other.slot && dir == other.dir &&
         boundary == other.boundary;
}

// Geometry

Geometry::Geometry(int distance)
    : d(distance), rows(distance + 1), slots((distance - 1) / 2), per_layer((distance + 1) * ((distance - 1) / 2)),
      a_limit(distance), b_limit(distance) {}

Geometry::Geometry(int distance, int patch_count, int frame_kind) : Geometry(distance) {
  patches = patch_count;
  frame = frame_kind;
  if (patches != 2) return;
  if (frame == 0) {
    slots = distance;
    b_limit = 2 * distance + 1;
  } else {
    rows = 2 * distance + 2;
    a_limit = 2 * distance + 1;
  }
  per_layer = rows * slots;
}

int Geometry::column(int u, int s) const { return (u % 2 == 0) ? 2 * s + 2 : 2 * s + 1; }

int Geometry::slot(int u, int v) const { return (u % 2 == 0) ? (v - 2) / 2 : (v - 1) / 2; }

bool Geometry::data_qubit(int u, int s, int dir, int &a, int &b) const {
  const int v = column(u, s);
  switch (dir) {
    case kDirNW: case kDirDNW: a = u - 1; b = v - 1; break;
    case kDirNE: case kDirDNE: a = u - 1; b = v; break;
    case kDirSW: case kDirUSW: a = u; b = v - 1; break;
    case kDirSE: case kDirUSE: a = u; b = v; break;
    default: return false;
  }
  return a >= 0 && a < a_limit && b >= 0 && b < b_limit;
}

void Geometry::global(int a, int b, int &r, int &c) const {
  // Turned frame: (a, b) = (c, d - 1 - r)
  r = frame == 0 ? a : d - 1 - b;
  c = frame == 0 ? b : a;
}

int Geometry::raster(int type, int a, int b) const {
  if (patches == 2) {
    int r, c;
    global(a, b, r, c);
    return surgery_qubit(d, r, c);
  }
  if (type == 0) return a * d + b;
  return (d - 1 - b) * d + a;
}

int surgery_qubit(int d, int r, int c) {
  if (c < d) return r * d + c;
  if (c > d) return d * d + r * d + c - d - 1;
  return 2 * d * d + r;
}

std::vector<SurgeryPlaquette> surgery_lattice(int d, int merge_xx) {
  std::vector<SurgeryPlaquette> result;
  const int measured_type = merge_xx ? 0 : 1;
  const Geometry m_frame(d, 2, 0);
  const Geometry o_frame(d, 2, 1);

  auto add = [&](int i, int j, int patch) {
    SurgeryPlaquette plaquette;
    plaquette.i = i;
    plaquette.j = j;
    plaquette.measured = (i + j) % 2 == 0;
    plaquette.type = plaquette.measured ? measured_type : 1 - measured_type;
    plaquette.patch = patch;
    plaquette.seam_o = !plaquette.measured && (j == d || j == d + 1);
    const int rows[4] = {i - 1, i - 1, i, i};
    const int columns[4] = {j - 1, j, j - 1, j};
    for (int k = 0; k < 4; ++k) {
      const bool inside = rows[k] >= 0 && rows[k] < d && columns[k] >= 0 && columns[k] <= 2 * d;
      plaquette.corner[k] = inside ? surgery_qubit(d, rows[k], columns[k]) : -1;
      plaquette.split_corner[k] = inside && columns[k] != d ? plaquette.corner[k] : -1;
    }
    const Geometry &frame = plaquette.measured ? m_frame : o_frame;
    const int u = plaquette.measured ? i : j;
    const int v = plaquette.measured ? j : d - i;
    plaquette.u = u;
    plaquette.s = frame.slot(u, v);
    result.push_back(plaquette);
  };

  // A and B each in the one-patch order, with X read as M and Z as O
  for (int patch = 0; patch < 2; ++patch)
    for (int i = 0; i <= d; ++i)
      for (int local = 0; local <= d; ++local) {
        const bool m_role = (i + local) % 2 == 0;
        const bool inner = i >= 1 && i <= d - 1 && local >= 1 && local <= d - 1;
        const bool m_edge = m_role && (i == 0 || i == d) && local >= 1 && local <= d - 1;
        const bool o_edge = !m_role && (local == 0 || local == d) && i >= 1 && i <= d - 1;
        if (inner || m_edge || o_edge) add(i, local + patch * (d + 1), patch);
      }
  for (int i = 0; i <= d; ++i) add(i, i % 2 == 1 ? d : d + 1, 2);
  return result;
}

void Geometry::ancilla(int n, int &type, int &u, int &s) const {
  int index = 0;
  for (int i = 0; i <= d; ++i) {
    for (int j = 0; j <= d; ++j) {
      const bool x_type = (i + j) % 2 == 0;
      const bool inner = i >= 1 && i <= d - 1 && j >= 1 && j <= d - 1;
      const bool x_edge = x_type && (i == 0 || i == d) && j >= 1 && j <= d - 1;
      const bool z_edge = !x_type && (j == 0 || j == d) && i >= 1 && i <= d - 1;
      if (!(inner || x_edge || z_edge)) continue;
      if (index == n) {
        type = x_type ? 0 : 1;
        const int v = x_type ? j : d - i;
        u = x_type ? i : j;
        s = slot(u, v);
        return;
      }
      ++index;
    }
  }
  type = -1;
  u = -1;
  s = -1;
}

// Window helpers

Geometry window_geometry(const Window &window) {
  if (!window.two_patches) return Geometry(window.d);
  return Geometry(window.d, 2, window.measured ? 0 : 1);
}

int layer_class(const Window &window, int l) {
  if (l == 0 && window.first) return kClassFirst;
  if (l == window.layers - 1 && window.final) return kClassFinal;
  return kClassBulk;
}

bool neighbour(const Window &window, int l, int u, int s, int dir, int &fl, int &fu, int &fs, bool &boundary) {
  BoundaryKind kind = kNotBoundary;
  const bool exists = neighbour_kind(window, l, u, s, dir, fl, fu, fs, kind);
  boundary = kind != kNotBoundary;
  return exists;
}

bool neighbour_kind(const Window &window, int l, int u, int s, int dir, int &fl, int &fu, int &fs,
                    BoundaryKind &kind) {
  const Geometry geometry = window_geometry(window);
  const int v = geometry.column(u, s);
  const int seam = geometry.seam_slot();
  kind = kNotBoundary;
  int a, b;

  auto mode = [&](int layer) { return window.modes.empty() ? kModeSplit : static_cast<int>(window.modes[layer]); };
  auto merged = [&](int layer) { return mode(layer) == kModeFirstMerged || mode(layer) == kModeMerged; };
  // Seam M plaquettes are measured only while merged, and have no event in the first merged layer
  auto present = [&](int layer, int slot) { return slot != seam || merged(layer); };
  auto eventless = [&](int layer, int slot) { return slot == seam && mode(layer) == kModeFirstMerged; };
  // Strip qubits are live while merged, and in the O graph also in the first split layer (readout)
  auto live = [&](int layer) {
    if (!geometry.strip_qubit(a, b)) return true;
    return merged(layer) || (geometry.frame == 1 && mode(layer) == kModeFirstSplit);
  };
  auto in_circuit = [&](int layer) { return !geometry.strip_qubit(a, b) || merged(layer); };

  if (!present(l, s) || eventless(l, s)) return false;

  // Space edge of the same data qubit, used by the diagonals too
  auto space_far = [&](int space_dir, int &su, int &sv) {
    if (!geometry.data_qubit(u, s, space_dir, a, b)) return false;
    su = (space_dir == kDirNW || space_dir == kDirNE) ? u - 1 : u + 1;
    sv = (space_dir == kDirNW || space_dir == kDirSW) ? v - 1 : v + 1;
    return true;
  };
  auto inside = [&](int sv) { return sv >= 1 && sv <= geometry.column_limit(); };

  int su, sv;
  switch (dir) {
    case kDirNW: case kDirNE: case kDirSW: case kDirSE:
      if (!space_far(dir, su, sv) || !live(l)) return false;
      if (!inside(sv) || !present(l, geometry.slot(su, sv))) {
        kind = kBoundarySpace;
        return true;
      }
      fl = l;
      fu = su;
      fs = geometry.slot(su, sv);
      if (eventless(l, fs)) kind = kBoundaryMerge;
      return true;
    case kDirDN:
      if (l == 0) return false;
      fl = l - 1;
      fu = u;
      fs = s;
      if (l == 1 && window.bottom_open)
        kind = kBoundaryBottom;
      else if (eventless(l - 1, s))
        kind = kBoundaryMerge;
      return true;
    case kDirUP:
      if (l + 1 < window.layers) {
        if (l == 0 && window.bottom_open) return false;
        if (!present(l + 1, s)) {
          kind = kBoundaryTime;
          return true;
        }
        fl = l + 1;
        fu = u;
        fs = s;
        return true;
      }
      if (window.top_open) {
        kind = kBoundaryTime;
        return true;
      }
      return false;
    default: {
      const bool down = dir == kDirDNW || dir == kDirDNE;
      const int space_dir = dir - 6;
      if (down ? l == 0 : l + 1 >= window.layers) return false;
      if (!down && l == 0 && window.bottom_open) return false;
      if (!space_far(space_dir, su, sv)) return false;
      if (!inside(sv)) return false;
      const int far_slot = geometry.slot(su, sv);
      const int lower = down ? l - 1 : l;
      if (!in_circuit(lower) || !present(lower, s) || !present(lower, far_slot)) return false;
      // Seam M plaquette that is not measured in the split round
      if (!down && !present(l + 1, far_slot)) {
        kind = kBoundarySeamEnd;
        return true;
      }
      fl = down ? l - 1 : l + 1;
      fu = su;
      fs = far_slot;
      if (down && l == 1 && window.bottom_open)
        kind = kBoundaryBottom;
      else if (down && eventless(l - 1, far_slot))
        kind = kBoundaryMerge;
      return true;
    }
  }
}

namespace {

int opposite(int dir) {
  static const int table[kDirections] = {kDirSE, kDirSW, kDirNE, kDirNW, kDirUP,
                                         kDirDN, kDirUSE, kDirUSW, kDirDNE, kDirDNW};
  return table[dir];
}

template <typename Table>
auto table_weight(const Window &window, const Table &weights, int l, int u, int s, int dir)
    -> decltype(weights.w[0][0][0][0][0] + 0) {
  const Geometry geometry = window_geometry(window);
  int fl = 0, fu = 0, fs = 0;
  BoundaryKind kind = kNotBoundary;
  if (!neighbour_kind(window, l, u, s, dir, fl, fu, fs, kind)) return -1;
  const bool boundary = kind != kNotBoundary;
  // Bottom- and merge-boundary edges stand for an edge to a detector whose erasure still counts
  const bool replaced = kind == kBoundaryBottom || kind == kBoundaryMerge;
  if (!window.erasures.empty()) {
    if (window.erasures[geometry.address(l, u, s)]) return 0;
    if ((!boundary || replaced) && window.erasures[geometry.address(fl, fu, fs)]) return 0;
  }
  const auto &table = weights.w[window.type];
  int a = 0, b = 0;
  switch (dir) {
    case kDirNW: case kDirNE: case kDirSW: case kDirSE:
      geometry.data_qubit(u, s, dir, a, b);
      return table[layer_class(window, l)][kKindSpace][a][b];
    case kDirDN:
      return table[layer_class(window, l)][kKindTime][u][s];
    case kDirUP:
      if (boundary) return table[kClassBulk][kKindTime][u][s];
      return table[layer_class(window, l + 1)][kKindTime][u][s];
    case kDirDNW: case kDirDNE:
      geometry.data_qubit(u, s, dir, a, b);
      return table[layer_class(window, l)][kKindDiag][a][b];
    default:
      geometry.data_qubit(u, s, dir, a, b);
      return table[layer_class(window, l + 1)][kKindDiag][a][b];
  }
}

// Window graph with every edge stored once, from its canonical end
template <typename W>
struct Graph {
  struct Link {
    int x;
    int y;  // -1 for a boundary edge
    int dir;
    W weight;
  };
  Geometry geometry;
  int count;
  std::vector<Link> links;
  std::vector<int> adjacency;  // [x * 10 + dir] -> link or -1

  template <typename Table>
  Graph(const Window &window, const Table &weights)
      : geometry(window_geometry(window)), count(window.layers * geometry.per_layer), adjacency(count * kDirections, -1) {
    for (int l = 0; l < window.layers; ++l)
      for (int u = 0; u < geometry.rows; ++u)
        for (int s = 0; s < geometry.slots; ++s) {
          const int x = geometry.address(l, u, s);
          for (int dir = 0; dir < kDirections; ++dir) {
            int fl, fu, fs;
            bool boundary;
            if (!neighbour(window, l, u, s, dir, fl, fu, fs, boundary)) continue;
            const W weight = static_cast<W>(table_weight(window, weights, l, u, s, dir));
            if (boundary) {
              adjacency[x * kDirections + dir] = static_cast<int>(links.size());
              links.push_back({x, -1, dir, weight});
              continue;
            }
            const int y = geometry.address(fl, fu, fs);
            if (y < x) continue;
            const int id = static_cast<int>(links.size());
            links.push_back({x, y, dir, weight});
            adjacency[x * kDirections + dir] = id;
            adjacency[y * kDirections + opposite(dir)] = id;
          }
        }
  }

  int far(int link, int x) const { return links[link].x == x ? links[link].y : links[link].x; }

  Edge name(int link) const {
    const Link &edge = links[link];
    const int l = edge.x / geometry.per_layer;
    const int rest = edge.x % geometry.per_layer;
    return Edge{l, rest / geometry.slots, rest % geometry.slots, edge.dir, edge.y < 0};
  }
};

struct Clusters {
  std::vector<int> parent;
  std::vector<uint8_t> parity;
  std::vector<uint8_t> boundary;
  std::vector<uint8_t> member;

  explicit Clusters(int count) : parent(count), parity(count, 0), boundary(count, 0), member(count, 0) {
    for (int x = 0; x < count; ++x) parent[x] = x;
  }

  int find(int x) {
    while (parent[x] != x) {
      parent[x] = parent[parent[x]];
      x = parent[x];
    }
    return x;
  }

  void join(int x, int y) {
    member[x] = 1;
    member[y] = 1;
    x = find(x);
    y = find(y);
    if (x == y) return;
    parent[y] = x;
    parity[x] ^= parity[y];
    boundary[x] |= boundary[y];
  }

  bool growing(int x) {
    if (!member[x]) return false;
    const int root = find(x);
    return parity[root] && !boundary[root];
  }
};

// Breadth-first peeling over grown edges; returns the odd-count edge set
template <typename W>
std::vector<Edge> peel(const Graph<W> &graph, const std::vector<uint8_t> &events, const std::vector<uint8_t> &grown) {
  const int count = graph.count;
  std::vector<uint8_t> reached(count, 0);
  std::vector<int> parent_link(count, -1);
  std::vector<uint8_t> parity(count, 0);
  std::vector<uint8_t> correction(graph.links.size(), 0);

  for (int root = 0; root < count; ++root) {
    if (!events[root] || reached[root]) continue;

    // Search
    std::vector<int> order;
    std::deque<int> queue;
    int boundary_detector = -1;
    int boundary_link = -1;
    reached[root] = 1;
    queue.push_back(root);
    while (!queue.empty()) {
      const int x = queue.front();
      queue.pop_front();
      order.push_back(x);
      if (boundary_detector < 0) {
        for (int dir = 0; dir < kDirections; ++dir) {
          const int link = graph.adjacency[x * kDirections + dir];
          if (link >= 0 && grown[link] && graph.links[link].y < 0) {
            boundary_detector = x;
            boundary_link = link;
            break;
          }
        }
      }
      for (int dir = 0; dir < kDirections; ++dir) {
        const int link = graph.adjacency[x * kDirections + dir];
        if (link < 0 || !grown[link] || graph.links[link].y < 0) continue;
        const int y = graph.far(link, x);
        if (reached[y]) continue;
        reached[y] = 1;
        parent_link[y] = link;
        queue.push_back(y);
      }
    }

    // Parities, leaves first
    for (int x : order) parity[x] = events[x];
    for (size_t i = order.size(); i-- > 1;) {
      const int x = order[i];
      if (!parity[x]) continue;
      correction[parent_link[x]] ^= 1;
      parity[graph.far(parent_link[x], x)] ^= 1;
    }
    if (parity[root]) {
      // An odd tree always touches the boundary once growth has ended
      if (boundary_detector < 0) continue;
      for (int x = boundary_detector; x != root; x = graph.far(parent_link[x], x)) correction[parent_link[x]] ^= 1;
      correction[boundary_link] ^= 1;
    }
  }

  std::vector<Edge> result;
  for (size_t link = 0; link < correction.size(); ++link)
    if (correction[link]) result.push_back(graph.name(static_cast<int>(link)));
  std::sort(result.begin(), result.end());
  return result;
}

template <typename W>
std::vector<Edge> grown_edges(const Graph<W> &graph, const std::vector<uint8_t> &grown) {
  std::vector<Edge> result;
  for (size_t link = 0; link < grown.size(); ++link)
    if (grown[link]) result.push_back(graph.name(static_cast<int>(link)));
  std::sort(result.begin(), result.end());
  return result;
}

std::vector<uint8_t> window_events(const Window &window, int count) {
  std::vector<uint8_t> events(count, 0);
  for (int x = 0; x < count && x < static_cast<int>(window.events.size()); ++x) events[x] = window.events[x] & 1;
  return events;
}

}  // namespace

int edge_weight(const Window &window, const WeightTable &weights, int l, int u, int s, int dir) {
  return table_weight(window, weights, l, u, s, dir);
}

// Integer growth by unit steps

namespace {

WindowResult integer_growth(const Window &window, const WeightTable &weights, bool passes) {
  const Graph<int> graph(window, weights);
  const int count = graph.count;
  const std::vector<uint8_t> events = window_events(window, count);
  Clusters clusters(count);
  std::vector<uint8_t> grown(graph.links.size(), 0);
  WindowResult result;
  result.radius.assign(count, 0);

  for (int x = 0; x < count; ++x)
    if (events[x]) {
      clusters.member[x] = 1;
      clusters.parity[x] = 1;
    }

  // A detector whose edges are all grown keeps its radius
  auto complete = [&](int x) {
    for (int dir = 0; dir < kDirections; ++dir) {
      const int link = graph.adjacency[x * kDirections + dir];
      if (link >= 0 && !grown[link]) return false;
    }
    return true;
  };

  for (;;) {
    bool any = false;
    std::vector<int> growing;
    for (int x = 0; x < count; ++x)
      if (clusters.growing(x)) {
        any = true;
        if (!complete(x)) growing.push_back(x);
      }
    if (!any || growing.empty()) break;
    ++result.steps;

    int step = 1;
    if (passes) {
      step = kRadiusMax;
      for (int x : growing) {
        const int radius = result.radius[x];
        if (radius < kRadiusMax) step = std::min(step, kRadiusMax - radius);
        for (int dir = 0; dir < kDirections; ++dir) {
          const int link = graph.adjacency[x * kDirections + dir];
          if (link < 0 || grown[link]) continue;
          const auto &edge = graph.links[link];
          const int threshold = std::max(edge.weight, 1);
          if (edge.y < 0 || !clusters.member[graph.far(link, x)])
            step = std::min(step, threshold - radius);
          else
            step = std::min(step, (threshold - radius - result.radius[graph.far(link, x)] + 1) / 2);
        }
      }
    }

    for (int x : growing) result.radius[x] = static_cast<uint8_t>(std::min(result.radius[x] + step, kRadiusMax));

    for (int x : growing)
      for (int dir = 0; dir < kDirections; ++dir) {
        const int link = graph.adjacency[x * kDirections + dir];
        if (link < 0 || grown[link]) continue;
        const auto &edge = graph.links[link];
        const int threshold = std::max(edge.weight, 1);
        if (edge.y < 0) {
          if (result.radius[x] < threshold) continue;
          grown[link] = 1;
          clusters.boundary[clusters.find(x)] = 1;
        } else {
          const int y = graph.far(link, x);
          if (result.radius[x] + result.radius[y] < threshold) continue;
          grown[link] = 1;
          clusters.join(x, y);
        }
      }
  }

  result.grown = grown_edges(graph, grown);
  result.correction = peel(graph, events, grown);
  return result;
}

}  // namespace

WindowResult decode_window(const Window &window, const WeightTable &weights) {
  return integer_growth(window, weights, false);
}

WindowResult decode_window_by_passes(const Window &window, const WeightTable &weights) {
  return integer_growth(window, weights, true);
}

// Real-valued growth, advancing to the next edge event

FloatWindowResult decode_window_float(const Window &window, const FloatWeightTable &weights) {
  const Graph<double> graph(window, weights);
  const int count = graph.count;
  const std::vector<uint8_t> events = window_events(window, count);
  Clusters clusters(count);
  std::vector<uint8_t> grown(graph.links.size(), 0);
  FloatWindowResult result;
  result.radius.assign(count, 0.0);
  const double tolerance = 1e-9;

  for (int x = 0; x < count; ++x)
    if (events[x]) {
      clusters.member[x] = 1;
      clusters.parity[x] = 1;
    }

  for (;;) {
    std::vector<uint8_t> growing(count, 0);
    bool any = false;
    for (int x = 0; x < count; ++x) {
      growing[x] = clusters.growing(x);
      any = any || growing[x];
    }
    if (!any) break;
    ++result.events;

    // Distance to the next edge event
    double step = std::numeric_limits<double>::infinity();
    for (int x = 0; x < count; ++x) {
      if (!growing[x]) continue;
      for (int dir = 0; dir < kDirections; ++dir) {
        const int link = graph.adjacency[x * kDirections + dir];
        if (link < 0 || grown[link]) continue;
        const auto &edge = graph.links[link];
        double need;
        if (edge.y < 0) {
          need = edge.weight - result.radius[x];
        } else {
          const int y = graph.far(link, x);
          need = edge.weight - result.radius[x] - result.radius[y];
          if (growing[y]) need /= 2;
        }
        step = std::min(step, need);
      }
    }
    step = std::max(step, 0.0);

    for (int x = 0; x < count; ++x)
      if (growing[x]) result.radius[x] += step;

    for (int x = 0; x < count; ++x) {
      if (!growing[x]) continue;
      for (int dir = 0; dir < kDirections; ++dir) {
        const int link = graph.adjacency[x * kDirections + dir];
        if (link < 0 || grown[link]) continue;
        const auto &edge = graph.links[link];
        if (edge.y < 0) {
          if (result.radius[x] < edge.weight - tolerance) continue;
          grown[link] = 1;
          clusters.boundary[clusters.find(x)] = 1;
        } else {
          const int y = graph.far(link, x);
          if (result.radius[x] + result.radius[y] < edge.weight - tolerance) continue;
          grown[link] = 1;
          clusters.join(x, y);
        }
      }
    }
  }

  result.grown = grown_edges(graph, grown);
  result.correction = peel(graph, events, grown);
  return result;
}

Edge canonical(const Window &window, const Edge &edge) {
  int fl, fu, fs;
  bool boundary;
  if (!neighbour(window, edge.layer, edge.row, edge.slot, edge.dir, fl, fu, fs, boundary) || boundary) {
    Edge named = edge;
    named.boundary = boundary;
    return named;
  }
  const Geometry geometry = window_geometry(window);
  if (geometry.address(fl, fu, fs) > geometry.address(edge.layer, edge.row, edge.slot)) return edge;
  return Edge{fl, fu, fs, opposite(edge.dir), false};
}

std::vector<uint8_t> edge_boundary(const Window &window, const std::vector<Edge> &edges) {
  const Geometry geometry = window_geometry(window);
  std::vector<uint8_t> parity(window.layers * geometry.per_layer, 0);
  for (const Edge &edge : edges) {
    parity[geometry.address(edge.layer, edge.row, edge.slot)] ^= 1;
    if (edge.boundary) continue;
    int fl, fu, fs;
    bool boundary;
    if (neighbour(window, edge.layer, edge.row, edge.slot, edge.dir, fl, fu, fs, boundary) && !boundary)
      parity[geometry.address(fl, fu, fs)] ^= 1;
  }
  return parity;
}

}  // namespace mq
