#include <cstdio>
#include <string>

#include "mq_tests.h"

namespace mq {

bool run_directed(Testbench &tb, const std::string &test, int &result) {
  (void)tb;
  (void)test;
  result = 0;
  return false;
}

}  // namespace mq
