#include <algorithm>
#include <functional>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "tests.h"

namespace tb {

namespace {

constexpr uint8_t kResultId = 0;
constexpr uint8_t kRecordId = 1;
constexpr uint64_t kIrqSetBound = 16;
constexpr int kShortReset = 8;

// handshake cycles seen at the ports
// The memory model calls its observers before the bench counts the cycle, so the
// handshake cycle is one past bench.cycle() in every callback.
struct PortWatch : AxiObserver {
  explicit PortWatch(Bench &bench) : bench(bench) {}

  uint64_t now() const { return bench.cycle() + 1; }
  bool in_descriptors(uint64_t addr) const { return addr >= desc_lo && addr < desc_hi; }

  void on_read_address(const ReadBurst &burst) override {
    if (in_descriptors(burst.addr)) descriptor_reads.push_back(now());
    if (burst.id < 8 && first_kv == 0) first_kv = now();
    if (read_address_hook) read_address_hook(burst);
  }

  void on_read_beat(const ReadBurst &burst, int beat, uint8_t resp) override {
    if (in_descriptors(burst.addr) && beat == burst.len) descriptor_data = now();
    if (resp != kRespOkay) error_beat = now();
    if (read_beat_hook) read_beat_hook(burst, beat);
  }

  void on_write_address(WriteBurst &burst) override {
    if (burst.id == kRecordId) record_address = now();
    if (write_address_hook) write_address_hook(burst);
  }

  void on_write_response(const WriteBurst &burst) override {
    if (burst.id == kRecordId) record_response = now();
    if (burst.id == kResultId) result_response = now();
  }

  // first descriptor read at or after the given cycle, 0 when none
  uint64_t descriptor_read_from(uint64_t cycle) const {
    for (uint64_t read : descriptor_reads)
      if (read >= cycle) return read;
    return 0;
  }

