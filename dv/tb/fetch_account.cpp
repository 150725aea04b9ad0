#include "fetch_account.h"

#include "report.h"

namespace tb {

namespace {

FetchReports *current = nullptr;

}  // namespace

FetchReports::FetchReports() {
  states_.fill(-1);
  current = this;
}

FetchReports::~FetchReports() {
  if (current == this) current = nullptr;
}

void FetchReports::report(int port, int state) {
  if (port < 0 || port >= kReadPorts) {
    TB_ERROR("fetch monitor reported state %d for port %d, which does not exist", state, port);
    return;
  }
  if (state < 0 || state >= kFetchStates) {
    TB_ERROR("fetch monitor reported state %d for rd%d, not a state from 0 to %d", state, port, kFetchStates - 1);
    return;
  }
  states_[port] = state;
}

std::array<int, kReadPorts> FetchReports::take() {
  const std::array<int, kReadPorts> states = states_;
  states_.fill(-1);
  return states;
}

}  // namespace tb

extern "C" void bza_fetch_account(int port, int state) {
  if (tb::current) tb::current->report(port, state);
}
