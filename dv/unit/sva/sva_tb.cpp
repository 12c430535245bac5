// Every checker must pass legal traffic and catch each planted fault
#include <deque>
#include <functional>
#include <vector>

#include "Vsva_tb.h"
#include "tb_util.h"

namespace {

using Sva = Bench<Vsva_tb>;

constexpr int kFifoDepth = 4;
constexpr int kApbMaxWait = 4;

void idle(Vsva_tb& top) {
  top.axis_tvalid = 0;
  top.axis_tready = 0;
  top.axis_tdata = 0;
  top.axis_tlast = 0;
  top.apb_psel = 0;
  top.apb_penable = 0;
  top.apb_pwrite = 0;
  top.apb_paddr = 0;
  top.apb_pwdata = 0;
  top.apb_pstrb = 0;
  top.apb_pprot = 0;
  top.apb_pready = 0;
  top.apb_prdata = 0;
  top.apb_pslverr = 0;
  top.fifo_s_valid = 0;
  top.fifo_s_ready = 0;
  top.fifo_s_data = 0;
  top.fifo_m_valid = 0;
  top.fifo_m_ready = 0;
  top.fifo_m_data = 0;
  top.fifo_count = 0;
  top.ram_wr_en = 0;
  top.ram_wr_addr = 0;
  top.ram_rd_en = 0;
  top.ram_rd_addr = 0;
}

enum class Target { axis, apb, fifo, ram };

// Idle inputs with every checker in reset
void park(Sva& bench) {
  Vsva_tb& top = bench.top();
  idle(top);
  top.axis_rst_n = 0;
  top.apb_rst_n = 0;
  top.fifo_rst_n = 0;
  bench.step();
  bench.step();
}

// Only the checker under test leaves reset, so idle inputs on the others
// cannot raise failures.
void start(Sva& bench, Target target) {
  Vsva_tb& top = bench.top();
  park(bench);
  top.axis_rst_n = target == Target::axis;
  top.apb_rst_n = target == Target::apb;
  top.fifo_rst_n = target == Target::fifo;
}

// AXI4-Stream

void axis(Sva& bench, bool valid, bool ready, int data, bool last) {
  Vsva_tb& top = bench.top();
  top.axis_tvalid = valid;
  top.axis_tready = ready;
  top.axis_tdata = data;
  top.axis_tlast = last;
  bench.step();
}

void axis_legal(Sva& bench, std::mt19937_64& random) {
  std::uniform_int_distribution<int> byte(0, 255);
  bool valid = false;
  int data = 0;
  bool last = false;
  axis(bench, false, true, 0, false);
  for (int cycle = 0; cycle < 400; ++cycle) {
    if (!valid && random() % 3) {
      valid = true;
      data = byte(random);
      last = random() % 4 == 0;
    }
    const bool ready = random() % 2;
    axis(bench, valid, ready, data, last);
    if (valid && ready) valid = false;
  }
}

// APB4

struct ApbCycle {
  bool select;
  bool enable;
  bool write;
  int address;
  uint32_t data;
  int strobes;
  bool ready;
};

void apb(Sva& bench, const ApbCycle& cycle) {
  Vsva_tb& top = bench.top();
  top.apb_psel = cycle.select;
  top.apb_penable = cycle.enable;
  top.apb_pwrite = cycle.write;
  top.apb_paddr = cycle.address;
  top.apb_pwdata = cycle.data;
  top.apb_pstrb = cycle.strobes;
  top.apb_pready = cycle.ready;
  top.apb_prdata = cycle.write ? 0 : 0x5a5a0000u | cycle.address;
  bench.step();
}

void apb_run(Sva& bench, const std::vector<ApbCycle>& cycles) {
  for (const ApbCycle& cycle : cycles) apb(bench, cycle);
  apb(bench, {});
  apb(bench, {});
}

void apb_legal(Sva& bench, std::mt19937_64& random) {
  for (int transfer = 0; transfer < 100; ++transfer) {
    const bool write = random() % 2;
    const int address = static_cast<int>(random() % 4096) & ~3;
    const uint32_t data = static_cast<uint32_t>(random());
    const int strobes = write ? 1 + static_cast<int>(random() % 15) : 0;
    const int waits = static_cast<int>(random() % (kApbMaxWait + 1));
    apb(bench, {true, false, write, address, data, strobes, false});
    for (int wait = 0; wait < waits; ++wait)
      apb(bench, {true, true, write, address, data, strobes, false});
    apb(bench, {true, true, write, address, data, strobes, true});
    // Back-to-back transfers keep PSEL high and drop only PENABLE.
    if (random() % 2) apb(bench, {});
  }
  apb(bench, {});
}

// FIFO, modelled as mq_fifo behaves, with one fault switched on at a time

enum class FifoFault { none, out_of_order, count_off, accept_when_full, ready_in_reset };

void fifo_run(Sva& bench, std::mt19937_64& random, FifoFault fault) {
  Vsva_tb& top = bench.top();
  std::uniform_int_distribution<int> byte(0, 255);
  std::deque<int> queue;
  bool offering = false;
  int offer = 0;

  for (int cycle = 0; cycle < 300; ++cycle) {
    // Reset is sampled on the first two edges, and its state shows until the
    // third. The producer waits for an edge with reset released.
    const bool in_reset = cycle < 2;
    const bool reset_state = cycle <= 2;
    top.fifo_rst_n = !in_reset;
    if (!reset_state && !offering && random() % 5) {
      offering = true;
      offer = byte(random);
    }
    const bool full = static_cast<int>(queue.size()) == kFifoDepth;
    bool ready = !reset_state && !full;
    if (fault == FifoFault::accept_when_full) ready = !reset_state;
    if (fault == FifoFault::ready_in_reset && cycle == 2) ready = true;
    const bool take = !in_reset && (random() % 5 < 2);
    int front = queue.empty() ? 0 : queue.front();
    if (fault == FifoFault::out_of_order && queue.size() >= 2) front = queue[1];
    int count = static_cast<int>(queue.size());
    if (fault == FifoFault::count_off && count == 2) count = 3;

    top.fifo_s_valid = offering;
    top.fifo_s_data = offer;
    top.fifo_s_ready = ready;
    top.fifo_m_valid = !queue.empty();
    top.fifo_m_data = front;
    top.fifo_m_ready = take;
    top.fifo_count = count;
    bench.step();

    if (in_reset) {
      queue.clear();
      continue;
    }
    if (take && !queue.empty()) queue.pop_front();
    if (offering && ready) {
      queue.push_back(offer);
      offering = false;
    }
  }
}

// RAM wrapper addresses, DEPTH 5 on a 3-bit address

void ram(Sva& bench, bool write, int write_address, bool read, int read_address) {
  Vsva_tb& top = bench.top();
  top.ram_wr_en = write;
  top.ram_wr_addr = write_address;
  top.ram_rd_en = read;
  top.ram_rd_addr = read_address;
  bench.step();
}

void ram_legal(Sva& bench, std::mt19937_64& random) {
  for (int cycle = 0; cycle < 200; ++cycle)
    ram(bench, random() % 2, static_cast<int>(random() % 5), random() % 2,
        static_cast<int>(random() % 5));
  ram(bench, false, 7, false, 7);
}

struct Scenario {
  const char* name;
  Target target;
  bool legal;
  std::function<void(Sva&, std::mt19937_64&)> run;
};

}  // namespace

