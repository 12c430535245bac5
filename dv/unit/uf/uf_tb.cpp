// Random test of mq_union_find against a software union-find
#include <algorithm>
#include <deque>
#include <map>
#include <set>
#include <vector>

#include "Vuf_tb.h"
#include "tb_util.h"

namespace {

constexpr int kChildBit = 15;
constexpr int kBoundaryBit = 14;
constexpr int kParityBit = 13;
constexpr int kSizeMask = (1 << 13) - 1;
constexpr int kParentMask = (1 << 13) - 1;
constexpr int kDefectWord = (1 << kParityBit) | 1;
constexpr int kTags = 1024;
constexpr int kExperiments = 2;
constexpr int kRounds = 6;
constexpr int kSerialUnions = 12;
constexpr int kQuietFinds = 40;
constexpr int kStreamVisits = 16;
constexpr int kStreamLinks = 24;
constexpr int kRawCycles = 1500;
constexpr uint64_t kIdleLimit = 20000;
constexpr uint64_t kCycleLimit = 4000000;
constexpr uint64_t kNever = ~uint64_t{0};

using Unit = Bench<Vuf_tb>;

struct Union {
  int a = 0;
  int b = 0;
  bool boundary = false;
};

std::string describe(const Union& job) {
  if (job.boundary) return "union(" + std::to_string(job.a) + ", boundary)";
  return "union(" + std::to_string(job.a) + ", " + std::to_string(job.b) + ")";
}

// What one union does to the growing-cluster count and the joins
struct Effect {
  int delta = 0;
  bool wake = false;
  bool join = false;
  bool merge = false;
  bool tie = false;
};

struct Cluster {
  int size = 0;
  bool parity = false;
  bool boundary = false;
  int root = -1;  // the root the unit must hold, -1 while it depends on lane order
};

bool grows(const Cluster& cluster) { return cluster.parity && !cluster.boundary; }

// Software union-find. Clusters are kept at an internal representative, which
// is independent of the unit's root.
class Model {
 public:
  explicit Model(int vertices) : vertices_(vertices) { clear(); }

  void clear() {
    parent_.assign(vertices_, 0);
    for (int vertex = 0; vertex < vertices_; ++vertex) parent_[vertex] = vertex;
    clusters_.assign(vertices_, Cluster{});
    member_.assign(vertices_, false);
    defect_.assign(vertices_, false);
  }

  bool member(int vertex) const { return member_[vertex]; }
  bool defect(int vertex) const { return defect_[vertex]; }

  int find(int vertex) {
    while (parent_[vertex] != vertex) {
      parent_[vertex] = parent_[parent_[vertex]];
      vertex = parent_[vertex];
    }
    return vertex;
  }

  Cluster& cluster(int vertex) { return clusters_[find(vertex)]; }
  bool same(int first, int second) { return find(first) == find(second); }

  void load(int vertex) {
    member_[vertex] = true;
    defect_[vertex] = true;
    parent_[vertex] = vertex;
    clusters_[vertex] = Cluster{1, true, false, vertex};
  }

  // Without a known order of the unions, a merged cluster's root is left open.
  Effect unite(const Union& job, bool ordered) {
    Effect effect;
    Cluster& first = cluster(job.a);
    const bool grew = grows(first);

    if (job.boundary) {
      first.boundary = true;
      effect.delta = int(grows(first)) - int(grew);
      return effect;
    }

    // Fast path
    if (!member_[job.b]) {
      member_[job.b] = true;
      parent_[job.b] = find(job.a);
      ++first.size;
      effect.join = true;
      return effect;
    }

    int keep = find(job.a);
    int drop = find(job.b);
    if (keep == drop) return effect;
    const Cluster x = clusters_[keep];
    const Cluster y = clusters_[drop];
    Cluster merged{x.size + y.size, x.parity != y.parity, x.boundary || y.boundary, -1};
    if (ordered && x.root >= 0 && y.root >= 0) {
      const bool x_stays = x.size > y.size || (x.size == y.size && x.root < y.root);
      merged.root = x_stays ? x.root : y.root;
    }
    effect.merge = true;
    effect.tie = x.size == y.size;
    effect.delta = int(grows(merged)) - int(grows(x)) - int(grows(y));
    // A merged cluster that grows always takes in an even cluster that did not.
    effect.wake = grows(merged);
    if (x.size < y.size) std::swap(keep, drop);
    parent_[drop] = keep;
    clusters_[keep] = merged;
    return effect;
  }

  int growing() {
    int count = 0;
    for (int vertex = 0; vertex < vertices_; ++vertex)
      if (member_[vertex] && find(vertex) == vertex && grows(clusters_[vertex])) ++count;
    return count;
  }

 private:
  int vertices_;
  std::vector<int> parent_;
  std::vector<Cluster> clusters_;
  std::vector<bool> member_;
  std::vector<bool> defect_;
};

std::string word_hex(int word) {
  char text[8];
  std::snprintf(text, sizeof text, "0x%04x", word);
  return text;
}

int floor_log2(int value) {
  int result = 0;
  while (value > 1) {
    value >>= 1;
    ++result;
  }
  return result;
}

int settled_vertices(Vuf_tb& top) {
  top.eval();
  return top.vertices;
}

class Tester {
 public:
  Tester(Unit& bench, uint64_t seed)
      : bench_(bench),
        top_(bench.top()),
        random_(seed),
        vertices_(settled_vertices(top_)),
        model_(vertices_),
        joins_(vertices_, 0),
        established_flag_(vertices_, false),
        hot_free_(3, -1) {}

  bool failed() const { return bench_.failed(); }

