// Growth engine and union-find against the unit-step model
#include <algorithm>
#include <cstring>
#include <deque>
#include <set>
#include <vector>

#include "../../model/mq_graph.h"
#include "Vgrowth_tb.h"
#include "tb_util.h"

namespace {

// Window address strides of the build: D_MAX = 17 in the mem build, and
// D_MAX = 11 in the lsx build, where M rows of two patches have a stride of 11
#ifdef MQ_LSX
constexpr bool kLsxBuild = true;
constexpr int kDMax = 11;
constexpr int kLayerStride = 132;
constexpr int kMeasuredStride = 11;
#else
constexpr bool kLsxBuild = false;
constexpr int kDMax = 17;
constexpr int kLayerStride = 144;
constexpr int kMeasuredStride = 8;
#endif
constexpr int kRowStride = (kDMax - 1) / 2;
// a search list entry holds two window addresses
constexpr uint64_t kListMask = (uint64_t{1} << (kDMax == 17 ? 26 : 24)) - 1;
constexpr int kLayerNotSeen = 2 * kDMax + 1;
constexpr int kModeLayerMask = (kDMax == 17 ? 1 << 7 : 1 << 6) - 1;
constexpr int kHistoryLatency = 2;
constexpr int kLayerWords = (kLayerStride + 31) / 32;
constexpr int kWeightLatency = 2;
constexpr int kNeighbourLatency = 3;
constexpr int kListLatency = 2;
constexpr uint32_t kWatchdog = 0x40000;
constexpr uint64_t kPhaseLimit = 300000;
constexpr uint64_t kCycleLimit = 40000000;

using Growth = Bench<Vgrowth_tb>;

struct Job {
  mq::Window window;
  mq::WeightTable weights;
  std::string weights_label = "uniform 1";
  // window layers of t_m and t_s as the job descriptor gives them
  int merge_layer = kLayerNotSeen;
  int split_layer = kLayerNotSeen;
};

struct Scenario {
  int d;
  int jobs;
  double event_rate;
  double erasure_rate;
  int weight_max;     // random weights from 0 to weight_max, or uniform below 0
  bool full_height;   // every window 2d layers high
};

int row_stride(const mq::Window& window) {
  return window.two_patches && window.measured ? kMeasuredStride : kRowStride;
}

int hardware_address(const mq::Window& window, int l, int u, int s) {
  return l * kLayerStride + u * row_stride(window) + s;
}

std::string position(int l, int u, int s) {
  return "(" + std::to_string(l) + "," + std::to_string(u) + "," + std::to_string(s) + ")";
}

// Stimulus summary for a failure line, listing the first defects and erasures
std::string describe(const Job& job, const std::string& label) {
  const mq::Window& window = job.window;
  const mq::Geometry geometry = mq::window_geometry(window);
  std::string text = label + " d=" + std::to_string(window.d) + " type=" + std::to_string(window.type) +
                     (window.two_patches ? (window.measured ? " two patches M" : " two patches O") : "") +
                     (window.two_patches ? " merge layer " + std::to_string(job.merge_layer) + " split layer " +
                                               std::to_string(job.split_layer)
                                         : "") +
                     " layers=" + std::to_string(window.layers) + (window.top_open ? " open" : " closed") +
                     (window.first ? " first" : "") + (window.final ? " final" : "") + " weights " +
                     job.weights_label;
  std::string defects;
  std::string erased;
  int defect_count = 0;
  int erased_count = 0;
  for (int l = 0; l < window.layers; ++l)
    for (int u = 0; u < geometry.rows; ++u)
      for (int s = 0; s < geometry.slots; ++s) {
        const int x = geometry.address(l, u, s);
        if (window.events[x] && ++defect_count <= 8) defects += " " + position(l, u, s);
        if (window.erasures[x] && ++erased_count <= 8) erased += " " + position(l, u, s);
      }
  text += ", " + std::to_string(defect_count) + " defects" + defects;
  if (defect_count > 8) text += " ...";
  text += ", " + std::to_string(erased_count) + " erased" + erased;
  if (erased_count > 8) text += " ...";
  return text;
}

// Radii after every pass of the hardware's pass rule, with the model's edges and weights. Each pass grows
// every detector of an odd cluster that has an ungrown edge by the largest step that overshoots no edge.
std::vector<std::vector<uint8_t>> radii_by_pass(const mq::Window& window, const mq::WeightTable& weights) {
  const mq::Geometry geometry = mq::window_geometry(window);
  const int count = window.layers * geometry.per_layer;
  struct Link {
    int far;  // -1 for a boundary edge
    int threshold;
  };
  std::vector<std::vector<Link>> links(static_cast<size_t>(count));
  for (int l = 0; l < window.layers; ++l)
    for (int u = 0; u < geometry.rows; ++u)
      for (int s = 0; s < geometry.slots; ++s)
        for (int dir = 0; dir < mq::kDirections; ++dir) {
          int fl = 0, fu = 0, fs = 0;
          bool boundary = false;
          if (!mq::neighbour(window, l, u, s, dir, fl, fu, fs, boundary)) continue;
          const int threshold = std::max(mq::edge_weight(window, weights, l, u, s, dir), 1);
          links[static_cast<size_t>(geometry.address(l, u, s))].push_back(
              {boundary ? -1 : geometry.address(fl, fu, fs), threshold});
        }

  std::vector<int> parent(static_cast<size_t>(count));
  std::vector<uint8_t> parity(static_cast<size_t>(count), 0);
  std::vector<uint8_t> touches(static_cast<size_t>(count), 0);
  std::vector<uint8_t> member(static_cast<size_t>(count), 0);
  for (int x = 0; x < count; ++x) {
    parent[static_cast<size_t>(x)] = x;
    if (window.events[static_cast<size_t>(x)]) {
      member[static_cast<size_t>(x)] = 1;
      parity[static_cast<size_t>(x)] = 1;
    }
  }
  auto find = [&](int x) {
    while (parent[static_cast<size_t>(x)] != x) x = parent[static_cast<size_t>(x)];
    return x;
  };
  auto join = [&](int x, int y) {
    member[static_cast<size_t>(x)] = member[static_cast<size_t>(y)] = 1;
    const int a = find(x);
    const int b = find(y);
    if (a == b) return;
    parent[static_cast<size_t>(b)] = a;
    parity[static_cast<size_t>(a)] ^= parity[static_cast<size_t>(b)];
    touches[static_cast<size_t>(a)] |= touches[static_cast<size_t>(b)];
  };
  std::vector<uint8_t> radius(static_cast<size_t>(count), 0);
  auto grown = [&](int x, const Link& link) {
    const int sum = radius[static_cast<size_t>(x)] + (link.far < 0 ? 0 : radius[static_cast<size_t>(link.far)]);
    return sum >= link.threshold;
  };

  std::vector<std::vector<uint8_t>> passes;
  for (;;) {
    std::vector<int> growing;
    bool any = false;
    for (int x = 0; x < count; ++x) {
      if (!member[static_cast<size_t>(x)]) continue;
      const int root = find(x);
      if (!parity[static_cast<size_t>(root)] || touches[static_cast<size_t>(root)]) continue;
      any = true;
      bool complete = true;
      for (const Link& link : links[static_cast<size_t>(x)]) complete = complete && grown(x, link);
      if (!complete) growing.push_back(x);
    }
    if (!any || growing.empty()) break;
    int step = mq::kRadiusMax;
    for (int x : growing) {
      const int r = radius[static_cast<size_t>(x)];
      if (r < mq::kRadiusMax) step = std::min(step, mq::kRadiusMax - r);
      for (const Link& link : links[static_cast<size_t>(x)]) {
        if (grown(x, link)) continue;
        if (link.far < 0 || !member[static_cast<size_t>(link.far)])
          step = std::min(step, link.threshold - r);
        else
          step = std::min(step, (link.threshold - r - radius[static_cast<size_t>(link.far)] + 1) / 2);
      }
    }
    // edges grown before the step stay grown, so only new ones join clusters
    std::vector<std::pair<int, Link>> before;
    for (int x : growing)
      for (const Link& link : links[static_cast<size_t>(x)])
        if (!grown(x, link)) before.push_back({x, link});
    for (int x : growing)
      radius[static_cast<size_t>(x)] = static_cast<uint8_t>(std::min(radius[static_cast<size_t>(x)] + step, mq::kRadiusMax));
    for (const auto& entry : before) {
      if (!grown(entry.first, entry.second)) continue;
      if (entry.second.far < 0) touches[static_cast<size_t>(find(entry.first))] = 1;
      else join(entry.first, entry.second.far);
    }
    passes.push_back(radius);
  }
  return passes;
}

// The pass rule as the engine runs it, taken on the radii after a pass. Clusters are the components of the
// grown edges with the defects, and the detectors that must grow in the next pass are those of odd clusters
// away from the boundary with an edge not grown. The next step must be at least 1 and at most the rule's
// smallest share, and every one of those detectors must gain exactly the step.
class StepRule {
 public:
  StepRule(const mq::Window& window, const mq::WeightTable& weights) : window_(window) {
    const mq::Geometry geometry = mq::window_geometry(window);
    count_ = window.layers * geometry.per_layer;
    links_.resize(static_cast<size_t>(count_));
    for (int l = 0; l < window.layers; ++l)
      for (int u = 0; u < geometry.rows; ++u)
        for (int s = 0; s < geometry.slots; ++s)
          for (int dir = 0; dir < mq::kDirections; ++dir) {
            int fl = 0, fu = 0, fs = 0;
            bool boundary = false;
            if (!mq::neighbour(window, l, u, s, dir, fl, fu, fs, boundary)) continue;
            const int threshold = std::max(mq::edge_weight(window, weights, l, u, s, dir), 1);
            links_[static_cast<size_t>(geometry.address(l, u, s))].push_back(
                {boundary ? -1 : geometry.address(fl, fu, fs), threshold});
          }
  }

