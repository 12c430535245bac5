// Random test of mq_fifo against a shadow queue, with resets under traffic
#include <deque>
#include <vector>

#include "Vfifo_tb.h"
#include "tb_util.h"

namespace {

constexpr uint64_t kSeeds[] = {21, 22, 23};

using Fifo = Bench<Vfifo_tb>;

// One step of the schedule. A reset phase holds rst_n low for its cycles, and a
// traffic phase may drop in short random resets when reset_rate is non-zero.
struct Phase {
  const char* name;
  bool reset;
  uint64_t cycles;
  double valid;
  double ready;
  double reset_rate;
};

constexpr Phase kSchedule[] = {
    {"initial reset", true, 3, 0.0, 0.0, 0.0},
    {"mixed", false, 2000, 0.5, 0.5, 0.002},
    {"fill", false, 1000, 0.9, 0.3, 0.0},
    {"full", false, 100, 1.0, 0.0, 0.0},
    {"reset while full", true, 2, 0.0, 0.0, 0.0},
    {"stream", false, 1000, 1.0, 1.0, 0.0},
    {"drain", false, 1000, 0.3, 0.9, 0.0},
    {"empty", false, 100, 0.0, 1.0, 0.0},
    {"mixed", false, 2000, 0.7, 0.7, 0.002},
};

class FifoDriver {
 public:
  FifoDriver(const std::string& label, int depth, int width, Port s_valid, Port s_ready,
             Port s_data, Port m_valid, Port m_ready, Port m_data, Port count)
      : label_(label),
        depth_(depth),
        width_(width),
        s_valid_(s_valid),
        s_ready_(s_ready),
        s_data_(s_data),
        m_valid_(m_valid),
        m_ready_(m_ready),
        m_data_(m_data),
        count_(count) {}

  // Inputs for the next edge. The producer follows AXI4-Stream, so it holds
  // its word until accepted, and stays idle through reset and the first edge
  // after it.
  void drive(std::mt19937_64& random, const Phase& phase, bool reset, bool was_reset) {
    std::uniform_real_distribution<double> chance(0.0, 1.0);
    if (reset) offering_ = false;
    if (!reset && !was_reset && !offering_ && chance(random) < phase.valid) {
      offering_ = true;
      offer_ = random_word(random, width_);
    }
    const bool ready = chance(random) < phase.ready;

    s_valid_.set(offering_);
    s_data_.set(offer_);
    m_ready_.set(ready);

    pushing_ = !reset && offering_ && s_ready_.get().part[0];
    popping_ = !reset && ready && m_valid_.get().part[0];
    resetting_ = reset;
  }

  void check(Fifo& bench) {
    if (resetting_) {
      queue_.clear();
    } else {
      if (popping_) queue_.pop_front();
      if (pushing_) {
        queue_.push_back(offer_);
        offering_ = false;
        ++pushes_;
      }
      if (popping_) ++pops_;
    }

    const bool s_ready = s_ready_.get().part[0];
    const bool m_valid = m_valid_.get().part[0];
    const uint64_t count = count_.get().part[0];
    const bool expect_ready = !resetting_ && static_cast<int>(queue_.size()) != depth_;
    if (count != queue_.size())
      bench.fail(label_ + " count " + std::to_string(count) + ", expected " +
                 std::to_string(queue_.size()));
    else if (m_valid != !queue_.empty())
      bench.fail(label_ + " m_valid " + std::to_string(m_valid) + " with " +
                 std::to_string(queue_.size()) + " words stored");
    else if (s_ready != expect_ready)
      bench.fail(label_ + " s_ready " + std::to_string(s_ready) + " with " +
                 std::to_string(queue_.size()) + " words stored" +
                 (resetting_ ? " after a reset edge" : ""));
    else if (m_valid && m_data_.get() != queue_.front())
      bench.fail(label_ + " m_data " + m_data_.get().hex(width_) + ", expected " +
                 queue_.front().hex(width_));
  }

  void start_counting() {
    pushes_ = 0;
    pops_ = 0;
  }
  uint64_t pushes() const { return pushes_; }
  uint64_t pops() const { return pops_; }
  const std::string& label() const { return label_; }

 private:
  std::string label_;
  int depth_;
  int width_;
  Port s_valid_;
  Port s_ready_;
  Port s_data_;
  Port m_valid_;
  Port m_ready_;
  Port m_data_;
  Port count_;
  std::deque<Word> queue_;
  bool offering_ = false;
  Word offer_;
  bool pushing_ = false;
  bool popping_ = false;
  bool resetting_ = false;
  uint64_t pushes_ = 0;
  uint64_t pops_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t schedule_cycles = 0;
  for (const Phase& phase : kSchedule) schedule_cycles += phase.cycles;
  Fifo bench("fifo", argc, argv, 2 * schedule_cycles * (sizeof kSeeds / sizeof kSeeds[0]));
  Vfifo_tb& top = bench.top();

  std::vector<FifoDriver> fifos;
  fifos.emplace_back("mq_fifo 2x8", 2, 8, Port(top.fifo_2x8_s_valid, 1),
                     Port(top.fifo_2x8_s_ready, 1), Port(top.fifo_2x8_s_data, 8),
                     Port(top.fifo_2x8_m_valid, 1), Port(top.fifo_2x8_m_ready, 1),
                     Port(top.fifo_2x8_m_data, 8), Port(top.fifo_2x8_count, 2));
  fifos.emplace_back("mq_fifo 16x65", 16, 65, Port(top.fifo_16x65_s_valid, 1),
                     Port(top.fifo_16x65_s_ready, 1), Port(top.fifo_16x65_s_data, 65),
                     Port(top.fifo_16x65_m_valid, 1), Port(top.fifo_16x65_m_ready, 1),
                     Port(top.fifo_16x65_m_data, 65), Port(top.fifo_16x65_count, 5));

  bool was_reset = true;
  for (const uint64_t seed : kSeeds) {
    std::mt19937_64 random(seed);
    std::uniform_real_distribution<double> chance(0.0, 1.0);
    std::uniform_int_distribution<int> reset_length(1, 3);

    for (const Phase& phase : kSchedule) {
      for (FifoDriver& fifo : fifos) fifo.start_counting();
      int reset_left = phase.reset ? static_cast<int>(phase.cycles) : 0;

      for (uint64_t cycle = 0; cycle < phase.cycles && !bench.failed(); ++cycle) {
        if (reset_left == 0 && chance(random) < phase.reset_rate) reset_left = reset_length(random);
        const bool reset = reset_left > 0;
        if (reset) --reset_left;

        top.rst_n = !reset;
        for (FifoDriver& fifo : fifos) fifo.drive(random, phase, reset, was_reset);
        bench.step();
        for (FifoDriver& fifo : fifos) fifo.check(bench);
        was_reset = reset;
      }

      // The stream follows a reset, so the producer sits out the first cycle and
      // the first word leaves one cycle after it arrives. From then on a word
      // must go in and out every cycle.
      if (std::string(phase.name) == "stream") {
        for (const FifoDriver& fifo : fifos) {
          if (fifo.pushes() + 1 < phase.cycles || fifo.pops() + 2 < phase.cycles)
            bench.fail(fifo.label() + " streamed " + std::to_string(fifo.pushes()) + " in and " +
                       std::to_string(fifo.pops()) + " out in " + std::to_string(phase.cycles) +
                       " cycles");
        }
      }
    }
  }
  return bench.finish();
}
