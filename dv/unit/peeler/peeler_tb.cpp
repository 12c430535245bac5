// Random windows through mq_peeler, checked against the reference model's peeling
#include <algorithm>
#include <cstring>
#include <deque>
#include <numeric>
#include <set>
#include <vector>

#include "Vpeeler_tb.h"
#include "../../model/mq_graph.h"
#include "tb_util.h"

namespace {

using Peeler = Bench<Vpeeler_tb>;

// Window addressing at D_MAX = 17, or at D_MAX = 11 in the lsx build, where
// an M job of two-patch mode has rows of D_MAX slots
#ifndef MQ_PEELER_LSX
#define MQ_PEELER_LSX 0
#endif
constexpr bool kLsx = MQ_PEELER_LSX != 0;
constexpr int kDMax = kLsx ? 11 : 17;
constexpr int kLayerStride = kLsx ? kDMax * (kDMax + 1) : (kDMax + 1) * ((kDMax - 1) / 2);
constexpr int kVertices = 2 * kDMax * kLayerStride;
constexpr int kLayerNotSeen = 2 * kDMax + 1;

constexpr int kNeighbourLatency = 3;
constexpr int kWeightLatency = 2;
constexpr int kRawLatency = 2;
constexpr int kListLatency = 2;
constexpr int kDefectListLatency = 2;
constexpr int kBanks = 2;
constexpr int kTouchedDepth = 768;
constexpr int kClearQueueDepth = 8;
constexpr int kClearFlight = 3;

constexpr uint64_t kSeed = 0x5eed1;
constexpr uint64_t kCycleLimit = 40000000;
constexpr uint64_t kWalkCycleLimit = 400000000;
constexpr int kShortList = 128;
// Lists up to this size put most large clusters into the tree walk.
constexpr int kWalkList = 64;
constexpr int kTimingJobs = 12;
constexpr int kOverflowTimingJobs = 4;
constexpr int kScanClusterSize = 40;

// Windows of one distance
struct Group {
  int distance;
  int windows;
};

constexpr Group kGroups[] = {{3, 400}, {5, 300}, {7, 200}};

constexpr double kEventRates[] = {0.01, 0.03, 0.08, 0.15, 0.3};
constexpr double kErasureRates[] = {0.0, 0.0, 0.03, 0.15};
constexpr double kReadyRates[] = {1.0, 0.8, 0.5, 0.2};
constexpr int kUniformWeights[] = {1, 1, 0, 3, 15};

int row_stride(const mq::Window& window) {
  return window.two_patches && window.measured ? kDMax : (kDMax - 1) / 2;
}

int hardware_address(const mq::Window& window, int l, int u, int s) {
  return l * kLayerStride + u * row_stride(window) + s;
}

std::string edge_name(const mq::Edge& edge) {
  return "(" + std::to_string(edge.layer) + "," + std::to_string(edge.row) + "," +
         std::to_string(edge.slot) + ")" + std::to_string(edge.dir) + (edge.boundary ? "b" : "");
}

std::string edge_list(const std::vector<mq::Edge>& edges) {
  constexpr size_t kShown = 40;
  std::string text = std::to_string(edges.size()) + " edges {";
  for (size_t index = 0; index < edges.size() && index < kShown; ++index)
    text += (index ? " " : "") + edge_name(edges[index]);
  if (edges.size() > kShown) text += " ...";
  return text + "}";
}

// One peel job with its oracle
struct Job {
  int number = 0;
  mq::Window window;
  mq::WeightTable weights;
  mq::WindowResult expected;
  std::string weight_mode;
  double ready_rate = 1.0;
  bool expect_fallback = false;
  bool list_overflow = false;
  // two patches: the role's merge type and the job's signed merge and split layers
  bool merge_xx = false;
  int merge_layer = kLayerNotSeen;
  int split_layer = kLayerNotSeen;

  int detectors() const { return window.layers * mq::window_geometry(window).per_layer; }