  void run() {
    reset();
    for (int experiment = 1; experiment <= kExperiments && !failed(); ++experiment) {
      stage_ = "experiment " + std::to_string(experiment);

      if (experiment == 1) {
        sweep();
        check_zero("first init sweep");
      }
      start_experiment();

      for (int round = 1; round <= kRounds && !failed(); ++round) {
        stage_ = "experiment " + std::to_string(experiment) + " round " + std::to_string(round);
        jn_ready_chance_ = pick({1.0, 0.7, 0.3, 0.1});
        serial_unions(kSerialUnions);
        check_round("serial unions");
        jn_ready_chance_ = pick({1.0, 0.7, 0.3, 0.1});
        burst(union_count_, pick({0.0, 0.2, 0.5}), pick({0.5, 0.8, 1.0}));
        check_round("concurrent unions");
        quiet_finds(kQuietFinds);
        check_round("quiet status finds");
        join_stream(kStreamVisits);
        check_round("join stream");
        merge_stream(kStreamLinks);
        check_round("merge stream");
      }

      if (experiment == 1) raw_access();
      sweep();
      check_zero("init sweep after experiment " + std::to_string(experiment));
    }
    if (!failed()) hint_replays();
    if (!failed()) handover();
    if (!failed()) shared_free();
    std::printf("%s\n", summary().c_str());
    if (!failed() && (serial_ties_ == 0 || exact_answers_ == 0 || loose_answers_checked_ == 0 ||
                      collisions_ == 0 || joins_seen_ == 0 || wakes_seen_ == 0 ||
                      stream_joins_ == 0 || stream_merges_ == 0 || top_.root_moves == 0 ||
                      shared_joins_same_cycle_ == 0 || shared_joins_next_cycle_ == 0 ||
                      hint_freed_ == 0 || hint_freed_moved_ == 0 || handover_runs_ == 0 ||
                      shared_free_moved_ == 0))
      fail("whole run",
           "ties, exact and loose status answers, same-cycle unions, joins, wakes, both streams, "
           "joins into one cluster from both ports, roots moved under a waiting union, hints "
           "from a freed slot, also after its root moved, handover runs and a shared free far end "
           "that became a child under a waiting union",
           summary());
  }

  std::string summary() const {
    const auto count = [](uint64_t value) { return std::to_string(value); };
    const auto rate = [](uint64_t events, uint64_t cycles) {
      char text[16];
      std::snprintf(text, sizeof text, "%.2f", cycles ? double(events) / double(cycles) : 0.0);
      return std::string(text);
    };
    return "uf_d" + count(top_.d_max) + " " + count(bench_.cycle()) + " cycles, " +
           count(serial_checked_) + " serial unions with " + count(serial_ties_) + " ties, " +
           count(unions_taken_) + " unions (" + count(fast_paths_) + " fast paths, " +
           count(merges_) + " merges, " + count(boundaries_) + " boundary, " +
           count(same_cluster_) + " in one cluster), " + count(collisions_) +
           " unions offered on both ports, " + count(joins_seen_) + " joins, " + count(wakes_seen_) +
           " wakes, " + count(exact_answers_) + " exact and " + count(loose_answers_checked_) +
           " loose status answers; streams: " + count(stream_joins_) + " joins in " +
           count(join_cycles_) + " cycles (" + rate(stream_joins_, join_cycles_) + " per cycle), " +
           count(stream_merges_) + " merges in " + count(merge_cycles_) + " cycles (" +
           rate(stream_merges_, merge_cycles_) + " per cycle), " + count(shared_joins_same_cycle_) +
           " offered into one cluster from both ports at once and " +
           count(shared_joins_next_cycle_) + " in consecutive cycles, " + count(top_.root_moves) +
           " roots moved under a waiting union; hint replays: " + count(hint_replays_) + " with " +
           count(hint_freed_) + " hints from a freed slot, " + count(hint_freed_moved_) +
           " of them after its root moved; handover: " + count(handover_runs_) + " runs, at most " +
           count(handover_passed_) + " unions of port 0 taken while a union of port 1 waited; shared free far end: " +
           count(shared_free_runs_) + " runs, " + count(shared_free_moved_) + " of them moved under the second union";
  }

 private:
  struct Lane {
    bool busy = false;
    Union job;
  };

  struct Finder {
    bool busy = false;
    int addr = 0;
    int tag = 0;
  };

  struct Pending {
    int port = 0;
    int addr = 0;
    bool idle = false;
    uint64_t unions = 0;
  };

  struct RawRead {
    int addr = 0;
    uint64_t cycle = 0;
    int expect = -1;
  };

  // Failure with the stimulus, the expected and the observed value
  void fail(const std::string& stimulus, const std::string& expected, const std::string& observed) {
    bench_.fail(stage_ + ", " + stimulus + ": expected " + expected + ", observed " + observed);
  }

  double chance() { return std::uniform_real_distribution<double>(0.0, 1.0)(random_); }
  int below(int limit) { return std::uniform_int_distribution<int>(0, limit - 1)(random_); }
  double pick(std::initializer_list<double> values) {
    return *(values.begin() + below(static_cast<int>(values.size())));
  }

  // One clock cycle: drive, sample the handshakes, then step
  void cycle() {
    top_.un_valid = (lanes_[0].busy ? 1 : 0) | (lanes_[1].busy ? 2 : 0);
    top_.un_a_0 = lanes_[0].job.a;
    top_.un_b_0 = lanes_[0].job.b;
    top_.un_a_1 = lanes_[1].job.a;
    top_.un_b_1 = lanes_[1].job.b;
    top_.un_boundary = (lanes_[0].job.boundary ? 1 : 0) | (lanes_[1].job.boundary ? 2 : 0);
    top_.sf_valid = (finders_[0].busy ? 1 : 0) | (finders_[1].busy ? 2 : 0);
    top_.sf_addr_0 = finders_[0].addr;
    top_.sf_tag_0 = finders_[0].tag;
    top_.sf_addr_1 = finders_[1].addr;
    top_.sf_tag_1 = finders_[1].tag;
    top_.jn_ready = chance() < jn_ready_chance_;
    top_.eval();

    if (!top_.rst_n) {
      bench_.step();
      return;
    }

    const bool idle = top_.uf_idle;
    const uint64_t now = bench_.cycle();

    // Status requests come first, so a union taken in the same cycle makes
    // the answer inexact.
    for (int port = 0; port < 2; ++port) {
      if (finders_[port].busy && (top_.sf_ready >> port & 1)) {
        pending_[finders_[port].tag] = Pending{port, finders_[port].addr, idle, unions_taken_};
        finders_[port].busy = false;
      }
    }

    // Unions offered on both ports at once, joins into one cluster from both
    // ports in one cycle or in two cycles back to back
    const bool both_offered = (top_.un_valid & 3) == 3 && (top_.un_ready & 3) != 0;
    if (both_offered) ++collisions_;
    if (both_offered && model_.member(lanes_[0].job.a) && model_.member(lanes_[1].job.a) &&
        model_.same(lanes_[0].job.a, lanes_[1].job.a))
      ++shared_joins_same_cycle_;
    int joined[2] = {-1, -1};
    for (int lane = 0; lane < 2; ++lane) {
      if (lanes_[lane].busy && (top_.un_ready >> lane & 1)) {
        const Union& job = lanes_[lane].job;
        if (!model_.member(job.a))
          bench_.fail(stage_ + ": testbench sent " + describe(job) + " with a free detector a");
        last_effect_ = model_.unite(job, serial_);
        count_union(job, last_effect_);
        if (last_effect_.join) joined[lane] = job.a;
        ++unions_taken_;
        lanes_[lane].busy = false;
        last_union_cycle_ = now;
      }
    }
    for (int lane = 0; lane < 2; ++lane)
      if (joined[lane] >= 0 && previous_join_[1 - lane] >= 0 &&
          model_.same(joined[lane], previous_join_[1 - lane]))
        ++shared_joins_next_cycle_;
    previous_join_[0] = joined[0];
    previous_join_[1] = joined[1];

    if (top_.jn_valid && top_.jn_ready) take_join(top_.jn_addr);

    if (top_.cd_valid) {
      static const int kDeltas[4] = {0, 1, -2, -1};
      delta_sum_ += kDeltas[top_.cd_delta & 3];
      if (top_.cd_wake) {
        ++wakes_;
        ++wakes_seen_;
      }
    }

    if (top_.sfr_valid & 1) take_answer(0, top_.sfr_tag_0, top_.sfr_root_0, top_.sfr_grow & 1);
    if (top_.sfr_valid & 2) take_answer(1, top_.sfr_tag_1, top_.sfr_root_1, top_.sfr_grow >> 1 & 1);

    for (int port = 0; port < 2; ++port) {
      if (top_.ra_rvalid >> port & 1) take_raw(port, port ? top_.ra_rdata_1 : top_.ra_rdata_0, now);
      if ((top_.ra_valid >> port & 1) && !(top_.ra_write >> port & 1))
        raw_reads_[port].push_back(
            RawRead{port ? top_.ra_addr_1 : top_.ra_addr_0, now, raw_expect_[port]});
    }

    for (int port = 0; port < 2; ++port)
      if ((top_.write_valid >> port & 1) && watched_ >= 0 && watched_written_ == kNever &&
          (port ? top_.write_vertex_1 : top_.write_vertex_0) == watched_)
        watched_written_ = now;

    idle_ = idle && last_union_cycle_ != now && !lanes_[0].busy && !lanes_[1].busy;
    init_done_ = top_.uf_init_done;

    bench_.step();

    top_.ld_valid = 0;
    top_.ra_valid = 0;
    top_.ra_write = 0;
    top_.uf_init_start = 0;
    raw_expect_[0] = -1;
    raw_expect_[1] = -1;
  }

