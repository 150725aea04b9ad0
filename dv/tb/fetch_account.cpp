#include "fetch_account.h"

#include <algorithm>
#include <cstdio>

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
  print_append();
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

void FetchReports::report_credit(int kind) {
  if (kind < 0 || kind >= kCredits) {
    TB_ERROR("fetch monitor reported credit wait %d, not one from 0 to %d", kind, kCredits - 1);
    return;
  }
  credit_ = kind;
}

std::array<int, kReadPorts> FetchReports::take() {
  const std::array<int, kReadPorts> states = states_;
  states_.fill(-1);
  taken_credit_ = credit_;
  credit_ = kCreditNone;
  return states;
}

void FetchReports::query_cycle(int copy, int inflight) {
  if (copy < 0 || copy >= kCopyStates) {
    TB_ERROR("query monitor reported copy state %d", copy);
    return;
  }
  query_cycles_++;
  copy_[copy]++;
  if (inflight > 0) {
    inflight_cycles_++;
    inflight_sum_ += static_cast<uint64_t>(inflight);
    inflight_max_ = std::max(inflight_max_, inflight);
  }
}

// The cycle is counted by query_cycle, which the monitor calls before its events.
void FetchReports::query_event(int kind) {
  if (kind < 0 || kind >= kQueryEvents) {
    TB_ERROR("query monitor reported event %d", kind);
    return;
  }
  query_events_[kind].push_back(query_cycles_);
}

void FetchReports::query_burst(int port) {
  if (port < 0 || port >= kReadPorts) {
    TB_ERROR("query monitor reported a Q burst on port %d", port);
    return;
  }
  query_bursts_[port]++;
}

void FetchReports::clear_query() {
  query_cycles_ = 0;
  copy_.fill(0);
  inflight_sum_ = 0;
  inflight_cycles_ = 0;
  inflight_max_ = 0;
  query_bursts_.fill(0);
  for (auto &events : query_events_) events.clear();
}

// The account is cleared while no partition is under way, so the n-th event of every kind
// belongs to the same partition.
void FetchReports::print_query() const {
  static const char *const kSteps[kQueryEvents - 1] = {
      "intake to first Q request", "first to last Q request", "last Q request to all Q beats in",
      "all Q beats in to copy start", "copy start to commit", "commit to first token",
      "first to final token", "final token to drain free"};
  printf("  query and drain steps, mean cycles over %zu partitions:\n", query_events_[kQueryIntake].size());
  for (int step = 0; step + 1 < kQueryEvents; step++) {
    const auto &from = query_events_[step];
    const auto &to = query_events_[step + 1];
    int64_t sum = 0;
    size_t count = 0;
    for (size_t i = 0; i < from.size() && i < to.size(); i++) {
      sum += static_cast<int64_t>(to[i]) - static_cast<int64_t>(from[i]);
      count++;
    }
    printf("    %-34s %8.1f (%zu)\n", kSteps[step], count ? static_cast<double>(sum) / count : 0.0, count);
  }
  const double cycles = static_cast<double>(std::max<uint64_t>(query_cycles_, 1));
  printf("  Q copy stage, share of %llu cycles: idle %.1f%%, waiting for Q reads %.1f%%, waiting for the shadow set %.1f%%, "
         "copying %.1f%%\n",
         static_cast<unsigned long long>(query_cycles_), 100.0 * static_cast<double>(copy_[kCopyIdle]) / cycles,
         100.0 * static_cast<double>(copy_[kCopyReads]) / cycles, 100.0 * static_cast<double>(copy_[kCopyShadow]) / cycles,
         100.0 * static_cast<double>(copy_[kCopyBusy]) / cycles);
  printf("  Q bursts in flight: %.2f mean over the %llu cycles with any, %d at most; bursts by port:",
         inflight_cycles_ ? static_cast<double>(inflight_sum_) / static_cast<double>(inflight_cycles_) : 0.0,
         static_cast<unsigned long long>(inflight_cycles_), inflight_max_);
  for (int p = 0; p < kReadPorts; p++) printf(" rd%d %llu", p, static_cast<unsigned long long>(query_bursts_[p]));
  printf("\n");
}

void FetchReports::append_cycle(int occupied, int held) {
  if (occupied < 0 || occupied > kSlots) {
    TB_ERROR("append monitor reported %d slots taken, more than %d", occupied, kSlots);
    return;
  }
  append_cycles_++;
  occupancy_[occupied]++;
  if (held) held_++;
}

