// Frame of the lsx build: flips, per-patch LOGICAL records, the MERGED record
// and FRAME runs against the record formats of the interface. The Pauli frame
// is read at random cycles and checked against the FRAME records taken so far.
#include <array>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "../../model/mq_model.h"
#include "Vframe_tb.h"
#include "tb_util.h"

namespace {

constexpr int kExperiments = 300;
constexpr int kQubits = 2 * 11 * 11 + 11;
constexpr int kGroups = (kQubits + 15) / 16;
constexpr int kFrameWords = (kQubits + 63) / 64;

struct Flip {
  int type, round, qubit, cut;
};

struct Request {
  int kind, type, round, count, raw, seq, patch, corr;
};

class FrameBench : public Bench<Vframe_tb> {
 public:
  FrameBench(int argc, char **argv) : Bench("frame", argc, argv, 20000000), random_(5) {}

  Vframe_tb &dut() { return top(); }
  std::mt19937_64 &random() { return random_; }

  void reset() {
    dut().rst_n = 0;
    dut().fr_start = 0;
    dut().fl_valid = 0;
    dut().rq_valid = 0;
    dut().fr_drop = 0;
    dut().soft_reset_req = 0;
    dut().frame_read = 0;
    dut().m_axis_tready = 1;
    step();
    step();
    dut().rst_n = 1;
    wait_idle();
  }

  // One cycle with a random TREADY and a random frame read, collecting the
  // beat taken. A read sees every beat taken up to its own cycle.
  void cycle_out() {
    dut().m_axis_tready = random_() % 3 != 0;
    const bool read = random_() % 4 == 0;
    const int group = static_cast<int>(random_() % kGroups);
    dut().frame_read = read;
    dut().frame_group = group;
    dut().eval();
    if (dut().m_axis_tvalid && dut().m_axis_tready) {
      beats.push_back(Beat{dut().m_axis_tdata, dut().m_axis_tlast != 0});
      fold(dut().m_axis_tdata, dut().m_axis_tlast != 0);
    }
    if (dut().fr_start || dut().soft_reset_req) clear_frame();
    step();
    dut().frame_read = 0;
    dut().eval();
    if (read) check_read(group);
  }

  void clear_frame() {
    for (auto &type : frame_) type.fill(0);
  }

  // Sent records, followed from their headers
  void fold(uint64_t data, bool last) {
    if (header_next_) {
      frame_record_ = (data & 0xF) == static_cast<uint64_t>(mq::kRecordFrame);
      record_type_ = static_cast<int>((data >> 4) & 1);
      word_ = 0;
    } else if (frame_record_) {
      if (word_ < kFrameWords) frame_[record_type_][word_] ^= data;
      ++word_;
    }
    header_next_ = last;
  }

  void check_read(int group) {
    uint32_t want = 0;
    for (int bit = 0; bit < 16; ++bit) {
      const int qubit = 16 * group + bit;
      want |= static_cast<uint32_t>((frame_[0][qubit / 64] >> (qubit % 64)) & 1) << bit;
      want |= static_cast<uint32_t>((frame_[1][qubit / 64] >> (qubit % 64)) & 1) << (16 + bit);
    }
    ++frame_reads;
    if (want != 0) ++frame_reads_set;
    if (dut().frame_data != want) {
      char text[120];
      std::snprintf(text, sizeof text, "frame group %d reads %08x, want %08x", group,
                    static_cast<unsigned>(dut().frame_data), want);
      fail(text);
    }
  }

  void wait_idle() {
    for (int n = 0; n < 10000 && !failed(); ++n) {
      cycle_out();
      if (dut().fr_idle) return;
    }
    fail("fr_idle never rose");
  }

  void send_flip(const Flip &flip) {
    dut().fl_valid = 1;
    dut().fl_type = flip.type;
    dut().fl_round = flip.round;
    dut().fl_qubit = flip.qubit;
    dut().fl_cut = flip.cut;
    for (bool taken = false; !taken && !failed();) {
      dut().eval();
      taken = dut().fl_ready;
      cycle_out();
    }
    dut().fl_valid = 0;
  }

  void send_request(const Request &request) {
    dut().rq_valid = 1;
    dut().rq_kind = request.kind;
    dut().rq_type = request.type;
    dut().rq_round = request.round;
    dut().rq_count = request.count;
    dut().rq_code = 0;
    dut().rq_raw_parity = request.raw;
    dut().rq_seq = request.seq;
    dut().rq_patch = request.patch;
    dut().rq_corr = request.corr;
    for (bool taken = false; !taken && !failed();) {
      dut().eval();
      taken = dut().rq_ready;
      cycle_out();
    }
    dut().rq_valid = 0;
  }

  struct Beat {
    uint64_t data;
    bool last;
  };
  std::vector<Beat> beats;
  long frame_reads = 0, frame_reads_set = 0;

 private:
  std::mt19937_64 random_;
  std::array<std::array<uint64_t, kFrameWords>, 2> frame_{};
  bool header_next_ = true;
  bool frame_record_ = false;
  int record_type_ = 0;
  int word_ = 0;
};

int pick(std::mt19937_64 &random, int low, int high) {
  return low + static_cast<int>(random() % static_cast<uint64_t>(high - low + 1));
}

}  // namespace