  // A raw request on the port of the address's bank
  void drive_raw(int addr, bool write, int data) {
    const int port = addr & 1;
    top_.ra_valid |= 1 << port;
    if (write) top_.ra_write |= 1 << port;
    if (port) {
      top_.ra_addr_1 = addr;
      top_.ra_wdata_1 = data;
    } else {
      top_.ra_addr_0 = addr;
      top_.ra_wdata_0 = data;
    }
  }

  bool raw_outstanding() const { return !raw_reads_[0].empty() || !raw_reads_[1].empty(); }
  int raw_first() const {
    return raw_reads_[0].empty() ? raw_reads_[1].front().addr : raw_reads_[0].front().addr;
  }

  void count_union(const Union& job, const Effect& effect) {
    if (job.boundary)
      ++boundaries_;
    else if (effect.join)
      ++fast_paths_;
    else if (effect.merge)
      ++merges_;
    else
      ++same_cluster_;
  }

  void take_join(int addr) {
    ++joins_seen_;
    if (addr >= vertices_ || !model_.member(addr) || model_.defect(addr) || joins_[addr] > 0) {
      const std::string state = addr >= vertices_         ? "outside the window"
                                : !model_.member(addr)  ? "free in the model"
                                : model_.defect(addr)   ? "a loaded defect"
                                                        : "already joined";
      fail("join of detector " + std::to_string(addr),
           "one join per free detector that a union reached", "a join of a detector " + state);
      return;
    }
    ++joins_[addr];
    if (!established_flag_[addr]) {
      established_flag_[addr] = true;
      established_.push_back(addr);
      last_joined_ = addr;
    }
  }

  void take_answer(int port, int tag, int root, bool grow) {
    auto found = pending_.find(tag);
    if (found == pending_.end() || found->second.port != port) {
      fail("status answer on port " + std::to_string(port), "a tag that is outstanding on the port",
           "tag " + std::to_string(tag));
      return;
    }
    const Pending request = found->second;
    pending_.erase(found);
    const std::string stimulus = "status find of " + std::to_string(request.addr) + " on port " +
                                 std::to_string(port);

    if (!(request.idle && request.unions == unions_taken_)) {
      loose_.push_back({request.addr, root});
      return;
    }

    ++exact_answers_;
    const Cluster& cluster = model_.cluster(request.addr);
    if (cluster.root >= 0 && root != cluster.root) {
      fail(stimulus + " with no union in flight", "root " + std::to_string(cluster.root),
           "root " + std::to_string(root));
      return;
    }
    if (root >= vertices_ || !model_.member(root) || !model_.same(root, request.addr)) {
      fail(stimulus + " with no union in flight", "a root of the same cluster",
           "root " + std::to_string(root));
      return;
    }
    if (grow != grows(cluster))
      fail(stimulus + " with no union in flight",
           std::string("grow ") + (grows(cluster) ? "1" : "0") + " (size " +
               std::to_string(cluster.size) + ", parity " + std::to_string(cluster.parity) +
               ", boundary " + std::to_string(cluster.boundary) + ")",
           std::string("grow ") + (grow ? "1" : "0"));
  }

  void take_raw(int port, int word, uint64_t now) {
    const std::string name = "raw port " + std::to_string(port);
    if (raw_reads_[port].empty()) {
      fail(name, "no read data without a read", "ra_rvalid with data " + word_hex(word));
      return;
    }
    const RawRead read = raw_reads_[port].front();
    raw_reads_[port].pop_front();
    if (now != read.cycle + 2) {
      fail("raw read of " + std::to_string(read.addr), "read data two cycles after the request",
           "data after " + std::to_string(now - read.cycle) + " cycles");
      return;
    }
    if (read.expect >= 0 && word != read.expect) {
      fail("raw read of " + std::to_string(read.addr) + " after raw writes and loads",
           word_hex(read.expect), word_hex(word));
      return;
    }
    if (read.addr < static_cast<int>(dump_.size())) dump_[read.addr] = word;
  }

  // Verilator starts the inputs at random values too
  void reset() {
    top_.rst_n = 0;
    top_.ld_valid = 0;
    top_.ld_addr = 0;
    top_.ra_valid = 0;
    top_.ra_write = 0;
    top_.ra_addr_0 = 0;
    top_.ra_addr_1 = 0;
    top_.ra_wdata_0 = 0;
    top_.ra_wdata_1 = 0;
    top_.uf_init_start = 0;
    for (int index = 0; index < 8; ++index) cycle();
    top_.rst_n = 1;
    for (int index = 0; index < 4; ++index) cycle();
  }