  std::string describe() const {
    const mq::Geometry geometry = mq::window_geometry(window);
    std::string text = "window " + std::to_string(number) + " d=" + std::to_string(window.d) +
                       (window.two_patches ? std::string(merge_xx ? " XX" : " ZZ") +
                                                 " measured=" + std::to_string(window.measured) +
                                                 " merge_layer=" + std::to_string(merge_layer) +
                                                 " split_layer=" + std::to_string(split_layer)
                                           : std::string()) +
                       " type=" + std::to_string(window.type) +
                       " layers=" + std::to_string(window.layers) +
                       " top_open=" + std::to_string(window.top_open) +
                       " first=" + std::to_string(window.first) +
                       " final=" + std::to_string(window.final) + " weights=" + weight_mode +
                       " ready=" + std::to_string(ready_rate).substr(0, 4) +
                       " list_overflow=" + std::to_string(list_overflow) + " defects {";
    bool any = false;
    for (int x = 0; x < detectors(); ++x)
      if (window.events[x]) {
        text += (any ? " " : "") + std::to_string(x / geometry.per_layer) + "," +
                std::to_string(x % geometry.per_layer / geometry.slots) + "," +
                std::to_string(x % geometry.slots);
        any = true;
      }
    text += "} erased {";
    any = false;
    for (int x = 0; x < detectors(); ++x)
      if (window.erasures[x]) {
        text += (any ? " " : "") + std::to_string(x);
        any = true;
      }
    return text + "}";
  }
};

// Stimulus

void random_weights(std::mt19937_64& random, Job& job) {
  std::uniform_int_distribution<int> any_weight(0, 15);
  if (std::uniform_int_distribution<int>(0, 2)(random) != 0) {
    job.weight_mode = "random";
    for (auto& type : job.weights.w)
      for (auto& cls : type)
        for (auto& kind : cls)
          for (auto& row : kind)
            for (uint8_t& entry : row) entry = static_cast<uint8_t>(any_weight(random));
    return;
  }
  const int uniform = kUniformWeights[random() % (sizeof kUniformWeights / sizeof(int))];
  job.weight_mode = "uniform " + std::to_string(uniform);
  std::memset(job.weights.w, uniform, sizeof job.weights.w);
}

Job random_job(std::mt19937_64& random, int number, int distance) {
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  Job job;
  job.number = number;
  mq::Window& window = job.window;
  window.d = distance;
  window.type = static_cast<int>(random() % 2);
  window.layers = std::uniform_int_distribution<int>(1, 2 * distance)(random);
  window.first = chance(random) < 0.3;
  window.final = chance(random) < 0.25;
  window.top_open = window.final ? false : chance(random) < 0.6;

  const double event_rate = kEventRates[random() % (sizeof kEventRates / sizeof(double))];
  const double erasure_rate = kErasureRates[random() % (sizeof kErasureRates / sizeof(double))];
  const mq::Geometry geometry(distance);
  window.events.assign(job.detectors(), 0);
  window.erasures.assign(job.detectors(), 0);
  for (int x = 0; x < job.detectors(); ++x) {
    window.events[x] = chance(random) < event_rate;
    const bool final_layer = window.final && x / geometry.per_layer == window.layers - 1;
    window.erasures[x] = !final_layer && chance(random) < erasure_rate;
  }

  random_weights(random, job);
  job.ready_rate = kReadyRates[random() % (sizeof kReadyRates / sizeof(double))];
  job.list_overflow = chance(random) < 0.1;
  job.expected = mq::decode_window(job.window, job.weights);
  return job;
}

// Cluster of every detector from the model's grown edges, -1 when free
std::vector<int> clusters_of(const Job& job) {
  const mq::Window& window = job.window;
  const mq::Geometry geometry = mq::window_geometry(window);
  std::vector<int> parent(job.detectors());
  std::iota(parent.begin(), parent.end(), 0);
  auto find = [&](int x) {
    while (parent[x] != x) x = parent[x] = parent[parent[x]];
    return x;
  };
  std::vector<uint8_t> member(window.events.begin(), window.events.end());
  for (const mq::Edge& edge : job.expected.grown) {
    const int x = geometry.address(edge.layer, edge.row, edge.slot);
    member[x] = 1;
    if (edge.boundary) continue;
    int fl, fu, fs;
    bool open;
    mq::neighbour(window, edge.layer, edge.row, edge.slot, edge.dir, fl, fu, fs, open);
    const int y = geometry.address(fl, fu, fs);
    member[y] = 1;
    parent[find(y)] = find(x);
  }
  std::vector<int> cluster(job.detectors(), -1);
  for (int x = 0; x < job.detectors(); ++x)
    if (member[x]) cluster[x] = find(x);
  return cluster;
}

// Directed windows, each picked as the first of a fixed random sequence that
// has the shape asked for, so the model decides the shape and not this code.
enum class Shape {
  kSpaceBoundaryPath,
  kOpenTopPath,
  kPairAfterClear,
  kClusterDuringScan,
  kLastRootErasedRow,
  kToggleInFlight
};

const char* shape_name(Shape shape) {
  switch (shape) {
    case Shape::kSpaceBoundaryPath: return "lone defect to the space boundary";
    case Shape::kOpenTopPath: return "lone defect to the open top";
    case Shape::kPairAfterClear: return "pair met again after its clear";
    case Shape::kLastRootErasedRow: return "last root shares its radius row with a free erased detector";
    case Shape::kToggleInFlight: return "search list r, a, b, c with parents -, r, r, a and defects r and c";
    default: return "cluster cleared while the overflow scan runs";
  }
}

// Breadth-first search over the model's grown edges from one detector, in
// direction order, as the specification gives it: the detectors in search
// order and the search index of each one's parent (-1 at the root).
void search_order(const Job& job, int root, std::vector<int>& order, std::vector<int>& parent) {
  const mq::Window& window = job.window;
  const mq::Geometry geometry = mq::window_geometry(window);
  const std::set<mq::Edge> grown(job.expected.grown.begin(), job.expected.grown.end());
  std::vector<int> index(job.detectors(), -1);
  order.assign(1, root);
  parent.assign(1, -1);
  index[root] = 0;
  for (size_t next = 0; next < order.size(); ++next) {
    const int x = order[next];
    const int l = x / geometry.per_layer;
    const int u = x % geometry.per_layer / geometry.slots;
    const int s = x % geometry.slots;
    for (int dir = 0; dir < mq::kDirections; ++dir) {
      int fl, fu, fs;
      bool boundary;
      if (!mq::neighbour(window, l, u, s, dir, fl, fu, fs, boundary) || boundary) continue;
      if (!grown.count(mq::canonical(window, mq::Edge{l, u, s, dir, false}))) continue;
      const int y = geometry.address(fl, fu, fs);
      if (index[y] >= 0) continue;
      index[y] = static_cast<int>(order.size());
      order.push_back(y);
      parent.push_back(static_cast<int>(next));
    }
  }
}

bool has_shape(const Job& job, Shape shape) {
  int inner = 0;
  int space_boundary = 0;
  int time_boundary = 0;
  for (const mq::Edge& edge : job.expected.correction) {
    if (!edge.boundary) ++inner;
    else if (edge.dir == mq::kDirUP) ++time_boundary;
    else ++space_boundary;
  }
  if (shape == Shape::kSpaceBoundaryPath)
    return inner >= 2 && space_boundary == 1 && time_boundary == 0;
  if (shape == Shape::kOpenTopPath) return inner >= 2 && time_boundary == 1 && space_boundary == 0;
  // The last listed detector is the root retired last, and an erased detector
  // outside every cluster sits in its radius row, so a radius clear that lands
  // after the clear phase has written that row would bring the erased bit back.
  if (shape == Shape::kLastRootErasedRow) {
    const std::vector<int> cluster = clusters_of(job);
    const mq::Geometry geometry = mq::window_geometry(job.window);
    int last = -1;
    for (int x = 0; x < job.detectors(); ++x)
      if (job.window.events[x] || job.window.erasures[x]) last = x;
    if (last < 0 || !job.window.events[last] || cluster[last] < 0 || inner < 1)
      return false;
    for (int x = 0; x < job.detectors(); ++x)
      if (job.window.events[x] && cluster[x] == cluster[last] && x != last) return false;
    for (int x = 0; x < job.detectors(); ++x)
      if (job.window.erasures[x] && cluster[x] < 0 &&
          x / geometry.slots == last / geometry.slots)
        return true;
    return false;
  }
  // The pass reads c, b, a and r, and a's toggle from c must reach a, which
  // makes a odd, so (c, a) and (a, r) are in the correction.
  if (shape == Shape::kToggleInFlight) {
    const auto& events = job.window.events;
    const int root = static_cast<int>(std::find(events.begin(), events.end(), 1) - events.begin());
    if (root >= job.detectors()) return false;
    std::vector<int> order;
    std::vector<int> parent;
    search_order(job, root, order, parent);
    if (order.size() != 4 || parent != std::vector<int>{-1, 0, 0, 1}) return false;
    if (std::count(events.begin(), events.end(), 1) != 2 || !events[order[3]]) return false;
    return inner == 2 && space_boundary == 0 && time_boundary == 0;
  }
  if (shape == Shape::kClusterDuringScan) {
    const std::vector<int> cluster = clusters_of(job);
    const auto& events = job.window.events;
    const int owner = cluster[std::find(events.begin(), events.end(), 1) - events.begin()];
    return std::count(cluster.begin(), cluster.end(), owner) >= kScanClusterSize;
  }

  // Two defects of one cluster with a defect of another cluster between them
  const std::vector<int> cluster = clusters_of(job);
  std::vector<int> defects;
  for (int x = 0; x < job.detectors(); ++x)
    if (job.window.events[x]) defects.push_back(x);
  for (size_t first = 0; first < defects.size(); ++first) {
    const int owner = cluster[defects[first]];
    int count = 0;
    size_t second = first;
    for (size_t index = 0; index < defects.size(); ++index)
      if (cluster[defects[index]] == owner) {
        ++count;
        if (index > first) second = index;
      }
    if (count != 2 || second <= first + 1) continue;
    for (size_t between = first + 1; between < second; ++between)
      if (cluster[defects[between]] != owner) return inner >= 1;
  }
  return false;
}

Job directed_job(Bench<Vpeeler_tb>& bench, int number, int distance, Shape shape) {
  constexpr int kAttempts = 4000;
  std::mt19937_64 random(kSeed + 100 * distance + static_cast<int>(shape));
  std::uniform_int_distribution<int> any_weight(0, 15);
  for (int attempt = 0; attempt < kAttempts; ++attempt) {
    Job job;
    job.number = number;
    mq::Window& window = job.window;
    window.d = distance;
    window.type = static_cast<int>(random() % 2);
    window.layers = std::uniform_int_distribution<int>(2, std::min(2 * distance, 8))(random);
    if (shape == Shape::kClusterDuringScan) window.layers = 2 * distance;
    window.top_open = shape == Shape::kOpenTopPath;
    window.events.assign(job.detectors(), 0);
    window.erasures.assign(job.detectors(), 0);
    // The scan case puts its defect in the bottom layer, so the scan still has
    // most of the window to read while the cluster is cleared.
    const int defects = shape == Shape::kPairAfterClear ? 3 : 1;
    const int spread =
        shape == Shape::kClusterDuringScan ? mq::Geometry(distance).per_layer : job.detectors();
    for (int index = 0; index < defects; ++index) window.events[random() % spread] = 1;
    if (shape == Shape::kLastRootErasedRow) {
      const int slots = mq::Geometry(distance).slots;
      const int defect = static_cast<int>(std::find(window.events.begin(), window.events.end(), 1) -
                                          window.events.begin());
      window.erasures[defect - defect % slots + static_cast<int>(random() % slots)] = 1;
    }
    job.list_overflow = shape == Shape::kClusterDuringScan;
    for (auto& type : job.weights.w)
      for (auto& cls : type)
        for (auto& kind : cls)
          for (auto& row : kind)
            for (uint8_t& entry : row)
              entry = static_cast<uint8_t>(shape == Shape::kToggleInFlight ? 15 : any_weight(random));

    // Defects r and c with the erased a between them and an erased b next
    // to r, so the first step grows exactly r-a, r-b and a-c.
    if (shape == Shape::kToggleInFlight) {
      const mq::Geometry geometry = mq::window_geometry(window);
      std::fill(window.events.begin(), window.events.end(), 0);
      const int r = static_cast<int>(random() % job.detectors());
      const int l = r / geometry.per_layer;
      const int u = r % geometry.per_layer / geometry.slots;
      const int sl = r % geometry.slots;
      const int first = static_cast<int>(random() % mq::kDirections);
      const int second = static_cast<int>(random() % mq::kDirections);
      const int onward = static_cast<int>(random() % mq::kDirections);
      int al, au, as, bl, bu, bs, cl, cu, cs;
      bool boundary_a, boundary_b, boundary_c;
      if (!mq::neighbour(window, l, u, sl, first, al, au, as, boundary_a) || boundary_a) continue;
      if (!mq::neighbour(window, l, u, sl, second, bl, bu, bs, boundary_b) || boundary_b) continue;
      if (!mq::neighbour(window, al, au, as, onward, cl, cu, cs, boundary_c) || boundary_c) continue;
      window.events[r] = 1;
      window.events[geometry.address(cl, cu, cs)] = 1;
      window.erasures[geometry.address(al, au, as)] = 1;
      window.erasures[geometry.address(bl, bu, bs)] = 1;
    }
    job.weight_mode = std::string("random, ") + shape_name(shape);
    job.ready_rate = 0.8;
    job.expected = mq::decode_window(job.window, job.weights);
    if (has_shape(job, shape)) return job;
  }
  bench.fail(std::string("no window of shape '") + shape_name(shape) + "' at d=" +
             std::to_string(distance) + " in " + std::to_string(kAttempts) + " attempts");
  return Job{};
}

// Windows at d = 17 for the cycle count, with about 70 defects from error
// chains on random edges and weights drawn from 1 to kTimingWeight
Job timing_job(std::mt19937_64& random, int number, bool overflow) {
  constexpr int kDistance = 17;
  constexpr int kErrors = 40;
  constexpr int kTimingWeight = 8;
  Job job;
  job.number = number;
  mq::Window& window = job.window;
  window.d = kDistance;
  window.type = static_cast<int>(random() % 2);
  window.layers = 2 * kDistance;
  window.top_open = random() % 2;
  window.events.assign(job.detectors(), 0);
  window.erasures.assign(job.detectors(), 0);
  const mq::Geometry geometry(kDistance);
  for (int error = 0; error < kErrors; ++error) {
    const int x = static_cast<int>(random() % job.detectors());
    const int l = x / geometry.per_layer;
    const int u = x % geometry.per_layer / geometry.slots;
    const int s = x % geometry.slots;
    int fl, fu, fs;
    bool boundary;
    const int dir = static_cast<int>(random() % mq::kDirections);
    if (!mq::neighbour(window, l, u, s, dir, fl, fu, fs, boundary)) continue;
    window.events[x] ^= 1;
    if (!boundary) window.events[geometry.address(fl, fu, fs)] ^= 1;
  }
  std::uniform_int_distribution<int> weight(1, kTimingWeight);
  for (auto& type : job.weights.w)
    for (auto& cls : type)
      for (auto& kind : cls)
        for (auto& row : kind)
          for (uint8_t& entry : row) entry = static_cast<uint8_t>(weight(random));
  job.weight_mode = "random 1 to " + std::to_string(kTimingWeight);
  job.ready_rate = 1.0;
  job.list_overflow = overflow;
  job.expected = mq::decode_window(job.window, job.weights);
  return job;
}

// Space-boundary edges at weight 15 and every other edge at 0, so one defect in
// the middle layer spreads a hop per step and takes in the whole closed window
// before any of its detectors reaches the boundary.
Job fully_grown_job(int number, int distance, int row = -1, int slot = 1) {
  Job job;
  job.number = number;
  mq::Window& window = job.window;
  window.d = distance;
  window.type = 0;
  window.layers = 2 * distance;
  window.top_open = false;
  window.events.assign(job.detectors(), 0);
  window.erasures.assign(job.detectors(), 0);
  const mq::Geometry geometry(distance);
  window.events[geometry.address(distance, row < 0 ? distance / 2 : row, slot)] = 1;

  std::memset(job.weights.w, 0, sizeof job.weights.w);
  for (auto& type : job.weights.w)
    for (auto& cls : type)
      for (int a = 0; a < distance; ++a) {
        cls[mq::kKindSpace][a][0] = 15;
        cls[mq::kKindSpace][a][distance - 1] = 15;
      }
  job.weight_mode = "space boundary 15, others 0";
  job.ready_rate = 0.5;
  job.expected = mq::decode_window(job.window, job.weights);
  return job;
}

// The first run hands a cluster to the tree walk when its frontier reaches
// the walk limit, 24 entries below the list size.
int walk_limit(int list_depth) { return list_depth - 24; }

// Cycles the tree walk may take for the clusters of a job that could reach
// the walk limit: 128 cycles per detector and search level, for the search
// and the pass, with each cluster's depth from its own breadth-first tree.
uint64_t walk_allowance(const Job& job, int list_depth) {
  constexpr uint64_t kCyclesPerVisit = 128;
  const mq::Window& window = job.window;
  const std::vector<int> cluster = clusters_of(job);
  std::set<int> rooted;
  uint64_t allowance = 0;
  for (int x = 0; x < job.detectors(); ++x) {
    if (cluster[x] < 0 || !(window.events[x] & 1) || rooted.count(cluster[x])) continue;
    rooted.insert(cluster[x]);
    std::vector<int> order;
    std::vector<int> parent;
    search_order(job, x, order, parent);
    if (static_cast<int>(order.size()) <= walk_limit(list_depth)) continue;
    std::vector<int> depth(order.size(), 0);
    int deepest = 0;
    for (size_t index = 1; index < order.size(); ++index) {
      depth[index] = depth[parent[index]] + 1;
      deepest = std::max(deepest, depth[index]);
    }
    allowance += kCyclesPerVisit * order.size() * static_cast<uint64_t>(deepest + 1);
  }
  return allowance;
}

// Longest breadth-first queue of the specification's search from one root,
// the entries appended and not yet taken
int search_frontier(const Job& job, int root) {
  std::vector<int> order;
  std::vector<int> parent;
  search_order(job, root, order, parent);
  int widest = 0;
  for (size_t next = 0, appended = 1; next < order.size(); ++next) {
    while (appended < order.size() && parent[appended] <= static_cast<int>(next)) ++appended;
    widest = std::max(widest, static_cast<int>(appended - next - 1));
  }
  return widest;
}

// The fully grown d = 17 window whose defect in the middle layer gives the
// widest search, taken over the rows and the two outer slots, so the model
// and not this code decides where the frontier passes the walk limit.
Job widest_grown_job(int number) {
  constexpr int kDistance = 17;
  const mq::Geometry geometry(kDistance);
  Job widest;
  int best = -1;
  for (int row = 0; row < geometry.rows; ++row)
    for (const int slot : {0, geometry.slots - 1}) {
      Job job = fully_grown_job(number, kDistance, row, slot);
      const int frontier = search_frontier(job, geometry.address(kDistance, row, slot));
      if (frontier > best) {
        best = frontier;
        widest = job;
      }
    }
  widest.weight_mode += ", search frontier " + std::to_string(best);
  return widest;
}

// Edges between two detectors of the window, by canonical name
int detector_edges(const mq::Window& window) {
  const mq::Geometry geometry = mq::window_geometry(window);
  std::set<mq::Edge> edges;
  for (int l = 0; l < window.layers; ++l)
    for (int u = 0; u < geometry.rows; ++u)
      for (int s = 0; s < geometry.slots; ++s)
        for (int dir = 0; dir < mq::kDirections; ++dir) {
          int fl, fu, fs;
          bool boundary;
          if (mq::neighbour(window, l, u, s, dir, fl, fu, fs, boundary) && !boundary)
            edges.insert(mq::canonical(window, mq::Edge{l, u, s, dir, false}));
        }
  return static_cast<int>(edges.size());
}

// Memory ports of the growth engine, the weight table and the union-find unit
class Memories {
 public:
  explicit Memories(int list_depth) : vertex_words_(kVertices, 0), list_(list_depth, 0) {}

