// Tests of register waits, phase ends under a stop, mode changes and the reset weights
#include <string>

#include "mq_tests.h"

namespace mq {

bool run_port(Testbench &tb, const std::string &test, int &result) {
  (void)tb;
  (void)test;
  (void)result;
  return false;
}

}  // namespace mq