int main(int argc, char** argv) {
  Sva bench("sva_checkers", argc, argv, 100000);
  VerilatedContext& context = bench.context();
  // Faults are planted on purpose here, so failures are counted, not fatal.
  context.errorLimit(1 << 30);
  idle(bench.top());
  bench.top().axis_rst_n = 0;
  bench.top().apb_rst_n = 0;
  bench.top().fifo_rst_n = 0;

  const std::vector<Scenario> scenarios = {
      // Must run first: the RAM checker ignores the first clock edge.
      {"ram out of range on the first edge", Target::ram, true,
       [](Sva& b, std::mt19937_64&) { ram(b, true, 7, true, 6); }},
      {"axis legal", Target::axis, true, axis_legal},
      {"axis valid dropped before ready", Target::axis, false,
       [](Sva& b, std::mt19937_64&) {
         axis(b, false, false, 0, false);
         axis(b, true, false, 1, false);
         axis(b, false, false, 1, false);
       }},
      {"axis data changed while stalled", Target::axis, false,
       [](Sva& b, std::mt19937_64&) {
         axis(b, false, false, 0, false);
         axis(b, true, false, 1, false);
         axis(b, true, true, 2, false);
       }},
      {"axis last changed while stalled", Target::axis, false,
       [](Sva& b, std::mt19937_64&) {
         axis(b, false, false, 0, false);
         axis(b, true, false, 1, false);
         axis(b, true, true, 1, true);
       }},
      {"axis valid on the first edge after reset", Target::axis, false,
       [](Sva& b, std::mt19937_64&) { axis(b, true, true, 1, false); }},
      {"apb legal", Target::apb, true, apb_legal},
      {"apb access without setup", Target::apb, false,
       [](Sva& b, std::mt19937_64&) {
         apb_run(b, {{}, {true, true, true, 4, 1, 15, true}});
       }},
      {"apb access on the first edge after reset", Target::apb, false,
       [](Sva& b, std::mt19937_64&) {
         apb_run(b, {{true, true, true, 4, 1, 15, true}});
       }},
      {"apb setup without access", Target::apb, false,
       [](Sva& b, std::mt19937_64&) {
         apb_run(b, {{true, false, true, 4, 1, 15, false}, {}});
       }},
      {"apb enable without select", Target::apb, false,
       [](Sva& b, std::mt19937_64&) {
         apb_run(b, {{false, true, false, 0, 0, 0, false}});
       }},
      {"apb address changed in wait", Target::apb, false,
       [](Sva& b, std::mt19937_64&) {
         apb_run(b, {{true, false, false, 4, 0, 0, false},
                     {true, true, false, 4, 0, 0, false},
                     {true, true, false, 8, 0, 0, true}});
       }},
      {"apb write data changed in wait", Target::apb, false,
       [](Sva& b, std::mt19937_64&) {
         apb_run(b, {{true, false, true, 4, 1, 15, false},
                     {true, true, true, 4, 1, 15, false},
                     {true, true, true, 4, 2, 15, true}});
       }},
      {"apb read with strobes", Target::apb, false,
       [](Sva& b, std::mt19937_64&) {
         apb_run(b, {{true, false, false, 4, 0, 1, false}, {true, true, false, 4, 0, 1, true}});
       }},
      {"apb enable held after completion", Target::apb, false,
       [](Sva& b, std::mt19937_64&) {
         apb_run(b, {{true, false, true, 4, 1, 15, false},
                     {true, true, true, 4, 1, 15, true},
                     {true, true, true, 4, 1, 15, true}});
       }},
      {"apb wait past the limit", Target::apb, false,
       [](Sva& b, std::mt19937_64&) {
         std::vector<ApbCycle> cycles = {{true, false, false, 4, 0, 0, false}};
         for (int wait = 0; wait <= kApbMaxWait; ++wait)
           cycles.push_back({true, true, false, 4, 0, 0, false});
         cycles.push_back({true, true, false, 4, 0, 0, true});
         apb_run(b, cycles);
       }},
      {"fifo legal", Target::fifo, true,
       [](Sva& b, std::mt19937_64& r) { fifo_run(b, r, FifoFault::none); }},
      {"fifo out of order", Target::fifo, false,
       [](Sva& b, std::mt19937_64& r) { fifo_run(b, r, FifoFault::out_of_order); }},
      {"fifo count off by one", Target::fifo, false,
       [](Sva& b, std::mt19937_64& r) { fifo_run(b, r, FifoFault::count_off); }},
      {"fifo push while full", Target::fifo, false,
       [](Sva& b, std::mt19937_64& r) { fifo_run(b, r, FifoFault::accept_when_full); }},
      {"fifo ready on the first edge after reset", Target::fifo, false,
       [](Sva& b, std::mt19937_64& r) { fifo_run(b, r, FifoFault::ready_in_reset); }},
      {"ram legal", Target::ram, true, ram_legal},
      {"ram read past depth", Target::ram, false,
       [](Sva& b, std::mt19937_64&) { ram(b, false, 0, true, 5); }},
      {"ram write past depth", Target::ram, false,
       [](Sva& b, std::mt19937_64&) { ram(b, true, 6, false, 0); }},
  };

  std::mt19937_64 random(31);
  bool first = true;
  for (const Scenario& scenario : scenarios) {
    if (!first) start(bench, scenario.target);
    first = false;
    const uint64_t before = context.errorCount();
    scenario.run(bench, random);
    park(bench);
    const uint64_t raised = context.errorCount() - before;
    std::printf("%-45s %s, %llu assertion failures\n", scenario.name,
                scenario.legal ? "legal" : "fault", static_cast<unsigned long long>(raised));
    if (scenario.legal && raised != 0)
      bench.fail(std::string(scenario.name) + " raised " + std::to_string(raised) +
                 " assertion failures");
    if (!scenario.legal && raised == 0) bench.fail(std::string(scenario.name) + " was not caught");
  }
  return bench.finish();
}
