#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "memory.h"
#include "rng.h"

namespace tb {

constexpr int kReadPorts = 4;
constexpr int kBeatBytes = 64;
constexpr uint8_t kRespOkay = 0;
constexpr uint8_t kRespExokay = 1;
constexpr uint8_t kRespSlverr = 2;
constexpr uint8_t kRespDecerr = 3;

struct ReadPortIn {
  bool arready = false;
  bool rvalid = false;
  uint8_t rid = 0;
  uint8_t rresp = 0;
  bool rlast = false;
  uint8_t rdata[kBeatBytes] = {};
};

struct ReadPortOut {
  bool arvalid = false;
  uint8_t arid = 0;
  uint64_t araddr = 0;
  uint8_t arlen = 0;
  uint8_t arsize = 0;
  uint8_t arburst = 0;
  bool rready = false;
};

struct WritePortIn {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint8_t bid = 0;
  uint8_t bresp = 0;
};

struct WritePortOut {
  bool awvalid = false;
  uint8_t awid = 0;
  uint64_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  bool wvalid = false;
  uint8_t wdata[kBeatBytes] = {};
  uint64_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
};

// how one read port's R channel shares itself among bursts whose latency has expired
enum class ReturnPolicy { kInterleaved, kWholeBurst };

const char *policy_name(ReturnPolicy policy);

struct AxiConfig {
  ReturnPolicy policy = ReturnPolicy::kInterleaved;
  int latency_min = 50;
  int latency_max = 167;
  double r_stall = 0.1;      // rvalid withheld, per cycle and port
  double ar_stall = 0.0;     // arready low
  double aw_stall = 0.0;
  double w_stall = 0.0;
  double b_stall = 0.0;      // bvalid withheld
  double interleave = 0.5;   // chance of changing burst between two beats, interleaved only
  // cycles from an AW handshake to its wlast handshake, not counting cycles in which the
  // model held wready low against a valid beat
  int aw_wlast_limit = 64;
};

// an error rule answers every beat that overlaps [lo, hi) with resp, or every
// beat of an overlapping burst when whole_burst is set
struct ErrorRule {
  uint64_t lo = 0;
  uint64_t hi = 0;
  bool write = false;
  uint8_t resp = kRespSlverr;
  bool whole_burst = false;
};

enum class Transfers { kAll, kReads, kWrites };

// extra first-beat latency for bursts that overlap [lo, hi), or write-response latency
struct LatencyRule {
  uint64_t lo = 0;
  uint64_t hi = 0;
  int extra = 0;
  Transfers applies = Transfers::kAll;
};

struct ReadBurst {
  uint64_t serial = 0;
  int port = 0;
  uint8_t id = 0;
  uint64_t addr = 0;
  int len = 0;
  int size = 0;
  uint64_t accept_cycle = 0;
  uint64_t valid_cycle = 0;   // first cycle of arvalid for this burst
  uint64_t ready_cycle = 0;
  int beat = 0;
  bool error_burst = false;

  int beat_bytes() const { return 1 << size; }
  uint64_t end() const { return addr + static_cast<uint64_t>(len + 1) * beat_bytes(); }
  uint64_t beat_addr(int index) const { return addr + static_cast<uint64_t>(index) * beat_bytes(); }
};

struct WriteBurst {
  uint64_t serial = 0;
  uint8_t id = 0;
  uint64_t addr = 0;
  int len = 0;
  uint64_t accept_cycle = 0;
  uint64_t accept_w_stalls = 0;
  uint64_t data_wait = 0;    // AW handshake to wlast, W stalls excluded
  bool wait_reported = false;
  int beats = 0;
  bool done = false;
  uint8_t resp = kRespOkay;
  std::vector<std::vector<uint8_t>> held;                // beats kept until the burst is complete

  uint64_t end() const { return addr + static_cast<uint64_t>(len + 1) * kBeatBytes; }
};

class AxiObserver {
 public:
  virtual ~AxiObserver() = default;
  virtual void on_read_address(const ReadBurst &) {}
  virtual void on_read_beat(const ReadBurst &, int, uint8_t) {}
  virtual void on_write_address(WriteBurst &) {}
  virtual void on_write_beat(WriteBurst &, int, uint64_t, const uint8_t *, uint64_t) {}
  virtual void on_write_response(const WriteBurst &) {}
};

// what a read port's R channel did in one cycle
enum RUse { kUseKv, kUseMetadata, kUseStalled, kUseHeld, kUseIdle, kRUses };

// reasons that the fetch monitor gives for a port's KV burst issue, and a last
// column for idle cycles in which it gave none
constexpr int kFetchStates = 10;

struct PortStats {
  uint64_t bursts = 0;
  uint64_t kv_beats = 0;
  uint64_t meta_beats = 0;
  uint64_t outstanding_sum = 0;
  int outstanding_max = 0;
  uint64_t cycles = 0;
  std::array<uint64_t, kRUses> use{};
  std::array<uint64_t, kFetchStates + 1> idle_by_state{};
};

class AxiMemory {
 public:
  AxiMemory(Memory &memory, uint64_t seed);