  int count() const { return count_; }

  // Detectors that must grow on these radii, and the rule's smallest share (0 when none must grow)
  void growing(const std::vector<uint8_t>& radius, std::vector<uint8_t>& grows, int& share) const {
    std::vector<int> parent(static_cast<size_t>(count_));
    for (int x = 0; x < count_; ++x) parent[static_cast<size_t>(x)] = x;
    auto find = [&](int x) {
      while (parent[static_cast<size_t>(x)] != x) x = parent[static_cast<size_t>(x)];
      return x;
    };
    auto grown = [&](int x, const Link& link) {
      const int sum = radius[static_cast<size_t>(x)] + (link.far < 0 ? 0 : radius[static_cast<size_t>(link.far)]);
      return sum >= link.threshold;
    };
    std::vector<uint8_t> member(static_cast<size_t>(count_), 0);
    for (int x = 0; x < count_; ++x) {
      if (window_.events[static_cast<size_t>(x)]) member[static_cast<size_t>(x)] = 1;
      for (const Link& link : links_[static_cast<size_t>(x)]) {
        if (link.far < 0 || !grown(x, link)) continue;
        member[static_cast<size_t>(x)] = member[static_cast<size_t>(link.far)] = 1;
        const int a = find(x);
        const int b = find(link.far);
        if (a != b) parent[static_cast<size_t>(b)] = a;
      }
    }
    std::vector<uint8_t> parity(static_cast<size_t>(count_), 0);
    std::vector<uint8_t> touches(static_cast<size_t>(count_), 0);
    for (int x = 0; x < count_; ++x) {
      if (!member[static_cast<size_t>(x)]) continue;
      const int root = find(x);
      if (window_.events[static_cast<size_t>(x)]) parity[static_cast<size_t>(root)] ^= 1;
      for (const Link& link : links_[static_cast<size_t>(x)])
        if (link.far < 0 && grown(x, link)) touches[static_cast<size_t>(root)] = 1;
    }
    grows.assign(static_cast<size_t>(count_), 0);
    share = mq::kRadiusMax + 1;
    for (int x = 0; x < count_; ++x) {
      if (!member[static_cast<size_t>(x)]) continue;
      const int root = find(x);
      if (!parity[static_cast<size_t>(root)] || touches[static_cast<size_t>(root)]) continue;
      const int r = radius[static_cast<size_t>(x)];
      bool complete = true;
      for (const Link& link : links_[static_cast<size_t>(x)]) {
        if (grown(x, link)) continue;
        complete = false;
        if (link.far < 0 || !member[static_cast<size_t>(link.far)])
          share = std::min(share, link.threshold - r);
        else
          share = std::min(share, (link.threshold - r - radius[static_cast<size_t>(link.far)] + 1) / 2);
      }
      if (complete) continue;
      grows[static_cast<size_t>(x)] = 1;
      if (r < mq::kRadiusMax) share = std::min(share, mq::kRadiusMax - r);
    }
    if (share > mq::kRadiusMax) share = 0;
  }

 private:
  struct Link {
    int far;  // -1 for a boundary edge
    int threshold;
  };
  const mq::Window& window_;
  int count_ = 0;
  std::vector<std::vector<Link>> links_;
};

class Driver {
 public:
  Driver(Growth& bench, bool trace) : bench_(bench), top_(bench.top()), filler_(77), trace_(trace) {}

  void reset() {
    top_.rst_n = 0;
    top_.cfg_distance = 3;
    top_.cfg_watchdog = kWatchdog;
    top_.job_type = 0;
    top_.cfg_two_patches = 0;
    top_.job_measured = 0;
    top_.job_merge_layer = kLayerNotSeen;
    top_.job_split_layer = kLayerNotSeen;
    top_.job_layers = 1;
    top_.job_top_open = 1;
    top_.job_first = 0;
    top_.job_final = 0;
    top_.init_start = 0;
    top_.load_start = 0;
    top_.grow_start = 0;
    top_.grow_abandon = 0;
    top_.peel_start = 0;
    top_.peel_done = 0;
    top_.clear_start = 0;
    top_.nb_valid = 0;
    top_.nb_addr = 0;
    top_.sl_valid = 0;
    top_.sl_write = 0;
    top_.sl_index = 0;
    top_.sl_wdata = 0;
    top_.sl_rd_valid = 0;
    top_.sl_rd_index = 0;
    top_.dl_valid = 0;
    top_.dl_index = 0;
    top_.rc_valid = 0;
    top_.rc_addr = 0;
    for (int index = 0; index < 4; ++index) tick();
    top_.rst_n = 1;
    tick();
  }

  bool init() {
    top_.init_start = 1;
    tick();
    top_.init_start = 0;
    uint64_t waited = 0;
    while (!(init_done_ && uf_init_done_)) {
      if (++waited > kPhaseLimit) {
        bench_.fail("init sweep never finished: expected init_done and uf_init_done, observed init_done=" +
                    std::to_string(init_done_) + " uf_init_done=" + std::to_string(uf_init_done_));
        return false;
      }
      tick();
    }
    return true;
  }

  // One job through load, grow, peel-window readback and clear. False after a failure.
  bool run(const Job& job, const std::string& label) {
    current_ = job;
    job_ = &current_;
    label_ = label;
    const mq::Window& window = job.window;
    const mq::WindowResult expected = mq::decode_window(window, job.weights);
    const mq::WindowResult by_passes = mq::decode_window_by_passes(window, job.weights);
    if (by_passes.radius != expected.radius || by_passes.grown != expected.grown) {
      bench_.fail(describe(job, label) + ": the model's growth by passes differs from its growth by unit steps");
      return false;
    }

    top_.cfg_distance = window.d;
    top_.cfg_two_patches = window.two_patches;
    top_.job_measured = window.two_patches && window.measured;
    top_.job_merge_layer = job.merge_layer & kModeLayerMask;
    top_.job_split_layer = job.split_layer & kModeLayerMask;
    top_.job_type = window.type;
    top_.job_layers = window.layers;
    top_.job_top_open = window.top_open;
    top_.job_first = window.first;
    top_.job_final = window.final;

    if (!phase(top_.load_start, load_done_, "load")) return false;
    grow_error_ = false;
    const mq::Geometry geometry = mq::window_geometry(window);
    shadow_.assign(static_cast<size_t>(window.layers * kLayerStride), 0);
    pass_radii_.clear();
    if (!phase(top_.grow_start, grow_done_, "grow")) return false;
    if (!check_steps(job, geometry)) return false;
    if (exact_passes_ && !compare_passes(job, geometry)) return false;
    if (grow_error_) {
      bench_.fail(describe(job, label) + ": expected grow_done without grow_error, observed grow_error");
      return false;
    }

    top_.peel_start = 1;
    peel_window_ = true;
    tick();
    top_.peel_start = 0;
    std::vector<Readback> observed;
    if (!read_back(observed)) return false;
    if (!check_search_list()) return false;
    if (!check_defect_list()) return false;
    if (!check_radius_clear()) return false;
    top_.peel_done = 1;
    tick();
    top_.peel_done = 0;
    peel_window_ = false;

    if (!phase(top_.clear_start, clear_done_, "clear")) return false;
    if (!compare(expected, observed)) return false;
    if (bench_.failed()) return false;
    return true;
  }

  // Also compare the radii after every pass with radii_by_pass
  void exact_passes(bool on) { exact_passes_ = on; }
  uint64_t passes_compared() const { return passes_compared_; }
  uint64_t engine_passes() const { return engine_passes_; }
  uint64_t rule_passes() const { return rule_passes_; }
  uint64_t steps_checked() const { return steps_checked_; }
  uint64_t steps_at_share() const { return steps_at_share_; }

  uint64_t fallback_cycles() const { return fallback_cycles_; }
  uint64_t cycles() const { return now_; }
  uint64_t union_pairs() const { return union_pairs_; }
  uint64_t recheck_full_cycles() const { return recheck_full_cycles_; }

 private:
  struct Request {
    uint64_t due;
    int first;
    int second;
    int third;
    int fourth;
  };

  struct Readback {
    int self;
    uint64_t radius;
    int erased;
  };

  // Drive the responses due now, sample the requests of this cycle, then clock
  void tick() {
    serve_history();
    serve_weights();
    top_.eval();
    if (top_.rst_n) sample();
    clock();
  }

  // Bench::step with the job named in the failure, so that an assertion or
  // watchdog failure still says which stimulus caused it
  void clock() {
    VerilatedContext& context = bench_.context();
    top_.clk = 0;
    top_.eval();
    context.timeInc(1);
    top_.clk = 1;
    top_.eval();
    context.timeInc(1);
    ++now_;
    if (context.gotError()) fail_now("assertion failed, message above");
    if (now_ > kCycleLimit) fail_now("cycle watchdog expired");
  }

