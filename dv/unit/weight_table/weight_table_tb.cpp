// Weight table of the lsx build against the reference model's weights
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "Vweight_table_tb.h"
#include "../../model/mq_graph.h"
#include "tb_util.h"

namespace {

using Table = Bench<Vweight_table_tb>;

constexpr int kMaxDistance = 11;
constexpr uint64_t kSeed = 0x3e1647;
constexpr uint64_t kCycleLimit = 20000000;
constexpr int kAccessLimit = 64;
constexpr int kLaneLatency = 2;
constexpr int kClasses = 3;
constexpr int kKinds = 3;
constexpr int kOutOfRange = 200;

// MERGE_CFG of one run
struct Config {
  bool two_patches;
  bool merge_xx;
  const char* name;
};

constexpr Config kConfigs[] = {{false, false, "one patch"}, {true, true, "XX"}, {true, false, "ZZ"}};

// Index ranges of one type's role, as in the register description
struct Ranges {
  int a_limit;   // a < a_limit
  int b_limit;   // b < b_limit
  int u_limit;   // u < u_limit
  int s_limit;   // s < s_limit
  bool measured;
};

Ranges ranges(const Config& config, int d, int type) {
  const int measured_type = config.merge_xx ? 0 : 1;
  if (!config.two_patches) return {d, d, d + 1, (d - 1) / 2, false};
  if (type == measured_type) return {d, 2 * d + 1, d + 1, d, true};
  return {2 * d + 1, d, 2 * d + 2, (d - 1) / 2, false};
}

int weight_address(int type, int cls, int kind, int high, int low) {
  return type << 14 | cls << 12 | kind << 10 | high << 5 | low;
}

bool in_range(const Ranges& range, int kind, int high, int low) {
  if (kind == mq::kKindTime) return high < range.u_limit && low < range.s_limit;
  return high < range.a_limit && low < range.b_limit;
}

class Driver {
 public:
  explicit Driver(Table& bench) : bench_(bench), top_(bench.top()) {}

  void reset(const Config& config, int d) {
    Vweight_table_tb& top = top_;
    top.rst_n = 0;
    top.wrd_valid = 0;
    top.wt_req_valid = 0;
    top.cfg_two_patches = config.two_patches;
    top.cfg_merge_xx = config.merge_xx;
    top.cfg_distance = d;
    bench_.step();
    bench_.step();
    top.rst_n = 1;
    for (int cycle = 0; top.wt_init_busy && !bench_.failed(); ++cycle) {
      if (cycle > kAccessLimit) bench_.fail("init sweep still busy after " + std::to_string(cycle) + " cycles");
      bench_.step();
    }
  }

  // One WEIGHT_DATA access, returning the response
  int access(bool write, int address, int data) {
    Vweight_table_tb& top = top_;
    top.wt_req_valid = 1;
    top.wt_req_write = write;
    top.wt_req_addr = address;
    top.wt_req_data = data;
    int cycles = 0;
    for (;;) {
      top.eval();
      const bool taken = top.wt_req_ready;
      bench_.step();
      if (taken) break;
      if (++cycles > kAccessLimit || bench_.failed()) {
        bench_.fail("request at address " + std::to_string(address) + " not taken");
        return -1;
      }
    }
    top.wt_req_valid = 0;
    top.wt_req_addr = 0x7fff & static_cast<int>(junk_());
    top.wt_req_data = junk_() & 0xf;
    while (!top.wt_rsp_valid) {
      bench_.step();
      if (++cycles > kAccessLimit || bench_.failed()) {
        bench_.fail("no response to the access at address " + std::to_string(address));
        return -1;
      }
    }
    return top.wt_rsp_data;
  }

  // Lane reads of a list of detectors, one a cycle, answered kLaneLatency
  // cycles later
  struct Read {
    int type, row, slot, cls, cls_up;
  };

  std::vector<uint64_t> lane(const std::vector<Read>& reads) {
    Vweight_table_tb& top = top_;
    std::vector<uint64_t> answers;
    size_t issued = 0;
    int waited = 0;
    while (answers.size() < reads.size() && !bench_.failed()) {
      top.wrd_valid = issued < reads.size();
      if (top.wrd_valid) {
        const Read& read = reads[issued++];
        top.wrd_type = read.type;
        top.wrd_row = read.row;
        top.wrd_slot = read.slot;
        top.wrd_class = read.cls;
        top.wrd_class_up = read.cls_up;
      }
      bench_.step();
      top.wrd_valid = 0;
      top.eval();
      if (top.wrd_rvalid) answers.push_back(top.wrd_weights);
      if (++waited > static_cast<int>(reads.size()) + kLaneLatency + 2) {
        bench_.fail("lane reads unanswered");
        break;
      }
    }
    return answers;
  }

