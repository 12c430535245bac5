// Tests of a soft reset or abort that meets a packet or a record
#include <string>

#include "mq_tests.h"

namespace mq {

bool run_stop(Testbench &tb, const std::string &test, int &result) {
  (void)tb;
  (void)test;
  (void)result;
  return false;
}

}  // namespace mq