int main(int argc, char **argv) {
  FrameBench bench(argc, argv);
  bench.reset();
  std::mt19937_64 &random = bench.random();
  static const int kDistances[] = {3, 5, 7, 9, 11};
  long records = 0, merged = 0, logical_b = 0;
  std::vector<uint64_t> want;
  std::vector<bool> want_last;

  auto expect_record = [&](const mq::RecordHeader &header, const std::vector<uint64_t> &payload) {
    want.push_back(mq::encode_header(header));
    want_last.push_back(payload.empty());
    for (size_t n = 0; n < payload.size(); ++n) {
      want.push_back(payload[n]);
      want_last.push_back(n + 1 == payload.size());
    }
    ++records;
  };

  for (int experiment = 0; experiment < kExperiments && !bench.failed(); ++experiment) {
    const int d = kDistances[random() % 5];
    const bool two_patches = random() % 6 != 0;
    const int merge_xx = static_cast<int>(random() % 2);
    const int basis = static_cast<int>(random() % 2);
    const int seq = experiment & 0xFFFF;
    const int qubits = two_patches ? 2 * d * d + d : d * d;
    const int words = two_patches ? mq::surgery_frame_beats(d) : mq::frame_payload_beats(d);
    bench.dut().cfg_distance = d;
    bench.dut().cfg_two_patches = two_patches;
    bench.dut().cfg_merge_xx = merge_xx;
    // Some experiments begin with a soft reset, which clears the frame as well
    if (random() % 4 == 0) {
      bench.dut().soft_reset_req = 1;
      bench.cycle_out();
      bench.cycle_out();
      bench.dut().soft_reset_req = 0;
    }
    bench.dut().fr_start = 1;
    bench.cycle_out();
    bench.dut().fr_start = 0;
    bench.step();
    bench.step();

    int accumulator[2] = {0, 0};
    const int jobs = pick(random, 1, 3);
    for (int job = 0; job < jobs && !bench.failed(); ++job) {
      const int type = job + 1 == jobs ? basis : static_cast<int>(random() % 2);
      const int count = pick(random, 1, 2 * d);
      const int line = pick(random, 0, 40);
      std::vector<std::vector<uint64_t>> rounds(count, std::vector<uint64_t>(words, 0));

      const int flips = pick(random, 0, 12);
      for (int n = 0; n < flips && !bench.failed(); ++n) {
        Flip flip{type, pick(random, 0, count - 1), pick(random, 0, qubits - 1), static_cast<int>(random() % 4)};
        if (!two_patches) flip.cut &= 1;
        bench.send_flip(flip);
        rounds[flip.round][flip.qubit / 64] ^= 1ULL << (flip.qubit % 64);
        if (flip.cut & 1) accumulator[0] ^= 1;
        if (flip.cut & 2) accumulator[1] ^= 1;
      }

      // MERGED, then LOGICAL of each patch, then the FRAME run, as one job sends them
      if (two_patches && random() % 3 == 0) {
        const int raw = static_cast<int>(random() % 2);
        const int corr = static_cast<int>(random() % 2);
        const int merge_round = pick(random, 1, 60);
        bench.send_request(Request{mq::kRecordMerged, type, merge_round, count, raw, seq, 0, corr});
        mq::RecordHeader header{mq::kRecordMerged, merge_xx ? 0 : 1, merge_round, 0, seq, raw ^ corr, raw, corr};
        expect_record(header, {});
        ++merged;
      }
      if (job + 1 == jobs) {
        const int rounds_total = pick(random, 1, 60);
        for (int patch = 0; patch < (two_patches ? 2 : 1); ++patch) {
          const int raw = static_cast<int>(random() % 2);
          bench.send_request(Request{mq::kRecordLogical, basis, rounds_total, count, raw, seq, patch, 0});
          mq::RecordHeader header{mq::kRecordLogical, basis, rounds_total, 0, seq, raw ^ accumulator[patch], raw,
                                  accumulator[patch]};
          header.patch = patch;
          expect_record(header, {});
          if (patch == 1) ++logical_b;
        }
      }
      bench.send_request(Request{mq::kRecordFrame, type, line, count, 0, seq, 0, 0});
      for (int round = 0; round < count; ++round) {
        mq::RecordHeader header{mq::kRecordFrame, type, line + round, 0, seq, 0, 0, 0};
        expect_record(header, rounds[round]);
      }
      bench.wait_idle();
    }
  }
  bench.wait_idle();

  const auto &beats = bench.beats;
  if (beats.size() != want.size())
    bench.fail(std::to_string(beats.size()) + " beats, want " + std::to_string(want.size()));
  for (size_t n = 0; n < beats.size() && n < want.size(); ++n) {
    if (beats[n].data != want[n] || beats[n].last != want_last[n]) {
      char text[160];
      std::snprintf(text, sizeof text, "beat %zu is %016llx last %d, want %016llx last %d", n,
                    static_cast<unsigned long long>(beats[n].data), beats[n].last ? 1 : 0,
                    static_cast<unsigned long long>(want[n]), want_last[n] ? 1 : 0);
      bench.fail(text);
      break;
    }
  }

  std::printf("INFO frame: %ld records, %ld MERGED, %ld LOGICAL of B, %zu beats, %ld frame reads (%ld not zero)\n",
              records, merged, logical_b, beats.size(), bench.frame_reads, bench.frame_reads_set);
  return bench.finish();
}
