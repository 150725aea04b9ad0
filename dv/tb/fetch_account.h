#pragma once

#include <array>

#include "axi_mem.h"

namespace tb {

// The bound fetch monitor calls bza_fetch_account for every read port in every
// cycle. The bench takes the states once per cycle, after both clock edges.
class FetchReports {
 public:
  FetchReports();
  ~FetchReports();
  FetchReports(const FetchReports &) = delete;
  FetchReports &operator=(const FetchReports &) = delete;

  void report(int port, int state);
  std::array<int, kReadPorts> take();

 private:
  std::array<int, kReadPorts> states_;
};

}  // namespace tb

extern "C" void bza_fetch_account(int port, int state);