  void load(std::mt19937_64& random, const Job& job) {
    job_ = &job;
    const mq::Window& window = job.window;
    const mq::Geometry geometry = mq::window_geometry(window);
    const int count = job.detectors();

    // Cluster members and their union-find words
    std::vector<int> parent(count);
    std::iota(parent.begin(), parent.end(), 0);
    auto find = [&](int x) {
      while (parent[x] != x) x = parent[x] = parent[parent[x]];
      return x;
    };
    member_.assign(count, 0);
    std::vector<uint8_t> boundary(count, 0);
    for (int x = 0; x < count; ++x) member_[x] = window.events[x];
    for (const mq::Edge& edge : job.expected.grown) {
      const int x = geometry.address(edge.layer, edge.row, edge.slot);
      member_[x] = 1;
      if (edge.boundary) {
        boundary[x] = 1;
        continue;
      }
      int fl, fu, fs;
      bool open;
      mq::neighbour(window, edge.layer, edge.row, edge.slot, edge.dir, fl, fu, fs, open);
      const int y = geometry.address(fl, fu, fs);
      member_[y] = 1;
      parent[find(y)] = find(x);
    }

    std::fill(vertex_words_.begin(), vertex_words_.end(), 0);
    std::vector<std::vector<int>> clusters(count);
    for (int x = 0; x < count; ++x)
      if (member_[x]) clusters[find(x)].push_back(x);
    for (std::vector<int>& cluster : clusters) {
      if (cluster.empty()) continue;
      std::shuffle(cluster.begin(), cluster.end(), random);
      int parity = 0;
      int touches = 0;
      for (int x : cluster) {
        parity ^= window.events[x];
        touches |= boundary[x];
      }
      const int root = cluster[0];
      vertex_words_[hardware(root)] = static_cast<uint16_t>(
          (touches << 14) | (parity << 13) | static_cast<int>(cluster.size()));
      for (size_t index = 1; index < cluster.size(); ++index) {
        const bool direct = random() % 4 != 0;
        const int above = direct ? root : cluster[random() % index];
        vertex_words_[hardware(cluster[index])] = static_cast<uint16_t>(0x8000 | hardware(above));
      }
    }

    for (uint32_t& word : list_) word = static_cast<uint32_t>(random()) & 0x3ffffff;

    // Radius words, and the load's list of defects and erased detectors. A
    // forced overflow cuts the list short, as a burst of joins would.
    radius_words_.assign(count, 0);
    retired_.assign(count, 0);
    defect_list_.clear();
    for (int x = 0; x < count; ++x) {
      radius_words_[x] = static_cast<uint8_t>(radius_word(x));
      if (window.events[x] || window.erasures[x]) defect_list_.push_back(hardware(x));
    }
    list_overflow_ = job.list_overflow || defect_list_.size() > kTouchedDepth;
    list_count_ = std::min<int>(static_cast<int>(defect_list_.size()), kTouchedDepth);
    if (job.list_overflow) list_count_ = static_cast<int>(random() % (list_count_ + 1));
  }