  // Outputs as the consumers see them before the edge. Nothing is sampled in
  // reset, where the registers still hold their random start values.
  void sample() {
    if (top_.hrd_valid) {
      if (job_ && top_.hrd_type != job_->window.type)
        fail_now("history read of type " + std::to_string(top_.hrd_type) + " during a job of type " +
                 std::to_string(job_->window.type));
      history_.push_back({now_ + kHistoryLatency, top_.hrd_layer, 0, 0, 0});
    }
    if (top_.wrd_valid) {
      if (top_.wrd_class > mq::kClassFinal || top_.wrd_class_up > mq::kClassFinal)
        fail_now("weight read with class " + std::to_string(top_.wrd_class) + " and class above " +
                 std::to_string(top_.wrd_class_up));
      weights_.push_back({now_ + kWeightLatency, top_.wrd_row, top_.wrd_slot, top_.wrd_class, top_.wrd_class_up});
    }
    if (top_.init_done) init_done_ = true;
    if (top_.uf_init_done) uf_init_done_ = true;
    if (top_.load_done) load_done_ = true;
    if (top_.grow_done) {
      grow_done_ = true;
      grow_error_ = top_.grow_error;
    }
    if (top_.clear_done) clear_done_ = true;
    if (top_.fallback) ++fallback_cycles_;
    if (top_.union_pair) ++union_pairs_;
    if (top_.recheck_full) ++recheck_full_cycles_;
    if (job_) watch_radius_writes();
    if (trace_)
      std::fprintf(stderr, "%llu:%s%s%s%s%s%s%s%s%s%s%s\n", static_cast<unsigned long long>(now_),
                   top_.load_start ? " load_start" : "", top_.load_done ? " load_done" : "",
                   top_.grow_start ? " grow_start" : "", top_.grow_done ? " grow_done" : "",
                   top_.peel_start ? " peel_start" : "", top_.peel_done ? " peel_done" : "",
                   top_.clear_start ? " clear_start" : "", top_.clear_done ? " clear_done" : "",
                   top_.nb_valid ? " nb_valid" : "", top_.nb_rvalid ? " nb_rvalid" : "",
                   top_.sl_rvalid ? " sl_rvalid" : "");

    // Peel-window reads. The engine uses the same RAMs while it grows, so the
    // response valids are only checked inside the window.
    if (!peel_window_) return;
    if (top_.nb_rvalid) {
      if (neighbour_requests_.empty() || neighbour_requests_.front().due != now_) {
        fail_now("nb_rvalid without a request three cycles earlier");
      } else {
        const int address = neighbour_requests_.front().first;
        neighbour_requests_.pop_front();
        (*neighbour_out_)[static_cast<size_t>(address)] = {top_.nb_self, top_.nb_radius, top_.nb_erased};
        neighbour_seen_[static_cast<size_t>(address)] = 1;
      }
    } else if (!neighbour_requests_.empty() && neighbour_requests_.front().due == now_) {
      fail_now("nb_rvalid missing three cycles after the read of address " +
               std::to_string(neighbour_requests_.front().first));
      neighbour_requests_.pop_front();
    }

    if (top_.sl_rvalid) {
      if (list_requests_.empty() || list_requests_.front().due != now_) {
        fail_now("sl_rvalid without a read two cycles earlier (" + std::to_string(list_requests_.size()) +
                 " reads pending, last write at cycle " + std::to_string(last_list_write_) + ")");
      } else {
        const Request request = list_requests_.front();
        list_requests_.pop_front();
        if (static_cast<int>(top_.sl_rdata) != request.second)
          fail_now("search list entry " + std::to_string(request.first) + ": expected " +
                   std::to_string(request.second) + ", observed " + std::to_string(top_.sl_rdata));
      }
    } else if (!list_requests_.empty() && list_requests_.front().due == now_) {
      fail_now("sl_rvalid missing two cycles after the read of entry " + std::to_string(list_requests_.front().first));
      list_requests_.pop_front();
    }
  }

  // Radius entries as written, by physical word and entry, and a copy of every
  // detector's radius at the end of each pass
  void watch_radius_writes() {
    const mq::Window& window = job_->window;
    const mq::Geometry geometry = mq::window_geometry(window);
    constexpr int kSlots = kLsxBuild ? kDMax : kRowStride;
    if (trace_ && top_.radius_wr_valid)
      std::fprintf(stderr, "%llu: radius write layer %d/%d row %d/%d mask %x pass_end %d\n",
                   static_cast<unsigned long long>(now_), top_.radius_wr_layer_quotient, top_.radius_wr_layer_remainder,
                   top_.radius_wr_row_quotient, top_.radius_wr_row_remainder, top_.radius_wr_mask, top_.pass_end);
    if (trace_ && top_.pass_end) std::fprintf(stderr, "%llu: pass end\n", static_cast<unsigned long long>(now_));
    if (top_.radius_wr_valid) {
      const int layer = top_.radius_wr_layer_quotient * 3 + top_.radius_wr_layer_remainder;
      int row = top_.radius_wr_row_quotient * 3 + top_.radius_wr_row_remainder;
      if (kLsxBuild && row >= kDMax + 1) row -= kDMax + 1;
      for (int entry = 0; entry < kSlots; ++entry) {
        if (!((top_.radius_wr_mask >> entry) & 1)) continue;
        const int bit = entry * 7;
        const uint32_t value = radius_write_bits(bit);
        const size_t index = static_cast<size_t>(layer * kLayerStride + row * kSlots + entry);
        if (layer < window.layers && index < shadow_.size()) shadow_[index] = static_cast<uint8_t>(value & 0xf);
      }
    }
    if (!top_.pass_end) return;
    std::vector<uint8_t> radii(static_cast<size_t>(window.layers * geometry.per_layer), 0);
    for (int l = 0; l < window.layers; ++l)
      for (int u = 0; u < geometry.rows; ++u)
        for (int s = 0; s < geometry.slots; ++s) {
          const bool folded = kLsxBuild && u >= kDMax + 1;
          const int row = folded ? u - (kDMax + 1) : u;
          const int entry = folded ? s + (kDMax + 1) / 2 : s;
          radii[static_cast<size_t>(geometry.address(l, u, s))] =
              shadow_[static_cast<size_t>(l * kLayerStride + row * kSlots + entry)];
        }
    pass_radii_.push_back(radii);
  }

  uint32_t radius_write_bits(int bit) const {
#ifdef MQ_LSX
    const uint64_t low = top_.radius_wr_data[bit / 32] >> (bit % 32);
    const uint64_t high = (bit / 32 + 1 < 3) ? static_cast<uint64_t>(top_.radius_wr_data[bit / 32 + 1]) << (32 - bit % 32) : 0;
    return static_cast<uint32_t>((low | high) & 0x7f);
#else
    return static_cast<uint32_t>((top_.radius_wr_data >> bit) & 0x7f);
#endif
  }

  // Every pass against the step rule. The engine's first pass takes step 0 and
  // only collects shares, so it must leave every radius at 0.
  bool check_steps(const Job& job, const mq::Geometry& geometry) {
    const StepRule rule(job.window, job.weights);
    std::vector<uint8_t> before(static_cast<size_t>(rule.count()), 0);
    std::vector<uint8_t> grows;
    for (size_t pass = 0; pass < pass_radii_.size(); ++pass) {
      const std::vector<uint8_t>& after = pass_radii_[pass];
      int share = 0;
      if (pass > 0)
        rule.growing(before, grows, share);
      else
        grows.assign(static_cast<size_t>(rule.count()), 0);
      int step = -1;
      for (int x = 0; x < rule.count(); ++x) {
        const int gained = after[static_cast<size_t>(x)] - before[static_cast<size_t>(x)];
        const bool must = grows[static_cast<size_t>(x)] != 0;
        if (must && step < 0) step = gained;
        if ((must && gained == step) || (!must && gained == 0)) continue;
        const int l = x / geometry.per_layer;
        const int u = (x % geometry.per_layer) / geometry.slots;
        const int s = x % geometry.slots;
        const std::string expected = must ? "the step " + std::to_string(step) + " of the pass" : "no change";
        bench_.fail(describe(job, label_) + ": pass " + std::to_string(pass + 1) + " took detector " +
                    position(l, u, s) + " from radius " + std::to_string(before[static_cast<size_t>(x)]) + " to " +
                    std::to_string(after[static_cast<size_t>(x)]) + ", expected " + expected);
        return false;
      }
      if (step >= 0 && (step < 1 || step > share)) {
        bench_.fail(describe(job, label_) + ": pass " + std::to_string(pass + 1) + " took step " +
                    std::to_string(step) + ", expected 1 to the rule's smallest share " + std::to_string(share));
        return false;
      }
      if (step >= 0) {
        ++steps_checked_;
        if (step == share) ++steps_at_share_;
      }
      before = after;
    }
    // the engine stops only when nothing is left to grow
    int share_left = 0;
    rule.growing(before, grows, share_left);
    if (share_left != 0) {
      bench_.fail(describe(job, label_) + ": grow_done after " + std::to_string(pass_radii_.size()) +
                  " passes with a cluster still growing");
      return false;
    }
    engine_passes_ += pass_radii_.size();
    rule_passes_ += radii_by_pass(job.window, job.weights).size() + 1;
    return true;
  }

  // Radii after every pass against radii_by_pass, for the tests whose steps
  // are those of the exact rule. The engine's first pass takes step 0 and only
  // finds the first step, so its pass k + 1 grows as pass k of the rule.
  bool compare_passes(const Job& job, const mq::Geometry& geometry) {
    std::vector<std::vector<uint8_t>> expected = radii_by_pass(job.window, job.weights);
    expected.insert(expected.begin(), std::vector<uint8_t>(static_cast<size_t>(geometry.per_layer * job.window.layers), 0));
    const size_t passes = std::max(expected.size(), pass_radii_.size());
    for (size_t pass = 0; pass < passes; ++pass) {
      // a pass after the rule's last one must leave every radius as it was
      const std::vector<uint8_t>& want = expected[std::min(pass, expected.size() - 1)];
      if (pass >= pass_radii_.size()) {
        bench_.fail(describe(job, label_) + ": expected " + std::to_string(expected.size()) + " passes, observed " +
                    std::to_string(pass_radii_.size()));
        return false;
      }
      for (int x = 0; x < job.window.layers * geometry.per_layer; ++x)
        if (pass_radii_[pass][static_cast<size_t>(x)] != want[static_cast<size_t>(x)]) {
          const int l = x / geometry.per_layer;
          const int u = (x % geometry.per_layer) / geometry.slots;
          const int s = x % geometry.slots;
          bench_.fail(describe(job, label_) + ": after pass " + std::to_string(pass + 1) + " detector " +
                      position(l, u, s) + " expected radius " + std::to_string(want[static_cast<size_t>(x)]) +
                      ", observed " + std::to_string(pass_radii_[pass][static_cast<size_t>(x)]));
          return false;
        }
      ++passes_compared_;
    }
    return true;
  }

