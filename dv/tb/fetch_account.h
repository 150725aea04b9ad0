#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <vector>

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

  // The merge head's credit wait of the cycle last taken, reported once per cycle beside
  // the port states, so that credit cycles can be split into query and drain credit.
  enum Credit { kCreditNone = 0, kCreditQuery = 1, kCreditDrain = 2, kCredits };
  void report_credit(int kind);
  int taken_credit() const { return taken_credit_; }

  // append slots, reported by the bound append monitor
  enum AppendEvent { kAppendTake = 0, kAppendReady = 1, kAppendAsk = 2, kAppendFree = 3 };
  void append_cycle(int occupied, int held);
  void append_event(int kind, int job, int value);
  void print_append() const;

  // partitions taken by the walker, by the block table of their job
  void walk_release(uint64_t table);

  // walker read-ahead, and the hub's burst IDs and response regions, reported by the bound
  // walker monitor
  enum WalkEvent { kWalkGrant = 0, kWalkFirstRecord = 1, kWalkScale = 2 };
  void walk_cycle(int pend_full, int ids_busy, int regions_busy, int regions_answered, int ports_out_of_regions,
                  int scale_no_slot);
  void walk_event(int kind, int value);
  void print_walk() const;
  uint64_t released(uint64_t table) const {
    const auto found = releases_.find(table);
    return found == releases_.end() ? 0 : found->second;
  }

  // Q loading and drain, reported by the bound query monitor. Each event comes once per
  // partition and in partition order.
  enum QueryEvent {
    kQueryIntake = 0,
    kQueryRequestFirst = 1,
    kQueryRequestLast = 2,
    kQueryStaged = 3,
    kQueryCopy = 4,
    kQueryCommit = 5,
    kQueryTake = 6,
    kDrainTake = 7,
    kDrainFree = 8,
    kQueryEvents
  };
  enum CopyState { kCopyIdle = 0, kCopyReads = 1, kCopyShadow = 2, kCopyBusy = 3, kCopyStates };
  void query_cycle(int copy, int inflight);
  void query_event(int kind);
  void query_burst(int port);
  void clear_query();
  void print_query() const;

  // slots freed, and of those the ones freed before their job's job_end
  uint64_t append_freed() const { return freed_; }
  uint64_t append_freed_before_end() const { return freed_before_end_; }

 private:
  static constexpr int kSlots = 6;  // BYPASS_JOBS of the design
  static constexpr int kJobs = 64;

  struct AppendJob {
    bool live = false;
    uint64_t take = 0;
    uint64_t ready = 0;
    uint64_t ask = 0;
    uint32_t len = 0;
  };

  std::array<int, kReadPorts> states_;
  uint64_t query_cycles_ = 0;
  std::array<uint64_t, kCopyStates> copy_{};
  uint64_t inflight_sum_ = 0;
  uint64_t inflight_cycles_ = 0;
  int inflight_max_ = 0;
  std::array<uint64_t, kReadPorts> query_bursts_{};
  std::array<std::vector<uint64_t>, kQueryEvents> query_events_;
  int credit_ = kCreditNone;
  int taken_credit_ = kCreditNone;
  uint64_t append_cycles_ = 0;
  std::array<uint64_t, kSlots + 1> occupancy_{};
  uint64_t held_ = 0;
  std::array<AppendJob, kJobs> jobs_{};
  uint64_t freed_ = 0;
  uint64_t freed_before_end_ = 0;
  uint64_t lifetime_sum_ = 0;
  uint64_t len_sum_ = 0;
  uint64_t ready_jobs_ = 0;
  uint64_t ready_sum_ = 0;
  uint64_t asked_jobs_ = 0;
  uint64_t ask_sum_ = 0;
  uint64_t waited_jobs_ = 0;
  uint64_t wait_sum_ = 0;
  std::map<uint64_t, uint64_t> releases_;
  static constexpr int kMetaIds = 16;
  static constexpr int kMetaRegions = 32;
  uint64_t walk_cycles_ = 0;
  uint64_t pend_full_ = 0;
  uint64_t ids_full_ = 0;
  uint64_t ids_busy_sum_ = 0;
  uint64_t regions_full_ = 0;
  uint64_t regions_busy_sum_ = 0;
  uint64_t answered_sum_ = 0;
  uint64_t short_ports_sum_ = 0;
  uint64_t scale_no_slot_ = 0;
  std::array<uint64_t, 3> grant_first_{};   // first entry with its pair, waiting for it, not translated
  uint64_t first_records_ = 0;
  uint64_t first_record_sum_ = 0;
  uint64_t scale_reads_ = 0;
  uint64_t scale_sum_ = 0;
};

}  // namespace tb

extern "C" void bza_fetch_account(int port, int state);
extern "C" void bza_fetch_credit(int kind);
extern "C" void bza_query_cycle(int copy, int inflight);
extern "C" void bza_query_event(int kind);
extern "C" void bza_query_burst(int port);
extern "C" void bza_append_cycle(int occupied, int held);
extern "C" void bza_append_event(int kind, int job, int value);
extern "C" void bza_walk_release(long long table);
extern "C" void bza_walk_cycle(int pend_full, int ids_busy, int regions_busy, int regions_answered,
                               int ports_out_of_regions, int scale_no_slot);
extern "C" void bza_walk_event(int kind, int value);