  // Clear of a radius word on rc_*
  std::string retire(int address) {
    const int x = dense(address);
    if (x < 0)
      return "radius clear at address " + std::to_string(address) +
             ", outside the window's detectors";
    if (retired_[x]) return "second radius clear of detector " + std::to_string(x);
    if (!member_[x])
      return "radius clear of detector " + std::to_string(x) + ", which is in no cluster";
    retired_[x] = 1;
    radius_words_[x] = 0;
    return "";
  }

  // After peel_done every cluster member is retired with both words zero, and
  // nothing else was touched.
  std::string check_retired() const {
    for (int x = 0; x < job_->detectors(); ++x) {
      const int address = hardware(x);
      const std::string name =
          "detector " + std::to_string(x) + " (address " + std::to_string(address) + ")";
      if (member_[x] && !retired_[x]) return name + " of a cluster was not retired";
      if (vertex_words_[address] != 0)
        return name + " kept vertex word " + std::to_string(vertex_words_[address]);
      if (!member_[x] && radius_words_[x] != radius_word(x))
        return name + " outside every cluster lost its radius word";
    }
    return "";
  }

  // Live detector of the job at a window address, as a dense model address
  int dense(int address) const {
    const mq::Window& window = job_->window;
    const mq::Geometry geometry = mq::window_geometry(window);
    const int l = address / kLayerStride;
    const int u = address % kLayerStride / row_stride(window);
    const int s = address % kLayerStride % row_stride(window);
    if (l >= window.layers || u >= geometry.rows || s >= geometry.slots) return -1;
    return geometry.address(l, u, s);
  }

  int hardware(int dense_address) const {
    const mq::Geometry geometry = mq::window_geometry(job_->window);
    const int l = dense_address / geometry.per_layer;
    const int rest = dense_address % geometry.per_layer;
    return hardware_address(job_->window, l, rest / geometry.slots, rest % geometry.slots);
  }

  // {cluster flag, defect, erased, radius}
  int radius_word(int x) const {
    const mq::Window& window = job_->window;
    return (member_[x] << 6) | (window.events[x] << 5) | (window.erasures[x] << 4) |
           job_->expected.radius[x];
  }

  struct Neighbourhood {
    int self = 0;
    uint64_t radius = 0;
    int erased = 0;
  };

  Neighbourhood neighbourhood(int address) const {
    Neighbourhood answer;
    const int x = dense(address);
    if (x < 0) return answer;
    const mq::Window& window = job_->window;
    const mq::Geometry geometry = mq::window_geometry(window);
    const int l = x / geometry.per_layer;
    const int u = x % geometry.per_layer / geometry.slots;
    const int s = x % geometry.slots;
    answer.self = radius_words_[x];
    for (int dir = 0; dir < mq::kDirections; ++dir) {
      int fl, fu, fs;
      mq::BoundaryKind kind = mq::kNotBoundary;
      const bool exists = mq::neighbour_kind(window, l, u, s, dir, fl, fu, fs, kind);
      // The lsx build's radius side gives the far erased bit of an edge that
      // replaces a detector, and we leave junk in the other directions, which
      // the peeler must mask itself.
      const bool replaced = kind == mq::kBoundaryMerge || kind == mq::kBoundaryBottom;
      if (kLsx && exists && replaced) {
        answer.erased |= (radius_words_[geometry.address(fl, fu, fs)] >> 4 & 1) << dir;
        continue;
      }
      if (!exists || kind != mq::kNotBoundary) {
        if (kLsx) answer.erased |= static_cast<int>(junk_() & 1) << dir;
        continue;
      }
      const int y = geometry.address(fl, fu, fs);
      answer.radius |= static_cast<uint64_t>(radius_words_[y] & 0xf) << (4 * dir);
      answer.erased |= (radius_words_[y] >> 4 & 1) << dir;
    }
    return answer;
  }

  // Weights of directions 0 to 9 without erasure. Directions with no edge read 0,
  // the value most likely to expose a peeler that follows them.
  uint64_t weights(int type, int u, int s, int cls, int cls_up) const {
    const mq::Geometry geometry = mq::window_geometry(job_->window);
    if (u >= geometry.rows || s >= geometry.slots || cls > 2 || cls_up > 2) return 0;
    const auto& table = job_->weights.w[type];
    const int v = geometry.column(u, s);
    uint64_t word = 0;
    for (int dir = 0; dir < mq::kDirections; ++dir) {
      int a = 0, b = 0;
      int weight = 0;
      const bool qubit = geometry.data_qubit(u, s, dir, a, b);
      const bool west = dir == mq::kDirNW || dir == mq::kDirSW || dir == mq::kDirDNW ||
                        dir == mq::kDirUSW;
      const int far_column = west ? v - 1 : v + 1;
      const bool inner = far_column >= 1 && far_column <= geometry.column_limit();
      switch (dir) {
        case mq::kDirNW: case mq::kDirNE: case mq::kDirSW: case mq::kDirSE:
          if (qubit) weight = table[cls][mq::kKindSpace][a][b];
          break;
        case mq::kDirDN:
          weight = table[cls][mq::kKindTime][u][s];
          break;
        case mq::kDirUP:
          weight = table[cls_up][mq::kKindTime][u][s];
          break;
        case mq::kDirDNW: case mq::kDirDNE:
          if (qubit && inner) weight = table[cls][mq::kKindDiag][a][b];
          break;
        default:
          if (qubit && inner) weight = table[cls_up][mq::kKindDiag][a][b];
          break;
      }
      word |= static_cast<uint64_t>(weight) << (4 * dir);
    }
    return word;
  }

  std::vector<uint16_t>& vertex_words() { return vertex_words_; }
  bool retired(int address) const {
    const int x = dense(address);
    return x >= 0 && retired_[x];
  }
  std::vector<uint32_t>& list() { return list_; }
  const std::vector<int>& defect_list() const { return defect_list_; }
  int list_count() const { return list_count_; }
  bool list_overflow() const { return list_overflow_; }
  int members() const { return static_cast<int>(std::count(member_.begin(), member_.end(), 1)); }

 private:
  const Job* job_ = nullptr;
  std::vector<uint8_t> member_;
  std::vector<uint16_t> vertex_words_;
  std::vector<uint32_t> list_;
  std::vector<uint8_t> radius_words_;
  std::vector<uint8_t> retired_;
  std::vector<int> defect_list_;
  int list_count_ = 0;
  bool list_overflow_ = false;
  mutable std::mt19937_64 junk_{0x5eed3};
};

// Least-squares line through (cluster size, cycles): cycles per detector and
// cycles per cluster
struct Fit {
  double n = 0, sx = 0, sy = 0, sxx = 0, sxy = 0;
  void add(double x, double y) {
    n += 1;
    sx += x;
    sy += y;
    sxx += x * x;
    sxy += x * y;
  }
  void clear() { *this = Fit{}; }
  double slope() const { return (n * sxy - sx * sy) / (n * sxx - sx * sx); }
  double intercept() const { return (sy - slope() * sx) / n; }
};

// A read answer due at a given clock edge
struct Answer {
  uint64_t edge;
  uint64_t data;
  uint64_t extra;
  int self;
};

class Driver {
 public:
  Driver(Peeler& bench, int list_depth)
      : bench_(bench), top_(bench.top()), list_depth_(list_depth), memories_(list_depth) {}

  void reset() {
    Vpeeler_tb& top = top_;
    neighbour_answers_.clear();
    weight_answers_.clear();
    for (auto& answers : raw_answers_) answers.clear();
    list_answers_.clear();
    defect_answers_.clear();
    pass_sizes_.clear();
    pass_size_ = 0;
    clear_queue_ = 0;
    clear_flight_ = 0;
    clear_hold_ = 0;
    top.rst_n = 0;
    top.peel_start = 0;
    top.nb_rvalid = 0;
    top.wrd_rvalid = 0;
    top.ra_rvalid = 0;
    top.sl_rvalid = 0;
    top.dl_rvalid = 0;
    top.dl_count = 0;
    top.dl_overflow = 0;
    top.ce_ready = 0;
    for (int cycle = 0; cycle < 4; ++cycle) bench_.step();
    top.rst_n = 1;
  }