// The cycle is counted by append_cycle, which the monitor calls before its events.
void FetchReports::append_event(int kind, int job, int value) {
  if (job < 0 || job >= kJobs) {
    TB_ERROR("append monitor reported job %d", job);
    return;
  }
  const uint64_t now = append_cycles_;
  AppendJob &entry = jobs_[job];
  switch (kind) {
    case kAppendTake:
      entry = AppendJob{};
      entry.live = true;
      entry.take = now;
      entry.len = static_cast<uint32_t>(value);
      break;
    case kAppendReady:
      if (entry.live && !entry.ready) entry.ready = now;
      break;
    case kAppendAsk:
      if (entry.live && !entry.ask) entry.ask = now;
      break;
    case kAppendFree:
      if (!entry.live) {
        TB_ERROR("append slot of job %d freed without a take", job);
        return;
      }
      freed_++;
      if (!value) freed_before_end_++;
      lifetime_sum_ += now - entry.take;
      len_sum_ += entry.len;
      if (entry.ready) {
        ready_jobs_++;
        ready_sum_ += entry.ready - entry.take;
      }
      if (entry.ask) {
        asked_jobs_++;
        ask_sum_ += entry.ask - entry.take;
        if (entry.ready > entry.ask) {
          waited_jobs_++;
          wait_sum_ += entry.ready - entry.ask;
        }
      }
      entry.live = false;
      break;
    default:
      TB_ERROR("append monitor reported event %d", kind);
  }
}

void FetchReports::walk_release(uint64_t table) { releases_[table]++; }

void FetchReports::walk_cycle(int pend_full, int ids_busy, int regions_busy, int regions_answered,
                              int ports_out_of_regions, int scale_no_slot) {
  if (ids_busy < 0 || ids_busy > kMetaIds || regions_busy < 0 || regions_busy > kMetaRegions ||
      regions_answered < 0 || regions_answered > regions_busy || ports_out_of_regions < 0 ||
      ports_out_of_regions > kReadPorts) {
    TB_ERROR("walker monitor reported %d metadata IDs and %d regions busy, %d regions answered, %d ports out of regions",
             ids_busy, regions_busy, regions_answered, ports_out_of_regions);
    return;
  }
  walk_cycles_++;
  if (pend_full) pend_full_++;
  if (ids_busy == kMetaIds) ids_full_++;
  ids_busy_sum_ += static_cast<uint64_t>(ids_busy);
  if (regions_busy == kMetaRegions) regions_full_++;
  regions_busy_sum_ += static_cast<uint64_t>(regions_busy);
  answered_sum_ += static_cast<uint64_t>(regions_answered);
  short_ports_sum_ += static_cast<uint64_t>(ports_out_of_regions);
  if (scale_no_slot) scale_no_slot_++;
}

void FetchReports::walk_event(int kind, int value) {
  switch (kind) {
    case kWalkGrant:
      if (value < 0 || value > 2) {
        TB_ERROR("walker monitor reported first-entry state %d at a grant", value);
        return;
      }
      grant_first_[value]++;
      break;
    case kWalkFirstRecord:
      first_records_++;
      first_record_sum_ += static_cast<uint64_t>(value);
      break;
    case kWalkScale:
      scale_reads_++;
      scale_sum_ += static_cast<uint64_t>(value);
      break;
    default:
      TB_ERROR("walker monitor reported event %d", kind);
  }
}