  // Waits for the lanes to drain, the unit to go idle and every status answer
  bool wait_idle(const std::string& what) {
    for (uint64_t count = 0; count < kIdleLimit; ++count) {
      if (failed()) return false;
      if (idle_ && pending_.empty() && !finders_[0].busy && !finders_[1].busy) return true;
      cycle();
    }
    fail(what, "uf_idle and every status answer within " + std::to_string(kIdleLimit) + " cycles",
         std::string("uf_idle ") + (idle_ ? "1" : "0") + ", " + std::to_string(pending_.size()) +
             " status answers missing");
    return false;
  }

  void sweep() {
    if (!wait_idle("init sweep request")) return;
    top_.uf_init_start = 1;
    cycle();
    const uint64_t limit = 4 * static_cast<uint64_t>(vertices_) + 1000;
    for (uint64_t count = 0; count < limit && !failed(); ++count) {
      cycle();
      if (init_done_) return;
    }
    fail("init sweep", "uf_init_done within " + std::to_string(limit) + " cycles", "none");
  }

  // Reads every word through the raw port
  bool dump(const std::string& what) {
    if (!wait_idle(what)) return false;
    dump_.assign(vertices_, -1);
    for (int addr = 0; addr < vertices_ && !failed(); addr += 2) {
      drive_raw(addr, false, 0);
      if (addr + 1 < vertices_) drive_raw(addr + 1, false, 0);
      cycle();
    }
    for (int count = 0; count < 8 && raw_outstanding() && !failed(); ++count) cycle();
    if (raw_outstanding()) {
      fail(what + ", raw read of " + std::to_string(raw_first()), "read data", "none");
      return false;
    }
    return !failed();
  }

  void check_zero(const std::string& what) {
    if (!dump(what)) return;
    for (int addr = 0; addr < vertices_; ++addr)
      if (dump_[addr] != 0) {
        fail(what + ", raw read of " + std::to_string(addr), "0x0000", word_hex(dump_[addr]));
        return;
      }
  }

  void clear_experiment() {
    model_.clear();
    std::fill(joins_.begin(), joins_.end(), 0);
    std::fill(established_flag_.begin(), established_flag_.end(), false);
    established_.clear();
    roots_.clear();
    loose_.clear();
    delta_sum_ = 0;
    last_joined_ = -1;
    last_b_ = -1;
    hot_members_.clear();
    hot_free_.assign(3, -1);
    defects_loaded_ = 0;
  }

  void start_experiment() {
    clear_experiment();

    // Defects at about 5 %, loaded with random gaps
    const int defects = vertices_ / 20;
    union_count_ = std::max(40, defects);
    std::vector<int> order(vertices_);
    for (int vertex = 0; vertex < vertices_; ++vertex) order[vertex] = vertex;
    std::shuffle(order.begin(), order.end(), random_);
    order.resize(defects);
    for (const int addr : order) {
      top_.ld_valid = 1;
      top_.ld_addr = addr;
      model_.load(addr);
      established_flag_[addr] = true;
      established_.push_back(addr);
      roots_.push_back(addr);
      cycle();
      if (chance() < 0.3) cycle();
    }
    defects_loaded_ = defects;
    check_round("defect load");
  }

  int fresh_free() {
    for (int attempt = 0; attempt < 64; ++attempt) {
      const int addr = below(vertices_);
      if (!model_.member(addr)) return addr;
    }
    return -1;
  }

  // Grown edges are short, so most far ends lie close to a
  int near(int addr) {
    const int offset = below(25) - 12;
    const int other = addr + (offset == 0 ? 1 : offset);
    return other >= 0 && other < vertices_ ? other : -1;
  }

  int near_free(int addr) {
    for (int attempt = 0; attempt < 8; ++attempt) {
      const int other = near(addr);
      if (other >= 0 && !model_.member(other)) return other;
    }
    return fresh_free();
  }

  int hot_free() {
    for (int& addr : hot_free_)
      if (addr < 0 || model_.member(addr)) addr = fresh_free();
    const int addr = hot_free_[below(static_cast<int>(hot_free_.size()))];
    return addr >= 0 ? addr : fresh_free();
  }

  int any_member() { return established_[below(static_cast<int>(established_.size()))]; }

  int hot_member() {
    if (hot_members_.empty())
      for (int index = 0; index < 6; ++index) hot_members_.push_back(any_member());
    return hot_members_[below(static_cast<int>(hot_members_.size()))];
  }

  int member_of_same_cluster(int addr) {
    for (int attempt = 0; attempt < 32; ++attempt) {
      const int other = any_member();
      if (other != addr && model_.same(other, addr)) return other;
    }
    return -1;
  }

  // A random union, mixing fresh and contested far ends
  Union make_union() {
    Union job;
    job.a = any_member();
    const double draw = chance();
    if (draw < 0.08) {
      job.boundary = true;
      job.b = below(vertices_);
    } else if (draw < 0.30) {
      job.b = near_free(job.a);
    } else if (draw < 0.45) {
      job.b = near(job.a);
    } else if (draw < 0.55) {
      job.b = fresh_free();
    } else if (draw < 0.65) {
      job.b = hot_free();
    } else if (draw < 0.72) {
      job.b = any_member();
    } else if (draw < 0.82) {
      job.a = hot_member();
      job.b = chance() < 0.5 ? hot_member() : any_member();
    } else if (draw < 0.88) {
      job.b = member_of_same_cluster(job.a);
    } else {
      if (last_joined_ >= 0) job.a = last_joined_;
      job.b = last_b_ >= 0 && last_b_ != job.a ? last_b_ : fresh_free();
    }
    if (job.b < 0 || job.b == job.a) job.b = fresh_free();
    if (job.b < 0 || job.b == job.a) {
      job.boundary = true;
      job.b = below(vertices_);
    }
    if (!job.boundary) last_b_ = job.b;
    return job;
  }