  // A whole layer per read, detector (u, s) at bit u * 8 + s of each half. The
  // data hold until the next answer, as the history's RAM output does.
  void serve_history() {
    top_.hrd_rvalid = 0;
    if (history_.empty() || history_.front().due != now_) return;
    const Request request = history_.front();
    history_.pop_front();
    top_.hrd_rvalid = 1;
    for (int word = 0; word < kLayerWords; ++word) {
      top_.hrd_events[word] = 0;
      top_.hrd_erasures[word] = 0;
    }
    if (!job_) return;
    const mq::Window& window = job_->window;
    const mq::Geometry geometry = mq::window_geometry(window);
    if (request.first >= window.layers) return;
    for (int u = 0; u < geometry.rows; ++u) {
      for (int s = 0; s < geometry.slots; ++s) {
        const int x = geometry.address(request.first, u, s);
        const int bit = u * row_stride(window) + s;
        top_.hrd_events[bit / 32] |= static_cast<uint32_t>(window.events[x]) << (bit % 32);
        top_.hrd_erasures[bit / 32] |= static_cast<uint32_t>(window.erasures[x]) << (bit % 32);
      }
    }
  }

  // The weight word as the table would return it. Directions without an edge
  // get a random value, so the engine must not depend on them.
  void serve_weights() {
    top_.wrd_rvalid = 0;
    top_.wrd_weights = 0;
    if (weights_.empty() || weights_.front().due != now_) return;
    const Request request = weights_.front();
    weights_.pop_front();
    top_.wrd_rvalid = 1;
    if (!job_) return;
    const int u = request.first;
    const int s = request.second;
    const int cls = std::min(request.third, 2);
    const int cls_up = std::min(request.fourth, 2);
    const mq::Geometry geometry = mq::window_geometry(job_->window);
    const auto& table = job_->weights.w[job_->window.type];
    uint64_t word = 0;
    for (int dir = 0; dir < mq::kDirections; ++dir) {
      int value = static_cast<int>(filler_() & 0xf);
      int a = 0;
      int b = 0;
      const bool qubit = u < geometry.rows && s < geometry.slots && geometry.data_qubit(u, s, dir, a, b);
      if (u < geometry.rows && s < geometry.slots) {
        if (dir <= mq::kDirSE && qubit) value = table[cls][mq::kKindSpace][a][b];
        if (dir == mq::kDirDN) value = table[cls][mq::kKindTime][u][s];
        if (dir == mq::kDirUP) value = table[cls_up][mq::kKindTime][u][s];
        if ((dir == mq::kDirDNW || dir == mq::kDirDNE) && qubit) value = table[cls][mq::kKindDiag][a][b];
        if ((dir == mq::kDirUSW || dir == mq::kDirUSE) && qubit) value = table[cls_up][mq::kKindDiag][a][b];
      }
      word |= static_cast<uint64_t>(value & 0xf) << (4 * dir);
    }
    top_.wrd_weights = word;
  }

  bool phase(CData& start, bool& done, const char* name) {
    done = false;
    start = 1;
    tick();
    start = 0;
    uint64_t waited = 0;
    while (!done) {
      if (bench_.failed()) return false;
      if (++waited > kPhaseLimit) {
        bench_.fail(describe(*job_, label_) + ": expected " + name + " to finish, observed no done pulse after " +
                    std::to_string(kPhaseLimit) + " cycles");
        return false;
      }
      tick();
    }
    return !bench_.failed();
  }

  // Every detector of the window through nb_*, one read per cycle
  bool read_back(std::vector<Readback>& observed) {
    const mq::Window& window = job_->window;
    const mq::Geometry geometry = mq::window_geometry(window);
    const int count = window.layers * geometry.per_layer;
    observed.assign(static_cast<size_t>(count), {0, 0, 0});
    neighbour_seen_.assign(static_cast<size_t>(count), 0);
    neighbour_out_ = &observed;
    for (int l = 0; l < window.layers; ++l)
      for (int u = 0; u < geometry.rows; ++u)
        for (int s = 0; s < geometry.slots; ++s) {
          top_.nb_valid = 1;
          top_.nb_addr = hardware_address(window, l, u, s);
          neighbour_requests_.push_back({now_ + kNeighbourLatency, geometry.address(l, u, s), 0, 0, 0});
          tick();
        }
    top_.nb_valid = 0;
    for (int index = 0; index < kNeighbourLatency + 2; ++index) tick();
    neighbour_out_ = nullptr;
    if (bench_.failed()) return false;
    for (int x = 0; x < count; ++x)
      if (!neighbour_seen_[static_cast<size_t>(x)]) {
        fail_now("no neighbourhood read came back for model address " + std::to_string(x));
        return false;
      }
    return true;
  }

  // The defect list through dl_*: every defect and erased detector, in address order
  bool check_defect_list() {
    const mq::Window& window = job_->window;
    const mq::Geometry geometry = mq::window_geometry(window);
    std::vector<int> expected;
    for (int l = 0; l < window.layers; ++l)
      for (int u = 0; u < geometry.rows; ++u)
        for (int s = 0; s < geometry.slots; ++s) {
          const int x = geometry.address(l, u, s);
          if (window.events[static_cast<size_t>(x)] || window.erasures[static_cast<size_t>(x)])
            expected.push_back(hardware_address(window, l, u, s));
        }
    constexpr int kTouchedDepth = 768;
    const bool overflow = expected.size() > static_cast<size_t>(kTouchedDepth);
    if (top_.dl_overflow != overflow) {
      fail_now("dl_overflow: expected " + std::to_string(overflow) + ", observed " + std::to_string(top_.dl_overflow));
      return false;
    }
    const size_t listed = std::min(expected.size(), static_cast<size_t>(kTouchedDepth));
    if (top_.dl_count != listed) {
      fail_now("dl_count: expected " + std::to_string(listed) + ", observed " + std::to_string(top_.dl_count));
      return false;
    }
    std::deque<std::pair<uint64_t, size_t>> pending;
    size_t next = 0;
    size_t checked = 0;
    while (checked < listed) {
      top_.dl_valid = next < listed;
      top_.dl_index = static_cast<int>(next);
      if (next < listed) pending.push_back({now_ + kListLatency, next++});
      tick_defect_list(expected, pending, checked);
      if (bench_.failed()) return false;
    }
    top_.dl_valid = 0;
    return true;
  }

  void tick_defect_list(const std::vector<int>& expected, std::deque<std::pair<uint64_t, size_t>>& pending,
                        size_t& checked) {
    serve_history();
    serve_weights();
    top_.eval();
    if (top_.dl_rvalid) {
      if (pending.empty() || pending.front().first != now_) {
        fail_now("dl_rvalid without a read two cycles earlier");
        return;
      }
      const size_t index = pending.front().second;
      pending.pop_front();
      if (static_cast<int>(top_.dl_addr) != expected[index]) {
        fail_now("defect list entry " + std::to_string(index) + ": expected address " + std::to_string(expected[index]) +
                 ", observed " + std::to_string(top_.dl_addr));
        return;
      }
      ++checked;
    } else if (!pending.empty() && pending.front().first == now_) {
      fail_now("dl_rvalid missing two cycles after the read of entry " + std::to_string(pending.front().second));
      return;
    }
    if (top_.rst_n) sample();
    clock();
  }

  // Radius clears of up to eight defects while the read port is busy, so that
  // the first answers come from the pending-clear mask and the last from the RAM
  bool check_radius_clear() {
    const mq::Window& window = job_->window;
    const mq::Geometry geometry = mq::window_geometry(window);
    const int count = window.layers * geometry.per_layer;
    std::vector<int> chosen;
    std::vector<uint8_t> cleared(static_cast<size_t>(count), 0);
    for (int x = 0; x < count && chosen.size() < 8; ++x)
      if (window.events[static_cast<size_t>(x)]) {
        chosen.push_back(x);
        cleared[static_cast<size_t>(x)] = 1;
      }
    if (chosen.empty()) return true;

    auto hardware = [&](int x) {
      const int l = x / geometry.per_layer;
      const int rest = x % geometry.per_layer;
      return hardware_address(window, l, rest / geometry.slots, rest % geometry.slots);
    };
    std::vector<Readback> observed(static_cast<size_t>(count), {0, 0, 0});
    neighbour_seen_.assign(static_cast<size_t>(count), 0);
    neighbour_out_ = &observed;
    for (size_t index = 0; index < chosen.size(); ++index) {
      top_.rc_valid = 1;
      top_.rc_addr = hardware(chosen[index]);
      top_.nb_valid = index > 0;
      top_.nb_addr = index > 0 ? hardware(chosen[index - 1]) : 0;
      if (index > 0) neighbour_requests_.push_back({now_ + kNeighbourLatency, chosen[index - 1], 0, 0, 0});
      tick();
    }
    top_.rc_valid = 0;
    for (int round = 0; round < 2; ++round) {
      for (int x : chosen) {
        top_.nb_valid = 1;
        top_.nb_addr = hardware(x);
        neighbour_requests_.push_back({now_ + kNeighbourLatency, x, 0, 0, 0});
        tick();
        if (round == 0) continue;
        top_.nb_valid = 0;
        tick();
      }
      top_.nb_valid = 0;
      for (int wait = 0; wait < kNeighbourLatency + 2; ++wait) tick();
      if (bench_.failed()) return false;
      for (int x : chosen) {
        const Readback& seen = observed[static_cast<size_t>(x)];
        if (seen.self != 0) {
          fail_now("radius word of cleared address " + std::to_string(x) + ": expected 0, observed " +
                   std::to_string(seen.self));
          return false;
        }
        const int l = x / geometry.per_layer;
        const int u = (x % geometry.per_layer) / geometry.slots;
        const int s = x % geometry.slots;
        for (int dir = 0; dir < mq::kDirections; ++dir) {
          int fl = 0, fu = 0, fs = 0;
          bool boundary = false;
          if (!mq::neighbour(window, l, u, s, dir, fl, fu, fs, boundary) || boundary) continue;
          if (!cleared[static_cast<size_t>(geometry.address(fl, fu, fs))]) continue;
          if (((seen.radius >> (4 * dir)) & 0xf) != 0 || ((seen.erased >> dir) & 1) != 0) {
            fail_now("cleared neighbour in direction " + std::to_string(dir) + " of address " + std::to_string(x) +
                     ": expected radius 0, observed " + std::to_string((seen.radius >> (4 * dir)) & 0xf));
            return false;
          }
        }
      }
    }
    neighbour_out_ = nullptr;
    return !bench_.failed();
  }

