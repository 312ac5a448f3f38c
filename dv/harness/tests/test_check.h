#pragma once

#include <cstdio>
#include <string>

namespace rrm_dv {

class TestCount {
 public:
  bool check(bool condition, const std::string& name) {
    if (condition) {
      ++passed_;
    } else {
      ++failed_;
      std::printf("FAIL: %s\n", name.c_str());
    }
    return condition;
  }

  int finish() const {
    std::printf("%d passed, %d failed\n", passed_, failed_);
    return failed_ == 0 && passed_ > 0 ? 0 : 1;
  }

 private:
  int passed_ = 0;
  int failed_ = 0;
};

}  // namespace rrm_dv