  // Two unions meant to meet in the same cycle
  void make_pair(Union& first, Union& second) {
    first = make_union();
    second = make_union();
    const int x = any_member();
    int y = hot_member();
    if (y == x) y = any_member();
    if (y == x) return;
    switch (below(5)) {
      case 0: {  // both lanes into the same free detector
        const int free = chance() < 0.5 ? hot_free() : fresh_free();
        if (free < 0) return;
        first = Union{x, free, false};
        second = Union{y, free, false};
        break;
      }
      case 1:  // crossing merge
        first = Union{x, y, false};
        second = Union{y, x, false};
        break;
      case 2:  // chain through a shared cluster
        first = Union{x, y, false};
        second = Union{y, any_member(), false};
        if (second.b == second.a) second.boundary = true;
        break;
      case 3: {  // two fast paths into one root
        const int one = fresh_free();
        const int two = fresh_free();
        if (one < 0 || two < 0 || one == two) return;
        first = Union{x, one, false};
        second = Union{x, two, false};
        break;
      }
      default:  // boundary contact next to a merge of the same cluster
        first = Union{x, below(vertices_), true};
        second = Union{x, y, false};
        break;
    }
  }

  void start_union(int lane, const Union& job) {
    lanes_[lane].busy = true;
    lanes_[lane].job = job;
  }

  void start_find(int port, int addr) {
    const int tag = next_tag_;
    next_tag_ = (next_tag_ + 1) % kTags;
    finders_[port].busy = true;
    finders_[port].addr = addr;
    finders_[port].tag = tag;
  }

  // A detector of a cluster in the port's bank, often a known root
  int find_addr(int port) {
    for (int attempt = 0; attempt < 32; ++attempt) {
      const int addr = !roots_.empty() && chance() < 0.5
                           ? roots_[below(static_cast<int>(roots_.size()))]
                           : any_member();
      if ((addr & 1) == port) return addr;
    }
    return -1;
  }

  void maybe_find(double probability) {
    for (int port = 0; port < 2; ++port) {
      if (finders_[port].busy || chance() >= probability || pending_.count(next_tag_)) continue;
      const int addr = find_addr(port);
      if (addr >= 0) start_find(port, addr);
    }
  }

  // Two clusters of one size, to exercise the tie rule from either side
  Union equal_sizes() {
    for (int attempt = 0; attempt < 256; ++attempt) {
      const int a = any_member();
      const int b = any_member();
      if (!model_.same(a, b) && model_.cluster(a).size == model_.cluster(b).size)
        return Union{a, b, false};
    }
    return make_union();
  }

  // One union at a time, each with its exact effect
  void serial_unions(int count) {
    serial_ = true;
    for (int index = 0; index < count && !failed(); ++index) {
      const Union job = chance() < 0.3 ? equal_sizes() : make_union();
      const int lane = below(2);
      const int64_t delta_before = delta_sum_;
      const int wakes_before = wakes_;
      start_union(lane, job);
      for (uint64_t wait = 0; lanes_[lane].busy && !failed(); ++wait) {
        if (wait > kIdleLimit) {
          fail(describe(job) + " on lane " + std::to_string(lane), "un_ready", "none");
          return;
        }
        cycle();
      }
      const Effect effect = last_effect_;
      const std::string stimulus = "serial " + describe(job) + " on lane " + std::to_string(lane);
      if (!wait_idle(stimulus)) return;
      ++serial_checked_;
      if (effect.tie) ++serial_ties_;
      if (delta_sum_ - delta_before != effect.delta) {
        fail(stimulus, "cluster delta " + std::to_string(effect.delta),
             std::to_string(delta_sum_ - delta_before));
        return;
      }
      if (wakes_ - wakes_before != (effect.wake ? 1 : 0)) {
        fail(stimulus, std::to_string(effect.wake ? 1 : 0) + " wake",
             std::to_string(wakes_ - wakes_before));
        return;
      }
      if (effect.join && joins_[job.b] != 1) {
        fail(stimulus, "a join of " + std::to_string(job.b), "none");
        return;
      }
      // Status finds, mostly of the cluster just changed
      for (int port = 0; port < 2; ++port) {
        int addr = find_addr(port);
        if ((job.a & 1) == port) addr = job.a;
        if (!job.boundary && (job.b & 1) == port && chance() < 0.5) addr = job.b;
        if (addr >= 0) start_find(port, addr);
      }
      wait_idle(stimulus + ", then status finds");
    }
  }

  // Both lanes at once, with collisions, backpressure and status finds
  void burst(int count, double gap_chance, double find_chance) {
    serial_ = false;
    hot_members_.clear();
    hot_free_.assign(3, -1);
    int issued = 0;
    for (uint64_t wait = 0; issued < count && !failed(); ++wait) {
      if (wait > kIdleLimit * 4) {
        fail("concurrent unions", "every union taken within " + std::to_string(wait) + " cycles",
             std::to_string(issued) + " of " + std::to_string(count));
        return;
      }
      if (!lanes_[0].busy && !lanes_[1].busy && chance() < 0.4) {
        Union first;
        Union second;
        make_pair(first, second);
        start_union(0, first);
        start_union(1, second);
        issued += 2;
      } else {
        for (int lane = 0; lane < 2; ++lane)
          if (!lanes_[lane].busy && chance() >= gap_chance) {
            start_union(lane, make_union());
            ++issued;
          }
      }
      maybe_find(find_chance * 0.5);
      cycle();
    }
    wait_idle("concurrent unions");
  }

  // A free detector near a that no queued union uses yet
  int unused_free(int a, std::set<int>& used) {
    for (int attempt = 0; attempt < 16; ++attempt) {
      const int other = attempt < 8 ? near(a) : fresh_free();
      if (other >= 0 && other != a && !model_.member(other) && !used.count(other)) {
        used.insert(other);
        return other;
      }
    }
    return -1;
  }

  // Feeds both lanes from their queues with no gaps, then counts the cycles
  // until the unit is idle again
  uint64_t stream(std::deque<Union> (&queue)[2], const std::string& what) {
    serial_ = false;
    jn_ready_chance_ = 1.0;
    const uint64_t start = bench_.cycle();
    for (uint64_t wait = 0; (!queue[0].empty() || !queue[1].empty()) && !failed(); ++wait) {
      if (wait > kIdleLimit) {
        fail(what, "every union taken within " + std::to_string(kIdleLimit) + " cycles",
             std::to_string(queue[0].size() + queue[1].size()) + " left");
        return 0;
      }
      for (int lane = 0; lane < 2; ++lane)
        if (!lanes_[lane].busy && !queue[lane].empty()) {
          start_union(lane, queue[lane].front());
          queue[lane].pop_front();
        }
      cycle();
    }
    if (!wait_idle(what)) return 0;
    return bench_.cycle() - start;
  }