  enum Outcome { kDone, kInterrupted, kFailed };

  // Runs one job to peel_done and gives the XOR of the emitted edges. With
  // reset_after set, rst_n is pulled that many cycles into the peel instead.
  Outcome run(std::mt19937_64& random, const Job& job, std::vector<mq::Edge>& observed,
              bool& fallback, uint64_t reset_after = 0) {
    Vpeeler_tb& top = top_;
    const mq::Window& window = job.window;
    const mq::Geometry geometry = mq::window_geometry(window);
    std::uniform_real_distribution<double> chance(0.0, 1.0);

    memories_.load(random, job);
    top.cfg_two_patches = window.two_patches;
    top.job_measured = window.measured;
    top.job_merge_layer = job.merge_layer & 0x7f;
    top.job_split_layer = job.split_layer & 0x7f;
    top.cfg_distance = window.d;
    top.job_type = window.type;
    top.job_layers = window.layers;
    top.job_top_open = window.top_open;
    top.job_first = window.first;
    top.job_final = window.final;
    top.dl_count = memories_.list_count();
    top.dl_overflow = memories_.list_overflow();
    for (int cycle = 0; cycle < 2; ++cycle) idle(random);

    std::set<mq::Edge> correction;
    const uint64_t limit =
        4000 + 400 * static_cast<uint64_t>(job.detectors()) + walk_allowance(job, list_depth_);
    const uint64_t start = bench_.cycle();
    bool done = false;
    fallback = false;
    top.peel_start = 1;
    while (!done && !bench_.failed()) {
      const uint64_t clock_edge = bench_.cycle() + 1;
      drive_answers(random, clock_edge);
      top.ce_ready = chance(random) < job.ready_rate;
      top.clk = 0;
      top.eval();

      take_requests(clock_edge, window.type);
      if (kLsx && top.eval_valid) check_erased(job);
      if (top.ce_valid && top.ce_ready) {
        const mq::Edge named{top.ce_layer, top.ce_row, top.ce_slot, top.ce_dir, false};
        int fl, fu, fs;
        bool boundary;
        if (named.layer >= window.layers || named.row >= geometry.rows ||
            named.slot >= geometry.slots ||
            !mq::neighbour(window, named.layer, named.row, named.slot, named.dir, fl, fu, fs,
                           boundary)) {
          bench_.fail(job.describe() + ": emitted edge " + edge_name(named) +
                      ", which is not in the window");
          break;
        }
        const mq::Edge canonical = mq::canonical(window, named);
        if (!correction.erase(canonical)) correction.insert(canonical);
      }
      if (top.peel_done) {
        if (!top.rc_idle)
          bench_.fail(job.describe() + ": peel_done while a radius clear has not landed");
        done = true;
        fallback = top.peel_fallback;
      }

      // Cycles of each cluster's search and pass against its size, for the
      // clusters that fit the list
      if (top.cluster_start) search_from_ = bench_.cycle();
      if (top.search_end) {
        if (!top.slow_cluster)
          search_fit_.add(top.search_entries, static_cast<double>(bench_.cycle() - search_from_ + 1));
        pass_sizes_.push_back(top.slow_cluster ? 0 : top.search_entries);
      }
      if (top.pass_begin && !pass_sizes_.empty()) {
        pass_from_ = bench_.cycle();
        pass_size_ = pass_sizes_.front();
        pass_sizes_.pop_front();
      }
      if (top.pass_end && pass_size_ > 0) {
        pass_fit_.add(pass_size_, static_cast<double>(bench_.cycle() - pass_from_ + 1));
        pass_size_ = 0;
      }
      // Cycles of each tree walk against its cluster's size and depth
      if (top.walk_start) {
        walk_from_ = bench_.cycle();
        walk_members_ = 1;
        walk_depth_ = 0;
      }
      if (top.walk_claim) ++walk_members_;
      if (top.walk_running) walk_depth_ = std::max(walk_depth_, static_cast<int>(top.walk_level));
      if (top.walk_done) {
        const uint64_t taken = bench_.cycle() - walk_from_ + 1;
        ++walks_;
        walk_cycles_ += taken;
        walk_members_total_ += walk_members_;
        walk_work_ += static_cast<uint64_t>(walk_members_) * (walk_depth_ + 1);
        if (taken > walk_longest_) {
          walk_longest_ = taken;
          walk_longest_members_ = walk_members_;
          walk_longest_depth_ = walk_depth_;
        }
      }
      if (top.claim_marked) ++claim_marks_;
      if (top.pass_marked) ++pass_marks_;
      bench_.step();
      top.peel_start = 0;
      if (!done && reset_after && bench_.cycle() - start == reset_after) {
        reset();
        cycles_ += bench_.cycle() - start;
        return kInterrupted;
      }
      if (bench_.cycle() - start > limit) {
        bench_.fail(job.describe() + ": no peel_done within " + std::to_string(limit) +
                    " cycles");
        break;
      }
    }
    observed.assign(correction.begin(), correction.end());
    last_cycles_ = bench_.cycle() - start;
    cycles_ += last_cycles_;
    if (done && !bench_.failed()) {
      const std::string retired = memories_.check_retired();
      if (!retired.empty()) bench_.fail(job.describe() + ": " + retired);
    }
    if (bench_.failed()) {
      // Assertion and port failures name no window, so the stimulus goes ahead of the result line.
      std::printf("stimulus of the failing peel: %s\n", job.describe().c_str());
      return kFailed;
    }
    return done ? kDone : kFailed;
  }

  uint64_t cycles() const { return cycles_; }
  void print_walks() const {
    if (walks_ == 0) return;
    std::printf("tree walks: %llu clusters of %.1f detectors on average, %.1f cycles a walk, "
                "%.2f cycles per detector and level; longest %llu cycles for %d detectors of depth %d\n",
                static_cast<unsigned long long>(walks_),
                static_cast<double>(walk_members_total_) / walks_,
                static_cast<double>(walk_cycles_) / walks_,
                static_cast<double>(walk_cycles_) / walk_work_,
                static_cast<unsigned long long>(walk_longest_), walk_longest_members_, walk_longest_depth_);
  }
  uint64_t walks() const { return walks_; }
  uint64_t claim_marks() const { return claim_marks_; }
  Fit& search_fit() { return search_fit_; }
  Fit& pass_fit() { return pass_fit_; }
  uint64_t pass_marks() const { return pass_marks_; }
  uint64_t seam_erased_checks() const { return seam_erased_checks_; }
  uint64_t last_cycles() const { return last_cycles_; }
  int last_members() const { return memories_.members(); }

 private:
  // The far erased bits that the weights of the detector under evaluation
  // take, against the edges of the model that replace or reach an erased
  // detector
  void check_erased(const Job& job) {
    Vpeeler_tb& top = top_;
    const mq::Window& window = job.window;
    const mq::Geometry geometry = mq::window_geometry(window);
    const int x = memories_.dense(top.eval_addr);
    if (x < 0) {
      bench_.fail(job.describe() + ": detector at address " + std::to_string(top.eval_addr) +
                  " evaluated, outside the window");
      return;
    }
    const int l = x / geometry.per_layer;
    const int u = x % geometry.per_layer / geometry.slots;
    const int s = x % geometry.slots;
    for (int dir = 0; dir < mq::kDirections; ++dir) {
      int fl, fu, fs;
      mq::BoundaryKind kind = mq::kNotBoundary;
      const bool exists = mq::neighbour_kind(window, l, u, s, dir, fl, fu, fs, kind);
      const bool counts = exists && (kind == mq::kNotBoundary || kind == mq::kBoundaryMerge ||
                                     kind == mq::kBoundaryBottom);
      // A detector of a cluster peeled earlier has lost its erased bit with
      // its radius word, so the bit is the one at the neighbourhood read.
      const bool expected = counts && (read_erased_[top.eval_addr] >> dir & 1);
      const bool observed = top.eval_erased >> dir & 1;
      if (expected != observed) {
        bench_.fail(job.describe() + ": detector (" + std::to_string(l) + "," + std::to_string(u) + "," +
                    std::to_string(s) + ") takes far erased bit " + std::to_string(observed) +
                    " in direction " + std::to_string(dir) + ", the model " + std::to_string(expected));
        return;
      }
      if (expected && kind == mq::kBoundaryMerge && window.erasures[geometry.address(fl, fu, fs)])
        ++seam_erased_checks_;
    }
  }

  void idle(std::mt19937_64& random) {
    drive_answers(random, bench_.cycle() + 1);
    top_.ce_ready = 0;
    top_.clk = 0;
    top_.eval();
    take_requests(bench_.cycle() + 1, top_.job_type);
    bench_.step();
  }

