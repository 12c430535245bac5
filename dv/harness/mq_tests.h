// Helpers shared by the top-level test bodies
#pragma once
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "mq_lattice.h"
#include "mq_sampler.h"
#include "mq_tb.h"
#include "mq_weights.h"

namespace mq {

using Layers = std::vector<std::vector<uint8_t>>;

Noise noise_of(const std::string &name);
int rounds_for(Testbench &tb, int shot);
uint32_t read(Testbench &tb, uint32_t addr);
void start(Testbench &tb, int d, int rounds, int basis);
void set_rounds(Testbench &tb, int rounds);
void set_basis(Testbench &tb, int basis);
Layers zeros(int rounds, int width);
void send_quiet_shot(Testbench &tb, Sampler &sampler, int last_round = -1);
void check_counters(Testbench &tb, bool windows_known = true);
void report_window_cycles(Testbench &tb);
// Prints a COVER line and fails the test when the point was missed
void cover(Testbench &tb, bool condition, const std::string &text);
// Polls CTRL until the soft reset is over and tells the scoreboard
void wait_soft_reset(Testbench &tb);
// Writes MERGE_CFG and mirrors it in the model
void write_merge_cfg(Testbench &tb, int merge_xx, bool two_patches);
// Weight entries of the two-patch ranges, in each type's role (X measured for an XX merge)
void for_each_surgery_weight(int d, int merge_xx, const std::function<void(int, int, int, int, int)> &visit);

int test_perf(Testbench &tb);
bool run_directed(Testbench &tb, const std::string &test, int &result);
bool run_surgery(Testbench &tb, const std::string &test, int &result);
bool run_release(Testbench &tb, const std::string &test, int &result);
bool run_frontier(Testbench &tb, const std::string &test, int &result);
bool run_stop(Testbench &tb, const std::string &test, int &result);
bool run_port(Testbench &tb, const std::string &test, int &result);

}  // namespace mq
