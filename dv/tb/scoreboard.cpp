#include "scoreboard.h"

#include <algorithm>
#include <cinttypes>
#include <string>

#include "reference.h"
#include "report.h"

namespace tb {

namespace {

constexpr uint8_t kWidResult = 0;
constexpr uint8_t kWidCompletion = 1;
constexpr uint8_t kWidAppend = 2;
// the mark of younger jobs takes effect at most this many cycles after the failing handshake
constexpr uint64_t kMarkBound = 16;

std::vector<std::pair<uint64_t, uint64_t>> strobe_runs(uint64_t addr, uint64_t strobe) {
  std::vector<std::pair<uint64_t, uint64_t>> runs;
  int i = 0;
  while (i < 64) {
    if (!((strobe >> i) & 1)) {
      i++;
      continue;
    }
    int j = i;
    while (j < 64 && ((strobe >> j) & 1)) j++;
    runs.emplace_back(addr + i, addr + j);
    i = j;
  }
  return runs;
}

bool source_not_finite(const Memory &memory, uint64_t lo, uint64_t hi) {
  for (uint64_t addr = lo; addr + 2 <= hi; addr += 2) {
    uint8_t bytes[2];
    memory.read(addr, bytes, 2);
    const unsigned exponent = ((bytes[1] & 0x7F) << 1) | (bytes[0] >> 7);
    if (exponent == 0xFF) return true;
  }
  return false;
}

std::string status_list(const std::vector<uint8_t> &statuses) {
  std::string text;
  for (auto status : statuses) {
    if (!text.empty()) text += " or ";
    text += status_name(status);
  }
  return text;
}

}  // namespace

Scoreboard::Scoreboard(Memory &memory, Memory &reference, AxiMemory &axi, const uint64_t &cycle)
    : mem_(memory), ref_(reference), axi_(axi), cycle_(cycle) {}

void Scoreboard::set_rings(uint64_t desc_base, int desc_log2, uint64_t cpl_base, int cpl_log2) {
  for (auto it = regions_.begin(); it != regions_.end();)
    it = it->second.kind == Kind::Completion ? regions_.erase(it) : std::next(it);
  desc_base_ = desc_base;
  desc_entries_ = 1u << desc_log2;
  cpl_base_ = cpl_base;
  cpl_log2_ = cpl_log2;
  add_region(cpl_base, cpl_base + (uint64_t{16} << cpl_log2), nullptr, Kind::Completion);
}

void Scoreboard::ring_reset() {
  desc_announced_ = 0;
  desc_fetched_ = 0;
  desc_read_ahead_.clear();
  cpl_prod_ = 0;
  cpl_cons_ = 0;
  record_writes_ = 0;
}

void Scoreboard::reset() {
  ring_reset();
  bursts_.clear();
  sequences_ = bza_model::SequenceState{};
  for (auto &[index, job] : active_) {
    job->discarded = true;
    retired_.push_back(std::move(job));
  }
  active_.clear();
  append_jobs_.clear();
  failed_appends_.clear();
  marked_.clear();
  seq_mark_.fill(0);
  for (auto it = regions_.begin(); it != regions_.end();)
    it = (it->second.job && it->second.job->discarded) ? regions_.erase(it) : std::next(it);
  burst_appends_.clear();
  released_.clear();
  for (auto it = append_lines_.begin(); it != append_lines_.end();) {
    auto &writers = it->second.writers;
    writers.erase(std::remove_if(writers.begin(), writers.end(), [](const AppendWriter &w) { return w.job->discarded; }),
                  writers.end());
    it = writers.empty() ? append_lines_.erase(it) : std::next(it);
  }
}

void Scoreboard::add_append_line(uint64_t lo, uint64_t hi, Job &job) {
  auto &line = append_lines_[lo];
  line.end = hi;
  line.writers.push_back(AppendWriter{&job, WriteState::Due});
  job.append_keys.push_back(lo);
  job.append_ranges.emplace_back(lo, hi);
}

void Scoreboard::drop_append_writer(Job &job) {
  // a read that rose before the release may arrive later, so the history reaches back to the
  // oldest arvalid still waiting
  const uint64_t horizon = cycle_ - std::min(cycle_, axi_.read_address_wait() + 2);
  released_.erase(std::remove_if(released_.begin(), released_.end(),
                                 [&](const ReleasedRange &range) { return range.released < horizon; }),
                  released_.end());
  for (uint64_t key : job.append_keys) {
    const auto found = append_lines_.find(key);
    if (found == append_lines_.end()) continue;
    auto &writers = found->second.writers;
    for (const auto &writer : writers) {
      if (writer.job != &job) continue;
      const uint64_t released = writer.state == WriteState::Done ? writer.answered : cycle_;
      released_.push_back(ReleasedRange{key, found->second.end, &job, released});
    }
    writers.erase(std::remove_if(writers.begin(), writers.end(), [&](const AppendWriter &w) { return w.job == &job; }),
                  writers.end());
    if (writers.empty()) append_lines_.erase(found);
  }
  job.append_keys.clear();
}

// The oldest writer that has not yet written a line owns the next write to it.
// Every older writer must have its response by then.
Job *Scoreboard::claim_append_write(uint64_t lo, uint64_t hi, uint64_t burst_serial) {
  Job *owner = nullptr;
  uint64_t covered = 0;
  for (auto it = append_lines_.lower_bound(lo >= 64 ? lo - 64 : 0); it != append_lines_.end() && it->first < hi; ++it) {
    if (it->second.end <= lo) continue;
    covered += std::min(it->second.end, hi) - std::max(it->first, lo);
    AppendWriter *claimed = nullptr;
    for (auto &writer : it->second.writers) {
      if (writer.state == WriteState::Due && !writer.job->done) {
        claimed = &writer;
        break;
      }
    }
    if (!claimed) {
      TB_ERROR("append write to 0x%" PRIx64 " with every append of the line already written", it->first);
      continue;
    }
    for (const auto &writer : it->second.writers) {
      if (&writer == claimed) break;
      if (writer.state == WriteState::Issued)
        TB_ERROR("job %u writes 0x%" PRIx64 " before the older append of job %u to it is acknowledged",
                 claimed->job->index, it->first, writer.job->index);
    }
    claimed->state = WriteState::Issued;
    if (claimed->job->times.write == 0) claimed->job->times.write = cycle_;
    burst_appends_[burst_serial].emplace_back(it->first, claimed->job);
    if (owner && owner != claimed->job)
      TB_ERROR("one write beat at 0x%" PRIx64 " covers appended lines of jobs %u and %u", lo, owner->index,
               claimed->job->index);
    owner = claimed->job;
  }
  return covered == hi - lo ? owner : nullptr;
}

// a younger append of the sequence has written over this byte of the job's own append
bool Scoreboard::rewritten_later(const Job &job, uint64_t addr) const {
  auto it = append_lines_.upper_bound(addr);
  if (it == append_lines_.begin()) return false;
  --it;
  if (addr >= it->second.end) return false;
  bool after = false;
  for (const auto &writer : it->second.writers) {
    if (after && writer.state != WriteState::Due) return true;
    if (writer.job == &job) after = true;
  }
  return false;
}

const Job *Scoreboard::find(uint16_t index) const {
  const auto found = active_.find(index);
  if (found != active_.end()) return found->second.get();
  for (auto it = order_.rbegin(); it != order_.rend(); ++it)
    if ((*it)->index == index) return *it;
  return nullptr;
}

void Scoreboard::allow_status(uint16_t index, uint8_t status) {
  const auto found = active_.find(index);
  if (found == active_.end()) TB_FATAL("testbench: job %u is not pending", index);
  Job &job = *found->second;
  auto &allowed = job.expect.status;
  if (allowed.empty() && job.model_ran) allowed.push_back(job.model.status);
  if (std::find(allowed.begin(), allowed.end(), status) == allowed.end()) allowed.push_back(status);
}

void Scoreboard::add_region(uint64_t lo, uint64_t hi, Job *job, Kind kind) {
  // buffers of jobs that have ended may be handed to new jobs
  auto it = regions_.upper_bound(lo);
  if (it != regions_.begin()) --it;
  while (it != regions_.end() && it->first < hi) {
    if (it->second.end <= lo) {
      ++it;
      continue;
    }
    const Job *owner = it->second.job;
    if (!owner || !owner->done)
      TB_FATAL("testbench: buffer [0x%" PRIx64 ", 0x%" PRIx64 ") overlaps a buffer in use", lo, hi);
    it = regions_.erase(it);
  }
  regions_[lo] = Region{hi, job, kind};
}

const Scoreboard::Region *Scoreboard::region_at(uint64_t addr, uint64_t *start) const {
  auto it = regions_.upper_bound(addr);
  if (it == regions_.begin()) return nullptr;
  --it;
  if (addr >= it->second.end) return nullptr;
  *start = it->first;
  return &it->second;
}

Job &Scoreboard::register_job(uint16_t index, const Descriptor &desc, const Config &cfg,
                              const Expect &expect) {
  if (active_.count(index))
    TB_FATAL("testbench: descriptor index %u reused while its job is pending", index);
  auto owned = std::make_unique<Job>();
  Job &job = *owned;
  job.index = index;
  job.serial = next_serial_++;
  job.desc = desc;
  job.cfg = cfg;
  job.expect = expect;
  job.submit_cycle = cycle_;
  desc.encode(job.desc_bytes);
  job.valid = descriptor_valid(desc, cfg);

  if (job.valid) {
    const uint32_t len = desc.len;
    const int n = desc.n();
    const uint32_t rows = 8 * n;
    const uint32_t blocks = (len + kPageTokens - 1) / kPageTokens;
    job.entries.resize(blocks);
    for (uint32_t b = 0; b < blocks; b++) job.entries[b] = ref_.read32(desc.table_ptr + 4 * b);

    add_region(desc.out_ptr, desc.out_ptr + kQueryRowBytes * rows, &job, Kind::Output);
    add_region(desc.out_ptr + kLseOffset, desc.out_ptr + kLseOffset + 4 * rows, &job, Kind::Output);
    const uint32_t parts = partition_count(len, cfg.part_len);
    if (parts > 1) add_region(desc.scratch_ptr, desc.scratch_ptr + scratch_bytes(n, parts), &job, Kind::Scratch);

    const uint32_t read_len = desc.append() ? len - n : len;
    if (desc.append()) {
      for (int t = 0; t < n; t++) {
        const uint32_t pos = len - n + t;
        const uint32_t entry = job.entries[pos / kPageTokens];
        if (!table_entry_valid(entry, cfg)) continue;
        const uint64_t k_page = entry + 2 * desc.kv_head;
        for (uint64_t page : {k_page, k_page + 1}) {
          const uint64_t line = page_addr(cfg, page) + kTokenBytes * (pos % kPageTokens);
          add_append_line(line, line + 64, job);
          add_append_line(line + 64, line + kTokenBytes, job);
        }
        if (pos % kPageTokens == 0) {
          const uint64_t pair = cfg.scale_base + 4 * k_page;
          add_append_line(pair, pair + 8, job);
        }
      }
    }

    for (uint32_t b = 0; b * kPageTokens < read_len; b++) {
      const uint32_t entry = job.entries[b];
      if (!table_entry_valid(entry, cfg)) continue;
      const int count = static_cast<int>(std::min(read_len - b * kPageTokens, kPageTokens));
      const uint64_t k_page = entry + 2 * desc.kv_head;
      for (uint64_t page : {k_page, k_page + 1}) {
        const uint64_t addr = page_addr(cfg, page);
        job.segments.push_back(Job::Segment{addr, 0, 2 * count});
        auto &counts = lines_[addr].expected;
        for (int l = 0; l < 2 * count; l++) counts[l]++;
      }
    }
  }

  run_model(job);
  if (job.valid && desc.append()) append_jobs_.push_back(&job);
  if (job.valid && !expect.unread && seq_mark_[desc.seq] != 0 && sequences_.append_failed[desc.seq]) {
    job.marked = std::max(seq_mark_[desc.seq], cycle_);
    job.marked_by = seq_mark_by_[desc.seq];
    marked_.push_back(&job);
  }
  active_[index] = std::move(owned);
  return job;
}

void Scoreboard::run_model(Job &job) {
  const bza_model::ReadFn read = [this](uint64_t addr, uint8_t *dst, size_t len) {
    ref_.read(addr, dst, len);
  };
  const bza_model::ErrorFn error = [this](uint64_t addr, size_t len, bool is_write) {
    return axi_.any_error(addr, len, is_write);
  };
  try {
    job.model = bza_model::run_job(read, error, job.cfg, job.desc_bytes, job.index, sequences_);
    job.model_ran = true;
  } catch (const std::exception &failure) {
    TB_ERROR("reference model failed on job %u: %s", job.index, failure.what());
    return;
  }
  const uint64_t pool_end = job.cfg.pool_base + uint64_t{kPageBytes} * job.cfg.pool_pages;
  const uint64_t scale_end = job.cfg.scale_base + 4 * uint64_t{job.cfg.pool_pages};
  for (const auto &write : job.model.writes) {
    const bool append_data = (write.addr >= job.cfg.pool_base && write.addr < pool_end) ||
                             (write.addr >= job.cfg.scale_base && write.addr < scale_end);
    if (append_data) {
      bza_model::Write before{write.addr, std::vector<uint8_t>(write.data.size())};
      ref_.read(write.addr, before.data.data(), before.data.size());
      job.append_undo.push_back(std::move(before));
    }
    ref_.write(write.addr, write.data.data(), write.data.size());
  }
}

// Q, source and appended table lines of the pending append jobs; beat -1 is the address handshake
void Scoreboard::track_append_reads(const ReadBurst &burst, int beat, uint8_t resp) {
  const uint64_t lo = beat < 0 ? burst.addr : burst.beat_addr(beat);
  const uint64_t hi = beat < 0 ? burst.end() : lo + burst.beat_bytes();
  const bool error = resp == kRespSlverr || resp == kRespDecerr;
  for (Job *job : append_jobs_) {
    if (job->times.descriptor == 0) continue;
    const Descriptor &desc = job->desc;
    const uint32_t first = desc.len - desc.n();
    const uint64_t query_end = desc.query_ptr + uint64_t{kQueryRowBytes} * 8 * desc.n();
    const uint64_t source_end = desc.source_ptr + uint64_t{kSourceTokenBytes} * desc.n();
    const uint64_t table_lo = desc.table_ptr + 64 * uint64_t{first / 256};
    const uint64_t table_hi = desc.table_ptr + 64 * uint64_t{(desc.len - 1) / 256 + 1};
    const uint64_t table_end = desc.table_ptr + 4 * uint64_t{(desc.len + kPageTokens - 1) / kPageTokens};
    const bool query = lo < query_end && hi > desc.query_ptr;
    const bool source = lo < source_end && hi > desc.source_ptr;
    const bool appended_table = lo < table_hi && hi > table_lo;
    const bool table = lo < table_end && hi > desc.table_ptr;
    Job::AppendTimes &times = job->times;
    if (beat < 0) {
      if (query && times.query_issue == 0) times.query_issue = cycle_;
      if (source && times.source_issue == 0) times.source_issue = cycle_;
      if (appended_table && times.table_issue == 0) times.table_issue = cycle_;
      continue;
    }
    if (source) times.source_beat = cycle_;
    if (source && job->append_failed == 0) {
      if (error)
        append_failure(*job, cycle_, cycle_ + kMarkBound, "source read error", lo);
      else if (source_not_finite(mem_, lo, hi))
        append_failure(*job, cycle_, cycle_ + kMarkBound, "source value not finite", lo);
    }
    if (appended_table && times.table_beat == 0 && beat == burst.len) times.table_beat = cycle_;
    if (error && (query || source || table) && times.error == 0) {
      times.error = cycle_;
      times.error_addr = lo;
    }
  }
}

void Scoreboard::doorbell(uint16_t prod) {
  const uint16_t queued = static_cast<uint16_t>(prod - desc_fetched_);
  if (queued > desc_entries_) return;
  desc_announced_ = prod;
  if (first_doorbell_cycle == 0) first_doorbell_cycle = cycle_;
}

void Scoreboard::on_read_address(const ReadBurst &burst) {
  if (keep_read_log) reads.push_back(ReadLog{cycle_, burst.port, burst.id, burst.addr, burst.end()});
  if (burst.id >= 8 && !append_jobs_.empty()) track_append_reads(burst, -1, 0);

  bool shared = false;
  for (const auto &[lo, hi] : shared_reads)
    if (burst.addr < hi && burst.end() > lo) shared = true;
  if (!shared) check_pending_appends(burst);
  if (!shared && !failed_appends_.empty()) check_failed_ranges(burst);
  if (!marked_.empty()) check_marked_read(burst);

  const uint64_t desc_end = desc_base_ + uint64_t{64} * desc_entries_;
  if (burst.addr < desc_end && burst.end() > desc_base_) {
    for (uint64_t addr = burst.addr; addr < burst.end(); addr += 64) {
      // reads of announced descriptors may be issued in any order, each exactly once
      const uint32_t slot = static_cast<uint32_t>((addr - desc_base_) / 64);
      const uint32_t ahead = (slot + desc_entries_ - desc_fetched_ % desc_entries_) % desc_entries_;
      const uint16_t index = static_cast<uint16_t>(desc_fetched_ + ahead);
      const uint16_t window = static_cast<uint16_t>(desc_announced_ - desc_fetched_);
      if (ahead >= window) {
        TB_ERROR("descriptor slot %u read with no descriptor announced for it (DESC_PROD %u)", slot,
                 desc_announced_);
      } else if (!desc_read_ahead_.insert(index).second) {
        TB_ERROR("descriptor %u read twice", index);
      } else if (const auto found = active_.find(index); found != active_.end()) {
        found->second->times.descriptor = cycle_;
      }
      while (desc_read_ahead_.erase(desc_fetched_) != 0) desc_fetched_++;
    }
  }

  const uint64_t pool_end = pool_.pool_base + uint64_t{kPageBytes} * pool_.pool_pages;
  const bool in_pool = burst.addr >= pool_.pool_base && burst.end() <= pool_end;
  const bool touches_pool = burst.addr < pool_end && burst.end() > pool_.pool_base;
  if (burst.id < 8) {
    if (!in_pool) {
      TB_ERROR("rd%d KV ID %d reads 0x%" PRIx64 " outside the pool", burst.port, burst.id, burst.addr);
      return;
    }
    for (uint64_t addr = burst.addr; addr < burst.end(); addr += 64) {
      const uint64_t page = addr & ~uint64_t{kPageBytes - 1};
      const int line = static_cast<int>((addr % kPageBytes) / 64);
      auto &counts = lines_[page];
      counts.observed[line]++;
      kv_lines_requested++;
      if (counts.observed[line] > counts.expected[line])
        TB_ERROR("KV line 0x%" PRIx64 " read %d times, the submitted jobs need it %d times", addr,
                 counts.observed[line], counts.expected[line]);
    }
  } else if (touches_pool) {
    TB_ERROR("rd%d metadata ID %d reads the pool at 0x%" PRIx64, burst.port, burst.id, burst.addr);
  }
}

void Scoreboard::on_read_beat(const ReadBurst &burst, int beat, uint8_t resp) {
  if (burst.id < 8) kv_beats++;
  if (burst.id >= 8 && !append_jobs_.empty()) track_append_reads(burst, beat, resp);
  if (resp == kRespSlverr || resp == kRespDecerr)
    read_errors.push_back(ErrorBeat{cycle_, burst.addr, burst.end(), burst.beat_addr(beat)});
}

void Scoreboard::on_write_address(WriteBurst &burst) {
  BurstInfo &info = bursts_[burst.serial];
  const uint64_t ring_end = cpl_base_ + (uint64_t{16} << cpl_log2_);
  if (burst.addr < ring_end && burst.end() > cpl_base_) {
    info.kind = Kind::Completion;
    info.known = true;
    if (burst.id != kWidCompletion)
      TB_ERROR("completion ring written with awid %d", burst.id);
    const uint16_t unread = static_cast<uint16_t>(record_writes_ - cpl_cons_);
    if (unread >= (1u << cpl_log2_))
      TB_ERROR("record write issued with %u records unconsumed in a ring of %u", unread,
               1u << cpl_log2_);
    record_writes_++;
  } else if (burst.id == kWidCompletion) {
    TB_ERROR("awid 1 used for 0x%" PRIx64 ", outside the completion ring", burst.addr);
  } else {
    uint64_t start = 0;
    const Region *region = region_at(burst.addr, &start);
    if (region && region->job && region->kind == Kind::Output) check_combine_burst(*region->job, burst);
  }
}

void Scoreboard::on_write_beat(WriteBurst &burst, int, uint64_t addr, const uint8_t *data,
                               uint64_t strobe) {
  BurstInfo &info = bursts_[burst.serial];
  if (keep_write_log) writes.push_back(WriteLog{cycle_, addr, strobe});
  if (strobe == 0) return;

  if (info.known && info.kind == Kind::Completion) {
    int first = 0;
    while (!((strobe >> first) & 1)) first++;
    if (first % 16 != 0 || strobe != (uint64_t{0xFFFF} << first)) {
      TB_ERROR("record beat at 0x%" PRIx64 " has strobes 0x%016" PRIx64 ", not one 16-byte slot", addr,
               strobe);
      return;
    }
    if (info.has_record) {
      TB_ERROR("record burst at 0x%" PRIx64 " carries more than one record", burst.addr);
      return;
    }
    info.has_record = true;
    info.slot_addr = addr + first;
    std::copy(data + first, data + first + 16, info.record_bytes);
    const Record record = Record::decode(info.record_bytes);
    const auto found = active_.find(record.index);
    if (found == active_.end()) {
      TB_ERROR("record for descriptor index %u, which has no pending job (status %s)", record.index,
               status_name(record.status));
      return;
    }
    Job &job = *found->second;
    if (job.record_issued) TB_ERROR("second record for job %u", job.index);
    for (const auto &[other_index, other] : active_) {
      if (other->desc.seq == job.desc.seq && other->serial < job.serial && !other->record_issued &&
          !other->expect.unread && !job.expect.unread)
        TB_ERROR("record of job %u (sequence %u) written before the record of older job %u", job.index,
                 job.desc.seq, other_index);
    }
    if (job.writes_outstanding > 0)
      TB_ERROR("record of job %u issued with %d of its writes unacknowledged", job.index,
               job.writes_outstanding);
    job.record_issued = true;
    info.job = &job;
    return;
  }

  for (const auto &[lo, hi] : strobe_runs(addr, strobe)) {
    uint64_t start = 0;
    const Region *region = region_at(lo, &start);
    Job *owner = nullptr;
    Kind kind = Kind::Append;
    if (region && region->end >= hi && region->job) {
      owner = region->job;
      kind = region->kind;
    } else if (!region) {
      owner = claim_append_write(lo, hi, burst.serial);
    }
    if (!owner) {
      TB_ERROR("write of [0x%" PRIx64 ", 0x%" PRIx64 ") (awid %d) outside every job's buffers", lo, hi,
               burst.id);
      continue;
    }
    Job &job = *owner;
    if (!info.job) {
      info.job = &job;
      info.kind = kind;
      info.known = true;
      job.writes_outstanding++;
      if (job.record_issued)
        TB_ERROR("job %u writes 0x%" PRIx64 " after its record", job.index, lo);
      const uint8_t want = kind == Kind::Append ? kWidAppend : kWidResult;
      if (burst.id != want)
        TB_ERROR("write of job %u to 0x%" PRIx64 " uses awid %d, expected %d", job.index, lo, burst.id,
                 want);
    } else if (info.job != &job) {
      TB_ERROR("one write burst at 0x%" PRIx64 " covers buffers of jobs %u and %u", burst.addr,
               info.job->index, job.index);
    }
  }
}

void Scoreboard::on_write_response(const WriteBurst &burst) {
  auto found = bursts_.find(burst.serial);
  if (found == bursts_.end()) return;
  BurstInfo info = found->second;
  bursts_.erase(found);

  if (info.known && info.kind == Kind::Completion) {
    if (!info.has_record) {
      TB_ERROR("completion ring write at 0x%" PRIx64 " without record bytes", burst.addr);
      return;
    }
    const Record record = Record::decode(info.record_bytes);
    const uint32_t size = 1u << cpl_log2_;
    const uint64_t want_addr = cpl_base_ + 16 * (cpl_prod_ & (size - 1));
    if (info.slot_addr != want_addr)
      TB_ERROR("record of job %u at 0x%" PRIx64 ", CPL_PROD %u names 0x%" PRIx64, record.index,
               info.slot_addr, cpl_prod_, want_addr);
    const bool want_phase = ((cpl_prod_ >> cpl_log2_) & 1) == 0;
    if (record.phase() != want_phase)
      TB_ERROR("record of job %u has phase %d at CPL_PROD %u", record.index, record.phase() ? 1 : 0,
               cpl_prod_);
    cpl_prod_++;
    records++;
    last_record_cycle = cycle_;
    const bool lost = burst.resp != kRespOkay && burst.resp != kRespExokay;
    if (lost) {
      lost_records++;
      if (on_lost_record) on_lost_record(info.slot_addr);
    }
    if (info.job) complete(*info.job, record, lost);
    return;
  }

  const auto appended = burst_appends_.find(burst.serial);
  if (appended != burst_appends_.end()) {
    const bool failed = burst.resp == kRespSlverr || burst.resp == kRespDecerr;
    for (const auto &[key, job] : appended->second) {
      if (failed && job->append_failed == 0)
        append_failure(*job, cycle_, cycle_ + kMarkBound, "append write error", burst.addr);
      if (!failed) job->answered[key] = cycle_;
      const auto line = append_lines_.find(key);
      if (line == append_lines_.end()) continue;
      for (auto &writer : line->second.writers) {
        if (writer.job != job || writer.state != WriteState::Issued) continue;
        writer.state = WriteState::Done;
        writer.answered = cycle_;
      }
    }
    burst_appends_.erase(appended);
  }

  if (!info.job) return;
  info.job->writes_outstanding--;
  if (burst.resp == kRespSlverr || burst.resp == kRespDecerr) info.job->write_errors++;
}

// The model runs a job's append ahead of its other reads, so a job that fails after the model's
// append committed may also have failed it in the block, before the append reserved its tracker
// entries. An abort is outside the model and leaves the same choice.
bool Scoreboard::append_failed_with_job(const Job &job) const {
  const Record &record = job.record;
  if (!job.model_ran || !job.desc.append() || record.committed()) return false;
  if (record.status == kOk || record.status == kDependency) return false;
  return job.model.append_undecided || (job.model.append_committed && record.status == kAborted);
}

void Scoreboard::check_status(Job &job) {
  const Record &record = job.record;
  const bool failed_append = append_failed_with_job(job);
  if (!job.expect.status.empty()) {
    if (std::find(job.expect.status.begin(), job.expect.status.end(), record.status) ==
        job.expect.status.end())
      TB_ERROR("job %u ended %s, expected %s", job.index, status_name(record.status),
               status_list(job.expect.status).c_str());
  } else if (job.model_ran) {
    if (record.status != job.model.status)
      TB_ERROR("job %u ended %s, the model says %s", job.index, status_name(record.status),
               status_name(job.model.status));
  } else {
    TB_ERROR("job %u ended %s: status not checked, the reference model is not built", job.index,
             status_name(record.status));
  }

  if (job.expect.committed >= 0) {
    if (record.committed() != (job.expect.committed != 0))
      TB_ERROR("job %u append-committed %d, expected %d", job.index, record.committed() ? 1 : 0,
               job.expect.committed);
  } else if (failed_append) {
    // the writes and the sequence are checked when the record is taken
  } else if (job.model_ran && job.expect.status.empty()) {
    if (record.committed() != job.model.append_committed)
      TB_ERROR("job %u append-committed %d, the model says %d", job.index, record.committed() ? 1 : 0,
               job.model.append_committed ? 1 : 0);
  } else if (job.desc.append() && record.status == kOk && !record.committed()) {
    TB_ERROR("job %u ended OK with its append not committed", job.index);
  }

  if (job.expect.saturations >= 0) {
    if (record.saturations != job.expect.saturations)
      TB_ERROR("job %u reports %u saturations, expected %" PRId64, job.index, record.saturations,
               job.expect.saturations);
  } else if (failed_append) {
    if (record.saturations != 0)
      TB_ERROR("job %u reports %u saturations with its append failed before any write", job.index,
               record.saturations);
  } else if (job.model_ran && job.expect.status.empty()) {
    if (record.saturations != job.model.saturations)
      TB_ERROR("job %u reports %u saturations, the model says %u", job.index, record.saturations,
               job.model.saturations);
  } else if (!job.desc.append() && record.saturations != 0) {
    TB_ERROR("job %u without append reports %u saturations", job.index, record.saturations);
  }
}

// A committed append has every line written. An append that failed with its job wrote none.
void Scoreboard::check_append_writes(const Job &job) {
  const bool committed = job.record.committed();
  int wrong = 0;
  for (uint64_t key : job.append_keys) {
    const auto found = append_lines_.find(key);
    if (found == append_lines_.end()) continue;
    for (const auto &writer : found->second.writers) {
      if (writer.job != &job) continue;
      const bool bad = committed ? writer.state != WriteState::Done : writer.state != WriteState::Due;
      if (!bad || ++wrong > 4) continue;
      if (committed)
        TB_ERROR("job %u reports its append committed without writing 0x%" PRIx64, job.index, key);
      else
        TB_ERROR("job %u ended %s with append-committed 0, but its append wrote 0x%" PRIx64, job.index,
                 status_name(job.record.status), key);
    }
  }
  if (wrong > 4) TB_ERROR("job %u: %d append lines against its committed bit", job.index, wrong);
}

// The block failed the append of an ended job, so the sequence's flag is set and every younger
// job of the sequence still pending waits behind an append that never reserved. Those jobs end
// with DEPENDENCY without reading, and the model's append writes of all of them are undone.
void Scoreboard::follow_failed_append(Job &job) {
  const Job::AppendTimes &times = job.times;
  TB_INFO("job %u (sequence %u, len %u, n %d) ended %s with its append failed: descriptor read %" PRIu64
          ", last older record of the sequence %" PRIu64 ", Q issued %" PRIu64 ", error beat %" PRIu64 " at 0x%" PRIx64
          ", appended table lines issued %" PRIu64 " and returned %" PRIu64 ", source issued %" PRIu64
          " and returned %" PRIu64 ", first append write %" PRIu64 " (0: none)",
          job.index, job.desc.seq, job.desc.len, job.desc.n(), status_name(job.record.status), times.descriptor,
          times.older_record, times.query_issue, times.error, times.error_addr, times.table_issue, times.table_beat,
          times.source_issue, times.source_beat, times.write);
  sequences_.append_failed[job.desc.seq] = true;

  std::vector<Job *> undone = {&job};
  for (auto &[index, pending] : active_) {
    Job &younger = *pending;
    if (younger.serial <= job.serial || younger.desc.seq != job.desc.seq || !younger.valid || younger.expect.unread)
      continue;
    const auto &allowed = younger.expect.status;
    const bool abort = std::find(allowed.begin(), allowed.end(), kAborted) != allowed.end();
    younger.expect.status = {kDependency};
    if (abort) younger.expect.status.push_back(kAborted);
    younger.expect.committed = 0;
    younger.expect.saturations = 0;
    younger.expect.reads_kv = false;
    undone.push_back(&younger);
  }
  std::sort(undone.begin(), undone.end(), [](const Job *a, const Job *b) { return a->serial > b->serial; });
  for (Job *undo : undone) {
    for (auto it = undo->append_undo.rbegin(); it != undo->append_undo.rend(); ++it)
      ref_.write(it->addr, it->data.data(), it->data.size());
    undo->append_undo.clear();
  }
}

void Scoreboard::compare_writes(Job &job) {
  const bool ok = job.record.status == kOk;
  const uint64_t pool_end = job.cfg.pool_base + uint64_t{kPageBytes} * job.cfg.pool_pages;
  const uint64_t scale_end = job.cfg.scale_base + 4 * uint64_t{job.cfg.pool_pages};
  int mismatches = 0;
  std::vector<uint8_t> seen;
  for (const auto &write : job.model.writes) {
    const bool append_data = (write.addr >= job.cfg.pool_base && write.addr < pool_end) ||
                             (write.addr >= job.cfg.scale_base && write.addr < scale_end);
    if (!ok && !append_data) continue;
    seen.resize(write.data.size());
    mem_.read(write.addr, seen.data(), seen.size());
    for (size_t i = 0; i < seen.size(); i++) {
      if (seen[i] == write.data[i]) continue;
      if (append_data && rewritten_later(job, write.addr + i)) continue;
      if (++mismatches <= 4)
        TB_ERROR("job %u: byte 0x%" PRIx64 " is 0x%02x, the model wrote 0x%02x", job.index,
                 write.addr + i, seen[i], write.data[i]);
    }
  }
  if (mismatches > 4) TB_ERROR("job %u: %d bytes differ from the model", job.index, mismatches);
}

void Scoreboard::complete(Job &job, const Record &record, bool lost) {
  job.record = record;
  job.done = true;
  job.record_lost = lost;
  job.record_cycle = cycle_;
  if (!job.expect.unread && record.tag != job.desc.tag)
    TB_ERROR("record of job %u carries tag 0x%08x, descriptor tag 0x%08x", job.index, record.tag,
             job.desc.tag);
  if (record.zero != 0) TB_ERROR("record of job %u has 0x%08x in its zero word", job.index, record.zero);

  check_status(job);
  const bool failed_append = append_failed_with_job(job);
  if (job.desc.append() && (record.committed() || failed_append)) check_append_writes(job);
  if (failed_append) follow_failed_append(job);
  // the block has decided the append by the time it commits the record
  if (job.valid && job.desc.append() && !job.expect.unread && !record.committed() && job.append_failed == 0)
    append_failure(job, cycle_, cycle_, "record with append-committed 0", 0);

  // the float64 checks see the job's own appended bytes where a younger append
  // of the sequence has already rewritten them
  std::unique_ptr<Memory> overlay;
  if (job.model_ran) {
    for (const auto &write : job.model.writes) {
      for (size_t i = 0; i < write.data.size(); i++) {
        if (!rewritten_later(job, write.addr + i)) continue;
        if (!overlay) overlay = std::make_unique<Memory>(mem_);
        overlay->write(write.addr + i, &write.data[i], 1);
      }
    }
  }
  const Memory &view = overlay ? *overlay : mem_;

  const bool ok = record.status == kOk;
  if (ok) check_combine_complete(job);
  if (ok && job.expect.compare) {
    check_attention(view, job);
    if (job.model_ran)
      compare_writes(job);
    else
      unchecked_outputs++;
  }
  if (job.desc.append() && record.committed()) {
    check_append(view, job);
    if (!ok && job.model_ran) compare_writes(job);
  }
  drop_append_writer(job);
  append_jobs_.erase(std::remove(append_jobs_.begin(), append_jobs_.end(), &job), append_jobs_.end());
  for (Job *younger : append_jobs_)
    if (younger->desc.seq == job.desc.seq && younger->serial > job.serial) younger->times.older_record = cycle_;

  auto owned = active_.find(job.index);
  order_.push_back(&job);
  retired_.push_back(std::move(owned->second));
  active_.erase(owned);
  retire_marks();
  if (on_job_done) on_job_done(job);
}

void Scoreboard::seq_clear(uint8_t seq) {
  sequences_.append_failed[seq] = false;
  seq_mark_[seq] = 0;
  failed_appends_.erase(std::remove_if(failed_appends_.begin(), failed_appends_.end(),
                                       [&](const Job *failed) { return failed->desc.seq == seq; }),
                        failed_appends_.end());
}

// Every younger job of the sequence still pending is marked by the latest cycle the mark may
// take, and from the failure on no job may read a range of the failed append that was not
// answered OKAY.
void Scoreboard::append_failure(Job &job, uint64_t failed, uint64_t mark, const char *cause, uint64_t addr) {
  job.append_failed = mark;
  TB_INFO("append of job %u (sequence %u) fails in cycle %" PRIu64 ": %s at 0x%" PRIx64
          ", younger jobs marked by cycle %" PRIu64,
          job.index, job.desc.seq, failed, cause, addr, mark);
  failed_appends_.push_back(&job);
  if (seq_mark_[job.desc.seq] == 0) {
    seq_mark_[job.desc.seq] = mark;
    seq_mark_by_[job.desc.seq] = job.index;
  }
  for (auto &[index, pending] : active_) {
    Job &younger = *pending;
    if (younger.serial <= job.serial || younger.desc.seq != job.desc.seq || !younger.valid || younger.expect.unread ||
        younger.done || younger.marked != 0)
      continue;
    younger.marked = mark;
    younger.marked_by = job.index;
    marked_.push_back(&younger);
  }
}

// Q, source, scratch, block-table lines, scale pairs and KV lines of a job
bool Scoreboard::needs(const Job &job, uint64_t lo, uint64_t hi) const {
  if (!job.valid) return false;
  auto overlaps = [&](uint64_t first, uint64_t end) { return lo < end && hi > first; };
  const Descriptor &desc = job.desc;
  const int n = desc.n();
  const uint32_t parts = partition_count(desc.len, job.cfg.part_len);
  if (overlaps(desc.query_ptr, desc.query_ptr + uint64_t{kQueryRowBytes} * 8 * n)) return true;
  if (desc.append() && overlaps(desc.source_ptr, desc.source_ptr + uint64_t{kSourceTokenBytes} * n)) return true;
  if (parts > 1 && overlaps(desc.scratch_ptr, desc.scratch_ptr + scratch_bytes(n, parts))) return true;
  const auto blocks = static_cast<uint32_t>(job.entries.size());
  if (overlaps(desc.table_ptr, desc.table_ptr + ((4 * uint64_t{blocks} + 63) & ~uint64_t{63}))) return true;
  if (overlaps(job.cfg.scale_base, job.cfg.scale_base + 4 * uint64_t{job.cfg.pool_pages})) {
    const uint32_t read_len = desc.append() ? desc.len - n : desc.len;
    for (uint32_t b = 0; b < blocks && b * kPageTokens < read_len; b++) {
      const uint64_t pair = job.cfg.scale_base + 4 * (uint64_t{job.entries[b]} + 2 * desc.kv_head);
      if (overlaps(pair, pair + 8)) return true;
    }
  }
  for (const auto &segment : job.segments) {
    const uint64_t first = segment.page + 64 * static_cast<uint64_t>(segment.first);
    if (overlaps(first, first + 64 * static_cast<uint64_t>(segment.count))) return true;
  }
  return false;
}

// A read may not rise while a line or scale pair that it overlaps waits for an append write,
// from the append's submission to its write response, or to its record if it never writes.
void Scoreboard::check_pending_appends(const ReadBurst &burst) {
  const uint64_t issue = cycle_ - (burst.accept_cycle - burst.valid_cycle);
  auto report = [&](const Job &job, uint64_t line, const char *state) {
    TB_ERROR("rd%d ID %d reads [0x%" PRIx64 ", 0x%" PRIx64 ") from cycle %" PRIu64 ", while the append write of "
             "job %u to 0x%" PRIx64 " %s",
             burst.port, burst.id, burst.addr, burst.end(), issue, job.index, line, state);
  };
  for (auto it = append_lines_.lower_bound(burst.addr >= 64 ? burst.addr - 64 : 0);
       it != append_lines_.end() && it->first < burst.end(); ++it) {
    if (it->second.end <= burst.addr) continue;
    for (const auto &writer : it->second.writers) {
      if (writer.job->submit_cycle >= issue) continue;
      if (writer.state == WriteState::Done && writer.answered < issue) continue;
      report(*writer.job, it->first, writer.state == WriteState::Done ? "was answered only later" : "is not answered");
    }
  }
  for (const auto &range : released_) {
    if (burst.addr >= range.hi || burst.end() <= range.lo) continue;
    if (range.job->submit_cycle >= issue || range.released < issue) continue;
    report(*range.job, range.lo, "was answered, or its job ended, only later");
  }
}

// A split job writes every output row as one burst of four beats, or two at a 4 KB boundary,
// and its log-sum-exp words in bursts of one beat.
void Scoreboard::check_combine_burst(Job &job, const WriteBurst &burst) {
  const Descriptor &desc = job.desc;
  if (!job.valid || partition_count(desc.len, job.cfg.part_len) < 2) return;
  const uint64_t lse = desc.out_ptr + kLseOffset;
  bool shaped = false;
  if (burst.addr >= lse) {
    shaped = burst.len == 0 && (burst.addr - lse) % 64 == 0;
  } else {
    const uint64_t row = burst.addr - (burst.addr - desc.out_ptr) % kQueryRowBytes;
    const uint64_t row_end = row + kQueryRowBytes;
    const uint64_t boundary = (row | 0xFFF) + 1;
    if (boundary < row_end)
      shaped = (burst.addr == row && burst.end() == boundary) || (burst.addr == boundary && burst.end() == row_end);
    else
      shaped = burst.addr == row && burst.end() == row_end;
  }
  if (!shaped)
    TB_ERROR("split job %u writes [0x%" PRIx64 ", 0x%" PRIx64 ") in one burst, which is not an output row, its "
             "part on one side of a 4 KB boundary, or one log-sum-exp beat",
             job.index, burst.addr, burst.end());
  if (!job.combine_bursts.insert(burst.addr).second)
    TB_ERROR("split job %u writes a second burst at 0x%" PRIx64, job.index, burst.addr);
}

void Scoreboard::check_combine_complete(const Job &job) {
  const Descriptor &desc = job.desc;
  if (!job.valid || partition_count(desc.len, job.cfg.part_len) < 2) return;
  const int rows = 8 * desc.n();
  size_t expected = (desc.n() + 1) / 2;
  for (int r = 0; r < rows; r++) {
    const uint64_t row = desc.out_ptr + uint64_t{kQueryRowBytes} * r;
    expected += (row >> 12) == ((row + kQueryRowBytes - 1) >> 12) ? 1 : 2;
  }
  if (job.combine_bursts.size() != expected)
    TB_ERROR("split job %u ended OK after %zu output and log-sum-exp bursts, its %d rows need %zu", job.index,
             job.combine_bursts.size(), rows, expected);
}

// A range answered OKAY may be read by a read that rose after its response.
void Scoreboard::check_failed_ranges(const ReadBurst &burst) {
  const uint64_t issue = cycle_ - (burst.accept_cycle - burst.valid_cycle);
  for (const Job *failed : failed_appends_) {
    for (const auto &[lo, hi] : failed->append_ranges) {
      if (burst.addr >= hi || burst.end() <= lo) continue;
      const auto answered = failed->answered.find(lo);
      if (answered != failed->answered.end() && issue > answered->second) continue;
      TB_ERROR("rd%d ID %d reads [0x%" PRIx64 ", 0x%" PRIx64 ") from cycle %" PRIu64 ", which the failed append of "
               "job %u reserved at 0x%" PRIx64 " and whose write %s",
               burst.port, burst.id, burst.addr, burst.end(), issue, failed->index, lo,
               answered == failed->answered.end() ? "was not answered OKAY" : "was answered OKAY only later");
      break;
    }
  }
}

// A read is taken for a marked job's when only marked jobs need its bytes. Its issue is the first
// cycle of arvalid, so a read that the block had presented before the mark is not counted.
void Scoreboard::check_marked_read(const ReadBurst &burst) {
  const uint64_t issue = cycle_ - (burst.accept_cycle - burst.valid_cycle);
  for (const Job *marked : marked_) {
    if (marked->done || issue <= marked->marked || !needs(*marked, burst.addr, burst.end())) continue;
    bool other = false;
    for (const auto &[index, pending] : active_) {
      const Job &job = *pending;
      if (&job == marked || job.done || job.expect.unread || (job.marked != 0 && issue > job.marked)) continue;
      if (needs(job, burst.addr, burst.end())) {
        other = true;
        break;
      }
    }
    if (other) return;
    TB_ERROR("rd%d ID %d reads [0x%" PRIx64 ", 0x%" PRIx64 ") from cycle %" PRIu64 " for job %u, which the failed "
             "append of job %u marked in cycle %" PRIu64,
             burst.port, burst.id, burst.addr, burst.end(), issue, marked->index, marked->marked_by, marked->marked);
    return;
  }
}

// marks end with the marked jobs' records, and a failed append's ranges with the last of them
void Scoreboard::retire_marks() {
  marked_.erase(std::remove_if(marked_.begin(), marked_.end(), [](const Job *job) { return job->done; }),
                marked_.end());
  failed_appends_.erase(std::remove_if(failed_appends_.begin(), failed_appends_.end(),
                                       [&](const Job *failed) {
                                         if (!failed->done) return false;
                                         for (const Job *job : marked_)
                                           if (job->desc.seq == failed->desc.seq && job->serial > failed->serial)
                                             return false;
                                         return true;
                                       }),
                        failed_appends_.end());
}

void Scoreboard::finish() {
  for (const auto &[index, job] : active_)
    TB_ERROR("job %u (seq %u, len %u, n %d) has no record", index, job->desc.seq, job->desc.len,
             job->desc.n());
  if (unchecked_outputs > 0)
    TB_ERROR("%" PRIu64 " jobs ended OK without a byte-exact comparison: the reference model is not built",
             unchecked_outputs);

  std::unordered_map<uint64_t, std::array<int16_t, 32>> exact;
  std::unordered_map<uint64_t, std::array<int16_t, 32>> barred;
  for (const auto &job : retired_) {
    if (!job->done) continue;
    const uint8_t status = job->record.status;
    const bool must = status == kOk;
    // a job marked by a failed append may have read before the mark, so only a job
    // that a test knows to have started with the flag set is barred
    const bool never = status == kDescInvalid || !job->expect.reads_kv;
    if (!must && !never) continue;
    for (const auto &segment : job->segments) {
      auto &counts = must ? exact[segment.page] : barred[segment.page];
      for (int l = segment.first; l < segment.first + segment.count; l++) counts[l]++;
    }
  }
  int missing = 0;
  int excess = 0;
  for (const auto &[page, counts] : lines_) {
    const auto need = exact.find(page);
    const auto bar = barred.find(page);
    for (int l = 0; l < 32; l++) {
      const int required = need == exact.end() ? 0 : need->second[l];
      const int allowed = counts.expected[l] - (bar == barred.end() ? 0 : bar->second[l]);
      if (counts.observed[l] < required && ++missing <= 4)
        TB_ERROR("KV line 0x%" PRIx64 " read %d times, the jobs that ended OK need %d", page + 64 * l,
                 counts.observed[l], required);
      if (counts.observed[l] > allowed && ++excess <= 4)
        TB_ERROR("KV line 0x%" PRIx64 " read %d times, at most %d allowed (jobs that must not read KV)",
                 page + 64 * l, counts.observed[l], allowed);
    }
  }
  if (missing > 4) TB_ERROR("%d KV lines read fewer times than their partitions need", missing);
  if (excess > 4) TB_ERROR("%d KV lines read by jobs that must not read KV", excess);
}

}  // namespace tb