  // Runs of joins from both lanes, half of them into one shared cluster, so
  // joins to one root come back to back and in the same cycle
  void join_stream(int visits) {
    std::deque<Union> queue[2];
    std::set<int> used;
    const int shared = any_member();
    for (int lane = 0; lane < 2; ++lane)
      for (int visit = 0; visit < visits; ++visit) {
        int a = any_member();
        if (chance() < 0.5) {
          const int mate = member_of_same_cluster(shared);
          a = mate >= 0 ? mate : shared;
        }
        const int edges = 1 + below(4);
        for (int edge = 0; edge < edges; ++edge) {
          const int b = unused_free(a, used);
          if (b >= 0) queue[lane].push_back(Union{a, b, false});
        }
      }
    const uint64_t fast_before = fast_paths_;
    const uint64_t cycles = stream(queue, "join stream");
    stream_joins_ += fast_paths_ - fast_before;
    join_cycles_ += cycles;
  }

  // A chain of merges over distinct clusters, links i and i + 1 on opposite
  // lanes, so the roots of a waiting union keep moving under it
  void merge_stream(int links) {
    std::vector<int> chain;
    std::vector<int> order = established_;
    std::shuffle(order.begin(), order.end(), random_);
    for (const int addr : order) {
      if (static_cast<int>(chain.size()) > links) break;
      bool fresh = true;
      for (const int other : chain)
        if (model_.same(addr, other)) fresh = false;
      if (fresh) chain.push_back(addr);
    }
    if (chain.size() < 3) return;
    std::deque<Union> queue[2];
    for (size_t index = 0; index + 1 < chain.size(); ++index) {
      const int first = model_.cluster(chain[index]).size > 1 ? any_member_of(chain[index]) : chain[index];
      queue[index & 1].push_back(Union{first, chain[index + 1], false});
    }
    const uint64_t merges_before = merges_;
    const uint64_t cycles = stream(queue, "merge stream");
    stream_merges_ += merges_ - merges_before;
    merge_cycles_ += cycles;
  }

  int any_member_of(int addr) {
    const int other = member_of_same_cluster(addr);
    return other >= 0 ? other : addr;
  }

  // A union sent no earlier than a cycle counted from the start of a replay
  struct Timed {
    uint64_t at = 0;
    Union job;
  };

  // A defect root with the given free detectors joined to it
  void build_cluster(int root, const std::vector<int>& members) {
    top_.ld_valid = 1;
    top_.ld_addr = root;
    model_.load(root);
    established_flag_[root] = true;
    established_.push_back(root);
    ++defects_loaded_;
    cycle();
    for (const int member : members) {
      start_union(0, Union{root, member, false});
      for (uint64_t wait = 0; lanes_[0].busy && !failed(); ++wait) {
        if (wait > kIdleLimit) {
          fail("cluster build, " + describe(Union{root, member, false}), "un_ready", "none");
          return;
        }
        cycle();
      }
      wait_idle("cluster build");
    }
  }

  // Sends each lane's unions in order, none before its cycle, and counts the
  // hints taken from a freed slot, also those taken after the first write of
  // root, which turns it into a child
  void run_plan(std::vector<Timed> (&plan)[2], int root, const std::string& what) {
    watched_ = root;
    watched_written_ = kNever;
    serial_ = true;
    jn_ready_chance_ = 1.0;
    size_t next[2] = {0, 0};
    const uint64_t start = bench_.cycle();
    for (uint64_t wait = 0; (next[0] < plan[0].size() || next[1] < plan[1].size()) && !failed();
         ++wait) {
      if (wait > kIdleLimit) {
        fail(what, "every union taken within " + std::to_string(kIdleLimit) + " cycles",
             "some left");
        return;
      }
      const uint64_t now = bench_.cycle() - start;
      for (int lane = 0; lane < 2; ++lane)
        if (!lanes_[lane].busy && next[lane] < plan[lane].size() &&
            plan[lane][next[lane]].at <= now)
          start_union(lane, plan[lane][next[lane]++].job);
      const uint32_t freed_before = top_.hint_after_free;
      const uint64_t taken = bench_.cycle();
      cycle();
      const uint32_t freed = top_.hint_after_free - freed_before;
      hint_freed_ += freed;
      if (watched_written_ != kNever && taken > watched_written_) hint_freed_moved_ += freed;
    }
    wait_idle(what);
    watched_ = -1;
    ++hint_replays_;
    check_round(what);
  }

  // Two unions of one lane from one detector a, the first merging a's root R
  // into a larger root S of the same bank, the second a join of a free
  // detector F sent a few cycles later. The second walker of a may start from
  // the first one's hint, and R must still end up under S. The other lane
  // adds an event to delay the first union's post, or moves R itself while
  // the first union of the lane stays inside R's cluster.
  void hint_replays() {
    stage_ = "hint replays";
    serial_ = true;
    jn_ready_chance_ = 1.0;
    int cursor = vertices_;
    for (int shape = 0; shape < 3 && !failed(); ++shape)
      for (int delay = 1; delay <= 12 && !failed(); ++delay)
        for (int offset = -1; offset <= 6 && !failed(); ++offset) {
          // Shape 1 always uses the other lane, so offset -1 would repeat offset 0
          if (shape == 1 && offset < 0) continue;
          if (cursor + 16 > vertices_) {
            sweep();
            check_zero("hint replays, init sweep");
            clear_experiment();
            cursor = 0;
          }
          const int base = cursor;
          cursor += 16;
          const int root_r = base;
          const int root_s = base + 2;
          const int a = base + 1;
          const int a_mate = base + 3;
          const int b = base + 5;
          const int free_f = base + 13;
          const int other = base + 14;
          build_cluster(root_r, {a, a_mate});
          build_cluster(root_s, {b, base + 7, base + 9, base + 11});
          build_cluster(other, {});
          if (failed()) return;

          std::vector<Timed> plan[2];
          const std::string what = "hint replay, shape " + std::to_string(shape) + ", delay " +
                                   std::to_string(delay) + ", offset " + std::to_string(offset);
          const uint64_t at = offset < 0 ? 0 : uint64_t(offset);
          if (shape == 0) {
            // U1 = (a, b) moves R, the other lane posts a boundary event
            plan[0] = {Timed{0, Union{a, b, false}},
                       Timed{uint64_t(delay), Union{a, free_f, false}}};
            if (offset >= 0) plan[1] = {Timed{at, Union{other, 0, true}}};
          } else if (shape == 1) {
            // The other lane moves R while U1 stays inside R's cluster
            plan[1] = {Timed{0, Union{b, a_mate, false}}};
            plan[0] = {Timed{at, Union{a, a_mate, false}},
                       Timed{at + uint64_t(delay), Union{a, free_f, false}}};
          } else {
            // An older union of the same lane moves R under U1
            plan[0] = {Timed{0, Union{b, a_mate, false}}, Timed{1, Union{a, a_mate, false}},
                       Timed{1 + uint64_t(delay), Union{a, free_f, false}}};
            if (offset >= 0) plan[1] = {Timed{at, Union{other, 0, true}}};
          }
          run_plan(plan, root_r, what);
        }
  }