  Bench &bench;
  uint64_t desc_lo = 0;
  uint64_t desc_hi = 0;
  std::vector<uint64_t> descriptor_reads;
  uint64_t descriptor_data = 0;
  uint64_t first_kv = 0;
  uint64_t error_beat = 0;
  uint64_t record_address = 0;
  uint64_t record_response = 0;
  uint64_t result_response = 0;
  std::function<void(const ReadBurst &)> read_address_hook;
  std::function<void(const ReadBurst &, int)> read_beat_hook;
  std::function<void(WriteBurst &)> write_address_hook;
};

void watch_descriptors(PortWatch &watch, const Rings &rings) {
  watch.desc_lo = rings.desc_base;
  watch.desc_hi = rings.desc_base + (uint64_t{64} << rings.desc_log2);
}

// one latency, no stalls and no interleaving, so that a job repeats its schedule
void fixed_schedule(Bench &bench, int latency) {
  bench.axi.config.latency_min = latency;
  bench.axi.config.latency_max = latency;
  bench.axi.config.r_stall = 0.0;
  bench.axi.config.interleave = 0.0;
}

Expect expect_append(uint8_t status, int committed) {
  Expect expect = expect_status({status});
  expect.committed = committed;
  return expect;
}

void wait_ops(Bench &bench, std::initializer_list<uint64_t> ids, const char *what) {
  bench.wait(
      [&] {
        for (uint64_t id : ids)
          if (id != 0 && !bench.regs.done(id)) return false;
        return true;
      },
      bench.register_timeout, what);
}

// returns the accepted op
const AxilOp &access(Bench &bench, uint64_t id, const char *what) {
  wait_ops(bench, {id}, what);
  return bench.regs.op(id);
}

uint64_t ring_doorbell(Bench &bench) {
  const uint64_t id = bench.regs.enqueue_write(reg::kDescProd, bench.sw.prod());
  return access(bench, id, "the doorbell").accept_cycle;
}

// cycles from the first valid of a write to its handshake, on an idle register slave
uint64_t write_lag(Bench &bench) {
  const AxilOp &op = access(bench, bench.regs.enqueue_write(reg::kIrqEnable, bench.sw.irq_enable), "IRQ_ENABLE");
  return op.accept_cycle - op.first_cycle;
}

// ticks so that a write enqueued next is accepted in the target cycle, when that is still ahead
bool tick_to_accept(Bench &bench, uint64_t target, uint64_t lag) {
  if (target < bench.cycle() + 1 + lag) return false;
  bench.tick(target - 1 - lag - bench.cycle());
  return true;
}

// Cycles from a doorbell to a later event of the same job, kept per doorbell phase because
// some of the block's schedules repeat only every other cycle.
struct Aim {
  uint64_t span(uint64_t doorbell) const {
    const auto it = spans.find(doorbell % 4);
    return it == spans.end() ? last : it->second;
  }
  void learn(uint64_t doorbell, uint64_t event) {
    last = event - doorbell;
    spans[doorbell % 4] = last;
  }
  uint64_t last = 0;
  std::map<uint64_t, uint64_t> spans;
};

// each offset is tried again, at most twice, while the attempt lands elsewhere
void sweep(int lo, int hi, const std::function<int64_t(int)> &attempt) {
  for (int delta = lo; delta <= hi; delta++)
    for (int tries = 0; tries < 3 && attempt(delta) != delta; tries++) {
    }
}

void consume(Bench &bench) {
  bench.sw.consume_now();
  bench.wait([&] { return !bench.regs.busy(); }, bench.register_timeout, "the CPL_CONS write");
}

const Record *record_of(const Bench &bench, uint16_t index) {
  const auto &records = bench.sw.consumed;
  for (auto it = records.rbegin(); it != records.rend(); ++it)
    if (it->index == index) return &*it;
  return nullptr;
}

uint8_t status_of(const Bench &bench, uint16_t index) {
  const Record *record = record_of(bench, index);
  if (!record) TB_FATAL("no record consumed for descriptor %u", index);
  return record->status;
}

bool seq_failed(Bench &bench, uint8_t seq) {
  return (bench.read(static_cast<uint16_t>(reg::kSeqFailed + 4 * (seq / 32))) >> (seq % 32)) & 1;
}

uint16_t job_status_addr(int entry) { return static_cast<uint16_t>(reg::kJobStatus + 4 * entry); }

bool holds(uint32_t job_status, uint16_t index) { return (job_status >> 31) && (job_status & 0xFFFF) == index; }

// the job table entry that holds a descriptor, -1 when none does
int find_entry(Bench &bench, uint16_t index) {
  for (int entry = 0; entry < 64; entry++)
    if (holds(bench.read(job_status_addr(entry)), index)) return entry;
  return -1;
}

// reset held for the given edges; the op enqueued by present is presented with the first high rst_n
uint64_t reset_with(Bench &bench, int edges, const std::function<void()> &present = {}) {
  bench.set_reset(true);
  bench.tick(edges);
  if (present) present();
  bench.set_reset(false);
  return bench.cycle() + 1;
}

void check_first_cycle(Bench &bench, uint64_t id, uint64_t release, const char *what) {
  const AxilOp &op = access(bench, id, what);
  TB_CHECK(op.first_cycle == release, "%s presented in cycle %" PRIu64 ", rst_n high from %" PRIu64, what,
           op.first_cycle, release);
  TB_CHECK(op.accept_cycle == op.first_cycle, "%s presented in the first cycle after reset accepted %" PRIu64
           " cycles later", what, op.accept_cycle - op.first_cycle);
}

void check_clean_after_reset(Bench &bench) {
  TB_CHECK(bench.read(reg::kStatus) == reg::kIdle, "STATUS not idle after reset");
  TB_CHECK(bench.read(reg::kCplProd) == 0, "CPL_PROD not reset");
  TB_CHECK(bench.read(reg::kDescCons) == 0, "DESC_CONS not reset");
  TB_CHECK(bench.read(reg::kIrqStatus) == 0, "IRQ_STATUS not reset");
  TB_CHECK(bench.read(reg::kErrCode) == 0, "ERR_CODE not reset");
  for (int counter = 0; counter < 8; counter++) {
    const uint32_t value = bench.read(reg::counter(counter));
    TB_CHECK(value == 0, "counter %d reads %u after reset", counter, value);
  }
  for (int entry = 0; entry < 64; entry++) {
    const uint32_t value = bench.read(job_status_addr(entry));
    TB_CHECK((value >> 31) == 0, "JOB_STATUS%d in use after reset (0x%08x)", entry, value);
  }
  bench.tick(300);
  TB_CHECK(bench.axi.idle(), "the block started a transfer after reset without a job");
  TB_CHECK(!bench.irq(), "irq high after reset");
}

}  // namespace

// reads beside writes of one register, from two cycles before the write to two after
TB_TEST(axil_read_write_same_cycle, 0x5EED1101, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start(false);
  int same_cycle = 0;

  auto meet = [&](uint16_t addr, uint32_t data, int read_delay, uint32_t before, uint32_t after, const char *name) {
    uint64_t write_id = 0;
    uint64_t read_id = 0;
    if (read_delay < 0) {
      read_id = bench.regs.enqueue_side_read(addr);
      bench.tick(static_cast<uint64_t>(-read_delay));
      write_id = bench.regs.enqueue_write(addr, data);
    } else {
      write_id = bench.regs.enqueue_write(addr, data);
      bench.tick(static_cast<uint64_t>(read_delay));
      read_id = bench.regs.enqueue_side_read(addr);
    }
    wait_ops(bench, {write_id, read_id}, "a read beside a write");
    const AxilOp &write = bench.regs.op(write_id);
    const AxilOp &read = bench.regs.op(read_id);
    if (read.accept_cycle == write.accept_cycle) same_cycle++;
    TB_CHECK(read.result == before || read.result == after,
             "%s: read beside the write returned 0x%08x, neither 0x%08x nor 0x%08x", name, read.result, before, after);
    if (read.accept_cycle > write.done_cycle)
      TB_CHECK(read.result == after, "%s: read accepted after the write response returned 0x%08x", name, read.result);
    if (read.done_cycle < write.accept_cycle)
      TB_CHECK(read.result == before, "%s: read answered before the write was accepted returned 0x%08x", name,
               read.result);
    TB_INFO("%s: read %+d cycles from the write, AR in %" PRIu64 ", AW and W in %" PRIu64 ", read 0x%08x", name,
            read_delay, read.accept_cycle, write.accept_cycle, read.result);
    const uint32_t settled = bench.read(addr);
    TB_CHECK(settled == after, "%s reads 0x%08x after the write, expected 0x%08x", name, settled, after);
  };

  // read-write register
  uint32_t part_len = bench.read(reg::kPartLen);
  for (int delay = -2; delay <= 2; delay++) {
    const uint32_t next = part_len == 256 ? 512 : 256;
    meet(reg::kPartLen, next, delay, part_len, next, "PART_LEN");
    part_len = next;
  }

  // W1C against RING_ERROR, raised each time by a refused doorbell
  for (int delay = -2; delay <= 2; delay++) {
    bench.write(reg::kDescProd, 0x8000);
    TB_CHECK(bench.read(reg::kIrqStatus) == reg::kIrqRingError, "a refused doorbell did not raise RING_ERROR");
    meet(reg::kIrqStatus, reg::kIrqRingError, delay, reg::kIrqRingError, 0, "IRQ_STATUS");
  }

  // doorbells while ENABLE is clear
  env.work.sequence(1, 16);
  for (int delay = -2; delay <= 2; delay++) {
    const uint32_t before = bench.sw.prod();
    bench.sw.submit(env.work.job(1, 0, 16, 1, false), expect_ok());
    meet(reg::kDescProd, bench.sw.prod(), delay, before, bench.sw.prod(), "DESC_PROD");
  }
  bench.sw.enable(true);
  bench.sw.wait_done(kJobTimeout);

  // read-only registers ignore writes, also with a read in the same cycle
  std::vector<uint16_t> read_only = {reg::kStatus, reg::kDescCons, reg::kCplProd, reg::kErrCode, reg::kErrDesc,
                                     reg::kErrAddrLo, reg::kErrAddrHi, job_status_addr(0),
                                     static_cast<uint16_t>(reg::kSeqFailed)};
  for (int counter = 0; counter < 8; counter++) read_only.push_back(reg::counter(counter));
  for (uint16_t addr : read_only) {
    const uint32_t value = bench.read(addr);
    meet(addr, 0xFFFFFFFF, 0, value, value, "read-only register");
  }
  TB_CHECK(bench.read(reg::counter(reg::kJobsDone)) == 5, "jobs done counter changed by a write");
  TB_CHECK(same_cycle > 0, "no read was accepted in the cycle of its write");
  TB_INFO("%d reads accepted in the cycle of the write", same_cycle);
  env.finish();
}

// W1C of COMPLETION and a read of the OK record counter, swept across a record's write response
TB_TEST(irq_clear_meets_record, 0x5EED1102, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  fixed_schedule(bench, 20);
  bench.sw.mode = Consume::Hold;
  PortWatch watch(bench);
  bench.axi.add_observer(&watch);
  env.start();
  env.work.sequence(1, 32);
  const Descriptor job = env.work.job(1, 0, 32, 1, false);

  Aim aim;
  bench.sw.submit(job, expect_ok());
  const uint64_t calibration = ring_doorbell(bench);
  bench.sw.wait_done(kJobTimeout);
  consume(bench);
  aim.learn(calibration, watch.record_response);
  const uint64_t lag = write_lag(bench);

  // record response offset -> cleared bit, and read offset -> counter step
  std::map<int64_t, int> cleared;
  std::map<int64_t, uint32_t> counted;
  const uint32_t ring_size = 1u << bench.sw.rings.cpl_log2;
  sweep(-8, static_cast<int>(kIrqSetBound) + 2, [&](int delta) {
    bench.write(reg::kIrqStatus, 0x7);
    const uint32_t done_before = bench.read(reg::counter(reg::kJobsDone));
    const uint16_t slot_index = bench.sw.cons();
    const uint16_t index = bench.sw.submit(job, expect_ok());
    const uint64_t doorbell = ring_doorbell(bench);
    tick_to_accept(bench, doorbell + aim.span(doorbell) + delta, lag);
    const uint64_t clear_id = bench.regs.enqueue_write(reg::kIrqStatus, reg::kIrqCompletion);
    const uint64_t count_id = bench.regs.enqueue_side_read(reg::counter(reg::kJobsDone));
    const uint64_t prod_id = bench.regs.enqueue_read(reg::kCplProd);

    // the ring slot as it stands when the CPL_PROD read is answered
    uint8_t slot_bytes[16] = {};
    bool slot_taken = false;
    bench.wait(
        [&] {
          if (!slot_taken && bench.regs.done(prod_id)) {
            bench.mem.read(bench.sw.rings.cpl_base + 16 * (slot_index & (ring_size - 1)), slot_bytes, 16);
            slot_taken = true;
          }
          return slot_taken && bench.regs.done(clear_id) && bench.regs.done(count_id);
        },
        bench.register_timeout, "the clear, the counter read and the CPL_PROD read");
    bench.sw.wait_done(kJobTimeout);
    const uint64_t response = watch.record_response;
    aim.learn(doorbell, response);
    const AxilOp &clear = bench.regs.op(clear_id);
    const AxilOp &count = bench.regs.op(count_id);
    const AxilOp &prod = bench.regs.op(prod_id);
    const uint64_t settle = std::max(response, clear.done_cycle) + kIrqSetBound + 4;
    if (bench.cycle() < settle) bench.tick(settle - bench.cycle());

    const bool completion = (bench.read(reg::kIrqStatus) & reg::kIrqCompletion) != 0;
    const int64_t offset = static_cast<int64_t>(clear.accept_cycle) - static_cast<int64_t>(response);
    const int64_t read_offset = static_cast<int64_t>(count.accept_cycle) - static_cast<int64_t>(response);
    const uint32_t step = count.result - done_before;
    cleared[offset] = completion ? 0 : 1;
    counted[read_offset] = step;
    TB_INFO("W1C %+lld and counter read %+lld cycles from the write response: COMPLETION %d, counter step %u",
            static_cast<long long>(offset), static_cast<long long>(read_offset), completion ? 1 : 0, step);
    if (offset < 0)
      TB_CHECK(completion, "W1C accepted %lld cycles before the record's write response cleared its COMPLETION",
               static_cast<long long>(-offset));
    else
      TB_CHECK(!completion, "W1C accepted %lld cycles after the record's write response left COMPLETION set",
               static_cast<long long>(offset));

    // a cleared COMPLETION must leave its record visible to a read issued after the W1C response
    TB_CHECK(prod.first_cycle > clear.done_cycle, "CPL_PROD read presented in %" PRIu64
             " before the W1C response in %" PRIu64, prod.first_cycle, clear.done_cycle);
    if (!completion) {
      const uint16_t want = static_cast<uint16_t>(slot_index + 1);
      TB_CHECK(static_cast<uint16_t>(prod.result) == want,
               "W1C at %+lld cleared COMPLETION, then CPL_PROD read %u, expected %u", static_cast<long long>(offset),
               prod.result, want);
      const Record seen = Record::decode(slot_bytes);
      const bool want_phase = ((slot_index >> bench.sw.rings.cpl_log2) & 1) == 0;
      TB_CHECK(seen.phase() == want_phase && seen.index == index,
               "W1C at %+lld cleared COMPLETION, then ring slot %u held index %u phase %d, expected index %u phase %d",
               static_cast<long long>(offset), slot_index, seen.index, seen.phase() ? 1 : 0, index,
               want_phase ? 1 : 0);
    }
    TB_CHECK(step <= 1, "OK record counter read %u beside one record, %u before it", count.result, done_before);
    consume(bench);
    return offset;
  });

  // the counter, once seen stepped, stays stepped for every later read offset
  bool stepped = false;
  int64_t turn = 0;
  for (const auto &[offset, step] : counted) {
    if (step && !stepped) turn = offset;
    if (stepped && !step)
      TB_ERROR("OK record counter read at %+lld reads the old value after a step", static_cast<long long>(offset));
    stepped = stepped || step;
  }
  for (int64_t offset : {-1, 0, 1})
    TB_CHECK(cleared.count(offset), "no W1C accepted %+lld cycles from a record's write response",
             static_cast<long long>(offset));
  std::string outcomes;
  for (const auto &[offset, bit] : cleared)
    outcomes += (offset == 0 ? "[" : "") + std::to_string(bit) + (offset == 0 ? "]" : "");
  TB_INFO("W1C offsets %lld to %lld from the write response, COMPLETION cleared: %s",
          static_cast<long long>(cleared.begin()->first), static_cast<long long>(cleared.rbegin()->first),
          outcomes.c_str());
  if (stepped && counted.begin()->second == 0)
    TB_INFO("OK record counter steps for reads accepted %+lld cycles from the write response",
            static_cast<long long>(turn));
  else
    TB_INFO("OK record counter did not step inside the sweep (%lld to %lld cycles from the write response)",
            static_cast<long long>(counted.begin()->first), static_cast<long long>(counted.rbegin()->first));
  env.finish();
}

// COMPLETION with the next record once IRQ_COAL_COUNT is written below the count held
TB_TEST(irq_coal_count_lowered, 0x5EED1103, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  PortWatch watch(bench);
  bench.axi.add_observer(&watch);
  bench.sw.coal_count = 4;
  env.start();
  env.work.sequence(1, 16);
  for (int i = 0; i < 2; i++) bench.sw.submit(env.work.job(1, 0, 16, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  bench.tick(kIrqSetBound + 4);
  TB_CHECK((bench.read(reg::kIrqStatus) & reg::kIrqCompletion) == 0, "COMPLETION after 2 records with a count of 4");

  bench.write(reg::kIrqCoalCount, 1);
  bench.sw.run(env.work.job(1, 0, 16, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  const uint64_t settle = watch.record_response + kIrqSetBound + 1;
  if (bench.cycle() < settle) bench.tick(settle - bench.cycle());
  TB_CHECK((bench.read(reg::kIrqStatus) & reg::kIrqCompletion) != 0,
           "no COMPLETION within %" PRIu64 " cycles of the third record after IRQ_COAL_COUNT went from 4 to 1",
           kIrqSetBound);
  env.finish();
}

// the busy and KV token counters read back to back while they count
TB_TEST(counters_read_while_counting, 0x5EED1104, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  PortWatch watch(bench);
  bench.axi.add_observer(&watch);
  env.start();
  constexpr uint32_t kTokens = 512;
  env.work.sequence(1, kTokens);
  bench.sw.run(env.work.job(1, 0, kTokens, 1, false), expect_ok());

  struct Sample {
    uint64_t cycle;
    uint32_t busy;
    uint32_t tokens;
  };
  std::vector<Sample> samples;
  while (!bench.sb.all_done()) {
    const AxilOp &busy = access(bench, bench.regs.enqueue_read(reg::counter(reg::kBusyCycles)), "busy counter");
    const uint64_t cycle = busy.accept_cycle;
    const uint32_t busy_value = busy.result;
    const uint32_t tokens = bench.read(reg::counter(reg::kKvTokens));
    samples.push_back({cycle, busy_value, tokens});
  }
  bench.sw.wait_done(kJobTimeout);

  int checked = 0;
  for (size_t i = 1; i < samples.size(); i++) {
    const Sample &last = samples[i - 1];
    const Sample &next = samples[i];
    TB_CHECK(next.tokens >= last.tokens, "KV token counter went back from %u to %u", last.tokens, next.tokens);
    if (last.cycle < watch.first_kv || next.cycle + 4 > watch.record_address) continue;
    checked++;
    TB_CHECK(next.busy - last.busy == next.cycle - last.cycle,
             "busy counter rose by %u between reads accepted %" PRIu64 " cycles apart", next.busy - last.busy,
             next.cycle - last.cycle);
  }
  TB_CHECK(checked >= 20, "only %d busy counter reads fell inside the job", checked);
  check_counter(bench, reg::kKvTokens, kTokens, "KV tokens");
  TB_INFO("%zu counter reads, %d busy steps checked", samples.size(), checked);
  env.finish();
}

// doorbells around the descriptor read of the job before, then a small ring kept full
TB_TEST(doorbell_meets_descriptor_read, 0x5EED1105, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  fixed_schedule(bench, 20);
  bench.sw.mode = Consume::Hold;
  PortWatch watch(bench);
  bench.axi.add_observer(&watch);
  watch_descriptors(watch, bench.sw.rings);
  env.start();
  env.work.sequence(1, 16);
  env.work.sequence(2, 16);

  bench.sw.submit(env.work.job(1, 0, 16, 1, false), expect_ok());
  const uint64_t calibration = ring_doorbell(bench);
  bench.sw.wait_done(kJobTimeout);
  consume(bench);
  const uint64_t fetch = watch.descriptor_read_from(calibration) - calibration;
  const uint64_t lag = write_lag(bench);

  std::map<int64_t, int> offsets;
  for (int delta = -6; delta <= 4; delta++) {
    bench.sw.submit(env.work.job(1, 0, 16, 1, false), expect_ok());
    const uint64_t doorbell = ring_doorbell(bench);
    bench.sw.submit(env.work.job(2, 0, 16, 1, false), expect_ok());
    tick_to_accept(bench, doorbell + fetch + delta, lag);
    const uint64_t second_id = bench.regs.enqueue_write(reg::kDescProd, bench.sw.prod());
    const AxilOp &second = access(bench, second_id, "the second doorbell");
    const uint64_t accepted = second.accept_cycle;
    bench.sw.wait_done(kJobTimeout);
    consume(bench);
    offsets[static_cast<int64_t>(accepted) - static_cast<int64_t>(watch.descriptor_read_from(doorbell))]++;
    TB_CHECK(bench.read(reg::kDescCons) == bench.sw.prod(), "DESC_CONS %u behind DESC_PROD %u",
             bench.read(reg::kDescCons), bench.sw.prod());
  }
  std::string seen;
  for (const auto &[offset, count] : offsets) seen += " " + std::to_string(offset);
  TB_INFO("second doorbell accepted at offsets%s from the first descriptor read", seen.c_str());
  TB_CHECK(offsets.count(0) || offsets.count(-1), "no doorbell reached the cycle of the descriptor read");

  // a ring of four entries, refilled from each DESC_CONS read
  bench.sw.ring_reset();
  bench.sw.rings.desc_log2 = 2;
  watch_descriptors(watch, bench.sw.rings);
  bench.sw.init();
  constexpr int kJobs = 24;
  int submitted = 0;
  uint16_t prod = 0;
  while (submitted < kJobs) {
    const uint16_t cons = static_cast<uint16_t>(bench.read(reg::kDescCons));
    const int room = 4 - static_cast<uint16_t>(prod - cons);
    if (room <= 0) continue;
    for (int i = 0; i < room && submitted < kJobs; i++, submitted++)
      bench.sw.submit(env.work.job(static_cast<uint8_t>(1 + submitted % 2), 0, 16, 1, false), expect_ok());
    prod = bench.sw.prod();
    access(bench, bench.regs.enqueue_write(reg::kDescProd, prod), "a refill doorbell");
  }
  bench.sw.wait_done(kJobTimeout);
  consume(bench);
  TB_CHECK((bench.read(reg::kIrqStatus) & reg::kIrqRingError) == 0,
           "RING_ERROR raised by a doorbell that fills the ring");
  TB_CHECK(bench.read(reg::kCplProd) == kJobs, "CPL_PROD reads %u after %d jobs", bench.read(reg::kCplProd), kJobs);
  env.finish();
}

// ENABLE cleared with a descriptor read outstanding, then a ring reset written with ENABLE
TB_TEST(enable_clear_meets_descriptor_read, 0x5EED1106, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  fixed_schedule(bench, 20);
  LatencyRule slow;
  slow.lo = bench.sw.rings.desc_base;
  slow.hi = bench.sw.rings.desc_base + (uint64_t{64} << bench.sw.rings.desc_log2);
  slow.extra = 300;
  slow.applies = Transfers::kReads;
  bench.axi.latency_rules.push_back(slow);
  PortWatch watch(bench);
  bench.axi.add_observer(&watch);
  watch_descriptors(watch, bench.sw.rings);
  env.start();
  for (uint8_t s = 1; s <= 3; s++) env.work.sequence(s, 16);

  // descriptor reads by handshake cycle, and those still in flight
  struct SlotRead {
    uint64_t cycle;
    uint32_t first;
    int count;
  };
  const uint32_t ring_size = 1u << bench.sw.rings.desc_log2;
  std::vector<SlotRead> slot_reads;
  std::map<uint32_t, int> reads_of_slot;
  int in_flight = 0;
  watch.read_address_hook = [&](const ReadBurst &burst) {
    if (!watch.in_descriptors(burst.addr)) return;
    const auto first = static_cast<uint32_t>((burst.addr - bench.sw.rings.desc_base) / 64);
    slot_reads.push_back({watch.now(), first, burst.len + 1});
    for (int beat = 0; beat <= burst.len; beat++) reads_of_slot[(first + beat) % ring_size]++;
    in_flight++;
  };
  watch.read_beat_hook = [&](const ReadBurst &burst, int beat) {
    if (watch.in_descriptors(burst.addr) && beat == burst.len) in_flight--;
  };

  bench.sw.submit(env.work.job(1, 0, 16, 1, false), expect_ok());
  const uint64_t doorbell = ring_doorbell(bench);
  bench.wait([&] { return watch.descriptor_read_from(doorbell) != 0; }, 2000, "the descriptor read");
  for (uint8_t s = 2; s <= 3; s++) bench.sw.submit(env.work.job(s, 0, 16, 1, false), expect_ok());
  const uint64_t second = ring_doorbell(bench);

  // DESC_CONS read in the cycle in which the clear is accepted
  const uint64_t disable_id = bench.regs.enqueue_write(reg::kCtrl, 0);
  const uint64_t cons_id = bench.regs.enqueue_side_read(reg::kDescCons);
  wait_ops(bench, {disable_id, cons_id}, "the ENABLE clear and the DESC_CONS read");
  const AxilOp &disable = bench.regs.op(disable_id);
  const AxilOp &cons_read = bench.regs.op(cons_id);
  const auto window_lo = static_cast<uint16_t>(cons_read.result);
  const uint16_t window_hi = bench.sw.prod();
  TB_INFO("descriptor read in %" PRIu64 ", second doorbell in %" PRIu64 ", ENABLE clear accepted in %" PRIu64
          " and answered in %" PRIu64 ", window %u to %u",
          watch.descriptor_read_from(doorbell), second, disable.accept_cycle, disable.done_cycle, window_lo,
          window_hi);
  TB_CHECK(cons_read.accept_cycle == disable.accept_cycle,
           "DESC_CONS read accepted in %" PRIu64 ", the ENABLE clear in %" PRIu64, cons_read.accept_cycle,
           disable.accept_cycle);
  TB_CHECK(watch.descriptor_data == 0, "the descriptor data returned before ENABLE was cleared");

  // reads still to come, then a stretch with none
  constexpr uint64_t kQuietCycles = 2000;
  bench.wait([&] { return bench.cycle() > disable.done_cycle && in_flight == 0; }, 5000,
             "the descriptor reads after the ENABLE clear");
  const uint64_t settled = bench.cycle();
  bench.tick(kQuietCycles);
  const uint64_t late = watch.descriptor_read_from(settled + 1);
  TB_CHECK(late == 0, "descriptor read in cycle %" PRIu64 ", %" PRIu64 " cycles after the reads were done in %" PRIu64
           " with ENABLE clear", late, late - settled, settled);

  const uint32_t window = static_cast<uint16_t>(window_hi - window_lo);
  std::vector<uint16_t> read_after;
  for (const SlotRead &read : slot_reads) {
    if (read.cycle <= disable.accept_cycle) continue;
    const uint32_t from_lo = (read.first + ring_size - window_lo % ring_size) % ring_size;
    TB_CHECK(from_lo + read.count <= window,
             "descriptor read in cycle %" PRIu64 " of slots %u to %u after the ENABLE clear, window %u to %u",
             read.cycle, read.first, read.first + read.count - 1, window_lo, window_hi);
    for (int k = 0; k < read.count; k++) read_after.push_back(static_cast<uint16_t>(window_lo + from_lo + k));
  }
  for (const auto &[slot, reads] : reads_of_slot)
    TB_CHECK(reads == 1, "descriptor slot %u read %d times", slot, reads);

  const uint16_t fetched = static_cast<uint16_t>(bench.read(reg::kDescCons));
  TB_CHECK(fetched >= 1, "the descriptor read outstanding when ENABLE was cleared was not taken");
  TB_CHECK(fetched == reads_of_slot.size(), "DESC_CONS reads %u with %zu descriptor slots read", fetched,
           reads_of_slot.size());
  TB_CHECK(bench.sb.records == fetched, "%llu records for %u descriptors fetched",
           static_cast<unsigned long long>(bench.sb.records), fetched);
  for (uint16_t index : read_after)
    TB_CHECK(record_of(bench, index) != nullptr, "descriptor %u read after the ENABLE clear has no record", index);
  TB_INFO("DESC_CONS reads %u of 3 with ENABLE clear, %zu descriptors read after the clear", fetched,
          read_after.size());

  // the rest of the ring once ENABLE is set again
  bench.sw.enable(true);
  bench.sw.wait_done(kJobTimeout);
  TB_CHECK(bench.read(reg::kDescCons) == window_hi, "DESC_CONS reads %u after ENABLE was set again, DESC_PROD %u",
           bench.read(reg::kDescCons), window_hi);
  for (uint16_t index = 0; index < window_hi; index++) {
    TB_CHECK(reads_of_slot[index % ring_size] == 1, "descriptor slot %u read %d times", index,
             reads_of_slot[index % ring_size]);
    TB_CHECK(record_of(bench, index) != nullptr, "descriptor %u has no record", index);
  }

  // RING_RESET and ENABLE in one write, with ENABLE clear and the block idle before it
  bench.sw.enable(false);
  bench.wait([&] { return (bench.read(reg::kStatus) & reg::kIdle) != 0; }, 10000, "STATUS.IDLE");
  bench.write(reg::kCtrl, reg::kEnable | reg::kRingReset);
  TB_CHECK(bench.read(reg::kCtrl) == reg::kEnable, "CTRL reads 0x%x after a write of ENABLE and RING_RESET",
           bench.read(reg::kCtrl));
  for (uint16_t addr : {reg::kDescProd, reg::kDescCons, reg::kCplProd, reg::kCplCons}) {
    const uint32_t value = bench.read(addr);
    TB_CHECK(value == 0, "register 0x%03x reads %u after a write of ENABLE and RING_RESET", addr, value);
  }
  bench.sw.ring_reset();
  bench.sw.enable(true);
  bench.sw.run(env.work.job(1, 0, 16, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

// aborts from before the doorbell to after the descriptor data, with a read of the job's entry beside each
TB_TEST(abort_in_descriptor_fetch, 0x5EED1107, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  fixed_schedule(bench, 20);
  bench.sw.mode = Consume::Hold;
  LatencyRule slow;
  slow.lo = bench.sw.rings.desc_base;
  slow.hi = bench.sw.rings.desc_base + (uint64_t{64} << bench.sw.rings.desc_log2);
  slow.extra = 200;
  slow.applies = Transfers::kReads;
  bench.axi.latency_rules.push_back(slow);
  PortWatch watch(bench);
  bench.axi.add_observer(&watch);
  watch_descriptors(watch, bench.sw.rings);
  env.start();
  env.work.sequence(1, 200);
  env.work.sequence(2, 200);
  const Descriptor other = env.work.job(1, 0, 200, 1, false);
  const Descriptor target = env.work.job(2, 0, 200, 1, false);

  // the target's entry, looked up while its descriptor is read and again once it runs
  bench.sw.submit(other, expect_ok());
  const uint16_t first = bench.sw.submit(target, expect_ok());
  const uint64_t calibration = ring_doorbell(bench);
  const uint64_t lag = write_lag(bench);
  bench.wait([&] { return watch.descriptor_read_from(calibration) != 0; }, 2000, "the descriptor read");
  const uint64_t address = watch.descriptor_read_from(calibration) - calibration;
  int entry = find_entry(bench, first);
  const bool listed_in_fetch = entry >= 0;
  bench.wait([&] { return watch.descriptor_data > calibration; }, 2000, "the descriptor data");
  const uint64_t data = watch.descriptor_data - calibration;
  if (entry < 0) entry = find_entry(bench, first);
  bench.sw.wait_done(kJobTimeout);
  consume(bench);
  TB_CHECK(entry >= 0, "the target was never seen in JOB_STATUS");
  TB_INFO("descriptor read %" PRIu64 " and its data %" PRIu64 " cycles after the doorbell, entry %d %s", address, data,
          entry, listed_in_fetch ? "listed during the read" : "listed only after the data");

  std::vector<int64_t> moments;
  for (int d = -2; d <= 2; d++) moments.push_back(static_cast<int64_t>(address) + d);
  moments.push_back(static_cast<int64_t>(address + data) / 2);
  for (int d = -2; d <= 4; d++) moments.push_back(static_cast<int64_t>(data) + d);
  moments.push_back(static_cast<int64_t>(data) + 12);

  int aborted = 0;
  int listed = 0;
  auto attempt = [&](int64_t moment, bool before_doorbell) {
    bench.write(reg::kErrClear, 1);
    const uint32_t aborts = bench.read(reg::counter(reg::kAborts));
    bench.sw.submit(other, expect_ok());
    const uint16_t index = bench.sw.submit(target, expect_status({kOk, kAborted}));
    uint64_t abort_id = 0;
    uint64_t look_id = 0;
    uint64_t doorbell = 0;
    if (before_doorbell) {
      abort_id = bench.regs.enqueue_write(reg::kAbort, index);
      doorbell = ring_doorbell(bench);
    } else {
      doorbell = ring_doorbell(bench);
      tick_to_accept(bench, doorbell + static_cast<uint64_t>(moment), lag);
      abort_id = bench.regs.enqueue_write(reg::kAbort, index);
      look_id = bench.regs.enqueue_side_read(job_status_addr(entry));
    }
    wait_ops(bench, {abort_id, look_id}, "the abort");
    bench.sw.wait_done(kJobTimeout);
    consume(bench);

    const uint8_t status = status_of(bench, index);
    const AxilOp &abort = bench.regs.op(abort_id);
    const int64_t offset = static_cast<int64_t>(abort.accept_cycle) - static_cast<int64_t>(doorbell);
    if (before_doorbell)
      TB_CHECK(status == kOk, "abort of descriptor %u before its doorbell ended it %s", index, status_name(status));
    if (look_id) {
      const AxilOp &look = bench.regs.op(look_id);
      listed += holds(look.result, index);
      if (holds(look.result, index) && look.accept_cycle <= abort.accept_cycle)
        TB_CHECK(status == kAborted, "abort %+lld cycles from the doorbell, with the job in entry %d, ended it %s",
                 static_cast<long long>(offset), entry, status_name(status));
    }
    aborted += status == kAborted;
    check_counter(bench, reg::kAborts, aborts + (status == kAborted ? 1 : 0), "aborts");
    if (status == kAborted) {
      check_first_error(bench, kAborted, index, 0, 0);
    } else {
      TB_CHECK(bench.read(reg::kErrCode) == 0, "ERR_CODE %u after an abort without effect", bench.read(reg::kErrCode));
    }
    TB_INFO("abort %+lld cycles from the doorbell: %s", static_cast<long long>(offset), status_name(status));
  };

  attempt(0, true);
  for (int64_t moment : moments) attempt(moment, false);
  TB_CHECK(aborted > 0, "no abort in the descriptor fetch took effect");
  TB_INFO("%d of %zu aborts ended the job, %d with the job seen in entry %d beside the abort", aborted,
          moments.size() + 1, listed, entry);
  env.finish();
}

// aborts from before the last output write response of a job to after its record address
TB_TEST(abort_meets_last_write, 0x5EED110F, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  fixed_schedule(bench, 20);
  bench.sw.mode = Consume::Hold;
  PortWatch watch(bench);
  bench.axi.add_observer(&watch);
  env.start();
  env.work.sequence(1, 32);
  const Descriptor job = env.work.job(1, 0, 32, 1, false);

  Aim aim;
  bench.sw.submit(job, expect_ok());
  const uint64_t calibration = ring_doorbell(bench);
  bench.sw.wait_done(kJobTimeout);
  consume(bench);
  aim.learn(calibration, watch.record_address);
  const int gap = static_cast<int>(watch.record_address - watch.result_response);
  const uint64_t lag = write_lag(bench);
  TB_INFO("record address %d cycles after the last output write response", gap);

  int aborted = 0;
  int completed = 0;
  sweep(-gap - 2, 1, [&](int delta) {
    const uint32_t aborts = bench.read(reg::counter(reg::kAborts));
    const uint16_t index = bench.sw.submit(job, expect_status({kOk, kAborted}));
    const uint64_t doorbell = ring_doorbell(bench);
    tick_to_accept(bench, doorbell + aim.span(doorbell) + delta, lag);
    const uint64_t accepted = access(bench, bench.regs.enqueue_write(reg::kAbort, index), "the abort").accept_cycle;
    bench.sw.wait_done(kJobTimeout);
    consume(bench);

    // an aborted job writes its record early, so only a completed one shows the schedule
    const uint8_t status = status_of(bench, index);
    const int64_t aimed = static_cast<int64_t>(accepted) - static_cast<int64_t>(doorbell + aim.span(doorbell));
    if (status == kOk) aim.learn(doorbell, watch.record_address);
    const int64_t offset = static_cast<int64_t>(accepted) - static_cast<int64_t>(watch.record_address);
    const int64_t from_response = static_cast<int64_t>(accepted) - static_cast<int64_t>(watch.result_response);
    if (from_response < 0)
      TB_CHECK(status == kAborted, "abort accepted %lld cycles before the last output write response ended the job %s",
               static_cast<long long>(-from_response), status_name(status));
    if (offset >= 0)
      TB_CHECK(status == kOk, "abort accepted %lld cycles after the record address ended the job %s",
               static_cast<long long>(offset), status_name(status));
    check_counter(bench, reg::kAborts, aborts + (status == kAborted ? 1 : 0), "aborts");
    aborted += status == kAborted;
    completed += status == kOk;
    TB_INFO("abort %+lld cycles from the last output write response, %+lld from the record address: %s",
            static_cast<long long>(from_response), static_cast<long long>(offset), status_name(status));
    return status == kOk ? offset : aimed;
  });
  TB_CHECK(aborted > 0 && completed > 0, "the sweep did not reach both outcomes");
  env.finish();
}

// two ABORT writes to one job, and an ABORT that reaches a job that has already failed
TB_TEST(abort_counted_per_write, 0x5EED110C, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  PortWatch watch(bench);
  bench.axi.add_observer(&watch);
  env.start();

  env.work.sequence(1, 2000);
  const uint16_t twice = bench.sw.run(env.work.job(1, 0, 2000, 1, false), expect_status({kAborted}));
  bench.wait([&] { return bench.sb.kv_beats > 0; }, kJobTimeout, "KV data of the first job");
  bench.sw.abort(twice);
  bench.sw.abort(twice);
  bench.sw.wait_done(kJobTimeout);
  check_counter(bench, reg::kAborts, 2, "aborts after two ABORT writes to one job");

  // a read error on page 3, then an ABORT beside a read of the job's entry
  const uint32_t aborts = bench.read(reg::counter(reg::kAborts));
  Sequence &sequence = env.work.sequence(2, 2000);
  const uint64_t bad_line = env.work.token_addr(sequence, 0, 3 * kPageTokens + 5, false);
  ErrorRule error;
  error.lo = bad_line;
  error.hi = bad_line + 64;
  bench.axi.error_rules.push_back(error);
  const uint16_t failed = bench.sw.run(env.work.job(2, 0, 2000, 1, false), expect_status({kReadError, kAborted}));
  int entry = -1;
  bench.wait([&] { return (entry = find_entry(bench, failed)) >= 0; }, 20000, "the job in JOB_STATUS");
  bench.wait([&] { return watch.error_beat != 0; }, kJobTimeout, "the error beat");
  bench.wait([&] { return (bench.read(job_status_addr(entry)) >> 16 & 0xFF) != 0; }, 2000, "the error in JOB_STATUS");
  const uint64_t abort_id = bench.regs.enqueue_write(reg::kAbort, failed);
  const uint64_t look_id = bench.regs.enqueue_side_read(job_status_addr(entry));
  wait_ops(bench, {abort_id, look_id}, "the abort");
  bench.sw.wait_done(kJobTimeout);
  consume(bench);

  const AxilOp &look = bench.regs.op(look_id);
  const uint32_t state = (look.result >> 24) & 7;
  TB_CHECK(state >= 1, "JOB_STATUS%d state %u beside the ABORT", entry, state);
  TB_INFO("JOB_STATUS%d reads 0x%08x beside the ABORT, %lld cycles after the error beat", entry, look.result,
          static_cast<long long>(bench.regs.op(abort_id).accept_cycle) - static_cast<long long>(watch.error_beat));
  TB_CHECK(status_of(bench, failed) == kReadError, "a job that had failed ended %s after an ABORT",
           status_name(status_of(bench, failed)));
  const uint64_t abort_cycle = bench.regs.op(abort_id).accept_cycle;
  if (holds(look.result, failed) && state <= 3 && abort_cycle < watch.record_address)
    check_counter(bench, reg::kAborts, aborts + 1, "aborts after an ABORT of a job that had failed");
  else
    TB_ERROR("the ABORT in cycle %" PRIu64 " did not reach the failed job (JOB_STATUS 0x%08x, record in %" PRIu64 ")",
             abort_cycle, look.result, watch.record_address);
  env.finish();
}

// every read-write register written with all ones, and KV_HEADS above its field
TB_TEST(reg_write_masks, 0x5EED110D, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.reset();

  struct Mask {
    uint16_t addr;
    uint32_t want;
    const char *name;
  };
  const Mask masks[] = {
      {reg::kDescBaseLo, 0xFFFFFFC0, "DESC_BASE_LO"},   {reg::kDescBaseHi, 0xFFFFFFFF, "DESC_BASE_HI"},
      {reg::kDescSize, 1, "DESC_SIZE"},                 {reg::kCplBaseLo, 0xFFFFFFC0, "CPL_BASE_LO"},
      {reg::kCplBaseHi, 0xFFFFFFFF, "CPL_BASE_HI"},     {reg::kCplSize, 1, "CPL_SIZE"},
      {reg::kIrqEnable, 0x7, "IRQ_ENABLE"},             {reg::kIrqCoalCount, 0xFFFF, "IRQ_COAL_COUNT"},
      {reg::kIrqCoalTimer, 0xFFFFFF, "IRQ_COAL_TIMER"}, {reg::kPartLen, 4096, "PART_LEN"},
      {reg::kSoftmaxScale, 0xFFFFFFFF, "SOFTMAX_SCALE"}, {reg::kPoolBaseLo, 0xFFFFF800, "POOL_BASE_LO"},
      {reg::kPoolBaseHi, 0xFFFFFFFF, "POOL_BASE_HI"},   {reg::kPoolPages, 0xFFFFFFFF, "POOL_PAGES"},
      {reg::kScaleBaseLo, 0xFFFFFFC0, "SCALE_BASE_LO"}, {reg::kScaleBaseHi, 0xFFFFFFFF, "SCALE_BASE_HI"},
  };
  for (const Mask &mask : masks) {
    bench.write(mask.addr, 0xFFFFFFFF);
    const uint32_t got = bench.read(mask.addr);
    TB_CHECK(got == mask.want, "%s reads 0x%08x after a write of all ones, expected 0x%08x", mask.name, got, mask.want);
  }

  // KV_HEADS takes 1 to 255 and ignores any other 32-bit value
  const std::pair<uint32_t, uint32_t> heads[] = {
      {255, 255}, {0xFFFFFFFF, 255}, {0x101, 255}, {0x100, 255}, {0, 255},
      {3, 3},     {0x101, 3},        {0xFFFFFFFF, 3}, {1, 1},    {0x1FF, 1},
  };
  for (const auto &[value, want] : heads) {
    bench.write(reg::kKvHeads, value);
    const uint32_t got = bench.read(reg::kKvHeads);
    TB_CHECK(got == want, "KV_HEADS reads %u after a write of 0x%x, expected %u", got, value, want);
  }
  bench.write(reg::kIrqEnable, 0);
  bench.write(reg::kSoftmaxScale, kDefaultSoftmaxScale);
  env.finish();
}

// record writes answered SLVERR still count as records for CPL_PROD, the counters and the interrupts
TB_TEST(record_write_error_counted, 0x5EED110E, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  PortWatch watch(bench);
  bench.axi.add_observer(&watch);
  env.start();
  env.work.sequence(1, 40);
  bench.sw.run(env.work.job(1, 0, 40, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  bench.write(reg::kIrqStatus, 0x7);

  auto fail_slot = [&](int slot) {
    ErrorRule error;
    error.lo = bench.sw.rings.cpl_base + 16 * slot;
    error.hi = error.lo + 16;
    error.write = true;
    bench.axi.error_rules.push_back(error);
  };
  auto settle = [&] {
    const uint64_t until = watch.record_response + kIrqSetBound + 1;
    if (bench.cycle() < until) bench.tick(until - bench.cycle());
  };

  // an OK job
  fail_slot(1);
  bench.sw.run(env.work.job(1, 0, 33, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  settle();
  TB_CHECK(bench.read(reg::kIrqStatus) == (reg::kIrqCompletion | reg::kIrqRingError),
           "IRQ_STATUS 0x%x after an OK record answered SLVERR", bench.read(reg::kIrqStatus));
  check_counter(bench, reg::kJobsDone, 2, "OK records");
  bench.write(reg::kIrqStatus, 0x7);

  // a failed job
  fail_slot(2);
  Descriptor bad = env.work.job(1, 0, 21, 1, false);
  bench.poke16(bad.query_ptr + 2 * 9, 0x7FC0);
  bench.sw.run(bad, expect_status({kQueryInvalid}));
  bench.sw.wait_done(kJobTimeout);
  settle();
  TB_CHECK(bench.read(reg::kIrqStatus) == (reg::kIrqCompletion | reg::kIrqJobError | reg::kIrqRingError),
           "IRQ_STATUS 0x%x after a failed record answered SLVERR", bench.read(reg::kIrqStatus));
  check_counter(bench, reg::kJobsFailed, 1, "failed records");
  TB_CHECK(bench.read(reg::kCplProd) == 3, "CPL_PROD %u after three records", bench.read(reg::kCplProd));
  TB_CHECK(bench.sb.lost_records == 2, "%llu records lost", static_cast<unsigned long long>(bench.sb.lost_records));
  env.finish();
}

// resets of eight cycles with a KV burst half delivered, a write burst short of its wlast and a record unanswered
TB_TEST(reset_mid_burst, 0x5EED1108, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  PortWatch watch(bench);
  bench.axi.add_observer(&watch);
  env.start();
  bool hit = false;
  uint8_t next_seq = 1;

  auto traffic = [&] {
    for (int i = 0; i < 3; i++) {
      const uint8_t seq = next_seq++;
      env.work.sequence(seq, 95, 96);
      bench.sw.submit(env.work.job(seq, 0, i == 0 ? 96 : 95, 1, i == 0), expect_ok());
    }
    bench.sw.doorbell();
  };

  auto reset_then_clean_batch = [&](const char *what) {
    bench.wait([&] { return hit; }, kJobTimeout, what);
    hit = false;
    uint64_t status_id = 0;
    const uint64_t release = reset_with(bench, kShortReset, [&] { status_id = bench.regs.enqueue_read(reg::kStatus); });
    check_first_cycle(bench, status_id, release, "STATUS read");
    TB_CHECK(bench.regs.op(status_id).result == reg::kIdle, "STATUS reads 0x%x in the first cycle after reset (%s)",
             bench.regs.op(status_id).result, what);
    watch.read_beat_hook = nullptr;
    watch.write_address_hook = nullptr;
    bench.axi.config.w_stall = 0.0;
    bench.axi.latency_rules.clear();
    check_clean_after_reset(bench);

    bench.sw.rings.desc_base += 0x100000;
    bench.sw.rings.cpl_base += 0x100000;
    bench.sw.init();
    const uint8_t seq = next_seq++;
    env.work.sequence(seq, 40, 48);
    bench.sw.submit(env.work.job(seq, 0, 41, 1, true), expect_append(kOk, 1));
    bench.sw.submit(env.work.job(seq, 0, 41, 1, false), expect_ok());
    bench.sw.doorbell();
    bench.sw.wait_done(kJobTimeout);
  };

  // read data half delivered
  watch.read_beat_hook = [&](const ReadBurst &burst, int beat) {
    if (burst.id < 8 && burst.len >= 15 && beat == burst.len / 2) hit = true;
  };
  traffic();
  reset_then_clean_batch("a KV burst half delivered");

  // write data half sent: wready is held low from the AW handshake of an output burst
  watch.write_address_hook = [&](WriteBurst &burst) {
    if (burst.id == kResultId && burst.len >= 1 && !hit) {
      bench.axi.config.w_stall = 1.0;
      hit = true;
    }
  };
  traffic();
  bench.wait([&] { return hit; }, kJobTimeout, "an output burst");
  bench.tick(4);
  TB_CHECK(bench.axi.writes_in_flight() > 0, "the output burst was complete before the reset");
  reset_then_clean_batch("an output burst short of its wlast");

  // a completion record whose write response is held back
  LatencyRule late;
  late.lo = bench.sw.rings.cpl_base;
  late.hi = bench.sw.rings.cpl_base + (uint64_t{16} << bench.sw.rings.cpl_log2);
  late.extra = 400;
  late.applies = Transfers::kWrites;
  bench.axi.latency_rules.push_back(late);
  watch.write_address_hook = [&](WriteBurst &burst) {
    if (burst.id == kRecordId) hit = true;
  };
  traffic();
  bench.wait([&] { return hit; }, kJobTimeout, "a completion record");
  bench.tick(40);
  TB_CHECK(bench.axi.writes_in_flight() > 0, "the completion record was answered before the reset");
  reset_then_clean_batch("a completion record unanswered");
  env.finish();
}

// one access of each kind in the first cycle after reset, with state to clear before each reset
TB_TEST(reset_first_cycle_kinds, 0x5EED1109, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();

  // a failed append and a running job
  env.work.sequence(3, 40, 80);
  Descriptor bad = env.work.job(3, 0, 41, 1, true);
  bench.poke16(bad.source_ptr + 2 * 7, 0x7FC0);
  bench.sw.submit(bad, expect_append(kSourceInvalid, 0));
  env.work.sequence(4, 2000);
  bench.sw.submit(env.work.job(4, 0, 2000, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.wait([&] { return bench.sb.records >= 1; }, kJobTimeout, "the failed append's record");
  TB_CHECK(seq_failed(bench, 3), "SEQ_FAILED of sequence 3 not set by its failed append");
  TB_CHECK((bench.read(reg::kIrqStatus) & reg::kIrqJobError) != 0, "JOB_ERROR not set by a failed job");

  // W1C and a read of the flags, both in the first cycle
  uint64_t clear_id = 0;
  uint64_t flags_id = 0;
  uint64_t release = reset_with(bench, kShortReset, [&] {
    clear_id = bench.regs.enqueue_write(reg::kIrqStatus, 0x7);
    flags_id = bench.regs.enqueue_side_read(reg::kSeqFailed);
  });
  check_first_cycle(bench, clear_id, release, "IRQ_STATUS W1C");
  check_first_cycle(bench, flags_id, release, "SEQ_FAILED0 read");
  TB_CHECK(bench.regs.op(flags_id).result == 0, "SEQ_FAILED0 reads 0x%08x in the first cycle after reset",
           bench.regs.op(flags_id).result);
  check_clean_after_reset(bench);
  TB_CHECK(!seq_failed(bench, 3), "SEQ_FAILED of sequence 3 kept through reset");

  // the failed position is appended again without SEQ_CLEAR
  bench.sw.init();
  bench.sw.run(env.work.job(3, 0, 41, 1, true), expect_append(kOk, 1));
  bench.sw.wait_done(kJobTimeout);

  // the job table entry of a running job, read in the first cycle
  env.work.sequence(5, 2000);
  const uint16_t running = bench.sw.run(env.work.job(5, 0, 2000, 1, false), expect_ok());
  int entry = -1;
  bench.wait([&] { return (entry = find_entry(bench, running)) >= 0; }, 20000, "the job in JOB_STATUS");
  uint64_t look_id = 0;
  release = reset_with(bench, kShortReset, [&] { look_id = bench.regs.enqueue_read(job_status_addr(entry)); });
  check_first_cycle(bench, look_id, release, "JOB_STATUS read");
  TB_CHECK(bench.regs.op(look_id).result >> 31 == 0, "JOB_STATUS%d reads 0x%08x in the first cycle after reset",
           entry, bench.regs.op(look_id).result);

  // ABORT of descriptor 0 in the first cycle, then descriptor 0 runs
  uint64_t abort_id = 0;
  release = reset_with(bench, kShortReset, [&] { abort_id = bench.regs.enqueue_write(reg::kAbort, 0); });
  check_first_cycle(bench, abort_id, release, "ABORT write");
  bench.sw.init();
  env.work.sequence(6, 24);
  const uint16_t index = bench.sw.run(env.work.job(6, 0, 24, 1, false), expect_ok());
  TB_CHECK(index == 0, "first descriptor after reset has index %u", index);
  bench.sw.wait_done(kJobTimeout);
  check_counter(bench, reg::kAborts, 0, "aborts");
  env.finish();
}

// DESC_PROD written in the first cycle after reset, legal and above the ring size
TB_TEST(reset_first_cycle_doorbell, 0x5EED110A, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  env.work.sequence(1, 600);
  bench.sw.run(env.work.job(1, 0, 600, 1, false), expect_ok());
  bench.wait([&] { return bench.sb.kv_beats > 0; }, kJobTimeout, "KV data of the first job");

  // the new rings keep the reset ring size of two entries
  Rings &rings = bench.sw.rings;
  rings.desc_base = 0x2'3000'0000ull;
  rings.desc_log2 = 1;
  rings.cpl_base = 0x2'3100'0000ull;
  rings.cpl_log2 = 2;
  env.work.sequence(2, 100);
  uint64_t doorbell_id = 0;
  uint64_t release = reset_with(bench, kShortReset, [&] {
    bench.sb.set_rings(rings.desc_base, rings.desc_log2, rings.cpl_base, rings.cpl_log2);
    bench.sw.submit(env.work.job(2, 0, 100, 1, false), expect_ok());
    doorbell_id = bench.regs.enqueue_write(reg::kDescProd, bench.sw.prod());
  });
  check_first_cycle(bench, doorbell_id, release, "doorbell");
  TB_CHECK(bench.read(reg::kDescProd) == 1, "DESC_PROD reads %u after a doorbell of 1", bench.read(reg::kDescProd));
  TB_CHECK(bench.read(reg::kDescCons) == 0, "DESC_CONS moved with ENABLE clear");
  TB_CHECK(bench.read(reg::kIrqStatus) == 0, "IRQ_STATUS 0x%x after a legal doorbell", bench.read(reg::kIrqStatus));
  const size_t reads_before = bench.sb.reads.size();
  bench.tick(200);
  TB_CHECK(bench.axi.idle() && bench.sb.reads.size() == reads_before, "a transfer was issued with ENABLE clear");

  bench.sw.init();
  bench.sw.wait_done(kJobTimeout);
  TB_CHECK(bench.sb.reads.size() > reads_before && bench.sb.reads[reads_before].addr == rings.desc_base,
           "the first read after ENABLE is not slot 0 of the descriptor ring");

  // above the ring size: refused
  release = reset_with(bench, kShortReset, [&] { doorbell_id = bench.regs.enqueue_write(reg::kDescProd, 3); });
  check_first_cycle(bench, doorbell_id, release, "refused doorbell");
  TB_CHECK(bench.read(reg::kDescProd) == 0, "DESC_PROD reads %u after a refused doorbell", bench.read(reg::kDescProd));
  TB_CHECK(bench.read(reg::kIrqStatus) == reg::kIrqRingError, "IRQ_STATUS 0x%x after a refused doorbell",
           bench.read(reg::kIrqStatus));
  bench.write(reg::kIrqStatus, reg::kIrqRingError);
  bench.sw.init();
  bench.sw.run(env.work.job(2, 0, 100, 1, false), expect_ok());
  bench.sw.wait_done(kJobTimeout);
  env.finish();
}

// ERR_CLEAR and then SEQ_CLEAR swept across the error beat that fails an append
TB_TEST(clears_meet_append_failure, 0x5EED110B, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  fixed_schedule(bench, 20);
  bench.sw.mode = Consume::Hold;
  PortWatch watch(bench);
  bench.axi.add_observer(&watch);
  env.start();
  constexpr uint8_t kSeq = 2;
  env.work.sequence(kSeq, 40, 80);
  const Descriptor append = env.work.job(kSeq, 0, 41, 1, true);
  ErrorRule error;
  error.lo = append.source_ptr;
  error.hi = append.source_ptr + 64;
  bench.axi.error_rules.push_back(error);

  auto launch = [&] {
    const uint16_t index = bench.sw.submit(append, expect_append(kReadError, 0));
    return std::make_pair(index, ring_doorbell(bench));
  };
  auto finish_attempt = [&] {
    bench.sw.wait_done(kJobTimeout);
    consume(bench);
  };

  Aim aim;
  const uint64_t calibration = launch().second;
  finish_attempt();
  aim.learn(calibration, watch.error_beat);
  const uint64_t lag = write_lag(bench);
  TB_CHECK(seq_failed(bench, kSeq), "the append's source error did not set SEQ_FAILED");
  bench.sw.seq_clear(kSeq);

  // races the clear at register addr against the error beat, returning the accept offset
  auto race = [&](uint16_t addr, uint32_t data, int delta) {
    const auto [index, doorbell] = launch();
    tick_to_accept(bench, doorbell + aim.span(doorbell) + delta, lag);
    const uint64_t accepted = access(bench, bench.regs.enqueue_write(addr, data), "the clear").accept_cycle;
    finish_attempt();
    aim.learn(doorbell, watch.error_beat);
    return std::make_pair(index, static_cast<int64_t>(accepted) - static_cast<int64_t>(watch.error_beat));
  };

  // the log holds the failure of the attempt before
  std::string log_outcomes;
  sweep(-6, 3, [&](int delta) {
    const auto [index, offset] = race(reg::kErrClear, 1, delta);
    const uint32_t code = bench.read(reg::kErrCode);
    const uint32_t desc = bench.read(reg::kErrDesc);
    const bool logged = code == kReadError && desc == index;
    if (offset <= 0)
      TB_CHECK(logged, "ERR_CLEAR accepted %lld cycles from the error beat lost the failure (ERR_CODE %u, ERR_DESC %u)",
               static_cast<long long>(offset), code, desc);
    log_outcomes += " " + std::to_string(offset) + (logged ? ":1" : ":0");
    bench.sw.seq_clear(kSeq);
    return offset;
  });

  // the flag is clear before each attempt
  std::string flag_outcomes;
  sweep(-6, 3, [&](int delta) {
    const int64_t offset = race(reg::kSeqClear, kSeq, delta).second;
    const bool flag = seq_failed(bench, kSeq);
    if (offset <= 0)
      TB_CHECK(flag, "SEQ_CLEAR accepted %lld cycles from the error beat cleared the new failure",
               static_cast<long long>(offset));
    flag_outcomes += " " + std::to_string(offset) + (flag ? ":1" : ":0");
    bench.sw.seq_clear(kSeq);
    return offset;
  });
  TB_INFO("ERR_CLEAR offset from the error beat, failure logged:%s", log_outcomes.c_str());
  TB_INFO("SEQ_CLEAR offset from the error beat, flag set:%s", flag_outcomes.c_str());
  env.finish();
}

}  // namespace tb