  AxiConfig config;
  std::vector<ErrorRule> error_rules;
  std::vector<LatencyRule> latency_rules;

  void add_observer(AxiObserver *observer) { observers_.push_back(observer); }
  // the test's policy, unless the command line gave one
  ReturnPolicy policy() const;

  // inputs for the coming clock edge
  void drive(std::array<ReadPortIn, kReadPorts> &read, WritePortIn &write, bool in_reset);
  // outputs seen before the edge; commits the handshakes of the edge
  void sample(const std::array<ReadPortOut, kReadPorts> &read, const WritePortOut &write,
              bool in_reset, uint64_t cycle);
  // memory system reset: every transfer in flight is dropped
  void reset();

  // read bursts that overlap [lo, hi) and whose first beat is not yet due take a fresh latency
  // from now, for a test that has held them with a latency rule and removed the rule
  void release_reads(uint64_t lo, uint64_t hi);

  uint8_t read_resp(uint64_t lo, uint64_t hi, bool write) const;
  bool any_error(uint64_t addr, size_t len, bool write) const;

  int outstanding(int port) const { return static_cast<int>(ports_[port].bursts.size()); }
  // cycles since the oldest arvalid that still waits for arready rose, 0 when none waits
  uint64_t read_address_wait() const;
  size_t writes_in_flight() const { return write_.bursts.size() + write_.responses.size(); }
  bool idle() const;
  const PortStats &stats(int port) const { return ports_[port].stats; }
  // adds the cycle just sampled to the account, with the fetch state of each port (-1: none)
  void account(const std::array<int, kReadPorts> &states);
  uint64_t write_beats() const { return write_.beats; }
  void clear_stats();

  // channel rules checked in every test
  struct WriteWaits {
    uint64_t bursts = 0;
    uint64_t longest = 0;
    uint64_t longest_addr = 0;
    uint64_t longest_cycle = 0;
    int longest_len = 0;
    uint64_t bready_low_cycles = 0;
    uint64_t bready_held_cycles = 0;   // bvalid high and bready low
  };
  const WriteWaits &write_waits() const { return waits_; }
  uint64_t rready_low_cycles(int port) const { return ports_[port].rready_low_cycles; }

 private:
  struct Presented {
    bool valid = false;
    size_t index = 0;
    uint8_t id = 0;
    int beat = 0;
    uint8_t resp = 0;
    bool last = false;
  };

  struct ReadPort {
    Rng rng;
    std::vector<ReadBurst> bursts;
    Presented presented;
    uint8_t current_id = 0xFF;
    bool arready = false;
    bool ar_waiting = false;
    uint64_t ar_valid_since = 0;
    bool withheld = false;
    RUse use = kUseIdle;
    bool rready_low = false;
    uint64_t rready_low_cycles = 0;
    PortStats stats;
  };

  struct PendingBeat {
    uint8_t data[kBeatBytes];
    uint64_t strobe;
    bool last;
  };

  struct Response {
    WriteBurst burst;
    uint64_t ready_cycle;
  };

  struct WritePort {
    Rng rng;
    std::deque<WriteBurst> bursts;      // AW accepted, W beats still due
    std::deque<PendingBeat> early;      // W beats ahead of their AW
    std::deque<Response> responses;     // per arrival, answered per ID in order
    bool presented = false;
    size_t presented_index = 0;
    bool awready = false;
    bool wready = false;
    uint64_t beats = 0;
    uint64_t w_stalls = 0;
    bool bready_held = false;
  };

  int draw_latency(Rng &rng, uint64_t lo, uint64_t hi, bool write) const;
  size_t choose_burst(ReadPort &port, const std::vector<size_t> &eligible) const;
  void accept_read(int port, const ReadPortOut &out, uint64_t cycle);
  void accept_write_address(const WritePortOut &out, uint64_t cycle);
  void accept_write_beat(const uint8_t *data, uint64_t strobe, bool last, uint64_t cycle);
  void apply_beat(WriteBurst &burst, const uint8_t *data, uint64_t strobe, bool last,
                  uint64_t cycle);
  void check_ready(const std::array<ReadPortOut, kReadPorts> &read, const WritePortOut &write);
  void check_write_wait(uint64_t cycle);

  Memory &memory_;
  Rng data_rng_;
  uint64_t cycle_ = 0;
  uint64_t serial_ = 0;
  std::array<ReadPort, kReadPorts> ports_;
  WritePort write_;
  std::vector<AxiObserver *> observers_;
  uint64_t cycles_out_of_reset_ = 0;
  WriteWaits waits_;
  bool forced_policy_ = false;
  ReturnPolicy forced_ = ReturnPolicy::kInterleaved;
};

}  // namespace tb