  // A few distinct entries written and read back through sl_*
  bool check_search_list() {
    constexpr int kEntries = 12;
    std::vector<int> index(kEntries);
    std::vector<int> data(kEntries);
    for (int entry = 0; entry < kEntries; ++entry) {
      index[entry] = static_cast<int>((now_ * 37 + static_cast<uint64_t>(entry) * 41) % 512);
      data[entry] = static_cast<int>(filler_() & kListMask);
    }
    std::sort(index.begin(), index.end());
    index.erase(std::unique(index.begin(), index.end()), index.end());
    for (size_t entry = 0; entry < index.size(); ++entry) {
      top_.sl_valid = 1;
      top_.sl_write = 1;
      top_.sl_index = index[entry];
      top_.sl_wdata = data[entry];
      last_list_write_ = now_;
      tick();
    }
    top_.sl_valid = 0;
    top_.sl_write = 0;
    for (size_t entry = 0; entry < index.size(); ++entry) {
      top_.sl_rd_valid = 1;
      top_.sl_rd_index = index[entry];
      list_requests_.push_back({now_ + kListLatency, index[entry], data[entry], 0, 0});
      tick();
    }
    top_.sl_rd_valid = 0;
    for (int wait = 0; wait < kListLatency + 2; ++wait) tick();
    return !bench_.failed();
  }

  bool compare(const mq::WindowResult& expected, const std::vector<Readback>& observed) {
    const mq::Window& window = job_->window;
    const mq::Geometry geometry = mq::window_geometry(window);
    const int count = window.layers * geometry.per_layer;
    // The first radius mismatch says most, then a neighbour field, then an edge
    int mismatches = 0;
    std::string first[3];
    int rank = 0;
    auto report = [&](const std::string& text) {
      ++mismatches;
      if (first[rank].empty()) first[rank] = text;
    };

    for (int l = 0; l < window.layers; ++l)
      for (int u = 0; u < geometry.rows; ++u)
        for (int s = 0; s < geometry.slots; ++s) {
          const int x = geometry.address(l, u, s);
          const Readback& seen = observed[static_cast<size_t>(x)];
          const int radius = seen.self & 0xf;
          const int erased = (seen.self >> 4) & 1;
          rank = 0;
          const int defect = (seen.self >> 5) & 1;
          if (radius != expected.radius[x] || erased != window.erasures[x] || defect != window.events[x])
            report("detector " + position(l, u, s) + " expected radius " + std::to_string(expected.radius[x]) +
                   " defect " + std::to_string(window.events[x]) + " erased " + std::to_string(window.erasures[x]) +
                   ", observed radius " + std::to_string(radius) + " defect " + std::to_string(defect) + " erased " +
                   std::to_string(erased));
          for (int dir = 0; dir < mq::kDirections; ++dir) {
            int fl = 0, fu = 0, fs = 0;
            mq::BoundaryKind kind = mq::kNotBoundary;
            int far_radius = 0;
            int far_erased = 0;
            rank = 1;
            // a bottom-boundary or merge-boundary edge keeps the erased bit of the detector it replaces
            if (mq::neighbour_kind(window, l, u, s, dir, fl, fu, fs, kind)) {
              if (kind == mq::kNotBoundary) far_radius = expected.radius[geometry.address(fl, fu, fs)];
              if (kind == mq::kNotBoundary || kind == mq::kBoundaryBottom || kind == mq::kBoundaryMerge)
                far_erased = window.erasures[geometry.address(fl, fu, fs)];
            }
            const int seen_radius = static_cast<int>((seen.radius >> (4 * dir)) & 0xf);
            const int seen_erased = (seen.erased >> dir) & 1;
            if (seen_radius != far_radius || seen_erased != far_erased)
              report("detector " + position(l, u, s) + " direction " + std::to_string(dir) +
                     " expected far radius " + std::to_string(far_radius) + " erased " + std::to_string(far_erased) +
                     ", observed " + std::to_string(seen_radius) + " erased " + std::to_string(seen_erased));
          }
        }

    // Grown edges implied by the observed radii
    std::vector<int> radius(static_cast<size_t>(count));
    for (int x = 0; x < count; ++x) radius[static_cast<size_t>(x)] = observed[static_cast<size_t>(x)].self & 0xf;
    std::set<mq::Edge> grown;
    for (int l = 0; l < window.layers; ++l)
      for (int u = 0; u < geometry.rows; ++u)
        for (int s = 0; s < geometry.slots; ++s)
          for (int dir = 0; dir < mq::kDirections; ++dir) {
            int fl = 0, fu = 0, fs = 0;
            bool boundary = false;
            if (!mq::neighbour(window, l, u, s, dir, fl, fu, fs, boundary)) continue;
            const int threshold = std::max(mq::edge_weight(window, job_->weights, l, u, s, dir), 1);
            int sum = radius[static_cast<size_t>(geometry.address(l, u, s))];
            if (!boundary) sum += radius[static_cast<size_t>(geometry.address(fl, fu, fs))];
            if (sum >= threshold) grown.insert(mq::canonical(window, mq::Edge{l, u, s, dir, boundary}));
          }
    const std::set<mq::Edge> model_grown(expected.grown.begin(), expected.grown.end());
    rank = 2;
    for (const mq::Edge& edge : model_grown)
      if (!grown.count(edge))
        report("edge " + position(edge.layer, edge.row, edge.slot) + " direction " + std::to_string(edge.dir) +
               " expected grown, observed not grown");
    for (const mq::Edge& edge : grown)
      if (!model_grown.count(edge))
        report("edge " + position(edge.layer, edge.row, edge.slot) + " direction " + std::to_string(edge.dir) +
               " expected not grown, observed grown");

    if (mismatches == 0) return true;
    const std::string& shown = !first[0].empty() ? first[0] : !first[1].empty() ? first[1] : first[2];
    bench_.fail(describe(*job_, label_) + ": " + shown + " (" + std::to_string(mismatches) + " mismatches)");
    return false;
  }

  void fail_now(const std::string& text) {
    bench_.fail((job_ ? describe(*job_, label_) + ": " : std::string()) + text + " at cycle " +
                std::to_string(now_));
  }