  // Answers due at this edge, and junk on the data lines of every idle answer port
  void drive_answers(std::mt19937_64& random, uint64_t edge) {
    Vpeeler_tb& top = top_;
    top.rc_idle = clear_queue_ == 0 && clear_flight_ == 0 && clear_hold_ == 0;
    top.nb_rvalid = due(neighbour_answers_, edge);
    top.nb_self = top.nb_rvalid ? neighbour_answers_.front().self : random() & 0x7f;
    top.nb_radius = top.nb_rvalid ? neighbour_answers_.front().data : random() & 0xffffffffffULL;
    top.nb_erased = top.nb_rvalid ? neighbour_answers_.front().extra : random() & 0x3ff;
    if (top.nb_rvalid) neighbour_answers_.pop_front();

    top.wrd_rvalid = due(weight_answers_, edge);
    top.wrd_weights = top.wrd_rvalid ? weight_answers_.front().data : random() & 0xffffffffffULL;
    if (top.wrd_rvalid) weight_answers_.pop_front();

    top.ra_rvalid = 0;
    top.ra_rdata = 0;
    for (int bank = 0; bank < kBanks; ++bank) {
      const bool valid = due(raw_answers_[bank], edge);
      const uint32_t data = valid ? raw_answers_[bank].front().data : random() & 0xffff;
      top.ra_rvalid |= valid << bank;
      top.ra_rdata |= data << (16 * bank);
      if (valid) raw_answers_[bank].pop_front();
    }

    top.dl_rvalid = due(defect_answers_, edge);
    top.dl_addr = top.dl_rvalid ? defect_answers_.front().data : random() & 0x1fff;
    if (top.dl_rvalid) defect_answers_.pop_front();

    top.sl_rvalid = due(list_answers_, edge);
    top.sl_rdata = top.sl_rvalid ? list_answers_.front().data : random() & 0x3ffffff;
    if (top.sl_rvalid) list_answers_.pop_front();
  }

  static bool due(std::deque<Answer>& answers, uint64_t edge) {
    return !answers.empty() && answers.front().edge == edge;
  }

  // Requests sampled at this edge. Reads see every earlier write.
  void take_requests(uint64_t edge, int type) {
    Vpeeler_tb& top = top_;
    if (top.nb_valid) {
      const Memories::Neighbourhood answer = memories_.neighbourhood(top.nb_addr);
      if (top.nb_addr < kVertices) read_erased_[top.nb_addr] = answer.erased;
      neighbour_answers_.push_back(
          {edge + kNeighbourLatency, answer.radius, static_cast<uint64_t>(answer.erased),
           answer.self});
    }
    if (top.wrd_valid) {
      if (top.wrd_type != type)
        bench_.fail("weight read of type " + std::to_string(top.wrd_type) + " in a job of type " +
                    std::to_string(type));
      weight_answers_.push_back({edge + kWeightLatency,
                                 memories_.weights(top.wrd_type, top.wrd_row, top.wrd_slot,
                                                   top.wrd_class, top.wrd_class_up),
                                 0, 0});
    }
    // The growth engine writes a radius clear as one masked entry, which we
    // let land kClearFlight cycles later. We sometimes hold rc_idle low for a
    // few more cycles, so that peel_done must follow the port and not a count
    // of its own.
    const bool clear_issue = clear_queue_ > 0;
    if (clear_issue) --clear_queue_;
    const bool clear_lands = clear_flight_ >> (kClearFlight - 1) & 1;
    clear_flight_ = (clear_flight_ << 1 | clear_issue) & ((1 << kClearFlight) - 1);
    if (clear_hold_ > 0) --clear_hold_;
    if (clear_lands && hold_random_() % 2) clear_hold_ = 1 + static_cast<int>(hold_random_() % 6);
    if (top.rc_valid) {
      const std::string error = memories_.retire(top.rc_addr);
      if (!error.empty()) bench_.fail(error);
      if (++clear_queue_ > kClearQueueDepth)
        bench_.fail("more than " + std::to_string(kClearQueueDepth) +
                    " radius clears waiting");
    }
    for (int bank = 0; bank < kBanks; ++bank) {
      if (!(top.ra_valid >> bank & 1)) continue;
      const bool write = top.ra_write >> bank & 1;
      const int address = top.ra_addr >> (13 * bank) & 0x1fff;
      const uint16_t data = top.ra_wdata >> (16 * bank) & 0xffff;
      if (address >= kVertices || (write && memories_.dense(address) < 0)) {
        bench_.fail("vertex word " + std::string(write ? "write" : "read") + " at address " +
                    std::to_string(address) + ", outside the window's detectors");
      } else if ((address & 1) != bank) {
        bench_.fail("vertex word address " + std::to_string(address) + " on the port of bank " +
                    std::to_string(bank));
      } else if (write && data != 0 && memories_.retired(address)) {
        bench_.fail("vertex word " + std::to_string(data) + " written at address " +
                    std::to_string(address) + " after the detector was retired");
      } else if (write) {
        memories_.vertex_words()[address] = data;
      } else {
        raw_answers_[bank].push_back({edge + kRawLatency, memories_.vertex_words()[address], 0, 0});
      }
    }
    if (top.dl_valid) {
      const int index = top.dl_index;
      if (memories_.list_overflow() || index >= memories_.list_count()) {
        bench_.fail("defect list read at index " + std::to_string(index) + " of " +
                    std::to_string(memories_.list_count()) +
                    (memories_.list_overflow() ? " after an overflow" : ""));
      } else {
        const uint64_t entry = static_cast<uint64_t>(memories_.defect_list()[index]);
        defect_answers_.push_back({edge + kDefectListLatency, entry, 0, 0});
      }
    }
    // A list read returns the entry as it was before a write in the same cycle.
    if (top.sl_rd_valid) {
      const int index = top.sl_rd_index;
      if (index >= list_depth_)
        bench_.fail("search list read at " + std::to_string(index) + " beyond its " +
                    std::to_string(list_depth_) + " entries");
      else
        list_answers_.push_back({edge + kListLatency, memories_.list()[index], 0, 0});
    }
    if (top.sl_valid) {
      const int index = top.sl_index;
      if (index >= list_depth_ || !top.sl_write)
        bench_.fail("search list write at " + std::to_string(index) + " beyond its " +
                    std::to_string(list_depth_) + " entries or without sl_write");
      else
        memories_.list()[index] = top.sl_wdata;
    }
  }