  // Port 0 streams joins into the cluster of root R with no gaps, and a join
  // of port 1 into the same cluster arrives a few cycles in. Port 1 must get
  // the lane after at most one more union of port 0, where a lane that kept
  // the root union after union would hold it back until the stream ends.
  void handover() {
    stage_ = "handover";
    serial_ = true;
    jn_ready_chance_ = 1.0;
    for (int run = 0; run < 8 && !failed(); ++run) {
      sweep();
      check_zero("handover, init sweep");
      clear_experiment();
      const int root = 2 * below(16);
      const int stream_length = 24;
      std::vector<int> members;
      for (int index = 1; index <= stream_length + 1; ++index) members.push_back(root + 2 * index + 1);
      build_cluster(root, {});
      if (failed()) return;
      std::deque<Union> queue;
      for (int index = 0; index < stream_length; ++index) queue.push_back(Union{root, members[index], false});
      const Union late{root, members[stream_length], false};
      const uint64_t arrive = 2 + below(6);
      const uint64_t start = bench_.cycle();
      bool late_sent = false;
      uint64_t passed = 0;
      for (uint64_t wait = 0; (!queue.empty() || lanes_[0].busy || !late_sent || lanes_[1].busy) && !failed();
           ++wait) {
        if (wait > kIdleLimit) {
          fail("handover", "every union taken within " + std::to_string(kIdleLimit) + " cycles", "some left");
          return;
        }
        if (!lanes_[0].busy && !queue.empty()) {
          start_union(0, queue.front());
          queue.pop_front();
        }
        if (!late_sent && bench_.cycle() - start >= arrive) {
          start_union(1, late);
          late_sent = true;
        }
        const bool late_waiting = lanes_[1].busy;
        const bool stream_offered = lanes_[0].busy;
        cycle();
        if (late_waiting && stream_offered && !lanes_[0].busy) ++passed;
      }
      wait_idle("handover");
      check_round("handover");
      ++handover_runs_;
      handover_passed_ = std::max(handover_passed_, passed);
      if (passed > 1)
        fail("handover, run " + std::to_string(run),
             "at most one union of port 0 taken while the union of port 1 waits",
             std::to_string(passed) + " taken");
    }
  }

  // Two clusters join one free detector f from both ports, the second union
  // 0 to 6 cycles after the first. The first join turns f into a child while
  // the second union's walker of f may already hold the free word, and the
  // second union must then merge the two clusters through f's new root.
  void shared_free() {
    stage_ = "shared free far end";
    serial_ = true;
    jn_ready_chance_ = 1.0;
    for (int gap = 0; gap <= 6 && !failed(); ++gap)
      for (int shape = 0; shape < 4 && !failed(); ++shape) {
        sweep();
        check_zero("shared free far end, init sweep");
        clear_experiment();
        const int base = 2 * below(8);
        const int first = base + (shape & 1);
        const int second = base + 2 + (shape >> 1);
        const int free_f = base + 9;
        build_cluster(first, {});
        build_cluster(second, {});
        if (failed()) return;
        std::deque<Union> queue[2];
        const uint64_t moved_before = top_.root_moves;
        const uint64_t start = bench_.cycle();
        bool sent[2] = {false, false};
        for (uint64_t wait = 0; (!sent[0] || !sent[1] || lanes_[0].busy || lanes_[1].busy) && !failed(); ++wait) {
          if (wait > kIdleLimit) {
            fail("shared free far end", "both unions taken within " + std::to_string(kIdleLimit) + " cycles",
                 "some left");
            return;
          }
          if (!sent[0]) {
            start_union(0, Union{first, free_f, false});
            sent[0] = true;
          }
          if (!sent[1] && bench_.cycle() - start >= uint64_t(gap)) {
            start_union(1, Union{second, free_f, false});
            sent[1] = true;
          }
          cycle();
        }
        wait_idle("shared free far end");
        check_round("shared free far end, gap " + std::to_string(gap));
        ++shared_free_runs_;
        if (top_.root_moves != moved_before) ++shared_free_moved_;
      }
  }

  void quiet_finds(int count) {
    for (int index = 0; index < count && !failed(); ++index) {
      maybe_find(0.7);
      cycle();
    }
  }

  // Reads every word and compares the partition with the model
  void check_round(const std::string& what) {
    if (!dump(what)) return;
    const std::string stimulus = what + ", raw read";

    std::vector<int> root_of(vertices_, -1);
    for (int addr = 0; addr < vertices_; ++addr) {
      const int word = dump_[addr];
      const std::string at = stimulus + " of " + std::to_string(addr);
      if (!model_.member(addr)) {
        if (word != 0) {
          fail(at, "a free detector (0x0000)", word_hex(word));
          return;
        }
        continue;
      }

      // Walk to the root
      int vertex = addr;
      int depth = 0;
      while (dump_[vertex] >> kChildBit & 1) {
        const int child = dump_[vertex];
        const int parent = child & kParentMask;
        if ((child >> kParityBit & 3) != 0 || parent >= vertices_ || !model_.member(parent) ||
            !model_.same(parent, addr) || depth > vertices_) {
          fail(at, "a parent chain inside the cluster",
               "word " + word_hex(child) + " at " + std::to_string(vertex) + " after " +
                   std::to_string(depth) + " steps");
          return;
        }
        vertex = parent;
        ++depth;
      }
      root_of[addr] = vertex;

      const Cluster& cluster = model_.cluster(addr);
      const int root_word = dump_[vertex];
      const int size = root_word & kSizeMask;
      const bool parity = root_word >> kParityBit & 1;
      const bool boundary = root_word >> kBoundaryBit & 1;
      if (root_word == 0 || size != cluster.size || parity != cluster.parity ||
          boundary != cluster.boundary) {
        fail(at, "root of size " + std::to_string(cluster.size) + ", parity " +
                     std::to_string(cluster.parity) + ", boundary " + std::to_string(cluster.boundary),
             "root " + std::to_string(vertex) + " word " + word_hex(root_word));
        return;
      }
      if (cluster.root >= 0 && vertex != cluster.root) {
        fail(at, "root " + std::to_string(cluster.root), "root " + std::to_string(vertex));
        return;
      }
      if (depth > floor_log2(cluster.size)) {
        fail(at, "depth at most " + std::to_string(floor_log2(cluster.size)) +
                     " under union by size in a cluster of " + std::to_string(cluster.size),
             "depth " + std::to_string(depth));
        return;
      }
    }

    // One root per cluster
    for (int addr = 0; addr < vertices_; ++addr) {
      if (root_of[addr] < 0) continue;
      Cluster& cluster = model_.cluster(addr);
      if (cluster.root < 0) cluster.root = root_of[addr];
      if (root_of[addr] != cluster.root) {
        fail(stimulus + " of " + std::to_string(addr), "root " + std::to_string(cluster.root),
             "root " + std::to_string(root_of[addr]));
        return;
      }
    }
    roots_.clear();
    for (int addr = 0; addr < vertices_; ++addr)
      if (root_of[addr] == addr) roots_.push_back(addr);

    // Every free detector that a union reached joins exactly once
    for (int addr = 0; addr < vertices_; ++addr) {
      const int expect = model_.member(addr) && !model_.defect(addr) ? 1 : 0;
      if (joins_[addr] != expect) {
        fail(what + ", joins of " + std::to_string(addr), std::to_string(expect),
             std::to_string(joins_[addr]));
        return;
      }
    }

    const int change = model_.growing() - defects_loaded_;
    if (delta_sum_ != change) {
      fail(what + ", sum of cd_delta", std::to_string(change) + " (growing clusters " +
                                           std::to_string(model_.growing()) + " after " +
                                           std::to_string(defects_loaded_) + " defects)",
           std::to_string(delta_sum_));
      return;
    }

    // Answers given while unions ran must name a detector of the same cluster
    for (const auto& answer : loose_) {
      ++loose_answers_checked_;
      if (answer.second >= vertices_ || !model_.member(answer.second) ||
          !model_.same(answer.first, answer.second)) {
        fail(what + ", status find of " + std::to_string(answer.first) + " during unions",
             "a root in the same cluster", "root " + std::to_string(answer.second));
        return;
      }
    }
    loose_.clear();
  }