 private:
  Table& bench_;
  Vweight_table_tb& top_;
  std::mt19937_64 junk_{kSeed + 1};
};

// Every entry of both types through the register port, then read back
void check_entries(Table& bench, Driver& driver, std::mt19937_64& random, const Config& config, int d,
                   mq::WeightTable& weights, int& accesses) {
  struct Entry {
    int type, cls, kind, high, low;
  };
  std::vector<Entry> entries;
  for (int type = 0; type < 2; ++type) {
    const Ranges range = ranges(config, d, type);
    for (int cls = 0; cls < kClasses; ++cls)
      for (int kind = 0; kind < kKinds; ++kind)
        for (int high = 0; high < 32; ++high)
          for (int low = 0; low < 32; ++low)
            if (in_range(range, kind, high, low)) entries.push_back({type, cls, kind, high, low});
  }
  std::shuffle(entries.begin(), entries.end(), random);

  const std::string where = std::string(config.name) + " d=" + std::to_string(d);
  for (const Entry& entry : entries) {
    const int value = static_cast<int>(random() % 16);
    weights.w[entry.type][entry.cls][entry.kind][entry.high][entry.low] = static_cast<uint8_t>(value);
    driver.access(true, weight_address(entry.type, entry.cls, entry.kind, entry.high, entry.low), value);
    ++accesses;
    if (bench.failed()) return;
  }

  // Writes out of range store nothing and answer 0.
  for (int index = 0; index < kOutOfRange; ++index) {
    const int type = static_cast<int>(random() % 2);
    const int cls = static_cast<int>(random() % 4);
    const int kind = static_cast<int>(random() % 4);
    const int high = static_cast<int>(random() % 32);
    const int low = static_cast<int>(random() % 32);
    if (cls < kClasses && kind < kKinds && in_range(ranges(config, d, type), kind, high, low)) continue;
    const int address = weight_address(type, cls, kind, high, low);
    const int answer = driver.access(random() % 2, address, 1 + static_cast<int>(random() % 15));
    ++accesses;
    if (answer != 0)
      bench.fail(where + ": access at out-of-range address " + std::to_string(address) + " answered " +
                 std::to_string(answer));
    if (bench.failed()) return;
  }

  std::shuffle(entries.begin(), entries.end(), random);
  for (const Entry& entry : entries) {
    const int address = weight_address(entry.type, entry.cls, entry.kind, entry.high, entry.low);
    const int answer = driver.access(false, address, 0);
    ++accesses;
    const int expected = weights.w[entry.type][entry.cls][entry.kind][entry.high][entry.low];
    if (answer != expected) {
      bench.fail(where + ": entry type " + std::to_string(entry.type) + " class " + std::to_string(entry.cls) +
                 " kind " + std::to_string(entry.kind) + " (" + std::to_string(entry.high) + ", " +
                 std::to_string(entry.low) + ") reads " + std::to_string(answer) + ", written " +
                 std::to_string(expected));
      return;
    }
  }
}

// Lane reads of every detector of a three-layer window against edge_weight
void check_lanes(Table& bench, Driver& driver, const Config& config, int d, int type, bool merged,
                 const mq::WeightTable& weights, int& reads_checked, int& folded_checked) {
  mq::Window window;
  window.d = d;
  window.type = type;
  window.layers = 3;
  window.first = true;
  window.final = true;
  window.top_open = false;
  window.two_patches = config.two_patches;
  window.measured = config.two_patches && type == (config.merge_xx ? 0 : 1);
  if (config.two_patches && merged) window.modes.assign(window.layers, mq::kModeMerged);
  const mq::Geometry geometry = mq::window_geometry(window);

  std::vector<Driver::Read> reads;
  for (int l = 0; l < window.layers; ++l)
    for (int u = 0; u < geometry.rows; ++u)
      for (int s = 0; s < geometry.slots; ++s) {
        const int cls_up = l + 1 < window.layers ? mq::layer_class(window, l + 1) : mq::kClassBulk;
        reads.push_back({type, u, s, mq::layer_class(window, l), cls_up});
      }
  const std::vector<uint64_t> answers = driver.lane(reads);
  if (bench.failed()) return;

  const std::string where = std::string(config.name) + " d=" + std::to_string(d) + " type " +
                            std::to_string(type) + (merged ? " merged" : " split");
  size_t index = 0;
  for (int l = 0; l < window.layers; ++l)
    for (int u = 0; u < geometry.rows; ++u)
      for (int s = 0; s < geometry.slots; ++s, ++index) {
        for (int dir = 0; dir < mq::kDirections; ++dir) {
          const int expected = mq::edge_weight(window, weights, l, u, s, dir);
          if (expected < 0) continue;
          const int observed = static_cast<int>(answers[index] >> (4 * dir) & 0xf);
          ++reads_checked;
          folded_checked += u >= kMaxDistance + 1;
          if (observed != expected) {
            bench.fail(where + ": lane read of (" + std::to_string(l) + ", " + std::to_string(u) + ", " +
                       std::to_string(s) + ") direction " + std::to_string(dir) + " gives " +
                       std::to_string(observed) + ", the model " + std::to_string(expected));
            return;
          }
        }
      }
}

}  // namespace

int main(int argc, char** argv) {
  Table bench("weight_table", argc, argv, kCycleLimit);
  Vweight_table_tb& top = bench.top();
  top.clk = 0;
  top.eval();
  Driver driver(bench);
  std::mt19937_64 random(kSeed);

  int accesses = 0;
  int edges = 0;
  int folded = 0;
  for (const Config& config : kConfigs) {
    for (int d = 3; d <= kMaxDistance && !bench.failed(); d += 2) {
      driver.reset(config, d);
      mq::WeightTable weights;
      check_entries(bench, driver, random, config, d, weights, accesses);
      for (int type = 0; type < 2 && !bench.failed(); ++type)
        for (const bool merged : {false, true})
          if (!bench.failed()) check_lanes(bench, driver, config, d, type, merged, weights, edges, folded);
    }
  }

  // Folded O rows exist from d = 7 on, and their edges must have been read.
  if (!bench.failed() && folded == 0) bench.fail("no edge of a folded row was checked");
  if (!bench.failed())
    std::printf("%d register accesses, %d lane edge weights, %d of them on folded rows\n", accesses, edges, folded);
  return bench.finish();
}
