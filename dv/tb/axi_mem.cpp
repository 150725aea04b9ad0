#include "axi_mem.h"

#include <algorithm>
#include <cstring>
#include <string>

#include "bench.h"
#include "report.h"

namespace tb {

namespace {

bool overlaps(uint64_t lo, uint64_t hi, uint64_t rule_lo, uint64_t rule_hi) {
  return lo < rule_hi && rule_lo < hi;
}

// +return=whole or +return=interleaved on the command line overrides the test's policy
bool policy_from_arguments(ReturnPolicy *policy) {
  for (int i = 1; i < bench_options.argc; i++) {
    const std::string arg = bench_options.argv[i];
    if (arg == "+return=whole") {
      *policy = ReturnPolicy::kWholeBurst;
      return true;
    }
    if (arg == "+return=interleaved") {
      *policy = ReturnPolicy::kInterleaved;
      return true;
    }
  }
  return false;
}

}  // namespace

const char *policy_name(ReturnPolicy policy) {
  return policy == ReturnPolicy::kWholeBurst ? "whole burst" : "interleaved";
}

AxiMemory::AxiMemory(Memory &memory, uint64_t seed) : memory_(memory), data_rng_(seed ^ 0xDA7A) {
  Rng seeder(seed);
  for (auto &port : ports_) port.rng = seeder.fork();
  write_.rng = seeder.fork();
  forced_policy_ = policy_from_arguments(&forced_);
}

ReturnPolicy AxiMemory::policy() const { return forced_policy_ ? forced_ : config.policy; }

size_t AxiMemory::choose_burst(ReadPort &port, const std::vector<size_t> &eligible) const {
  if (policy() == ReturnPolicy::kWholeBurst) {
    size_t chosen = eligible.front();
    for (size_t i : eligible) {
      const ReadBurst &burst = port.bursts[i];
      if (burst.beat > 0) return i;
      const ReadBurst &best = port.bursts[chosen];
      if (burst.ready_cycle < best.ready_cycle ||
          (burst.ready_cycle == best.ready_cycle && burst.serial < best.serial))
        chosen = i;
    }
    return chosen;
  }

  for (size_t i : eligible) {
    const ReadBurst &burst = port.bursts[i];
    if (burst.id == port.current_id && burst.beat > 0 && !port.rng.chance(config.interleave)) return i;
  }
  return eligible[port.rng.range(0, eligible.size() - 1)];
}

uint8_t AxiMemory::read_resp(uint64_t lo, uint64_t hi, bool write) const {
  for (const auto &rule : error_rules)
    if (rule.write == write && overlaps(lo, hi, rule.lo, rule.hi)) return rule.resp;
  return kRespOkay;
}

bool AxiMemory::any_error(uint64_t addr, size_t len, bool write) const {
  const uint8_t resp = read_resp(addr, addr + len, write);
  return resp == kRespSlverr || resp == kRespDecerr;
}

int AxiMemory::draw_latency(Rng &rng, uint64_t lo, uint64_t hi, bool write) const {
  int latency = static_cast<int>(rng.range(config.latency_min, config.latency_max));
  for (const auto &rule : latency_rules)
    if (overlaps(lo, hi, rule.lo, rule.hi) && rule.applies != (write ? Transfers::kReads : Transfers::kWrites))
      latency += rule.extra;
  return latency;
}

bool AxiMemory::idle() const {
  for (const auto &port : ports_)
    if (!port.bursts.empty()) return false;
  return write_.bursts.empty() && write_.early.empty() && write_.responses.empty();
}

void AxiMemory::account(const std::array<int, kReadPorts> &states) {
  for (int p = 0; p < kReadPorts; p++) {
    PortStats &stats = ports_[p].stats;
    stats.use[ports_[p].use]++;
    if (ports_[p].use == kUseIdle) stats.idle_by_state[states[p] < 0 ? kFetchStates : states[p]]++;
  }
}

uint64_t AxiMemory::read_address_wait() const {
  uint64_t longest = 0;
  for (const auto &port : ports_)
    if (port.ar_waiting) longest = std::max(longest, cycle_ - port.ar_valid_since);
  return longest;
}

void AxiMemory::clear_stats() {
  for (auto &port : ports_) port.stats = PortStats{};
  write_.beats = 0;
}

void AxiMemory::reset() {
  for (auto &port : ports_) {
    port.bursts.clear();
    port.presented = Presented{};
    port.current_id = 0xFF;
    port.rready_low = false;
    port.ar_waiting = false;
  }
  write_.bursts.clear();
  write_.early.clear();
  write_.responses.clear();
  write_.presented = false;
  write_.bready_held = false;
  cycles_out_of_reset_ = 0;
}

void AxiMemory::release_reads(uint64_t lo, uint64_t hi) {
  for (auto &port : ports_)
    for (auto &burst : port.bursts)
      if (burst.beat == 0 && burst.ready_cycle > cycle_ && overlaps(burst.addr, burst.end(), lo, hi))
        burst.ready_cycle = cycle_ + draw_latency(port.rng, burst.addr, burst.end(), false);
}

void AxiMemory::drive(std::array<ReadPortIn, kReadPorts> &read, WritePortIn &write, bool in_reset) {
  const uint64_t now = cycle_ + 1;

  for (int p = 0; p < kReadPorts; p++) {
    ReadPort &port = ports_[p];
    ReadPortIn &in = read[p];
    if (in_reset) {
      in = ReadPortIn{};
      port.arready = false;
      continue;
    }
    port.arready = !port.rng.chance(config.ar_stall);
    in.arready = port.arready;

    port.withheld = false;
    const bool stall = !port.presented.valid && !port.bursts.empty() && port.rng.chance(config.r_stall);
    if (!port.presented.valid && !port.bursts.empty()) {
      std::vector<size_t> eligible;
      for (size_t i = 0; i < port.bursts.size(); i++) {
        const ReadBurst &burst = port.bursts[i];
        if (burst.ready_cycle > now) continue;
        bool older_same_id = false;
        for (size_t j = 0; j < i; j++)
          if (port.bursts[j].id == burst.id) older_same_id = true;
        if (older_same_id) continue;
        eligible.push_back(i);
      }
      port.withheld = stall && !eligible.empty();
      if (!stall && !eligible.empty()) {
        const size_t chosen = choose_burst(port, eligible);
        const ReadBurst &burst = port.bursts[chosen];
        Presented &shown = port.presented;
        shown.valid = true;
        shown.index = chosen;
        shown.id = burst.id;
        shown.beat = burst.beat;
        shown.last = burst.beat == burst.len;
        const uint64_t addr = burst.beat_addr(burst.beat);
        if (burst.error_burst) {
          shown.resp = read_resp(burst.addr, burst.end(), false);
          for (const auto &rule : error_rules)
            if (!rule.write && rule.whole_burst && overlaps(burst.addr, burst.end(), rule.lo, rule.hi))
              shown.resp = rule.resp;
        } else {
          shown.resp = read_resp(addr, addr + burst.beat_bytes(), false);
        }
        if (burst.size == 6) {
          memory_.read(addr, in.rdata, kBeatBytes);
        } else {
          for (auto &byte : in.rdata) byte = static_cast<uint8_t>(data_rng_.next());
          const uint64_t lane = addr % kBeatBytes & ~uint64_t{7};
          memory_.read(addr, in.rdata + lane, burst.beat_bytes());
        }
        port.current_id = burst.id;
      }
    }
    in.rvalid = port.presented.valid;
    in.rid = port.presented.id;
    in.rresp = port.presented.resp;
    in.rlast = port.presented.last;
  }

  if (in_reset) {
    write = WritePortIn{};
    write_.awready = false;
    write_.wready = false;
    return;
  }
  write_.awready = !write_.rng.chance(config.aw_stall);
  write_.wready = !write_.rng.chance(config.w_stall);
  if (!write_.presented && !write_.responses.empty() && !write_.rng.chance(config.b_stall)) {
    std::vector<size_t> eligible;
    for (size_t i = 0; i < write_.responses.size(); i++) {
      if (write_.responses[i].ready_cycle > now) continue;
      bool older_same_id = false;
      for (size_t j = 0; j < i; j++)
        if (write_.responses[j].burst.id == write_.responses[i].burst.id) older_same_id = true;
      if (!older_same_id) eligible.push_back(i);
    }
    if (!eligible.empty()) {
      write_.presented = true;
      write_.presented_index = eligible[write_.rng.range(0, eligible.size() - 1)];
    }
  }
  write.awready = write_.awready;
  write.wready = write_.wready;
  write.bvalid = write_.presented;
  if (write_.presented) {
    const WriteBurst &burst = write_.responses[write_.presented_index].burst;
    write.bid = burst.id;
    write.bresp = burst.resp;
  } else {
    write.bid = 0;
    write.bresp = 0;
  }
}

void AxiMemory::sample(const std::array<ReadPortOut, kReadPorts> &read, const WritePortOut &write,
                       bool in_reset, uint64_t cycle) {
  cycle_ = cycle;
  if (in_reset) {
    cycles_out_of_reset_ = 0;
    return;
  }
  check_ready(read, write);

  for (int p = 0; p < kReadPorts; p++) {
    ReadPort &port = ports_[p];
    const ReadPortOut &out = read[p];

    if (port.presented.valid)
      port.use = !out.rready ? kUseHeld : port.presented.id < 8 ? kUseKv : kUseMetadata;
    else
      port.use = port.withheld ? kUseStalled : kUseIdle;

    if (port.presented.valid && out.rready) {
      ReadBurst &burst = port.bursts[port.presented.index];
      if (burst.id < 8)
        port.stats.kv_beats++;
      else
        port.stats.meta_beats++;
      for (auto *observer : observers_) observer->on_read_beat(burst, burst.beat, port.presented.resp);
      burst.beat++;
      if (port.presented.last) port.bursts.erase(port.bursts.begin() + port.presented.index);
      port.presented.valid = false;
    }

    if (out.arvalid && port.arready) {
      accept_read(p, out, cycle);
      port.ar_waiting = false;
    } else if (out.arvalid && !port.ar_waiting) {
      port.ar_waiting = true;
      port.ar_valid_since = cycle;
    }

    port.stats.cycles++;
    port.stats.outstanding_sum += port.bursts.size();
  }

  if (write.awvalid && write_.awready) accept_write_address(write, cycle);
  if (write.wvalid && write_.wready) accept_write_beat(write.wdata, write.wstrb, write.wlast, cycle);
  if (write_.presented && write.bready) {
    const WriteBurst burst = write_.responses[write_.presented_index].burst;
    write_.responses.erase(write_.responses.begin() + write_.presented_index);
    write_.presented = false;
    for (auto *observer : observers_) observer->on_write_response(burst);
  }

  if (write.wvalid && !write_.wready) write_.w_stalls++;
  check_write_wait(cycle);
  cycles_out_of_reset_++;
}

// Registered outputs still hold their reset values in the first cycle after reset, so
// the ready rules apply from the second.
void AxiMemory::check_ready(const std::array<ReadPortOut, kReadPorts> &read, const WritePortOut &write) {
  const bool checked = cycles_out_of_reset_ > 0;
  for (int p = 0; p < kReadPorts; p++) {
    ReadPort &port = ports_[p];
    const bool low = checked && !read[p].rready;
    if (low) {
      port.rready_low_cycles++;
      if (!port.rready_low)
        TB_ERROR("rd%d: rready low after reset with %zu bursts outstanding%s", p, port.bursts.size(),
                 port.presented.valid ? " and a beat presented" : "");
    }
    port.rready_low = low;
  }

  const bool bready_low = checked && !write.bready;
  const bool bready_held = bready_low && write_.presented;
  if (bready_low) waits_.bready_low_cycles++;
  if (bready_held) {
    waits_.bready_held_cycles++;
    const uint8_t resp = write_.responses[write_.presented_index].burst.resp;
    if (!write_.bready_held && !(resp & 2))
      TB_ERROR("wr: bready low with an OKAY response presented, %zu responses due", write_.responses.size());
  }
  write_.bready_held = bready_held;
}

void AxiMemory::check_write_wait(uint64_t cycle) {
  if (write_.bursts.empty()) return;
  WriteBurst &head = write_.bursts.front();
  const uint64_t waited = cycle - head.accept_cycle - (write_.w_stalls - head.accept_w_stalls);
  if (waited <= static_cast<uint64_t>(config.aw_wlast_limit) || head.wait_reported) return;
  head.wait_reported = true;
  TB_ERROR("wr: burst at 0x%llx (awlen %d, AW in cycle %llu) has no wlast after %llu cycles, W stalls "
           "excluded, limit %d",
           static_cast<unsigned long long>(head.addr), head.len, static_cast<unsigned long long>(head.accept_cycle),
           static_cast<unsigned long long>(waited), config.aw_wlast_limit);
}

void AxiMemory::accept_read(int p, const ReadPortOut &out, uint64_t cycle) {
  ReadPort &port = ports_[p];
  ReadBurst burst;
  burst.serial = ++serial_;
  burst.port = p;
  burst.id = out.arid;
  burst.addr = out.araddr;
  burst.len = out.arlen;
  burst.size = out.arsize;
  burst.accept_cycle = cycle;
  burst.valid_cycle = port.ar_waiting ? port.ar_valid_since : cycle;

  if (out.arburst != 1) TB_ERROR("rd%d: arburst %d is not INCR (addr 0x%llx)", p, out.arburst,
                                 static_cast<unsigned long long>(out.araddr));
  if (burst.size == 6) {
    if (burst.addr % 64) TB_ERROR("rd%d: 64-byte burst at unaligned 0x%llx", p,
                                  static_cast<unsigned long long>(burst.addr));
  } else if (burst.size == 3) {
    if (burst.len != 0) TB_ERROR("rd%d: narrow read with arlen %d", p, burst.len);
    if (burst.addr % 8) TB_ERROR("rd%d: narrow read at unaligned 0x%llx", p,
                                 static_cast<unsigned long long>(burst.addr));
  } else {
    TB_ERROR("rd%d: arsize %d is neither 6 nor 3", p, burst.size);
    burst.size = 6;
  }
  if (burst.len > 31) TB_ERROR("rd%d: arlen %d above 31", p, burst.len);
  if ((burst.addr & 0xFFF) + static_cast<uint64_t>(burst.len + 1) * burst.beat_bytes() > 4096)
    TB_ERROR("rd%d: burst at 0x%llx arlen %d crosses 4 KB", p,
             static_cast<unsigned long long>(burst.addr), burst.len);

  int metadata = burst.id >= 8 ? 1 : 0;
  for (const auto &other : port.bursts) {
    if (other.id == burst.id)
      TB_ERROR("rd%d: ID %d issued again while outstanding (0x%llx)", p, burst.id,
               static_cast<unsigned long long>(burst.addr));
    if (other.id >= 8) metadata++;
  }
  if (port.bursts.size() + 1 > 8)
    TB_ERROR("rd%d: %zu bursts outstanding, at most 8", p, port.bursts.size() + 1);
  if (metadata > 4) TB_ERROR("rd%d: %d metadata bursts outstanding, at most 4", p, metadata);

  for (const auto &rule : error_rules)
    if (!rule.write && rule.whole_burst && overlaps(burst.addr, burst.end(), rule.lo, rule.hi))
      burst.error_burst = true;
  burst.ready_cycle = cycle + draw_latency(port.rng, burst.addr, burst.end(), false);

  port.stats.bursts++;
  port.bursts.push_back(burst);
  if (static_cast<int>(port.bursts.size()) > port.stats.outstanding_max)
    port.stats.outstanding_max = static_cast<int>(port.bursts.size());
  for (auto *observer : observers_) observer->on_read_address(burst);
}

void AxiMemory::accept_write_address(const WritePortOut &out, uint64_t cycle) {
  WriteBurst burst;
  burst.serial = ++serial_;
  burst.id = out.awid;
  burst.addr = out.awaddr;
  burst.len = out.awlen;
  burst.accept_cycle = cycle;
  burst.accept_w_stalls = write_.w_stalls;
  const auto addr = static_cast<unsigned long long>(burst.addr);

  if (out.awburst != 1) TB_ERROR("wr: awburst %d is not INCR (0x%llx)", out.awburst, addr);
  if (out.awsize != 6) TB_ERROR("wr: awsize %d is not 6 (0x%llx)", out.awsize, addr);
  if (burst.addr % 64) TB_ERROR("wr: burst at unaligned 0x%llx", addr);
  if (burst.len > 31) TB_ERROR("wr: awlen %d above 31 (0x%llx)", burst.len, addr);
  if ((burst.addr & 0xFFF) + static_cast<uint64_t>(burst.len + 1) * kBeatBytes > 4096)
    TB_ERROR("wr: burst at 0x%llx awlen %d crosses 4 KB", addr, burst.len);
  if (burst.id > 2) TB_ERROR("wr: awid %d is not 0, 1 or 2 (0x%llx)", burst.id, addr);

  for (auto *observer : observers_) observer->on_write_address(burst);
  write_.bursts.push_back(burst);
  while (!write_.early.empty() && !write_.bursts.empty()) {
    PendingBeat beat = write_.early.front();
    write_.early.pop_front();
    apply_beat(write_.bursts.front(), beat.data, beat.strobe, beat.last, cycle);
  }
}

void AxiMemory::accept_write_beat(const uint8_t *data, uint64_t strobe, bool last, uint64_t cycle) {
  write_.beats++;
  if (write_.bursts.empty()) {
    PendingBeat beat;
    std::memcpy(beat.data, data, kBeatBytes);
    beat.strobe = strobe;
    beat.last = last;
    write_.early.push_back(beat);
    return;
  }
  apply_beat(write_.bursts.front(), data, strobe, last, cycle);
}

void AxiMemory::apply_beat(WriteBurst &burst, const uint8_t *data, uint64_t strobe, bool last,
                           uint64_t cycle) {
  const uint64_t addr = burst.addr + static_cast<uint64_t>(burst.beats) * kBeatBytes;
  for (auto *observer : observers_) observer->on_write_beat(burst, burst.beats, addr, data, strobe);
  // error rules see only strobed bytes, so one record slot can fail alone
  for (int i = 0; i < kBeatBytes; i++) {
    if (!((strobe >> i) & 1)) continue;
    for (const auto &rule : error_rules)
      if (rule.write && addr + i >= rule.lo && addr + i < rule.hi) burst.resp = rule.resp;
  }
  std::vector<uint8_t> beat(kBeatBytes + 8);
  std::memcpy(beat.data(), data, kBeatBytes);
  std::memcpy(beat.data() + kBeatBytes, &strobe, 8);
  burst.held.push_back(std::move(beat));
  burst.beats++;
  const bool final_beat = burst.beats == burst.len + 1;
  if (last != final_beat)
    TB_ERROR("wr: wlast %d on beat %d of a %d-beat burst at 0x%llx", last ? 1 : 0, burst.beats,
             burst.len + 1, static_cast<unsigned long long>(burst.addr));
  if (final_beat || last) {
    burst.done = true;
    burst.data_wait = cycle - burst.accept_cycle - (write_.w_stalls - burst.accept_w_stalls);
    waits_.bursts++;
    if (burst.data_wait > waits_.longest || waits_.bursts == 1) {
      waits_.longest = burst.data_wait;
      waits_.longest_addr = burst.addr;
      waits_.longest_cycle = burst.accept_cycle;
      waits_.longest_len = burst.len;
    }
    if (burst.resp == kRespOkay || burst.resp == kRespExokay) {
      for (size_t b = 0; b < burst.held.size(); b++) {
        uint64_t held_strobe;
        std::memcpy(&held_strobe, burst.held[b].data() + kBeatBytes, 8);
        memory_.write_beat(burst.addr + b * kBeatBytes, burst.held[b].data(), held_strobe);
      }
    }
    burst.held.clear();
    Response response;
    response.burst = burst;
    response.ready_cycle = cycle + draw_latency(write_.rng, burst.addr, burst.end(), true);
    write_.responses.push_back(response);
    write_.bursts.pop_front();
  }
}

}  // namespace tb
