// Peel searches whose breadth-first frontier passes the slow path's limit, and their neighbours
#include <algorithm>
#include <bitset>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "mq_graph.h"
#include "mq_monitor.h"
#include "mq_tests.h"
#include "tests/mq_search.h"

namespace mq {

namespace {

constexpr int kFrontierLimit = 504;
constexpr int kSearchList = 512;
constexpr int kWalkMargin = 64;
constexpr int kLight = 1;
constexpr int kHeavy = 15;
// Growth of a dense cluster stops once a boundary detector reaches this radius, so radii stay
// near 7 and most heavy edges stay ungrown.
constexpr int kBoundaryWeight = 7;
constexpr int kMaxQubits = 17 * 17;

// Light or heavy for every weight entry of one type, the same in all three classes.
// Entries: SPACE (a, b) at a d + b, DIAG (a, b) at d^2 + a d + b, TIME (u, s) at 2 d^2 + u slots + s.
// The space-boundary qubits (b = 0 and b = d - 1) always take kBoundaryWeight.
struct WeightMask {
  int d;
  int slots;
  std::vector<uint8_t> heavy;

  explicit WeightMask(int distance)
      : d(distance), slots((distance - 1) / 2), heavy(size_t(2 * distance * distance + (distance + 1) * slots), 0) {}
  int space(int a, int b) const { return a * d + b; }
  int diag(int a, int b) const { return d * d + a * d + b; }
  int time(int u, int s) const { return 2 * d * d + u * slots + s; }
  bool boundary_entry(int entry) const {
    if (entry >= d * d) return false;
    int b = entry % d;
    return b == 0 || b == d - 1;
  }

