// Random test of the RAM wrappers against a shadow memory
#include <vector>

#include "Vram_tb.h"
#include "tb_util.h"

namespace {

constexpr uint64_t kSeeds[] = {11, 12, 13};
constexpr uint64_t kCyclesPerSeed = 24000;
constexpr uint64_t kCyclesPerMix = 3000;

// Access mix of one phase
struct Mix {
  double write;
  double read;
  double same_address;
};

constexpr Mix kMixes[] = {
    {0.5, 0.5, 0.3},
    {0.9, 0.2, 0.1},
    {0.2, 0.9, 0.1},
    {1.0, 1.0, 0.5},
};

using Ram = Bench<Vram_tb>;

// Shadow of one wrapper. Contents start random, so only written words are
// compared, while the hold rule is checked on every idle cycle.
class RamModel {
 public:
  RamModel(const std::string& label, int depth, int width)
      : label_(label), depth_(depth), width_(width), contents_(depth), written_(depth, false) {}

  int depth() const { return depth_; }
  int width() const { return width_; }

  // Reads come first, so a write in the same cycle is not seen.
  void read(int address) {
    reading_ = true;
    read_address_ = address;
    expect_known_ = written_[address];
    expect_ = contents_[address];
  }

  void write(int address, const Word& data) {
    if (reading_ && read_address_ == address && expect_known_ && expect_ != data) ++collisions_;
    contents_[address] = data;
    written_[address] = true;
  }

  void start(const Word& output) { previous_ = output; }

  void check(Ram& bench, const Word& output) {
    if (reading_) {
      if (expect_known_) {
        ++reads_;
        if (output != expect_)
          bench.fail(label_ + " read of address " + std::to_string(read_address_) + " gave " +
                     output.hex(width_) + ", expected " + expect_.hex(width_));
      }
    } else {
      ++holds_;
      if (output != previous_)
        bench.fail(label_ + " output changed from " + previous_.hex(width_) + " to " +
                   output.hex(width_) + " without a read");
    }
    previous_ = output;
    reading_ = false;
  }

  void check_coverage(Ram& bench) const {
    for (int address = 0; address < depth_; ++address)
      if (!written_[address])
        bench.fail(label_ + " never wrote address " + std::to_string(address));
    if (reads_ < 1000 || holds_ < 1000 || collisions_ < 100)
      bench.fail(label_ + " coverage too low: " + std::to_string(reads_) + " reads, " +
                 std::to_string(holds_) + " holds, " + std::to_string(collisions_) +
                 " same-address reads and writes");
  }

 private:
  std::string label_;
  int depth_;
  int width_;
  std::vector<Word> contents_;
  std::vector<bool> written_;
  bool reading_ = false;
  int read_address_ = 0;
  bool expect_known_ = false;
  Word expect_;
  Word previous_;
  uint64_t reads_ = 0;
  uint64_t holds_ = 0;
  uint64_t collisions_ = 0;
};

class TwoPortDriver {
 public:
  TwoPortDriver(const std::string& label, int depth, int width, Port wr_en, Port wr_addr,
                Port wr_data, Port rd_en, Port rd_addr, Port rd_data)
      : model_(label, depth, width),
        wr_en_(wr_en),
        wr_addr_(wr_addr),
        wr_data_(wr_data),
        rd_en_(rd_en),
        rd_addr_(rd_addr),
        rd_data_(rd_data) {}

  RamModel& model() { return model_; }

  void drive(std::mt19937_64& random, const Mix& mix) {
    std::uniform_real_distribution<double> chance(0.0, 1.0);
    std::uniform_int_distribution<int> any_address(0, model_.depth() - 1);
    const bool write = chance(random) < mix.write;
    const bool read = chance(random) < mix.read;
    const int write_address = any_address(random);
    int read_address = any_address(random);
    if (chance(random) < mix.same_address)
      read_address = write_address;
    else if (chance(random) < 0.2)
      read_address = last_write_address_;
    const Word data = random_word(random, model_.width());

    wr_en_.set(write);
    wr_addr_.set(write_address);
    wr_data_.set(data);
    rd_en_.set(read);
    rd_addr_.set(read_address);

    if (read) model_.read(read_address);
    if (write) {
      model_.write(write_address, data);
      last_write_address_ = write_address;
    }
  }

  void start() { model_.start(rd_data_.get()); }
  void check(Ram& bench) { model_.check(bench, rd_data_.get()); }

