#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

namespace tb {

class Checker {
 public:
  void expect(bool condition, const std::string& what) {
    checks++;
    if (!condition) fail(what);
  }

  void fail(const std::string& what) {
    if (failures.size() < 200) failures.push_back(what);
    if (failures.size() <= 20 && !quiet) std::printf("ERROR %s\n", what.c_str());
  }

  void note_check() { checks++; }

  uint64_t checks = 0;
  bool quiet = false;
  std::vector<std::string> failures;
};

}  // namespace tb