  Growth& bench_;
  Vgrowth_tb& top_;
  std::mt19937_64 filler_;
  bool trace_;
  bool peel_window_ = false;
  Job current_;
  const Job* job_ = nullptr;
  std::string label_;
  uint64_t now_ = 0;
  std::deque<Request> history_;
  std::deque<Request> weights_;
  std::deque<Request> neighbour_requests_;
  std::deque<Request> list_requests_;
  std::vector<Readback>* neighbour_out_ = nullptr;
  std::vector<uint8_t> neighbour_seen_;
  bool init_done_ = false;
  bool uf_init_done_ = false;
  bool load_done_ = false;
  bool grow_done_ = false;
  bool grow_error_ = false;
  bool clear_done_ = false;
  uint64_t fallback_cycles_ = 0;
  uint64_t last_list_write_ = 0;
  uint64_t union_pairs_ = 0;
  uint64_t recheck_full_cycles_ = 0;
  bool exact_passes_ = false;
  uint64_t passes_compared_ = 0;
  uint64_t engine_passes_ = 0;
  uint64_t rule_passes_ = 0;
  uint64_t steps_checked_ = 0;
  uint64_t steps_at_share_ = 0;
  std::vector<uint8_t> shadow_;
  std::vector<std::vector<uint8_t>> pass_radii_;
};

// Passes of the engine against those of the exact rule
void report_passes(Driver& driver) {
  std::printf("pass rule: %llu passes against %llu of the exact rule, %llu of %llu steps at the rule's smallest share\n",
              static_cast<unsigned long long>(driver.engine_passes()), static_cast<unsigned long long>(driver.rule_passes()),
              static_cast<unsigned long long>(driver.steps_at_share()),
              static_cast<unsigned long long>(driver.steps_checked()));
}

// Stimulus

Job empty_job(int d, int type, int layers) {
  Job job;
  const mq::Geometry geometry(d);
  job.window.d = d;
  job.window.type = type;
  job.window.layers = layers;
  job.window.events.assign(static_cast<size_t>(layers * geometry.per_layer), 0);
  job.window.erasures.assign(static_cast<size_t>(layers * geometry.per_layer), 0);
  return job;
}

void random_weights(Job& job, std::mt19937_64& random, int weight_max) {
  const mq::Geometry geometry(job.window.d);
  for (int type = 0; type < 2; ++type)
    for (int cls = 0; cls < 3; ++cls)
      for (int kind = 0; kind < 3; ++kind)
        for (int a = 0; a < geometry.rows; ++a)
          for (int b = 0; b < geometry.d; ++b)
            job.weights.w[type][cls][kind][a][b] = static_cast<uint8_t>(random() % (weight_max + 1));
  job.weights_label = "random 0 to " + std::to_string(weight_max);
}

Job random_job(std::mt19937_64& random, const Scenario& scenario) {
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  const int d = scenario.d;
  const int layers = scenario.full_height ? 2 * d : 1 + static_cast<int>(random() % (2 * d));
  Job job = empty_job(d, static_cast<int>(random() % 2), layers);
  mq::Window& window = job.window;
  window.first = random() % 3 == 0;
  // An ordinary or other-type window is open, the basis type's last window is closed and final.
  window.final = random() % 3 == 0;
  window.top_open = !window.final;
  const mq::Geometry geometry(d);
  for (int l = 0; l < layers; ++l)
    for (int u = 0; u < geometry.rows; ++u)
      for (int s = 0; s < geometry.slots; ++s) {
        const int x = geometry.address(l, u, s);
        window.events[x] = chance(random) < scenario.event_rate;
        const bool final_layer = window.final && l == layers - 1;
        window.erasures[x] = !final_layer && chance(random) < scenario.erasure_rate;
      }
  const int pick = static_cast<int>(random() % 8);
  if (scenario.weight_max >= 0 && pick >= 2) {
    random_weights(job, random, scenario.weight_max);
  } else if (pick == 1) {
    const uint8_t uniform = static_cast<uint8_t>(2 + random() % 3);
    std::memset(job.weights.w, uniform, sizeof job.weights.w);
    job.weights_label = "uniform " + std::to_string(uniform);
  }
  return job;
}

// The growth example of the decoder document at d = 5: a = (l, 0, 0), b = (l, 1, 1), c = (l, 2, 1),
// joined by the SE space edges, with c's SE edge on the east boundary.
Job example_job(int type, int layers, int l) {
  Job job = empty_job(5, type, layers);
  job.window.top_open = true;
  auto& table = job.weights.w[type];
  for (auto& cls : table)
    for (auto& kind : cls)
      for (auto& row : kind)
        for (uint8_t& entry : row) entry = 10;
  for (auto& cls : table) {
    cls[mq::kKindSpace][0][2] = 2;
    cls[mq::kKindSpace][1][3] = 1;
    cls[mq::kKindSpace][2][4] = 4;
  }
  const mq::Geometry geometry(5);
  job.window.events[geometry.address(l, 0, 0)] = 1;
  job.weights_label = "document example";
  return job;
}

// Every slot of rows 4 and 5 in layers 10 and 11 at d = 17. Each visit of the first pass grows five edges
// to active far ends, so two visits in flight in a lane can offer ten rechecks to its queue of eight.
Job block_job(int type, int weight) {
  Job job = empty_job(17, type, 34);
  job.window.top_open = true;
  const mq::Geometry geometry(17);
  for (int l : {10, 11})
    for (int u : {4, 5})
      for (int s = 0; s < geometry.slots; ++s) job.window.events[geometry.address(l, u, s)] = 1;
  if (weight != 1) {
    std::memset(job.weights.w, weight, sizeof job.weights.w);
    job.weights_label = "uniform " + std::to_string(weight);
  }
  return job;
}

bool run_block(Driver& driver, Growth& bench) {
  for (int type = 0; type < 2; ++type)
    for (int weight : {1, 2})
      if (!driver.run(block_job(type, weight),
                      "dense block type " + std::to_string(type) + " weight " + std::to_string(weight)))
        return false;
  return !bench.failed();
}

// Every pair of defects in layers 2 and 3 of a d = 7 window, uniform weights 3 and 4. Two lone defects a few
// edges apart join their neighbours in the same drain, so settling marks of both clusters follow each other.
// It passes without the far-end flag of a settling mark as well, because two joined neighbours inside one
// cluster usually offer the half share that two marks issued back to back miss.
bool run_mark_pairs(Driver& driver, Growth& bench) {
  const mq::Geometry geometry(7);
  int jobs = 0;
  for (int weight : {3, 4})
    for (int first = 0; first < 2 * geometry.per_layer; ++first)
      for (int second = first + 1; second < 2 * geometry.per_layer; ++second) {
        Job job = empty_job(7, weight & 1, 6);
        job.window.events[static_cast<size_t>(2 * geometry.per_layer + first)] = 1;
        job.window.events[static_cast<size_t>(2 * geometry.per_layer + second)] = 1;
        std::memset(job.weights.w, weight, sizeof job.weights.w);
        job.weights_label = "uniform " + std::to_string(weight);
        if (!driver.run(job, "defect pair " + std::to_string(first) + " " + std::to_string(second))) return false;
        ++jobs;
      }
  std::printf("mark pairs: %d jobs\n", jobs);
  return !bench.failed();
}

// A lone defect inside a closed d = 7 window with uniform weights grows all ten of its edges in one pass. Its
// neighbours join with a delta of 0 and it retires, so the next pass must run its status part to drop it.
Job retire_job(int type, int weight) {
  Job job = empty_job(7, type, 5);
  const mq::Geometry geometry(7);
  job.window.events[geometry.address(2, 3, 1)] = 1;
  std::memset(job.weights.w, weight, sizeof job.weights.w);
  job.weights_label = "uniform " + std::to_string(weight);
  return job;
}

bool run_retire(Driver& driver, Growth& bench) {
  for (int type = 0; type < 2; ++type)
    for (int weight : {1, 3})
      if (!driver.run(retire_job(type, weight),
                      "lone retiring defect type " + std::to_string(type) + " weight " + std::to_string(weight)))
        return false;
  return !bench.failed();
}

// An isolated defect at (0, 0, 0) and a block of 512 defects from layer 20 at d = 17. The load offers one
// defect more than the 512 entries of the frontier list, so the job must fall back to scan mode.
Job frontier_full_job(int type) {
  Job job = empty_job(17, type, 34);
  job.window.top_open = true;
  const mq::Geometry geometry(17);
  job.window.events[geometry.address(0, 0, 0)] = 1;
  int placed = 0;
  for (int l = 20; placed < 512; ++l)
    for (int u = 0; u < geometry.rows && placed < 512; ++u)
      for (int s = 0; s < geometry.slots && placed < 512; ++s, ++placed) job.window.events[geometry.address(l, u, s)] = 1;
  return job;
}

bool run_frontier_full(Driver& driver, Growth& bench) {
  for (int type = 0; type < 2; ++type) {
    const uint64_t before = driver.fallback_cycles();
    const std::string label = "frontier full type " + std::to_string(type);
    if (!driver.run(frontier_full_job(type), label)) return false;
    if (driver.fallback_cycles() == before) {
      bench.fail(label + ": expected a fallback for 513 defects on a list of 512, observed none");
      return false;
    }
  }
  return !bench.failed();
}

// Set by +job=N to rerun one job of each random scenario after a fresh reset
int only_job = -1;

bool run_random(Driver& driver, Growth& bench, uint64_t seed, const Scenario& scenario, const std::string& name) {
  std::mt19937_64 random(seed);
  for (int index = 0; index < scenario.jobs; ++index) {
    const Job job = random_job(random, scenario);
    if (only_job >= 0 && index != only_job) continue;
    if (!driver.run(job, name + " job " + std::to_string(index) + " seed " + std::to_string(seed))) return false;
  }
  return !bench.failed();
}

bool run_example(Driver& driver, Growth& bench) {
  std::mt19937_64 random(5);
  const Scenario noise{5, 1, 0.2, 0.05, 7, false};
  for (int type = 0; type < 2; ++type)
    for (int l : {0, 2}) {
      const Job job = example_job(type, 4, l);
      const mq::Geometry geometry(5);
      const mq::WindowResult model = mq::decode_window(job.window, job.weights);
      const int a = model.radius[geometry.address(l, 0, 0)];
      const int b = model.radius[geometry.address(l, 1, 1)];
      const int c = model.radius[geometry.address(l, 2, 1)];
      if (a != 7 || b != 5 || c != 4) {
        bench.fail("growth example: expected model radii 7 5 4, observed " + std::to_string(a) + " " +
                   std::to_string(b) + " " + std::to_string(c));
        return false;
      }
      if (!driver.run(job, "example type " + std::to_string(type) + " layer " + std::to_string(l))) return false;
      // A noisy job between the examples checks that clear left nothing behind
      if (!driver.run(random_job(random, noise), "example filler")) return false;
    }
  return !bench.failed();
}

// Busy jobs alternate with empty and single-defect jobs, which must come back clean
bool run_clear(Driver& driver, Growth& bench) {
  std::mt19937_64 random(31);
  for (int round = 0; round < 20; ++round) {
    const int d = round % 2 ? 7 : 5;
    const Scenario busy{d, 1, d == 5 ? 0.3 : 0.15, 0.1, 3, true};
    if (!driver.run(random_job(random, busy), "clear busy " + std::to_string(round))) return false;
    Job empty = empty_job(d, static_cast<int>(random() % 2), 2 * d);
    empty.window.top_open = round % 3 != 0;
    if (!driver.run(empty, "clear empty " + std::to_string(round))) return false;
    Job single = empty_job(d, empty.window.type, 2 * d);
    single.window.events[static_cast<size_t>(random() % single.window.events.size())] = 1;
    if (!driver.run(single, "clear single " + std::to_string(round))) return false;
  }
  return !bench.failed();
}

// Two-patch stimulus

// Mode of window layer l, as mq_layer_modes derives it from the job descriptor
int layer_mode(int l, int merge, int split) {
  if (l == merge) return mq::kModeFirstMerged;
  if (l == split) return mq::kModeFirstSplit;
  if (l > merge && l < split) return mq::kModeMerged;
  return mq::kModeSplit;
}

bool merged_mode(int mode) { return mode == mq::kModeFirstMerged || mode == mq::kModeMerged; }

// The seam M detector exists only in merged layers and has no event in the first of them
bool detector_present(const mq::Window& window, const mq::Geometry& geometry, int l, int s) {
  return s != geometry.seam_slot() || merged_mode(window.modes[static_cast<size_t>(l)]);
}

bool detector_eventless(const mq::Window& window, const mq::Geometry& geometry, int l, int s) {
  return s == geometry.seam_slot() && window.modes[static_cast<size_t>(l)] == mq::kModeFirstMerged;
}

Job two_patch_job(int d, int type, bool measured, int layers, int merge, int split) {
  Job job;
  mq::Window& window = job.window;
  window.d = d;
  window.type = type;
  window.layers = layers;
  window.two_patches = true;
  window.measured = measured;
  window.modes.resize(static_cast<size_t>(layers));
  for (int l = 0; l < layers; ++l) window.modes[static_cast<size_t>(l)] = static_cast<uint8_t>(layer_mode(l, merge, split));
  job.merge_layer = merge;
  job.split_layer = split;
  const mq::Geometry geometry = mq::window_geometry(window);
  window.events.assign(static_cast<size_t>(layers * geometry.per_layer), 0);
  window.erasures.assign(static_cast<size_t>(layers * geometry.per_layer), 0);
  return job;
}

void random_table(Job& job, std::mt19937_64& random, int weight_max) {
  for (int type = 0; type < 2; ++type)
    for (int cls = 0; cls < 3; ++cls)
      for (int kind = 0; kind < 3; ++kind)
        for (int a = 0; a < 32; ++a)
          for (int b = 0; b < 32; ++b)
            job.weights.w[type][cls][kind][a][b] = static_cast<uint8_t>(random() % (weight_max + 1));
  job.weights_label = "random 0 to " + std::to_string(weight_max);
}

// Events and erasures on the detectors of the window, the eventless seam detectors erased more often
void random_fill(Job& job, std::mt19937_64& random, double event_rate, double erasure_rate) {
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  mq::Window& window = job.window;
  const mq::Geometry geometry = mq::window_geometry(window);
  for (int l = 0; l < window.layers; ++l)
    for (int u = 0; u < geometry.rows; ++u)
      for (int s = 0; s < geometry.slots; ++s) {
        if (!detector_present(window, geometry, l, s)) continue;
        const size_t x = static_cast<size_t>(geometry.address(l, u, s));
        const bool eventless = detector_eventless(window, geometry, l, s);
        const bool final_layer = window.final && l == window.layers - 1;
        window.events[x] = !eventless && chance(random) < event_rate;
        window.erasures[x] = !final_layer && chance(random) < (eventless ? 0.4 : erasure_rate);
      }
}

const int kTwoPatchDistances[] = {3, 5, 7, 9, 11};

// Random two-patch windows with t_m and t_s anywhere around the window
Job random_two_patch_job(std::mt19937_64& random, int d) {
  const int layers = 1 + static_cast<int>(random() % (2 * d));
  int merge = kLayerNotSeen;
  int split = kLayerNotSeen;
  const int pick = static_cast<int>(random() % 6);
  if (pick > 0) merge = -1 + static_cast<int>(random() % (layers + 2));
  if (pick > 2) split = merge + 1 + static_cast<int>(random() % 4);
  if (pick == 5) split = merge;
  if (split == merge) split = kLayerNotSeen;
  Job job = two_patch_job(d, static_cast<int>(random() % 2), random() % 2 == 0, layers, merge, split);
  job.window.first = random() % 4 == 0;
  job.window.final = random() % 4 == 0;
  job.window.top_open = !job.window.final;
  random_table(job, random, 7);
  random_fill(job, random, 0.06, 0.05);
  return job;
}

bool run_two_patch_random(Driver& driver, Growth& bench, uint64_t seed, int jobs, const std::string& name) {
  std::mt19937_64 random(seed);
  for (int index = 0; index < jobs; ++index) {
    const int d = kTwoPatchDistances[random() % 5];
    const Job job = random_two_patch_job(random, d);
    if (only_job >= 0 && index != only_job) continue;
    if (!driver.run(job, name + " job " + std::to_string(index) + " seed " + std::to_string(seed))) return false;
  }
  return !bench.failed();
}

// t_m and t_s at every layer of full windows, on the commit line and before it
bool run_two_patch_modes(Driver& driver, Growth& bench) {
  std::mt19937_64 random(1101);
  for (int d : {3, 5})
    for (int measured = 0; measured < 2; ++measured) {
      const int layers = 2 * d;
      std::vector<std::pair<int, int>> pairs;
      for (int merge = -1; merge <= layers; ++merge)
        for (int split : {merge + 1, merge + 3, kLayerNotSeen}) pairs.push_back({merge, split});
      for (int split = 0; split <= layers; ++split) pairs.push_back({-1, split});
      for (const auto& pair : pairs) {
        Job job = two_patch_job(d, static_cast<int>(random() % 2), measured != 0, layers, pair.first, pair.second);
        job.window.first = random() % 4 == 0;
        random_table(job, random, 5);
        random_fill(job, random, 0.08, 0.05);
        const std::string label = "modes d " + std::to_string(d) + " merge " + std::to_string(pair.first) +
                                  " split " + std::to_string(pair.second);
        if (!driver.run(job, label)) return false;
      }
    }
  return !bench.failed();
}

// The merge-boundary example of the design: an erased seam ancilla of the MERGE packet and uneven weights,
// at d = 3 with window layers 1 and 4 as t_m and t_s. Every defect next to a seam detector of window layer 1
// is tried in every direction that reaches it, from either side of the seam and from layer 2 below.
bool run_merge_boundary(Driver& driver, Growth& bench) {
  const int d = 3;
  driver.exact_passes(true);
  int cases = 0;
  for (int type = 0; type < 2; ++type) {
    Job base = two_patch_job(d, type, true, 6, 1, 4);
    const mq::Geometry geometry = mq::window_geometry(base.window);
    for (int l : {1, 2})
      for (int u = 0; u < geometry.rows; ++u)
        for (int s = 0; s < geometry.slots; ++s) {
          if (!detector_present(base.window, geometry, l, s) || detector_eventless(base.window, geometry, l, s)) continue;
          for (int dir = 0; dir < mq::kDirections; ++dir) {
            int fl = 0, fu = 0, fs = 0;
            mq::BoundaryKind kind = mq::kNotBoundary;
            if (!mq::neighbour_kind(base.window, l, u, s, dir, fl, fu, fs, kind) || kind != mq::kBoundaryMerge) continue;
            Job job = base;
            std::memset(job.weights.w, 4, sizeof job.weights.w);
            job.weights_label = "4, one edge 2";
            job.window.events[static_cast<size_t>(geometry.address(l, u, s))] = 1;
            job.window.erasures[static_cast<size_t>(geometry.address(fl, fu, fs))] = 1;
            // one other space edge of the defect is lighter than the table weight of the merge edge
            for (int other = mq::kDirNW; other <= mq::kDirSE; ++other) {
              int ol = 0, ou = 0, os = 0, a = 0, b = 0;
              mq::BoundaryKind other_kind = mq::kNotBoundary;
              if (other == dir || !mq::neighbour_kind(job.window, l, u, s, other, ol, ou, os, other_kind)) continue;
              if (other_kind == mq::kBoundaryMerge || !geometry.data_qubit(u, s, other, a, b)) continue;
              for (auto& cls : job.weights.w[type]) cls[mq::kKindSpace][a][b] = 2;
              break;
            }
            const mq::WindowResult model = mq::decode_window(job.window, job.weights);
            const std::string label = "merge boundary type " + std::to_string(type) + " defect " +
                                      position(l, u, s) + " direction " + std::to_string(dir);
            if (model.radius[static_cast<size_t>(geometry.address(l, u, s))] != 1) {
              bench.fail(label + ": expected the model to reach the merge boundary at radius 1, observed radius " +
                         std::to_string(model.radius[static_cast<size_t>(geometry.address(l, u, s))]));
              return false;
            }
            if (!driver.run(job, label)) return false;
            ++cases;
          }
        }
  }
  if (cases < 8) bench.fail("merge boundary: expected at least 8 cases, observed " + std::to_string(cases));
  return !bench.failed();
}

// Folded O rows: defects in rows u and u + 12 of one layer, next to each other in the frontier list. Single
// pairs of weight 1 grow in one pass, and pairs of three-layer chains or full rows with heavier or random
// weights run into later passes.
bool run_fold(Driver& driver, Growth& bench) {
  std::mt19937_64 random(1201);
  driver.exact_passes(true);
  for (int d : {7, 11}) {
    const int rows = 2 * d + 2;
    for (int u = 0; u + 12 < rows; ++u) {
      const int l = static_cast<int>(random() % (2 * d - 2));
      const int s = static_cast<int>(random() % ((d - 1) / 2));
      const mq::Geometry geometry = mq::window_geometry(two_patch_job(d, 1, false, 2 * d, kLayerNotSeen, kLayerNotSeen).window);
      for (int shape = 0; shape < 4; ++shape) {
        Job job = two_patch_job(d, static_cast<int>(random() % 2), false, 2 * d, kLayerNotSeen, kLayerNotSeen);
        if (shape == 0) {
          job.window.events[static_cast<size_t>(geometry.address(l, u, s))] = 1;
          job.window.events[static_cast<size_t>(geometry.address(l, u + 12, s))] = 1;
        } else if (shape == 1 || shape == 2) {
          for (int step = 0; step < 3; ++step) {
            job.window.events[static_cast<size_t>(geometry.address(l + step, u, s))] = 1;
            job.window.events[static_cast<size_t>(geometry.address(l + step, u + 12, s))] = 1;
          }
          if (shape == 1) {
            std::memset(job.weights.w, 3, sizeof job.weights.w);
            job.weights_label = "uniform 3";
          } else {
            random_table(job, random, 6);
          }
        } else {
          for (int slot = 0; slot < geometry.slots; ++slot) {
            job.window.events[static_cast<size_t>(geometry.address(l, u, slot))] = 1;
            job.window.events[static_cast<size_t>(geometry.address(l, u + 12, slot))] = 1;
          }
          job.window.erasures[static_cast<size_t>(geometry.address(l + 1, u + 12, s))] = 1;
          random_table(job, random, 5);
        }
        const std::string label = "fold d " + std::to_string(d) + " rows " + std::to_string(u) + " and " +
                                  std::to_string(u + 12) + " layer " + std::to_string(l) + " shape " +
                                  std::to_string(shape);
        if (!driver.run(job, label)) return false;
      }
    }
    // dense O windows with every row in use
    for (int index = 0; index < 12; ++index) {
      Job job = two_patch_job(d, static_cast<int>(random() % 2), false, 2 * d, kLayerNotSeen, kLayerNotSeen);
      random_table(job, random, 4);
      random_fill(job, random, 0.2, 0.05);
      if (!driver.run(job, "fold dense d " + std::to_string(d) + " job " + std::to_string(index))) return false;
    }
  }
  std::printf("fold: radii compared after %llu passes\n", static_cast<unsigned long long>(driver.passes_compared()));
  if (driver.passes_compared() < 200)
    bench.fail("fold: expected radii compared after at least 200 passes, observed " +
               std::to_string(driver.passes_compared()));
  return !bench.failed();
}

// More defects than the frontier list holds, so that the job finishes on the scan
bool run_two_patch_scan(Driver& driver, Growth& bench) {
  for (int measured = 0; measured < 2; ++measured) {
    Job job = two_patch_job(11, measured, measured != 0, 22, 8, 15);
    const mq::Geometry geometry = mq::window_geometry(job.window);
    job.window.events[0] = 1;
    int placed = 0;
    for (int l = 4; placed < 540 && l < 22; ++l)
      for (int u = 0; u < geometry.rows && placed < 540; ++u)
        for (int s = 0; s < geometry.slots && placed < 540; ++s) {
          if (!detector_present(job.window, geometry, l, s)) continue;
          if (detector_eventless(job.window, geometry, l, s)) {
            job.window.erasures[static_cast<size_t>(geometry.address(l, u, s))] = 1;
            continue;
          }
          job.window.events[static_cast<size_t>(geometry.address(l, u, s))] = 1;
          ++placed;
        }
    const uint64_t before = driver.fallback_cycles();
    const std::string label = std::string("two-patch scan ") + (measured ? "M" : "O");
    if (!driver.run(job, label)) return false;
    if (driver.fallback_cycles() == before) {
      bench.fail(label + ": expected a fallback for 541 defects on a list of 512, observed none");
      return false;
    }
  }
  return !bench.failed();
}

// One-patch windows of the lsx build
Job random_one_patch_lsx(std::mt19937_64& random) {
  const int d = kTwoPatchDistances[random() % 5];
  const Scenario scenario{d, 1, 0.08, 0.06, 7, false};
  return random_job(random, scenario);
}

bool run_pass_rule(Driver& driver, Growth& bench, uint64_t seed, const Scenario& scenario, const std::string& name) {
  const bool ok = run_random(driver, bench, seed, scenario, name);
  report_passes(driver);
  return ok;
}

bool run_one_patch_lsx(Driver& driver, Growth& bench) {
  std::mt19937_64 random(1301);
  for (int index = 0; index < 150; ++index) {
    const Job job = random_one_patch_lsx(random);
    if (only_job >= 0 && index != only_job) continue;
    if (!driver.run(job, "lsx one patch job " + std::to_string(index))) return false;
  }
  return !bench.failed();
}

}  // namespace