 private:
  RamModel model_;
  Port wr_en_;
  Port wr_addr_;
  Port wr_data_;
  Port rd_en_;
  Port rd_addr_;
  Port rd_data_;
  int last_write_address_ = 0;
};

class SinglePortDriver {
 public:
  SinglePortDriver(const std::string& label, int depth, int width, Port en, Port we, Port addr,
                   Port wdata, Port rdata)
      : model_(label, depth, width), en_(en), we_(we), addr_(addr), wdata_(wdata), rdata_(rdata) {}

  RamModel& model() { return model_; }

  void drive(std::mt19937_64& random, const Mix& mix) {
    std::uniform_real_distribution<double> chance(0.0, 1.0);
    std::uniform_int_distribution<int> any_address(0, model_.depth() - 1);
    const bool enable = chance(random) < mix.read;
    const bool write = chance(random) < mix.write;
    int address = any_address(random);
    if (chance(random) < mix.same_address) address = last_write_address_;
    const Word data = random_word(random, model_.width());

    en_.set(enable);
    we_.set(write);
    addr_.set(address);
    wdata_.set(data);

    if (enable) {
      model_.read(address);
      if (write) {
        model_.write(address, data);
        last_write_address_ = address;
      }
    }
  }

  void start() { model_.start(rdata_.get()); }
  void check(Ram& bench) { model_.check(bench, rdata_.get()); }

 private:
  RamModel model_;
  Port en_;
  Port we_;
  Port addr_;
  Port wdata_;
  Port rdata_;
  int last_write_address_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  const uint64_t total_cycles = kCyclesPerSeed * (sizeof kSeeds / sizeof kSeeds[0]);
  Ram bench("ram", argc, argv, total_cycles + 10);
  Vram_tb& top = bench.top();

  TwoPortDriver two_port_40x13(
      "mq_ram_1r1w 40x13", 40, 13, Port(top.ram_1r1w_40x13_wr_en, 1),
      Port(top.ram_1r1w_40x13_wr_addr, 6), Port(top.ram_1r1w_40x13_wr_data, 13),
      Port(top.ram_1r1w_40x13_rd_en, 1), Port(top.ram_1r1w_40x13_rd_addr, 6),
      Port(top.ram_1r1w_40x13_rd_data, 13));
  TwoPortDriver two_port_2x70("mq_ram_1r1w 2x70", 2, 70, Port(top.ram_1r1w_2x70_wr_en, 1),
                              Port(top.ram_1r1w_2x70_wr_addr, 1),
                              Port(top.ram_1r1w_2x70_wr_data, 70), Port(top.ram_1r1w_2x70_rd_en, 1),
                              Port(top.ram_1r1w_2x70_rd_addr, 1),
                              Port(top.ram_1r1w_2x70_rd_data, 70));
  SinglePortDriver single_port_40x13("mq_ram_sp 40x13", 40, 13, Port(top.ram_sp_40x13_en, 1),
                                     Port(top.ram_sp_40x13_we, 1), Port(top.ram_sp_40x13_addr, 6),
                                     Port(top.ram_sp_40x13_wdata, 13),
                                     Port(top.ram_sp_40x13_rdata, 13));
  SinglePortDriver single_port_2x70("mq_ram_sp 2x70", 2, 70, Port(top.ram_sp_2x70_en, 1),
                                    Port(top.ram_sp_2x70_we, 1), Port(top.ram_sp_2x70_addr, 1),
                                    Port(top.ram_sp_2x70_wdata, 70),
                                    Port(top.ram_sp_2x70_rdata, 70));

  // Outputs start from random flop values and must hold until the first read.
  top.clk = 0;
  top.eval();
  two_port_40x13.start();
  two_port_2x70.start();
  single_port_40x13.start();
  single_port_2x70.start();

  for (const uint64_t seed : kSeeds) {
    std::mt19937_64 random(seed);
    for (uint64_t cycle = 0; cycle < kCyclesPerSeed && !bench.failed(); ++cycle) {
      const Mix& mix = kMixes[(cycle / kCyclesPerMix) % (sizeof kMixes / sizeof kMixes[0])];
      two_port_40x13.drive(random, mix);
      two_port_2x70.drive(random, mix);
      single_port_40x13.drive(random, mix);
      single_port_2x70.drive(random, mix);
      bench.step();
      two_port_40x13.check(bench);
      two_port_2x70.check(bench);
      single_port_40x13.check(bench);
      single_port_2x70.check(bench);
    }
  }

  if (!bench.failed()) {
    two_port_40x13.model().check_coverage(bench);
    two_port_2x70.model().check_coverage(bench);
    single_port_40x13.model().check_coverage(bench);
    single_port_2x70.model().check_coverage(bench);
  }
  return bench.finish();
}
