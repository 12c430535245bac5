// Logical error per round with 4-bit and real weights, circuit-level noise, d = 5, 7 and 9
#include <algorithm>
#include <atomic>
#include <chrono>
#include <cmath>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <mutex>
#include <sstream>
#include <string>
#include <thread>

#include "../../sampler/mq_weights.h"
#include "mq_check.h"

using namespace mq;

namespace {

const double kPhysicalRate = 0.003;
const double kRatioLimit = 1.25;
const double kHalfWidthLimit = 0.03;
const int kChunkShots = 1000;
const int kRtlShots = 300;
const double kZ = 1.959964;  // two-sided 95 %

struct Point {
  int d;
  int basis;
  int shots;
};

// Shots per point for a half-width of at most 0.03 on the ratio, sized from the discordant shots of a
// shorter run with about 10 % to spare
const Point kPoints[] = {
    {9, 0, 930000}, {9, 1, 1230000}, {7, 0, 370000}, {7, 1, 390000}, {5, 0, 175000}, {5, 1, 205000},
};
const int kPointCount = sizeof(kPoints) / sizeof(kPoints[0]);

int rounds_of(int d) { return 3 * d; }

// Chunk k of a point draws its shots with this seed. A chunk offset gives a disjoint set of shots
// for checking a result on data it was not measured on.
uint64_t chunk_seed(int d, int basis, int chunk) { return 1000000ull * d + 100000ull * basis + chunk + 1; }

struct Tally {
  long shots = 0;
  long integer_errors = 0;
  long real_errors = 0;
  long both_errors = 0;
  long rtl_errors = -1;   // 4-bit errors in the first kRtlShots shots of chunk 0
  long split_errors = 0;  // 4-bit values decoded by the real-weight growth
  long missing = 0;       // shots without a LOGICAL record
};

struct Tables {
  WeightTable integer;
  FloatWeightTable real;
  FloatWeightTable integer_as_real;
};

struct Job {
  int point;
  int chunk;
  int shots;
  int offset;
  bool split;
};

bool decode_error(Model &model, int d, const Shot &shot, bool &missing) {
  const std::vector<Record> records = run_shot(model, d, shot);
  const Record *logical = find_logical(records);
  if (!logical) {
    missing = true;
    return true;
  }
  return decode_header((*logical)[0]).outcome != shot.true_observable;
}

Tally run_job(const Point &point, const Tables &tables, const Job &job) {
  Config config;
  config.d = point.d;
  config.rounds = rounds_of(point.d);
  config.basis = point.basis;
  config.weights = tables.integer;
  Model model(config);
  Sampler sampler(point.d, point.basis, Noise::Circuit, kPhysicalRate,
                  chunk_seed(point.d, point.basis, job.chunk + job.offset));

  Tally tally;
  long prefix_errors = 0;
  for (int index = 0; index < job.shots; ++index) {
    const Shot shot = sampler.sample(config.rounds);
    bool missing = false;

    model.use_integer_weights();
    const bool integer_error = decode_error(model, point.d, shot, missing);

    model.use_float_weights(tables.real);
    const bool real_error = decode_error(model, point.d, shot, missing);

    // Same table, growth without whole steps: separates rounding from step size
    if (job.split) {
      model.use_float_weights(tables.integer_as_real);
      tally.split_errors += decode_error(model, point.d, shot, missing);
    }

    ++tally.shots;
    tally.integer_errors += integer_error;
    tally.real_errors += real_error;
    tally.both_errors += integer_error && real_error;
    tally.missing += missing;
    if (index < kRtlShots) prefix_errors += integer_error;
  }
  if (job.chunk + job.offset == 0 && job.shots >= kRtlShots) tally.rtl_errors = prefix_errors;
  return tally;
}

// Statistics

// Logical error per round from the error rate of a whole shot of R rounds
double per_round(double shot_rate, int rounds) {
  if (shot_rate >= 0.5) return 0.5;
  return (1.0 - std::pow(1.0 - 2.0 * shot_rate, 1.0 / rounds)) / 2.0;
}

void wilson(long errors, long shots, double &low, double &high) {
  const double n = static_cast<double>(shots);
  const double rate = errors / n;
  const double centre = (rate + kZ * kZ / (2 * n)) / (1 + kZ * kZ / n);
  const double half = kZ / (1 + kZ * kZ / n) * std::sqrt(rate * (1 - rate) / n + kZ * kZ / (4 * n * n));
  low = std::max(0.0, centre - half);
  high = std::min(1.0, centre + half);
}

// Per-round ratio, 4-bit over real, when the shot rates are in the ratio shot_ratio
double round_ratio(double real_rate, double shot_ratio, int rounds) {
  const double real_round = per_round(real_rate, rounds);
  if (real_round <= 0.0) return NAN;
  return per_round(real_rate * shot_ratio, rounds) / real_round;
}

// 95 % interval of the ratio of two rates measured on the same shots. The variance of its
// logarithm is (b + c) / ((a + b)(a + c)), with a shots failed by both decoders and b and c by
// one of them only. The shots are paired, so this interval is far narrower than the one of two
// independent rates.
void paired_ratio(const Tally &tally, int rounds, double &low, double &high) {
  low = high = NAN;
  if (tally.integer_errors == 0 || tally.real_errors == 0) return;
  const double discordant = static_cast<double>(tally.integer_errors + tally.real_errors - 2 * tally.both_errors);
  const double shot_ratio = static_cast<double>(tally.integer_errors) / tally.real_errors;
  const double spread = kZ * std::sqrt(discordant / (static_cast<double>(tally.integer_errors) * tally.real_errors));
  const double real_rate = static_cast<double>(tally.real_errors) / tally.shots;
  low = round_ratio(real_rate, shot_ratio * std::exp(-spread), rounds);
  high = round_ratio(real_rate, shot_ratio * std::exp(spread), rounds);
}

const char *verdict(bool pass) { return pass ? "PASS" : "FAIL"; }

void add(Tally &total, const Tally &chunk) {
  total.shots += chunk.shots;
  total.integer_errors += chunk.integer_errors;
  total.real_errors += chunk.real_errors;
  total.both_errors += chunk.both_errors;
  total.missing += chunk.missing;
  total.split_errors += chunk.split_errors;
  if (chunk.rtl_errors >= 0) total.rtl_errors = chunk.rtl_errors;
}

}  // namespace