void FetchReports::print_walk() const {
  auto mean = [](uint64_t sum, uint64_t count) { return count ? static_cast<double>(sum) / count : 0.0; };
  const double cycles = static_cast<double>(std::max<uint64_t>(walk_cycles_, 1));
  printf("  walker: %llu grants, first entry with its scale pair %llu, waiting for it %llu, not yet translated %llu; "
         "first record %.1f cycles after the grant; scale read answered %.1f cycles after its request; "
         "pending buffer full %.1f%% of cycles\n",
         static_cast<unsigned long long>(grant_first_[0] + grant_first_[1] + grant_first_[2]),
         static_cast<unsigned long long>(grant_first_[0]), static_cast<unsigned long long>(grant_first_[1]),
         static_cast<unsigned long long>(grant_first_[2]), mean(first_record_sum_, first_records_),
         mean(scale_sum_, scale_reads_), 100.0 * static_cast<double>(pend_full_) / cycles);
  printf("  metadata IDs: all %d busy %.1f%% of cycles, %.2f busy on average; response regions: all %d busy %.1f%% of "
         "cycles, %.2f busy and %.2f holding answered data on average; a port is out of regions with an ID free "
         "%.2f%% of port cycles; a scale read waits for a port %.1f%% of cycles\n",
         kMetaIds, 100.0 * static_cast<double>(ids_full_) / cycles, static_cast<double>(ids_busy_sum_) / cycles,
         kMetaRegions, 100.0 * static_cast<double>(regions_full_) / cycles,
         static_cast<double>(regions_busy_sum_) / cycles, static_cast<double>(answered_sum_) / cycles,
         100.0 * static_cast<double>(short_ports_sum_) / (cycles * kReadPorts),
         100.0 * static_cast<double>(scale_no_slot_) / cycles);
}

void FetchReports::print_append() const {
  if (!freed_) return;
  auto mean = [](uint64_t sum, uint64_t count) { return count ? static_cast<double>(sum) / count : 0.0; };
  const double cycles = static_cast<double>(std::max<uint64_t>(append_cycles_, 1));
  const double lifetime = mean(lifetime_sum_, freed_);
  printf("  append slots: %llu jobs freed (%llu before their job ended), slot held %.1f cycles from take to free, %.1f tokens per job, "
         "bound %d x tokens / lifetime = %.3f tokens per cycle\n",
         static_cast<unsigned long long>(freed_), static_cast<unsigned long long>(freed_before_end_), lifetime,
         mean(len_sum_, freed_), kSlots,
         lifetime > 0 ? kSlots * mean(len_sum_, freed_) / lifetime : 0.0);
  printf("  append slots taken, share of %llu cycles:", static_cast<unsigned long long>(append_cycles_));
  for (int n = 0; n <= kSlots; n++) printf(" %d: %.1f%%", n, 100.0 * static_cast<double>(occupancy_[n]) / cycles);
  printf("\n  scheduler holding a first partition for a free slot: %llu cycles (%.1f%%)\n",
         static_cast<unsigned long long>(held_), 100.0 * static_cast<double>(held_) / cycles);
  printf("  first appended token: ready %.1f cycles after the take (%llu jobs), first asked by the merge %.1f "
         "cycles after it (%llu jobs); the merge waited in %llu jobs, %.1f cycles on average\n",
         mean(ready_sum_, ready_jobs_), static_cast<unsigned long long>(ready_jobs_), mean(ask_sum_, asked_jobs_),
         static_cast<unsigned long long>(asked_jobs_), static_cast<unsigned long long>(waited_jobs_),
         mean(wait_sum_, waited_jobs_));
}

}  // namespace tb

extern "C" void bza_append_cycle(int occupied, int held) {
  if (tb::current) tb::current->append_cycle(occupied, held);
}

extern "C" void bza_append_event(int kind, int job, int value) {
  if (tb::current) tb::current->append_event(kind, job, value);
}

extern "C" void bza_walk_release(long long table) {
  if (tb::current) tb::current->walk_release(static_cast<uint64_t>(table));
}

extern "C" void bza_walk_cycle(int pend_full, int ids_busy, int regions_busy, int regions_answered,
                               int ports_out_of_regions, int scale_no_slot) {
  if (tb::current)
    tb::current->walk_cycle(pend_full, ids_busy, regions_busy, regions_answered, ports_out_of_regions, scale_no_slot);
}

extern "C" void bza_walk_event(int kind, int value) {
  if (tb::current) tb::current->walk_event(kind, value);
}

extern "C" void bza_fetch_account(int port, int state) {
  if (tb::current) tb::current->report(port, state);
}

extern "C" void bza_query_cycle(int copy, int inflight) {
  if (tb::current) tb::current->query_cycle(copy, inflight);
}

extern "C" void bza_query_event(int kind) {
  if (tb::current) tb::current->query_event(kind);
}

extern "C" void bza_query_burst(int port) {
  if (tb::current) tb::current->query_burst(port);
}

extern "C" void bza_fetch_credit(int kind) {
  if (tb::current) tb::current->report_credit(kind);
}