  Peeler& bench_;
  Vpeeler_tb& top_;
  int list_depth_;
  Memories memories_;
  std::deque<Answer> neighbour_answers_;
  std::deque<Answer> weight_answers_;
  std::deque<Answer> raw_answers_[kBanks];
  std::deque<Answer> list_answers_;
  std::deque<Answer> defect_answers_;
  std::vector<int> read_erased_ = std::vector<int>(kVertices, 0);
  uint64_t cycles_ = 0;
  uint64_t claim_marks_ = 0;
  uint64_t walk_from_ = 0;
  int walk_members_ = 0;
  int walk_depth_ = 0;
  uint64_t walks_ = 0;
  uint64_t walk_cycles_ = 0;
  uint64_t walk_members_total_ = 0;
  uint64_t walk_work_ = 0;
  uint64_t walk_longest_ = 0;
  int walk_longest_members_ = 0;
  int walk_longest_depth_ = 0;
  Fit search_fit_;
  Fit pass_fit_;
  uint64_t search_from_ = 0;
  uint64_t pass_from_ = 0;
  int pass_size_ = 0;
  std::deque<int> pass_sizes_;
  uint64_t pass_marks_ = 0;
  uint64_t last_cycles_ = 0;
  uint64_t seam_erased_checks_ = 0;
  int clear_queue_ = 0;
  int clear_flight_ = 0;
  int clear_hold_ = 0;
  std::mt19937_64 hold_random_{0x5eed2};
};

// Compares one job's result with the model
void check(Peeler& bench, const Job& job, const std::vector<mq::Edge>& observed, bool fallback,
           int list_depth) {
  if (observed != job.expected.correction) {
    bench.fail(job.describe() + ": expected " + edge_list(job.expected.correction) +
               ", observed " + edge_list(observed));
    return;
  }
  const std::vector<uint8_t> ends = mq::edge_boundary(job.window, observed);
  for (int x = 0; x < job.detectors(); ++x)
    if (ends[x] != (job.window.events[x] & 1)) {
      bench.fail(job.describe() + ": boundary of the correction differs from the defects at " +
                 std::to_string(x) + ", observed " + edge_list(observed));
      return;
    }
  // The search list holds every detector of a d = 7 window at full depth,
  // and no frontier reaches the walk limit.
  if (fallback && walk_limit(list_depth) >= job.detectors())
    bench.fail(job.describe() + ": peel_fallback with a " + std::to_string(list_depth) +
               "-word search list");
  if (!fallback && job.expect_fallback)
    bench.fail(job.describe() + ": no peel_fallback with a " + std::to_string(list_depth) +
               "-word search list");
}

// The test is named after the search list depth, which only the build knows.
int built_list_depth() {
  VerilatedContext context;
  Vpeeler_tb probe{&context};
  probe.eval();
  const int depth = probe.sl_depth;
  probe.final();
  return depth;
}


// Two-patch windows of the lsx build

int layer_mode(int l, int merge_layer, int split_layer) {
  if (l == merge_layer) return mq::kModeFirstMerged;
  if (l == split_layer) return mq::kModeFirstSplit;
  if (l > merge_layer && l < split_layer) return mq::kModeMerged;
  return mq::kModeSplit;
}

// A seam M detector exists only in merged layers, and has no event in the
// first merged layer.
bool seam_position(const mq::Window& window, int s) {
  return window.two_patches && window.measured && s == (window.d - 1) / 2;
}

bool present(const mq::Window& window, int l, int s) {
  const int mode = window.modes.empty() ? mq::kModeSplit : window.modes[l];
  return !seam_position(window, s) || mode == mq::kModeFirstMerged || mode == mq::kModeMerged;
}

bool eventless(const mq::Window& window, int l, int s) {
  return seam_position(window, s) && !window.modes.empty() && window.modes[l] == mq::kModeFirstMerged;
}

// The window shell of a two-patch job: role, modes and flags
Job surgery_shell(std::mt19937_64& random, int number, int distance, bool merge_xx, int type, int layers,
                  int merge_layer, int split_layer) {
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  Job job;
  job.number = number;
  job.merge_xx = merge_xx;
  job.merge_layer = merge_layer;
  job.split_layer = split_layer;
  mq::Window& window = job.window;
  window.d = distance;
  window.type = type;
  window.two_patches = true;
  window.measured = type == (merge_xx ? 0 : 1);
  window.layers = layers;
  for (int l = 0; l < layers; ++l) window.modes.push_back(static_cast<uint8_t>(layer_mode(l, merge_layer, split_layer)));
  window.first = chance(random) < 0.3;
  // The final layer is always split.
  window.final = window.modes[layers - 1] == mq::kModeSplit && chance(random) < 0.25;
  window.top_open = window.final ? false : chance(random) < 0.6;
  window.events.assign(job.detectors(), 0);
  window.erasures.assign(job.detectors(), 0);
  job.ready_rate = kReadyRates[random() % (sizeof kReadyRates / sizeof(double))];
  return job;
}

Job surgery_job(std::mt19937_64& random, int number, int distance, bool merge_xx, int layers, int merge_layer,
                int split_layer) {
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  Job job = surgery_shell(random, number, distance, merge_xx, static_cast<int>(random() % 2), layers, merge_layer,
                          split_layer);
  mq::Window& window = job.window;
  const mq::Geometry geometry = mq::window_geometry(window);
  const double event_rate = kEventRates[random() % (sizeof kEventRates / sizeof(double))];
  const double erasure_rate = kErasureRates[random() % (sizeof kErasureRates / sizeof(double))];
  for (int x = 0; x < job.detectors(); ++x) {
    const int l = x / geometry.per_layer;
    const int s = x % geometry.slots;
    if (!present(window, l, s)) continue;
    const bool final_layer = window.final && l == window.layers - 1;
    // seam ancillas of the first merged layer are erased more often
    const double rate = eventless(window, l, s) ? 0.3 : erasure_rate;
    window.erasures[x] = !final_layer && chance(random) < rate;
    window.events[x] = !eventless(window, l, s) && chance(random) < event_rate;
  }
  random_weights(random, job);
  job.list_overflow = chance(random) < 0.1;
  job.expected = mq::decode_window(job.window, job.weights);
  return job;
}

// The example of an erased seam ancilla: a defect in the first merged layer
// next to the seam, its edge to the erased ancilla at table weight 4 and its
// edge to the unerased one at 2. With the erasure the first edge has weight 0
// and must be in the correction. The defect sits west of the seam in row 2 or
// east of it in row 1.
Job seam_example(Peeler& bench, std::mt19937_64& random, int number, int distance, bool merge_xx, bool east) {
  constexpr int kLayers = 6;
  constexpr int kMergeLayer = 1;
  constexpr int kSplitLayer = 4;
  const int type = merge_xx ? 0 : 1;
  Job job = surgery_shell(random, number, distance, merge_xx, type, kLayers, kMergeLayer, kSplitLayer);
  mq::Window& window = job.window;
  window.first = false;
  window.final = false;
  window.top_open = false;
  const mq::Geometry geometry = mq::window_geometry(window);
  const int seam = (distance - 1) / 2;
  const int row = east ? 1 : 2;
  const int slot = east ? seam + 1 : seam - 1;
  const int erased_dir = east ? mq::kDirNW : mq::kDirNE;
  const int cheap_dir = east ? mq::kDirSW : mq::kDirSE;
  window.events[geometry.address(kMergeLayer, row, slot)] = 1;
  window.erasures[geometry.address(kMergeLayer, row - 1, seam)] = 1;
  std::memset(job.weights.w, 4, sizeof job.weights.w);
  int a = 0, b = 0;
  geometry.data_qubit(row, slot, cheap_dir, a, b);
  job.weights.w[type][mq::kClassBulk][mq::kKindSpace][a][b] = 2;
  job.weight_mode = std::string("4, 2 on the edge away from the erased seam ancilla, defect ") +
                    (east ? "east" : "west") + " of the seam";
  job.ready_rate = 0.8;
  job.expected = mq::decode_window(job.window, job.weights);
  const mq::Edge wanted{kMergeLayer, row, slot, erased_dir, true};
  if (std::find(job.expected.correction.begin(), job.expected.correction.end(), wanted) ==
      job.expected.correction.end())
    bench.fail(job.describe() + ": the model's correction " + edge_list(job.expected.correction) +
               " does not take the merge-boundary edge " + edge_name(wanted));
  return job;
}

bool peel_and_check(Peeler& bench, Driver& driver, std::mt19937_64& timing, const Job& job, int list_depth,
                    int& fallbacks, int& edges) {
  std::vector<mq::Edge> observed;
  bool fallback = false;
  if (driver.run(timing, job, observed, fallback) != Driver::kDone) return false;
  check(bench, job, observed, fallback, list_depth);
  fallbacks += fallback;
  edges += static_cast<int>(observed.size());
  return !bench.failed();
}

void lsx_suite(Peeler& bench, Driver& driver, std::mt19937_64& timing, int list_depth, int& number, int& fallbacks,
               int& edges) {
  std::mt19937_64 stimulus(kSeed + 3);

  // One-patch windows, as before the two-patch mode
  for (int distance = 3; distance <= kDMax && !bench.failed(); distance += 2)
    for (int window = 0; window < 40 && !bench.failed(); ++window)
      peel_and_check(bench, driver, timing, random_job(stimulus, number++, distance), list_depth, fallbacks, edges);

  for (const bool merge_xx : {true, false}) {
    for (int distance = 3; distance <= kDMax && !bench.failed(); distance += 2) {
      // The erased seam example, on both sides of the seam
      for (const bool east : {false, true}) {
        if (bench.failed()) return;
        const Job job = seam_example(bench, stimulus, number++, distance, merge_xx, east);
        if (bench.failed()) return;
        peel_and_check(bench, driver, timing, job, list_depth, fallbacks, edges);
      }

      // t_m at every layer of the window, on the commit line, below the
      // window and not yet seen, each with t_s on the next round, later or
      // not yet seen
      const int layers = std::uniform_int_distribution<int>(1, 2 * distance)(stimulus);
      std::vector<int> merges;
      for (int layer = -1; layer <= layers; ++layer) merges.push_back(layer);
      merges.push_back(kLayerNotSeen);
      for (const int merge_layer : merges) {
        std::vector<int> splits;
        if (merge_layer == kLayerNotSeen) {
          splits.push_back(kLayerNotSeen);
        } else {
          splits.push_back(merge_layer + 1);
          splits.push_back(std::uniform_int_distribution<int>(merge_layer + 1, layers + 1)(stimulus));
          splits.push_back(kLayerNotSeen);
          // a merge and a split both below the window
          if (merge_layer == -1) splits.push_back(-1);
        }
        for (const int split_layer : splits) {
          if (bench.failed()) return;
          const Job job = surgery_job(stimulus, number++, distance, merge_xx, layers, merge_layer, split_layer);
          peel_and_check(bench, driver, timing, job, list_depth, fallbacks, edges);
        }
      }

      // Full-height windows with the merge inside
      for (int window = 0; window < 10 && !bench.failed(); ++window) {
        const int full = 2 * distance;
        const int merge_layer = std::uniform_int_distribution<int>(0, full - 1)(stimulus);
        const int split_layer = std::uniform_int_distribution<int>(merge_layer + 1, full + 1)(stimulus);
        const Job job = surgery_job(stimulus, number++, distance, merge_xx, full, merge_layer, split_layer);
        peel_and_check(bench, driver, timing, job, list_depth, fallbacks, edges);
      }
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  const int list_depth = built_list_depth();
  const std::string name = std::string(kLsx ? "peeler_lsx_sl" : "peeler_sl") + std::to_string(list_depth);
  // The tree walk of a short list takes most large clusters, at tens of
  // cycles per detector and level.
  Peeler bench(name.c_str(), argc, argv, list_depth <= kWalkList ? kWalkCycleLimit : kCycleLimit);
  Vpeeler_tb& top = bench.top();
  top.clk = 0;
  top.eval();

  // Timing draws its own numbers, so both list depths see the same windows.
  std::mt19937_64 stimulus(kSeed);
  std::mt19937_64 timing(kSeed + 1);
  Driver driver(bench, list_depth);
  driver.reset();

  int number = 0;
  int fallbacks = 0;
  int edges = 0;
  int resets = 0;
  if (kLsx) {
    lsx_suite(bench, driver, timing, list_depth, number, fallbacks, edges);
  } else {
    for (const Group& group : kGroups) {
      for (int window = 0; window < group.windows && !bench.failed(); ++window) {
        const Job job = random_job(stimulus, number++, group.distance);
        std::vector<mq::Edge> observed;
        bool fallback = false;

        // A few peels are cut by a reset and then run again from the start.
        if (std::uniform_int_distribution<int>(0, 19)(timing) == 0) {
          const uint64_t reset_after = std::uniform_int_distribution<uint64_t>(1, 300)(timing);
          const Driver::Outcome outcome = driver.run(timing, job, observed, fallback, reset_after);
          if (outcome == Driver::kFailed) break;
          resets += outcome == Driver::kInterrupted;
        }

        if (driver.run(timing, job, observed, fallback) != Driver::kDone) break;
        check(bench, job, observed, fallback, list_depth);
        fallbacks += fallback;
        edges += static_cast<int>(observed.size());
      }
    }

    // The whole window at d = 7, and at d = 17 with the full list, where the
    // defect in the middle layer takes in every detector within 15 hops
    // before its radius reaches the boundary weight. The search frontier
    // from there comes closest to the list size.
    for (const int distance : {7, 17}) {
      if (bench.failed() || (distance == 17 && list_depth < 512 && list_depth > kWalkList)) break;
      Job job = fully_grown_job(number++, distance);
      job.expect_fallback = list_depth < job.detectors();
      const mq::Geometry geometry(job.window.d);
      int inner_grown = 0;
      for (const mq::Edge& edge : job.expected.grown) inner_grown += !edge.boundary;
      if (distance == 7 && inner_grown != detector_edges(job.window)) {
        bench.fail(job.describe() + ": the model grew " + std::to_string(inner_grown) + " of " +
                   std::to_string(detector_edges(job.window)) +
                   " edges, so the window is not fully grown");
      } else {
        std::vector<mq::Edge> observed;
        bool fallback = false;
        if (driver.run(timing, job, observed, fallback) == Driver::kDone) {
          check(bench, job, observed, fallback, list_depth);
          fallbacks += fallback;
          edges += static_cast<int>(observed.size());
        }
      }
    }

    // Directed shapes at d = 5 and d = 17
    for (const int distance : {5, 17}) {
      for (const Shape shape : {Shape::kSpaceBoundaryPath, Shape::kOpenTopPath,
                                Shape::kPairAfterClear, Shape::kClusterDuringScan,
                                Shape::kLastRootErasedRow, Shape::kToggleInFlight}) {
        if (bench.failed()) break;
        if (shape == Shape::kClusterDuringScan && distance < 17) continue;
        const Job job = directed_job(bench, number++, distance, shape);
        if (bench.failed()) break;
        std::vector<mq::Edge> observed;
        bool fallback = false;
        if (driver.run(timing, job, observed, fallback) != Driver::kDone) break;
        check(bench, job, observed, fallback, list_depth);
        fallbacks += fallback;
        edges += static_cast<int>(observed.size());
      }
    }

    // Peel cycles at d = 17, always ready, from the defect list and after an
    // overflow. The scan of the overflow path also has to leave the growth
    // engine its cycles for the radius clears of big clusters.
    std::mt19937_64 timing_stimulus(kSeed + 2);
    for (const bool overflow : {false, true}) {
      uint64_t timed_cycles = 0;
      uint64_t timed_max = 0;
      int timed_defects = 0;
      int timed_members = 0;
      int timed_jobs = 0;
      const int jobs = overflow ? kOverflowTimingJobs : kTimingJobs;
      driver.search_fit().clear();
      driver.pass_fit().clear();
      for (int index = 0; index < jobs && !bench.failed(); ++index) {
        const Job job = timing_job(timing_stimulus, number++, overflow);
        std::vector<mq::Edge> observed;
        bool fallback = false;
        if (driver.run(timing, job, observed, fallback) != Driver::kDone) break;
        check(bench, job, observed, fallback, list_depth);
        fallbacks += fallback;
        edges += static_cast<int>(observed.size());
        timed_cycles += driver.last_cycles();
        timed_max = std::max(timed_max, driver.last_cycles());
        const auto& events = job.window.events;
        timed_defects += static_cast<int>(std::count(events.begin(), events.end(), 1));
        timed_members += driver.last_members();
        ++timed_jobs;
      }
      if (!bench.failed() && timed_jobs > 0)
        std::printf("d=17 peel%s: %d windows, %.1f defects and %.1f cluster detectors a window, "
                    "%.1f cycles a window from peel_start to peel_done, at most %llu\n",
                    overflow ? " after an overflow" : "", timed_jobs,
                    static_cast<double>(timed_defects) / timed_jobs,
                    static_cast<double>(timed_members) / timed_jobs,
                    static_cast<double>(timed_cycles) / timed_jobs,
                    static_cast<unsigned long long>(timed_max));
      if (!bench.failed() && !overflow && driver.search_fit().n > 2)
        std::printf("d=17 clusters: %.0f, search %.2f cycles per cluster detector and %.1f per cluster, "
                    "pass %.2f cycles per cluster detector and %.1f per cluster\n",
                    driver.search_fit().n, driver.search_fit().slope(), driver.search_fit().intercept(),
                    driver.pass_fit().slope(), driver.pass_fit().intercept());
    }

    // With the full list, the fully grown d = 17 window with the widest
    // search must enter the tree walk, which the normal list size reaches
    // nowhere else in this testbench.
    if (!bench.failed() && list_depth == 512) {
      const Job job = widest_grown_job(number++);
      const uint64_t walks_before = driver.walks();
      // its own answer timing, so the windows after it see the same as before
      std::mt19937_64 walk_timing(kSeed + 5);
      std::vector<mq::Edge> observed;
      bool fallback = false;
      if (driver.run(walk_timing, job, observed, fallback) == Driver::kDone) {
        check(bench, job, observed, fallback, list_depth);
        fallbacks += fallback;
        edges += static_cast<int>(observed.size());
        if (!bench.failed() && driver.walks() == walks_before)
          bench.fail(job.describe() + ": no tree walk with a " + std::to_string(list_depth) +
                     "-word search list");
        if (!bench.failed())
          std::printf("widest d=17 window (%s): %llu cycles from peel_start to peel_done\n",
                      job.weight_mode.c_str(), static_cast<unsigned long long>(driver.last_cycles()));
      }
    }
  }

  // A short list must overflow on more than the fully grown window.
  if (!bench.failed() && list_depth <= kShortList && fallbacks < 2)
    bench.fail("only " + std::to_string(fallbacks) + " peel_fallback pulses with a " +
               std::to_string(list_depth) + "-word search list");
  if (!bench.failed() && list_depth <= kWalkList && driver.walks() < 20)
    bench.fail("only " + std::to_string(driver.walks()) + " tree walks with a " +
               std::to_string(list_depth) + "-word search list");
  if (!bench.failed()) driver.print_walks();

  // The parent cache changes no result, only cycles, so its use is checked here.
  // Forwarding changes results only in rare cases, so its use is checked here.
  if (!bench.failed() && driver.claim_marks() == 0)
    bench.fail("no claim was forwarded into a far end whose read was in flight");
  if (!bench.failed() && driver.pass_marks() == 0)
    bench.fail("no toggle was forwarded into an entry whose read was in flight");

  // The erased seam ancillas must have reached the weights of their neighbours.
  if (!bench.failed() && kLsx && driver.seam_erased_checks() == 0)
    bench.fail("no merge-boundary edge took the far erased bit of a seam ancilla");

  if (!bench.failed() && kLsx)
    std::printf("%llu far erased bits of erased seam ancillas taken by merge-boundary edges\n",
                static_cast<unsigned long long>(driver.seam_erased_checks()));
  if (!bench.failed())
    std::printf("%d windows, %d correction edges, %d fallbacks, %d resets, %llu cycles\n", number,
                edges, fallbacks, resets, static_cast<unsigned long long>(driver.cycles()));
  return bench.finish();
}
