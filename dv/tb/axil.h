#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <unordered_map>

#include "rng.h"

namespace tb {

struct AxilIn {
  uint16_t awaddr = 0;
  bool awvalid = false;
  uint32_t wdata = 0;
  uint8_t wstrb = 0;
  bool wvalid = false;
  bool bready = false;
  uint16_t araddr = 0;
  bool arvalid = false;
  bool rready = false;
};

struct AxilOut {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint8_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint32_t rdata = 0;
  uint8_t rresp = 0;
};

struct AxilOp {
  uint64_t id = 0;
  bool write = false;
  uint16_t addr = 0;
  uint32_t data = 0;
  uint8_t strobe = 0xF;
  uint32_t result = 0;
  uint64_t first_cycle = 0;    // first cycle with a valid presented
  uint64_t accept_cycle = 0;   // last address or data handshake
  uint64_t done_cycle = 0;
};

// AXI4-Lite manager: one access at a time, in queue order
class AxilDriver {
 public:
  explicit AxilDriver(uint64_t seed) : rng_(seed) {}

  double ready_stall = 0.0;   // bready and rready held low
  int data_skew_max = 0;      // cycles between awvalid and wvalid

  // called when a write's address and data are both accepted
  std::function<void(const AxilOp &)> on_write_accepted;

  uint64_t enqueue_write(uint16_t addr, uint32_t data, uint8_t strobe = 0xF);
  uint64_t enqueue_read(uint16_t addr);
  // A side read runs beside the queue, so it can meet a queued write in the same cycle.
  // Queued reads wait until every side read is done.
  uint64_t enqueue_side_read(uint16_t addr);
  bool done(uint64_t id) const { return finished_.count(id) != 0; }
  const AxilOp &op(uint64_t id) const { return finished_.at(id); }
  bool busy() const { return !queue_.empty() || !side_.empty(); }
  bool started(uint64_t id) const;

  void drive(AxilIn &in, bool in_reset, uint64_t cycle);
  void sample(const AxilOut &out, bool in_reset, uint64_t cycle);
  void reset();

 private:
  struct Active {
    bool address_done = false;
    bool data_done = false;
    bool started = false;
    int skew = 0;
  };

  Rng rng_;
  uint64_t next_id_ = 1;
  std::deque<AxilOp> queue_;
  Active active_;
  std::deque<AxilOp> side_;
  Active side_active_;
  bool side_arvalid_ = false;
  bool side_rready_ = false;
  bool bready_ = false;
  bool rready_ = false;
  bool awvalid_ = false;
  bool wvalid_ = false;
  bool arvalid_ = false;
  std::unordered_map<uint64_t, AxilOp> finished_;
};

}  // namespace tb