  WeightTable table(const WeightTable &base, int type) const {
    WeightTable result = base;
    for (int cls = 0; cls < 3; cls++) {
      for (int a = 0; a < d; a++)
        for (int b = 0; b < d; b++) {
          bool edge = b == 0 || b == d - 1;
          result.w[type][cls][kKindSpace][a][b] =
              uint8_t(edge ? kBoundaryWeight : heavy[size_t(space(a, b))] ? kHeavy : kLight);
          result.w[type][cls][kKindDiag][a][b] = uint8_t(heavy[size_t(diag(a, b))] ? kHeavy : kLight);
        }
      for (int u = 0; u <= d; u++)
        for (int s = 0; s < slots; s++)
          result.w[type][cls][kKindTime][u][s] = uint8_t(heavy[size_t(time(u, s))] ? kHeavy : kLight);
    }
    return result;
  }
};

// One experiment of 2d - 1 rounds, whose basis type decodes a single closed window of 2d layers
struct Plan {
  std::string label;
  Window window;
  int root = -1;      // window address of the cluster we aim at
  int ordinary = 0;   // clusters searched ahead of it, each within the search list
};

Window closed_window(int d, int type) {
  Geometry geometry(d);
  Window window;
  window.d = d;
  window.type = type;
  window.layers = 2 * d;
  window.top_open = false;
  window.bottom_open = false;
  window.first = true;
  window.final = true;
  window.events.assign(size_t(geometry.per_layer * window.layers), 0);
  window.erasures.assign(window.events.size(), 0);
  return window;
}

// Every detector from the root up is a defect, less one when needed to leave the cluster odd
Plan dense_plan(int d, int type, int layer, int row, int slot, const std::string &label) {
  Geometry geometry(d);
  Plan plan;
  plan.label = label;
  plan.window = closed_window(d, type);
  plan.root = geometry.address(layer, row, slot);
  int count = 0;
  for (size_t x = size_t(plan.root); x < plan.window.events.size(); x++) {
    plan.window.events[x] = 1;
    count++;
  }
  if (count % 2 == 0) plan.window.events.back() = 0;
  return plan;
}

std::string where(const ClusterSearch &search) {
  char text[64];
  snprintf(text, sizeof text, "layer %d, row %d, slot %d", search.root_layer, search.root_row, search.root_slot);
  return text;
}

ClusterSearch search_of(const std::vector<ClusterSearch> &searches, int root) {
  for (const ClusterSearch &search : searches)
    if (search.root == root) return search;
  return ClusterSearch();
}

// The search of the plan's root, or none when the clusters ahead of it are not as planned
ClusterSearch aimed_search(const Plan &plan, const WeightTable &weights) {
  std::vector<ClusterSearch> searches = cluster_searches(plan.window, decode_window(plan.window, weights));
  int ahead = 0;
  for (const ClusterSearch &search : searches)
    if (search.root < plan.root) {
      if (search.size > kSearchList) return ClusterSearch();
      ahead++;
    }
  if (ahead != plan.ordinary) return ClusterSearch();
  return search_of(searches, plan.root);
}

// Hill climb on the light and heavy entries until every plan's aimed search scores at least goal.
// The score is the frontier, or minus its distance from an exact target when one is given.
WeightMask climb(Testbench &tb, const std::vector<Plan> &plans, int type, int goal, int exact, int iterations,
                 const WeightMask *from = nullptr) {
  int d = tb.config().d;
  WeightMask mask = from != nullptr ? *from : WeightMask(d);
  std::mt19937_64 rng(tb.options().seed + (from != nullptr ? 1 : 0));
  auto score = [&](const WeightMask &candidate) {
    WeightTable weights = candidate.table(tb.config().weights, type);
    int worst = 1 << 30;
    for (const Plan &plan : plans) {
      ClusterSearch search = aimed_search(plan, weights);
      int value = search.root < 0 ? -(1 << 20) : exact > 0 ? -std::abs(search.frontier - exact) : search.frontier;
      worst = std::min(worst, value);
    }
    return worst;
  };

  int current = score(mask);
  int step = 0;
  for (; step < iterations && current < goal; step++) {
    std::vector<size_t> flipped;
    int flips = 1 + int(rng() % 3);
    for (int k = 0; k < flips; k++) {
      size_t entry = size_t(rng() % mask.heavy.size());
      if (mask.boundary_entry(int(entry))) continue;
      mask.heavy[entry] ^= 1;
      flipped.push_back(entry);
    }
    int value = score(mask);
    if (value >= current)
      current = value;
    else
      for (size_t entry : flipped) mask.heavy[entry] ^= 1;
  }
  printf("INFO %s: weight search stopped after %d of %d steps at score %d (goal %d)\n", tb.options().name.c_str(),
         step, iterations, current, goal);
  return mask;
}

// Final readout whose parity on each basis plaquette is the wanted bit, by elimination over GF(2)
std::vector<uint8_t> solve_readout(Testbench &tb, int basis, const std::vector<uint8_t> &parity) {
  int d = tb.config().d;
  Lattice lattice(d);
  int slots = lattice.slots();
  using Row = std::bitset<kMaxQubits + 1>;
  std::vector<Row> rows;
  for (int u = 0; u <= d; u++)
    for (int s = 0; s < slots; s++) {
      int i, j;
      lattice.plaquette_global(basis, u, lattice.slot_v(u, s), i, j);
      Row row;
      for (int r = i - 1; r <= i; r++)
        for (int c = j - 1; c <= j; c++)
          if (r >= 0 && c >= 0 && r < d && c < d) row[size_t(r * d + c)] = true;
      row[kMaxQubits] = parity[size_t(u * slots + s)] != 0;
      rows.push_back(row);
    }

  std::vector<int> pivot_of_row;
  size_t rank = 0;
  for (int column = 0; column < d * d && rank < rows.size(); column++) {
    size_t found = rank;
    while (found < rows.size() && !rows[found][size_t(column)]) found++;
    if (found == rows.size()) continue;
    std::swap(rows[rank], rows[found]);
    for (size_t other = 0; other < rows.size(); other++)
      if (other != rank && rows[other][size_t(column)]) rows[other] ^= rows[rank];
    pivot_of_row.push_back(column);
    rank++;
  }
  for (size_t k = rank; k < rows.size(); k++)
    if (rows[k][kMaxQubits]) tb.fail("no final readout gives the planned events of the final layer");
  std::vector<uint8_t> readout(size_t(d * d), 0);
  for (size_t k = 0; k < rank; k++) readout[size_t(pivot_of_row[k])] = rows[k][kMaxQubits] ? 1 : 0;
  return readout;
}

// Round outcomes and final readout that give the plan's events in the basis type and none in the other
void send_plan(Testbench &tb, const Plan &plan) {
  int d = tb.config().d;
  int basis = plan.window.type;
  int rounds = 2 * d - 1;
  Lattice lattice(d);
  Geometry geometry(d);
  int slots = lattice.slots();
  Layers outcome = zeros(rounds, lattice.ancillas());
  std::vector<uint8_t> held(size_t((d + 1) * slots), 0);
  for (int layer = 0; layer < rounds; layer++)
    for (int u = 0; u <= d; u++)
      for (int s = 0; s < slots; s++) {
        uint8_t &bit = held[size_t(u * slots + s)];
        bit ^= plan.window.events[size_t(geometry.address(layer, u, s))];
        outcome[size_t(layer)][size_t(lattice.detector_ancilla(basis, u, s))] = bit;
      }
  std::vector<uint8_t> parity(held.size(), 0);
  for (int u = 0; u <= d; u++)
    for (int s = 0; s < slots; s++)
      parity[size_t(u * slots + s)] =
          held[size_t(u * slots + s)] ^ plan.window.events[size_t(geometry.address(rounds, u, s))];
  tb.send_shot(outcome, zeros(rounds, lattice.ancillas()), solve_readout(tb, basis, parity), -1);
}

void print_search(Testbench &tb, const std::string &label, const ClusterSearch &search) {
  printf("INFO %s: %s: root at %s%s, %d detectors, %d defects, depth %d, frontier %d after %d entries\n",
         tb.options().name.c_str(), label.c_str(), where(search).c_str(),
         search.root_space_boundary ? " next to the space boundary" : "", search.size, search.defects, search.depth,
         search.frontier, search.frontier_entry);
  fflush(stdout);
}

// The model's window of each plan must be the planned one, and its searches give the figures we print
void check_model_windows(Testbench &tb, const std::vector<Plan> &plans) {
  std::vector<JobTrace> jobs = tb.model().take_jobs();
  size_t next = 0;
  for (const JobTrace &job : jobs) {
    if (next == plans.size()) break;
    const Plan &plan = plans[next];
    if (job.type != plan.window.type) continue;
    if (job.window.layers != plan.window.layers || job.window.top_open || job.window.bottom_open ||
        job.window.events != plan.window.events)
      tb.fail(plan.label + ": the model's window differs from the planned one");
    next++;
  }
  if (next != plans.size()) tb.fail("the model ran fewer windows than planned");
}

// Peel cycles of one job. A peel of N entries on the chunked slow path runs ceil(N / 512) searches
// of at most N entries at 10 cycles per entry (9.0 was measured at N = 4,222). A walk of the tree
// by levels, for a frontier over the limit, visits N (D + 1) detectors for the search and the pass
// together, and we allow 24 cycles a visit against the 17.8 measured on the peeler testbench.
// The block may hand a search to the walk a little before its frontier reaches the limit, so a
// frontier within kWalkMargin entries of it is bounded as a walk too. The other clusters of these
// windows add at most one pass of the whole window.
uint64_t peel_cycle_bound(int d, const ClusterSearch &widest) {
  uint64_t detectors = uint64_t(d + 1) * uint64_t((d - 1) / 2) * uint64_t(2 * d);
  uint64_t size = uint64_t(widest.size);
  uint64_t runs = (size + kSearchList - 1) / kSearchList;
  uint64_t chunked = 10 * runs * size;
  uint64_t walk = 24 * size * uint64_t(widest.depth + 1);
  uint64_t peel = widest.frontier > kFrontierLimit - kWalkMargin ? std::max(chunked, walk) : chunked;
  return peel + 10 * detectors;
}

// The grow phase of these windows took up to 808,684 cycles (top_peel_frontier_middle), and no
// document bounds it, so we allow 1,500,000. The load and the clear sweep the window once each.
constexpr uint64_t kGrowAllowance = 1500000;

void check_limits(Testbench &tb, const ClusterSearch &widest) {
  uint64_t peel = peel_cycle_bound(tb.config().d, widest);
  uint64_t job = kGrowAllowance + peel + 20000;
  printf("INFO %s: a peel may take %llu cycles and a job %llu without a handshake, the cycle watchdog is %llu\n",
         tb.options().name.c_str(), (unsigned long long)peel, (unsigned long long)job,
         (unsigned long long)tb.options().stall_limit);
  fflush(stdout);
  if (tb.options().stall_limit < job) tb.fail("--stall-limit is below the bound of one job");
  if (tb.options().watchdog < 0xFFFFFF) tb.fail("--watchdog must be 0xFFFFFF, so a long grow phase is no error");
}

// Phase cycles of every job so far, also printed when a job stops
void print_phases(Testbench &tb, size_t first) {
  static const char *const names[] = {"load", "grow", "peel", "clear"};
  const std::vector<JobPhases> &jobs = tb.monitor().jobs();
  for (size_t k = first; k < jobs.size(); k++) {
    printf("INFO %s: job %zu type %s:", tb.options().name.c_str(), k - first, jobs[k].type ? "Z" : "X");
    for (int phase = 0; phase < kPhases; phase++) {
      if (!jobs[k].seen[phase] && jobs[k].start[phase] == 0) continue;
      printf(" %s from %llu", names[phase], (unsigned long long)jobs[k].start[phase]);
      if (jobs[k].seen[phase])
        printf(" for %llu", (unsigned long long)(jobs[k].done[phase] - jobs[k].start[phase]));
      else
        printf(" unfinished");
    }
    printf("\n");
  }
  fflush(stdout);
}

// Count of the model's records by kind, and the LOGICAL outcomes, for the failure report
void print_expected(Testbench &tb, const std::vector<Record> &records) {
  int frames = 0, frames_with_flips = 0, others = 0;
  std::string outcomes;
  for (const Record &record : records) {
    RecordHeader header = decode_header(record[0]);
    if (header.kind == kRecordFrame) {
      frames++;
      for (size_t beat = 1; beat < record.size(); beat++)
        if (record[beat] != 0) {
          frames_with_flips++;
          break;
        }
    } else if (header.kind == kRecordLogical) {
      outcomes += " " + std::to_string(header.outcome) + " (raw " + std::to_string(header.raw) + ", corr " +
                  std::to_string(header.corr) + ")";
    } else {
      others++;
    }
  }
  printf("INFO %s: model records: %d FRAME (%d with flips), %d other, LOGICAL outcome%s\n",
         tb.options().name.c_str(), frames, frames_with_flips, others, outcomes.c_str());
  fflush(stdout);
}

void run_plans(Testbench &tb, const std::vector<Plan> &plans, const ClusterSearch &widest) {
  size_t first = tb.monitor().jobs().size();
  std::vector<Record> expected;
  tb.watch_expected([&](const std::vector<Record> &records) {
    expected.insert(expected.end(), records.begin(), records.end());
  });
  printf("INFO %s: first round sent from cycle %llu\n", tb.options().name.c_str(), (unsigned long long)tb.cycle());
  for (const Plan &plan : plans) send_plan(tb, plan);
  // A bound checker that fires, or a peel past its bound, ends the test here with a FAIL line
  // and the phases so far
  VerilatedContext &context = *tb.dut().contextp();
  bool printed = false;
  uint64_t peel_bound = peel_cycle_bound(tb.config().d, widest);
  auto checked = [&](bool done) {
    if (context.gotError()) tb.fail("assertion failed, message above");
    const std::vector<JobPhases> &jobs = tb.monitor().jobs();
    for (size_t k = first; k < jobs.size(); k++) {
      uint64_t begin = jobs[k].start[kPhasePeel];
      if (begin > jobs[k].start[kPhaseLoad] && !jobs[k].seen[kPhasePeel] && tb.cycle() - begin > peel_bound)
        tb.fail("peel of job " + std::to_string(k - first) + " ran past its bound of " +
                std::to_string(peel_bound) + " cycles");
    }
    return done;
  };
  try {
    tb.run_until([&] { return checked(tb.source_idle()); }, "ingress to take the planned experiments");
    tb.watch_expected(nullptr);
    check_model_windows(tb, plans);
    print_expected(tb, expected);
    printed = true;
    tb.run_until([&] { return checked(tb.drained() && !tb.sink_mid_record() && !tb.apb_busy()); },
                 "records of the planned experiments", 4 * tb.options().stall_limit);
  } catch (const TestFailure &) {
    if (!printed) print_expected(tb, expected);
    tb.watch_expected(nullptr);
    print_phases(tb, first);
    throw;
  }
  print_phases(tb, first);
  tb.check(tb.logical_records() == long(plans.size()), "LOGICAL record count differs from the experiment count");
  check_counters(tb);
  printf("INFO %s: CNT_FALLBACK %u\n", tb.options().name.c_str(), read(tb, kRegCntFallback));
}

void prepare(Testbench &tb) {
  const Options &opt = tb.options();
  start(tb, opt.d, 2 * opt.d - 1, opt.basis);
  tb.dut().contextp()->fatalOnError(false);
  tb.model().trace_jobs(true);
}

// A root in the middle layers next to the space boundary, with everything above it a defect
int test_frontier_middle(Testbench &tb) {
  prepare(tb);
  int d = tb.config().d;
  int basis = tb.config().basis;
  int middle = d - 1;
  std::vector<Plan> plans{dense_plan(d, basis, middle, 1, 0, "middle root")};
  WeightMask mask = climb(tb, plans, basis, 640, 0, 8000);
  tb.load_weights(mask.table(tb.config().weights, basis));
  ClusterSearch search = aimed_search(plans[0], tb.config().weights);
  print_search(tb, plans[0].label, search);
  cover(tb, search.root_layer >= d - 3 && search.root_layer <= d + 2 && search.root_space_boundary,
        "root in the middle layers next to the space boundary");
  cover(tb, search.frontier >= 600, "frontier of 600 or more");
  check_limits(tb, search);
  run_plans(tb, plans, search);
  return 0;
}

// Pairs and lone defects in the lower layers, searched before a dense cluster higher up
int test_frontier_mixed(Testbench &tb) {
  prepare(tb);
  int d = tb.config().d;
  int basis = tb.config().basis;
  Geometry geometry(d);
  Plan plan = dense_plan(d, basis, d + 3, 1, 0, "cluster above ordinary ones");
  for (int layer = 1; layer <= 4; layer += 3)
    for (int u = 2; u < d; u += 5)
      for (int s = 1; s + 1 < geometry.slots; s += 3) {
        plan.window.events[size_t(geometry.address(layer, u, s))] = 1;
        plan.window.events[size_t(geometry.address(layer, u + 1, s))] = 1;
        plan.ordinary++;
      }
  std::vector<Plan> plans{plan};
  WeightMask mask = climb(tb, plans, basis, 580, 0, 8000);
  tb.load_weights(mask.table(tb.config().weights, basis));
  std::vector<ClusterSearch> searches =
      cluster_searches(plan.window, decode_window(plan.window, tb.config().weights));
  ClusterSearch search = search_of(searches, plan.root);
  int before = 0, largest_other = 0;
  for (const ClusterSearch &other : searches) {
    if (other.root == plan.root) continue;
    if (other.root < plan.root) before++;
    largest_other = std::max(largest_other, other.size);
  }
  print_search(tb, plan.label, search);
  printf("INFO %s: %zu searches in the window, %d before the wide one, largest other cluster %d detectors\n",
         tb.options().name.c_str(), searches.size(), before, largest_other);
  cover(tb, search.frontier > kFrontierLimit, "frontier over 504");
  cover(tb, search.root == plan.root && before == plan.ordinary, "ordinary clusters searched ahead of the wide one");
  cover(tb, largest_other <= kSearchList, "the other clusters fit the search list");
  check_limits(tb, search);
  run_plans(tb, plans, search);
  return 0;
}

// Two wide windows in consecutive experiments, the second FIRST header behind the first FINAL
int test_frontier_back_to_back(Testbench &tb) {
  prepare(tb);
  int d = tb.config().d;
  int basis = tb.config().basis;
  std::vector<Plan> plans{dense_plan(d, basis, d - 1, 1, 0, "first window"),
                          dense_plan(d, basis, d, 2, (d - 3) / 2, "second window")};
  // The first window alone climbs fast, and both together then climb from there
  WeightMask first = climb(tb, {plans[0]}, basis, 600, 0, 8000);
  WeightMask mask = climb(tb, plans, basis, 540, 0, 8000, &first);
  tb.load_weights(mask.table(tb.config().weights, basis));
  ClusterSearch largest;
  for (const Plan &plan : plans) {
    ClusterSearch search = aimed_search(plan, tb.config().weights);
    print_search(tb, plan.label, search);
    cover(tb, search.frontier > kFrontierLimit, plan.label + " with a frontier over 504");
    if (uint64_t(search.size) * uint64_t(search.depth + 1) > uint64_t(largest.size) * uint64_t(largest.depth + 1))
      largest = search;
  }
  check_limits(tb, largest);
  run_plans(tb, plans, largest);
  cover(tb, tb.first_waits() > 0, "second FIRST header waited for the first experiment's records");
  return 0;
}

// A frontier of exactly the limit
int test_frontier_fit(Testbench &tb) {
  prepare(tb);
  int d = tb.config().d;
  int basis = tb.config().basis;
  std::vector<Plan> plans{dense_plan(d, basis, d - 1, 1, 0, "cluster at the limit")};
  WeightMask mask = climb(tb, plans, basis, 0, kFrontierLimit, 8000);
  tb.load_weights(mask.table(tb.config().weights, basis));
  ClusterSearch search = aimed_search(plans[0], tb.config().weights);
  print_search(tb, plans[0].label, search);
  cover(tb, search.size > kSearchList, "cluster larger than the search list");
  cover(tb, search.frontier == kFrontierLimit, "frontier of exactly 504");
  check_limits(tb, search);
  run_plans(tb, plans, search);
  return 0;
}

// Each layer's detectors strung on a zigzag path, the layers joined by one column of time edges
int test_long_chain(Testbench &tb) {
  prepare(tb);
  int d = tb.config().d;
  int basis = tb.config().basis;
  Geometry geometry(d);
  WeightMask mask(d);
  std::fill(mask.heavy.begin(), mask.heavy.end(), 1);
  for (int pair = 0; 2 * pair <= d; pair++) {
    for (int b = 1; b < d - 1; b++) mask.heavy[size_t(mask.space(2 * pair, b))] = 0;
    if (2 * pair + 1 < d) mask.heavy[size_t(mask.space(2 * pair + 1, pair % 2 == 0 ? d - 2 : 1))] = 0;
  }
  int column_row = d / 2, column_slot = geometry.slots / 2;
  mask.heavy[size_t(mask.time(column_row, column_slot))] = 0;
  tb.load_weights(mask.table(tb.config().weights, basis));

  Plan plan = dense_plan(d, basis, 0, 0, 0, "chain");
  ClusterSearch search = aimed_search(plan, tb.config().weights);
  print_search(tb, plan.label, search);
  cover(tb, search.size > kSearchList, "chain larger than the search list");
  cover(tb, search.frontier <= 4 * plan.window.layers, "frontier of at most two entries per layer and path end");
  check_limits(tb, search);
  run_plans(tb, {plan}, search);
  return 0;
}

// The widest search the climb finds in the build's largest one-patch window, reported against the limit
int test_frontier_widest(Testbench &tb) {
  prepare(tb);
  int d = tb.config().d;
  int basis = tb.config().basis;
  std::vector<Plan> plans{dense_plan(d, basis, d - 1, 1, 0, "widest search")};
  WeightMask mask = climb(tb, plans, basis, 640, 0, 3000);
  tb.load_weights(mask.table(tb.config().weights, basis));
  ClusterSearch search = aimed_search(plans[0], tb.config().weights);
  print_search(tb, plans[0].label, search);
  printf("INFO %s: frontier %d is %s the limit of %d\n", tb.options().name.c_str(), search.frontier,
         search.frontier > kFrontierLimit ? "over" : "within", kFrontierLimit);
  cover(tb, search.size > kSearchList, "cluster larger than the search list");
  check_limits(tb, search);
  run_plans(tb, plans, search);
  return 0;
}

}  // namespace

bool run_frontier(Testbench &tb, const std::string &test, int &result) {
  if (test == "frontier_middle") result = test_frontier_middle(tb);
  else if (test == "frontier_mixed") result = test_frontier_mixed(tb);
  else if (test == "frontier_back_to_back") result = test_frontier_back_to_back(tb);
  else if (test == "frontier_fit") result = test_frontier_fit(tb);
  else if (test == "long_chain") result = test_long_chain(tb);
  else if (test == "frontier_widest") result = test_frontier_widest(tb);
  else return false;
  return true;
}

}  // namespace mq
