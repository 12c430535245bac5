// Shared helpers for the Verilator unit testbenches
#pragma once

#include <verilated.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>

#if VM_COVERAGE
#include <unistd.h>
#include <verilated_cov.h>

// Coverage builds write one data file per run. Tests that share a binary run
// in parallel, so the file under MQ_COVERAGE_DIR takes the process id as well.
inline void write_coverage(VerilatedContext& context, const std::string& name) {
  const char* folder = std::getenv("MQ_COVERAGE_DIR");
  if (folder == nullptr || *folder == 0) {
    context.coveragep()->write(context.coverageFilename());
    return;
  }
  context.coveragep()->write(std::string(folder) + "/" + name + "_" + std::to_string(getpid()) + ".dat");
}
#endif

// A port value of up to 128 bits, least significant word first
struct Word {
  std::array<uint32_t, 4> part{};

  bool operator==(const Word& other) const { return part == other.part; }
  bool operator!=(const Word& other) const { return part != other.part; }

  std::string hex(int width) const {
    std::string text;
    char digits[9];
    for (int index = (width - 1) / 32; index >= 0; --index) {
      std::snprintf(digits, sizeof digits, "%08x", part[index]);
      text += digits;
    }
    return text;
  }
};

inline Word random_word(std::mt19937_64& random, int width) {
  Word word;
  for (int index = 0; index < 4; ++index) {
    const int bits = width - 32 * index;
    if (bits <= 0) break;
    const uint32_t value = static_cast<uint32_t>(random());
    word.part[index] = bits >= 32 ? value : value & ((1u << bits) - 1);
  }
  return word;
}

// A Verilated port of any width, seen as a Word. Verilator keeps ports up to 64
// bits in one integer and wider ones in 32-bit words.
class Port {
 public:
  Port(CData& value, int width) : storage_(&value), width_(width) {}
  Port(SData& value, int width) : storage_(&value), width_(width) {}
  Port(IData& value, int width) : storage_(&value), width_(width) {}
  Port(QData& value, int width) : storage_(&value), width_(width) {}
  template <std::size_t N>
  Port(VlWide<N>& value, int width) : storage_(value.data()), width_(width) {}

  int width() const { return width_; }

  Word get() const {
    Word word;
    if (width_ > 64) {
      const uint32_t* words = static_cast<const uint32_t*>(storage_);
      for (int index = 0; index <= (width_ - 1) / 32; ++index) word.part[index] = words[index];
      return word;
    }
    const uint64_t value = width_ > 32   ? *static_cast<const QData*>(storage_)
                           : width_ > 16 ? *static_cast<const IData*>(storage_)
                           : width_ > 8  ? *static_cast<const SData*>(storage_)
                                         : *static_cast<const CData*>(storage_);
    word.part[0] = static_cast<uint32_t>(value);
    word.part[1] = static_cast<uint32_t>(value >> 32);
    return word;
  }

  void set(const Word& word) {
    if (width_ > 64) {
      uint32_t* words = static_cast<uint32_t*>(storage_);
      for (int index = 0; index <= (width_ - 1) / 32; ++index) words[index] = word.part[index];
      return;
    }
    const uint64_t value = (static_cast<uint64_t>(word.part[1]) << 32) | word.part[0];
    if (width_ > 32)
      *static_cast<QData*>(storage_) = value;
    else if (width_ > 16)
      *static_cast<IData*>(storage_) = static_cast<IData>(value);
    else if (width_ > 8)
      *static_cast<SData*>(storage_) = static_cast<SData>(value);
    else
      *static_cast<CData*>(storage_) = static_cast<CData>(value);
  }

  void set(uint64_t value) {
    Word word;
    word.part[0] = static_cast<uint32_t>(value);
    word.part[1] = static_cast<uint32_t>(value >> 32);
    set(word);
  }

 private:
  void* storage_;
  int width_;
};

// Clocking, assertion monitoring, the cycle watchdog and the result line
template <class Top>
class Bench {
 public:
  Bench(const char* name, int argc, char** argv, uint64_t cycle_limit)
      : name_(name), cycle_limit_(cycle_limit), context_(new VerilatedContext) {
    context_->commandArgs(argc, argv);
    // An assertion failure sets gotError instead of exiting, so we still print
    // the result line.
    context_->fatalOnError(false);
    top_.reset(new Top{context_.get()});
  }

  ~Bench() {
    top_->final();
#if VM_COVERAGE
    write_coverage(*context_, name_);
#endif
  }

  Top& top() { return *top_; }
  VerilatedContext& context() { return *context_; }
  uint64_t cycle() const { return cycle_; }

  // One clock cycle. Inputs are set before the call and outputs read after it.
  void step() {
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
    if (context_->gotError()) fail("assertion failed at cycle " + std::to_string(cycle_));
    if (cycle_ > cycle_limit_)
      fail("watchdog expired after " + std::to_string(cycle_limit_) + " cycles");
  }

  void fail(const std::string& reason) {
    if (reason_.empty()) reason_ = reason;
  }

  bool failed() const { return !reason_.empty(); }

  int finish() {
    if (failed()) {
      std::printf("FAIL %s: %s\n", name_.c_str(), reason_.c_str());
      return 1;
    }
    std::printf("PASS %s\n", name_.c_str());
    return 0;
  }

 private:
  std::string name_;
  std::string reason_;
  uint64_t cycle_limit_;
  uint64_t cycle_ = 0;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Top> top_;
};