int main(int argc, char** argv) {
  std::string name = "growth";
  bool trace = false;
  for (int index = 1; index < argc; ++index) {
    const std::string argument = argv[index];
    if (argument.rfind("+test=", 0) == 0) name = argument.substr(6);
    if (argument == "+trace") trace = true;
    if (argument.rfind("+job=", 0) == 0) only_job = std::stoi(argument.substr(5));
  }

  Growth bench(name.c_str(), argc, argv, kCycleLimit);
  Driver driver(bench, trace);
  driver.reset();
  bool ok = driver.init();

  // Each build knows its own tests, the lsx build the two-patch ones
  std::vector<std::string> known;
  if (!kLsxBuild) {
    const bool all = name == "growth";
    if (ok && (all || name == "growth_random_d3")) ok = run_random(driver, bench, 301, {3, 400, 0.15, 0.1, 7, false}, name);
    if (ok && (all || name == "growth_random_d5")) ok = run_random(driver, bench, 501, {5, 300, 0.08, 0.08, 9, false}, name);
    if (ok && (all || name == "growth_random_d7")) ok = run_random(driver, bench, 701, {7, 200, 0.05, 0.05, 15, false}, name);
    if (ok && (all || name == "growth_example")) ok = run_example(driver, bench);
    if (ok && (all || name == "growth_dense")) {
      ok = run_random(driver, bench, 901, {5, 80, 0.45, 0.05, 2, true}, name) &&
           run_random(driver, bench, 902, {7, 60, 0.35, 0.1, 3, true}, name);
      if (ok && driver.union_pairs() < 100)
        bench.fail("dense windows: expected at least 100 cycles with unions on both lanes, observed " +
                   std::to_string(driver.union_pairs()));
    }
    if (ok && name == "growth_pass_rule_d3") ok = run_pass_rule(driver, bench, 301, {3, 400, 0.15, 0.1, 7, false}, name);
    if (ok && name == "growth_pass_rule_d5") ok = run_pass_rule(driver, bench, 501, {5, 300, 0.08, 0.08, 9, false}, name);
    if (ok && name == "growth_pass_rule_d7") ok = run_pass_rule(driver, bench, 701, {7, 200, 0.05, 0.05, 15, false}, name);
    if (ok && (all || name == "growth_clear")) ok = run_clear(driver, bench);
    if (ok && (all || name == "growth_block")) ok = run_block(driver, bench);
    if (ok && (all || name == "growth_retire")) ok = run_retire(driver, bench);
    if (ok && (all || name == "growth_frontier_full")) ok = run_frontier_full(driver, bench);
    if (ok && (all || name == "growth_mark_pairs")) ok = run_mark_pairs(driver, bench);
    // run.sh builds this test with a recheck queue of two entries, so that joins at the issue fill it
    if (ok && name == "growth_recheck_hold") {
      ok = run_block(driver, bench) && run_random(driver, bench, 901, {5, 80, 0.45, 0.05, 2, true}, name) &&
           run_random(driver, bench, 903, {7, 60, 0.35, 0.1, 3, true}, name) &&
           run_random(driver, bench, 904, {7, 60, 0.45, 0.05, 2, true}, name) &&
           run_random(driver, bench, 905, {9, 40, 0.45, 0.05, 1, true}, name);
      if (ok && driver.recheck_full_cycles() == 0) bench.fail("expected a recheck held at a full queue, observed none");
    }

    known = {"growth",         "growth_random_d3", "growth_random_d5", "growth_random_d7",
                                            "growth_example", "growth_dense",     "growth_clear",
                                            "growth_block",   "growth_recheck_hold", "growth_frontier_full", "growth_retire", "growth_mark_pairs",
             "growth_pass_rule_d3", "growth_pass_rule_d5", "growth_pass_rule_d7"};
  } else {
    if (ok && name == "growth_lsx_one_patch") ok = run_one_patch_lsx(driver, bench);
    if (ok && name == "growth_lsx_pass_rule") {
      ok = run_one_patch_lsx(driver, bench);
      report_passes(driver);
    }
    if (ok && name == "growth_lsx_random") ok = run_two_patch_random(driver, bench, 1401, 400, name);
    if (ok && name == "growth_lsx_modes") ok = run_two_patch_modes(driver, bench);
    if (ok && name == "growth_lsx_merge_boundary") ok = run_merge_boundary(driver, bench);
    if (ok && name == "growth_lsx_fold") ok = run_fold(driver, bench);
    if (ok && name == "growth_lsx_scan") ok = run_two_patch_scan(driver, bench);
    known = {"growth_lsx_one_patch", "growth_lsx_pass_rule", "growth_lsx_random", "growth_lsx_modes",
             "growth_lsx_merge_boundary", "growth_lsx_fold", "growth_lsx_scan"};
  }
  if (std::find(known.begin(), known.end(), name) == known.end()) bench.fail("unknown test " + name);
  std::printf("%llu cycles, fallback high for %llu, unions on both lanes in %llu, recheck held at a full queue in %llu\n",
              static_cast<unsigned long long>(driver.cycles()), static_cast<unsigned long long>(driver.fallback_cycles()),
              static_cast<unsigned long long>(driver.union_pairs()),
              static_cast<unsigned long long>(driver.recheck_full_cycles()));
  return bench.finish();
}