int main(int argc, char **argv) {
  Check check("accuracy");
  unsigned threads = 4;
  double scale = 1.0;
  int offset = 0;
  bool split = false;
  std::string log_path, resume_path;
  bool usage = argc % 2 == 0;
  for (int k = 1; k + 1 < argc; k += 2) {
    if (!std::strcmp(argv[k], "--threads")) threads = static_cast<unsigned>(std::max(1, std::atoi(argv[k + 1])));
    else if (!std::strcmp(argv[k], "--scale")) scale = std::atof(argv[k + 1]);
    else if (!std::strcmp(argv[k], "--chunk-offset")) offset = std::atoi(argv[k + 1]);
    else if (!std::strcmp(argv[k], "--split")) split = std::atoi(argv[k + 1]) != 0;
    else if (!std::strcmp(argv[k], "--log")) log_path = argv[k + 1];
    else if (!std::strcmp(argv[k], "--resume")) resume_path = argv[k + 1];
    else usage = true;
  }
  if (usage || scale <= 0.0 || scale > 1.0 || offset < 0 || offset >= 90000) {
    std::fprintf(stderr,
                 "usage: accuracy [--threads N] [--scale FACTOR] [--chunk-offset K] [--split 0|1] [--log FILE] "
                 "[--resume FILE]\n");
    return 2;
  }

  // Chunks of an earlier run, by point and seed index
  std::vector<std::map<int, Tally>> done(kPointCount);
  if (!resume_path.empty()) {
    std::ifstream in(resume_path);
    if (!in) {
      std::fprintf(stderr, "accuracy: cannot read %s\n", resume_path.c_str());
      return 2;
    }
    std::string line;
    while (std::getline(in, line)) {
      std::istringstream fields(line);
      int d, basis, chunk, with_split;
      Tally tally;
      if (!(fields >> d >> basis >> chunk >> with_split >> tally.shots >> tally.integer_errors >> tally.real_errors >>
            tally.both_errors >> tally.split_errors >> tally.missing >> tally.rtl_errors)) {
        std::fprintf(stderr, "accuracy: unparsed line in %s: %s\n", resume_path.c_str(), line.c_str());
        return 2;
      }
      if (with_split != split) continue;
      for (int point = 0; point < kPointCount; ++point)
        if (kPoints[point].d == d && kPoints[point].basis == basis) done[point][chunk] = tally;
    }
  }
  std::FILE *log = nullptr;
  if (!log_path.empty() && !(log = std::fopen(log_path.c_str(), "a"))) {
    std::fprintf(stderr, "accuracy: cannot append to %s\n", log_path.c_str());
    return 2;
  }

  // Weight tables and chunks
  std::vector<Tables> tables(kPointCount);
  std::vector<Job> jobs;
  std::vector<int> chunks(kPointCount);
  std::vector<Tally> tallies(kPointCount);
  long resumed = 0;
  for (int point = 0; point < kPointCount; ++point) {
    const Point &at = kPoints[point];
    const EdgeProbabilities probabilities = edge_probabilities(at.d, at.basis, Noise::Circuit, kPhysicalRate);
    tables[point].integer = integer_weights(probabilities, at.d);
    tables[point].real = float_weights(probabilities, at.d);
    for (int type = 0; type < 2; ++type)
      for (int cls = 0; cls < 3; ++cls)
        for (int kind = 0; kind < 3; ++kind)
          for (int i = 0; i < 32; ++i)
            for (int j = 0; j < 32; ++j)
              tables[point].integer_as_real.w[type][cls][kind][i][j] =
                  std::max(1, static_cast<int>(tables[point].integer.w[type][cls][kind][i][j]));
    const int shots = std::max(1, static_cast<int>(at.shots * scale));
    chunks[point] = (shots + kChunkShots - 1) / kChunkShots;
    for (int chunk = 0; chunk < chunks[point]; ++chunk) {
      const int size = std::min(kChunkShots, shots - chunk * kChunkShots);
      const auto found = done[point].find(chunk + offset);
      if (found != done[point].end() && found->second.shots == size) {
        add(tallies[point], found->second);
        ++resumed;
      } else {
        jobs.push_back(Job{point, chunk, size, offset, split});
      }
    }
  }

  // Every point advances at the same pace, so a run stopped early holds a like share of each
  std::stable_sort(jobs.begin(), jobs.end(), [&](const Job &a, const Job &b) {
    const double pace_a = (a.chunk + 1.0) / chunks[a.point];
    const double pace_b = (b.chunk + 1.0) / chunks[b.point];
    if (pace_a != pace_b) return pace_a < pace_b;
    return kPoints[a.point].d > kPoints[b.point].d;
  });

  // Workers
  const auto start = std::chrono::steady_clock::now();
  std::atomic<size_t> next(0);
  std::mutex lock;
  std::vector<std::thread> workers;
  for (unsigned worker = 0; worker < threads; ++worker)
    workers.emplace_back([&] {
      for (size_t index = next++; index < jobs.size(); index = next++) {
        const Job &job = jobs[index];
        const Tally result = run_job(kPoints[job.point], tables[job.point], job);
        std::lock_guard<std::mutex> guard(lock);
        add(tallies[job.point], result);
        if (log) {
          std::fprintf(log, "%d %d %d %d %ld %ld %ld %ld %ld %ld %ld\n", kPoints[job.point].d,
                       kPoints[job.point].basis, job.chunk + job.offset, job.split ? 1 : 0, result.shots,
                       result.integer_errors, result.real_errors, result.both_errors, result.split_errors,
                       result.missing, result.rtl_errors);
          std::fflush(log);
        }
      }
    });
  for (std::thread &worker : workers) worker.join();
  if (log) std::fclose(log);
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

  // Ratio table, by distance
  std::printf("circuit-level noise p = %.2f %%, R = 3d rounds, chunk offset %d, %u threads, %.0f s, %zu chunks run, "
              "%ld taken from %s\n\n",
              100 * kPhysicalRate, offset, threads, seconds, jobs.size(), resumed,
              resume_path.empty() ? "no log" : resume_path.c_str());
  std::printf("%2s %5s %3s %7s %6s %6s %6s  %-30s %-10s %-22s %-6s %s\n", "d", "basis", "R", "shots", "err4", "errR",
              "both", "per round 4-bit [95 %]", "real", "ratio [95 %]", "half", "ratio <= 1.25");
  std::vector<double> integer_round(kPointCount), integer_low(kPointCount), integer_high(kPointCount);
  for (int d : {5, 7, 9})
    for (int basis : {0, 1})
      for (int point = 0; point < kPointCount; ++point) {
        const Point &at = kPoints[point];
        if (at.d != d || at.basis != basis) continue;
        const Tally &tally = tallies[point];
        const int rounds = rounds_of(d);
        if (tally.missing) check.fail(format("d ", d, " basis ", basis, ": ", tally.missing, " shots without LOGICAL"));

        double low, high;
        wilson(tally.integer_errors, tally.shots, low, high);
        integer_round[point] = per_round(static_cast<double>(tally.integer_errors) / tally.shots, rounds);
        integer_low[point] = per_round(low, rounds);
        integer_high[point] = per_round(high, rounds);
        const double real_round = per_round(static_cast<double>(tally.real_errors) / tally.shots, rounds);

        const double ratio = real_round > 0.0 ? integer_round[point] / real_round : NAN;
        double ratio_low, ratio_high;
        paired_ratio(tally, rounds, ratio_low, ratio_high);
        const bool pass = std::isfinite(ratio) && ratio <= kRatioLimit;
        if (!pass) check.fail(format("d ", d, " basis ", basis, ": ratio ", ratio, " above ", kRatioLimit));

        // A shortened run is a quick check only, so its width is not held to the limit
        const double half_width = (ratio_high - ratio_low) / 2;
        if (scale >= 1.0 && !(half_width <= kHalfWidthLimit))
          check.fail(format("d ", d, " basis ", basis, ": half-width ", half_width, " above ", kHalfWidthLimit));

        char rate_text[64], ratio_text[64];
        std::snprintf(rate_text, sizeof rate_text, "%.3e [%.2e, %.2e]", integer_round[point], integer_low[point],
                      integer_high[point]);
        std::snprintf(ratio_text, sizeof ratio_text, "%.3f [%.3f, %.3f]", ratio, ratio_low, ratio_high);
        std::printf("%2d %5s %3d %7ld %6ld %6ld %6ld  %-30s %-10.3e %-22s %-6.3f %s\n", d, basis ? "Z" : "X", rounds,
                    tally.shots, tally.integer_errors, tally.real_errors, tally.both_errors, rate_text, real_round,
                    ratio_text, half_width, verdict(pass));
      }

  // Distance scaling of the 4-bit decoder
  std::printf("\n");
  for (int basis : {0, 1})
    for (int d : {7, 9}) {
      int smaller = -1, larger = -1;
      for (int point = 0; point < kPointCount; ++point) {
        if (kPoints[point].basis != basis) continue;
        if (kPoints[point].d == d - 2) smaller = point;
        if (kPoints[point].d == d) larger = point;
      }
      const bool pass = integer_round[larger] < integer_round[smaller];
      if (!pass) check.fail(format("basis ", basis, ": 4-bit rate per round does not fall from d ", d - 2, " to ", d));
      std::printf("basis %s, 4-bit rate per round falls from d = %d to d = %d: %.3e -> %.3e  %s\n",
                  basis ? "Z" : "X", d - 2, d, integer_round[smaller], integer_round[larger], verdict(pass));
    }

  // Rounding against step size
  if (split) {
    std::printf("\n4-bit errors, then the 4-bit table under real-weight growth, then real weights:\n");
    for (int point = 0; point < kPointCount; ++point)
      std::printf("d = %d, basis %s: %ld, %ld, %ld\n", kPoints[point].d, kPoints[point].basis ? "Z" : "X",
                  tallies[point].integer_errors, tallies[point].split_errors, tallies[point].real_errors);
  }

  // Reference counts for the RTL run of the same shots
  std::printf("\n");
  for (int point = 0; point < kPointCount; ++point) {
    const Point &at = kPoints[point];
    if (tallies[point].rtl_errors < 0) continue;
    std::printf("seed %llu, first %d shots (d = %d, basis %s, %d rounds): %ld 4-bit logical errors\n",
                static_cast<unsigned long long>(chunk_seed(at.d, at.basis, 0)), kRtlShots, at.d, at.basis ? "Z" : "X",
                rounds_of(at.d), tallies[point].rtl_errors);
  }
  std::printf("\n");

  return check.finish();
}