  // Raw writes and reads on both ports, with loads into a bank that no raw
  // write uses in the same cycle
  void raw_access() {
    if (!dump("raw access")) return;
    std::vector<int> shadow = dump_;
    for (int index = 0; index < kRawCycles && !failed(); ++index) {
      bool written[2] = {false, false};
      std::vector<std::pair<int, int>> writes;
      for (int port = 0; port < 2; ++port) {
        if (chance() < 0.25) continue;
        int addr = below(vertices_) & ~1;
        addr |= port;
        if (addr >= vertices_) continue;
        const bool write = chance() < 0.5;
        const int data = static_cast<uint16_t>(random_());
        drive_raw(addr, write, data);
        if (write) {
          written[port] = true;
          writes.push_back({addr, data});
        } else {
          raw_expect_[port] = shadow[addr];
        }
      }

      int load = -1;
      if (chance() < 0.3) {
        load = below(vertices_);
        if (written[load & 1]) load ^= 1;
        if (load >= vertices_ || written[load & 1]) load = -1;
      }
      if (load >= 0) {
        top_.ld_valid = 1;
        top_.ld_addr = load;
      }

      // The read sees the word before this cycle's writes
      for (const auto& write : writes) shadow[write.first] = write.second;
      if (load >= 0) shadow[load] = kDefectWord;
      cycle();
    }
    for (int count = 0; count < 8 && raw_outstanding() && !failed(); ++count) cycle();
    if (raw_outstanding())
      fail("raw access, raw read of " + std::to_string(raw_first()), "read data", "none");
  }

  Unit& bench_;
  Vuf_tb& top_;
  std::mt19937_64 random_;
  int vertices_;
  Model model_;
  std::string stage_;

  Lane lanes_[2];
  Finder finders_[2];
  std::map<int, Pending> pending_;
  std::deque<RawRead> raw_reads_[2];
  std::vector<int> dump_;
  int raw_expect_[2] = {-1, -1};
  int next_tag_ = 0;

  double jn_ready_chance_ = 1.0;
  bool serial_ = true;
  bool idle_ = false;
  bool init_done_ = false;
  uint64_t last_union_cycle_ = ~uint64_t{0};
  uint64_t unions_taken_ = 0;
  Effect last_effect_;

  std::vector<int> joins_;
  std::vector<bool> established_flag_;
  std::vector<int> established_;
  std::vector<int> roots_;
  std::vector<int> hot_members_;
  std::vector<int> hot_free_;
  std::vector<std::pair<int, int>> loose_;
  int last_joined_ = -1;
  int last_b_ = -1;
  int union_count_ = 0;
  int defects_loaded_ = 0;
  int64_t delta_sum_ = 0;
  int wakes_ = 0;

  uint64_t boundaries_ = 0;
  uint64_t fast_paths_ = 0;
  uint64_t merges_ = 0;
  uint64_t same_cluster_ = 0;
  uint64_t serial_checked_ = 0;
  uint64_t serial_ties_ = 0;
  uint64_t exact_answers_ = 0;
  uint64_t loose_answers_checked_ = 0;
  uint64_t collisions_ = 0;
  uint64_t joins_seen_ = 0;
  uint64_t wakes_seen_ = 0;
  int previous_join_[2] = {-1, -1};
  uint64_t shared_joins_same_cycle_ = 0;
  uint64_t shared_joins_next_cycle_ = 0;
  uint64_t stream_joins_ = 0;
  uint64_t join_cycles_ = 0;
  uint64_t stream_merges_ = 0;
  uint64_t merge_cycles_ = 0;
  int watched_ = -1;
  uint64_t watched_written_ = kNever;
  uint64_t hint_replays_ = 0;
  uint64_t hint_freed_ = 0;
  uint64_t hint_freed_moved_ = 0;
  uint64_t handover_runs_ = 0;
  uint64_t handover_passed_ = 0;
  uint64_t shared_free_runs_ = 0;
  uint64_t shared_free_moved_ = 0;
};

// Both builds share this driver, so the test name and seed come from D_MAX.
int probe_d_max(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Vuf_tb probe{&context};
  probe.eval();
  const int d_max = probe.d_max;
  probe.final();
  return d_max;
}

}  // namespace

int main(int argc, char** argv) {
  const int d_max = probe_d_max(argc, argv);
  const std::string name = "uf_d" + std::to_string(d_max);
  Unit bench(name.c_str(), argc, argv, kCycleLimit);

  // +uf_seed+N replaces the fixed seed when a failure is being chased
  uint64_t seed = 1000 + d_max;
  const std::string seed_arg = bench.context().commandArgsPlusMatch("uf_seed+");
  if (!seed_arg.empty()) seed = std::stoull(seed_arg.substr(std::string("+uf_seed+").size()));

  Tester tester(bench, seed);
  tester.run();
  return bench.finish();
}
