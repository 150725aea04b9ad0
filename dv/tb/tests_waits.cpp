#include <algorithm>
#include <array>
#include <functional>

#include "tests.h"

namespace tb {

namespace {

Expect expect_append_ok() {
  Expect expect = expect_ok();
  expect.committed = 1;
  return expect;
}

uint64_t kv_page_addr(const Env &env, const Sequence &sequence, uint32_t block, bool value) {
  return env.work.layout.pool_base + uint64_t{kPageBytes} * (sequence.entries.at(block) + (value ? 1 : 0));
}

uint64_t kv_reads(const Env &env, const Sequence &sequence) {
  uint64_t count = 0;
  for (uint32_t block = 0; block < sequence.entries.size(); block++)
    count += read_bursts_in(env.bench, kv_page_addr(env, sequence, block, false),
                            kv_page_addr(env, sequence, block, true) + kPageBytes);
  return count;
}

// short jobs of their own sequences, compared byte for byte
void clean_jobs(Env &env, uint8_t *next_seq, int count) {
  Bench &bench = env.bench;
  for (int j = 0; j < count; j++) {
    const uint8_t id = (*next_seq)++;
    const auto len = static_cast<uint32_t>(bench.rng.range(17, 96));
    const bool append = j % 3 == 0;
    env.work.sequence(id, append ? len - 1 : len, len);
    bench.sw.submit(env.work.job(id, 0, len, 1, append), append ? expect_append_ok() : expect_ok());
  }
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
}

// One job of four blocks meets a fault while two jobs of other sequences share the ports
// with it. With a memory latency of 2 to 6 cycles every reorder slot is taken again as
// soon as the block allows.
void faulted_job(Env &env, uint8_t *next_seq, const char *what, uint8_t status,
                 const std::function<void(Env &, Sequence &)> &fault) {
  Bench &bench = env.bench;
  const uint8_t id = (*next_seq)++;
  Sequence &sequence = env.work.sequence(id, 64);
  fault(env, sequence);
  for (int j = 0; j < 2; j++) {
    const uint8_t other = (*next_seq)++;
    env.work.sequence(other, 48 + 16 * j);
    bench.sw.submit(env.work.job(other, 0, 48 + 16 * j, 1, false), expect_ok());
  }
  const uint16_t index = bench.sw.submit(env.work.job(id, 0, 64, 1, false), expect_status({status}));
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);
  const Job *job = bench.sb.find(index);
  TB_CHECK(job && job->done, "%s: the faulted job has no record", what);
  TB_INFO("%s: ended %s", what, job ? status_name(job->record.status) : "without a record");
  clean_jobs(env, next_seq, 20);
}

// Two jobs of 32 tokens on one sequence, the first aborted a fixed time after its first
// KV read (never, when the delay is negative), then two short jobs. Returns the cycles
// from that read to the first job's record, and whether the abort took effect.
std::pair<uint64_t, bool> aborted_job(Env &env, Sequence &target, uint8_t *next_seq, int64_t delay) {
  Bench &bench = env.bench;
  const uint64_t reads = kv_reads(env, target);
  const Expect expect = delay < 0 ? expect_ok() : expect_status({kAborted, kOk});
  const uint16_t index = bench.sw.submit(env.work.job(target.id, 0, 32, 1, false), expect);
  bench.sw.submit(env.work.job(target.id, 0, 32, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.wait([&] { return kv_reads(env, target) > reads; }, kJobTimeout, "the first KV read of the aborted job");
  const uint64_t first_read = bench.cycle();
  if (delay >= 0) {
    bench.tick(static_cast<uint64_t>(delay));
    bench.sw.abort(index);
  }
  bench.sw.wait_done(kJobTimeout);
  clean_jobs(env, next_seq, 2);
  const Job *job = bench.sb.find(index);
  if (!job || !job->done) TB_FATAL("the aborted job has no record");
  return {job->record_cycle - first_read, job->record.status == kAborted};
}

}  // namespace

TB_TEST(slot_reuse_faults, 0x5EED0D01, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.axi.config.latency_min = 2;
  bench.axi.config.latency_max = 6;
  env.start();
  uint8_t next_seq = 10;

  // aborts swept over the life of a two-block job, from its first KV read to its record
  Sequence &target = env.work.sequence(1, 32);
  const uint64_t span = aborted_job(env, target, &next_seq, -1).first;
  int aborted = 0;
  int runs = 0;
  for (uint64_t delay = 0; delay <= span + 8; delay += 2) {
    aborted += aborted_job(env, target, &next_seq, static_cast<int64_t>(delay)).second ? 1 : 0;
    runs++;
  }
  TB_INFO("%d of %d aborts took effect, %llu cycles from the first KV read to the record without one", aborted, runs,
          static_cast<unsigned long long>(span));
  TB_CHECK(aborted > 0 && aborted < runs, "the abort sweep did not reach both sides of the job's end");
  check_counter(bench, reg::kAborts, static_cast<uint32_t>(aborted), "aborts");
  clean_jobs(env, &next_seq, 20);

  // a bad scale pair, a bad table entry and SLVERR on the last beat of a KV page, each on
  // the first, a middle and the last block
  for (uint32_t block : {0u, 1u, 3u}) {
    faulted_job(env, &next_seq, "invalid V scale", kScaleFault, [block](Env &e, Sequence &s) {
      e.work.set_scale(s.entries[block] + 1, 0xBF800000u);
    });
    faulted_job(env, &next_seq, "invalid table entry", kTableFault, [block](Env &e, Sequence &s) {
      e.bench.poke32(s.table + 4 * block, s.entries[block] | 0x80000000u);
    });
    for (bool value : {false, true}) {
      faulted_job(env, &next_seq, value ? "SLVERR on the last V beat" : "SLVERR on the last K beat", kReadError,
                  [block, value](Env &e, Sequence &s) {
                    ErrorRule rule;
                    rule.lo = kv_page_addr(e, s, block, value) + kPageBytes - 64;
                    rule.hi = rule.lo + 64;
                    e.bench.axi.error_rules.push_back(rule);
                  });
    }
  }
  env.finish();
}

namespace {

constexpr uint32_t kCombineParts = 120;
constexpr uint32_t kCombinePartLen = 16;

// AW-to-wlast waits of one job's output, log-sum-exp and partial bursts, and of every other burst
struct WriteWaitWatch : AxiObserver {
  WriteWaitWatch(const Descriptor &desc, uint32_t parts)
      : out_lo(desc.out_ptr),
        lse_lo(desc.out_ptr + kLseOffset),
        lse_hi(desc.out_ptr + kLseOffset + 4 * 8 * desc.n()),
        scratch_lo(desc.scratch_ptr),
        scratch_hi(desc.scratch_ptr + scratch_bytes(desc.n(), parts)) {}

  void on_read_address(const ReadBurst &burst) override {
    if (burst.addr >= scratch_hi || burst.end() <= scratch_lo) return;
    if (first_scratch_read == 0) first_scratch_read = burst.accept_cycle;
    last_scratch_read = burst.accept_cycle;
  }

  void on_write_response(const WriteBurst &burst) override {
    Kind kind = kOther;
    if (burst.addr < lse_hi && burst.end() > lse_lo) {
      kind = kLse;
      lse_aw.push_back(burst.accept_cycle);
    } else if (burst.addr >= out_lo && burst.addr < lse_lo) {
      kind = kOutput;
    } else if (burst.addr < scratch_hi && burst.end() > scratch_lo) {
      kind = kPartial;
    }
    bursts[kind]++;
    longest[kind] = std::max(longest[kind], burst.data_wait);
  }

  enum Kind { kOutput, kLse, kPartial, kOther, kKinds };
  uint64_t out_lo;
  uint64_t lse_lo;
  uint64_t lse_hi;
  uint64_t scratch_lo;
  uint64_t scratch_hi;
  uint64_t first_scratch_read = 0;
  uint64_t last_scratch_read = 0;
  std::vector<uint64_t> lse_aw;
  std::array<uint64_t, kKinds> bursts{};
  std::array<uint64_t, kKinds> longest{};
};

}  // namespace

// An n = 4 job of 120 partitions combines while a decode batch of 24 appends runs, with
// wready withheld in 20% of cycles. The harness bounds every AW-to-wlast wait.
TB_TEST(combine_n4_writes, 0x5EED0D02, 32) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.axi.config.w_stall = 0.2;
  env.start();

  const uint32_t len = kCombineParts * kCombinePartLen;
  env.work.sequence(1, len);
  const Descriptor combine = env.work.job(1, 0, len, 4, false, kCombinePartLen);
  WriteWaitWatch watch(combine, kCombineParts);
  bench.axi.add_observer(&watch);

  const uint32_t part_len = bench.sw.cfg.part_len;
  Config config = bench.sw.cfg;
  config.part_len = kCombinePartLen;
  bench.sw.configure(config);
  bench.sw.run(combine, expect_ok());
  bench.wait([&] { return read_bursts_in(bench, combine.query_ptr, combine.query_ptr + 8192) > 0; }, 20000,
             "the first Q read of the combining job");
  config.part_len = part_len;
  bench.sw.configure(config);

  // the batch runs through the combine's scratch reads and its output writes
  bench.wait([&] { return watch.first_scratch_read != 0; }, 2'000'000, "the first scratch read of the combine");
  for (uint8_t s = 2; s < 26; s++) {
    const auto batch_len = static_cast<uint32_t>(bench.rng.range(256, 1024));
    env.work.sequence(s, batch_len - 1, batch_len);
    bench.sw.submit(env.work.job(s, 0, batch_len, 1, true), expect_append_ok());
  }
  bench.sw.doorbell();
  bench.sw.wait_done(2'000'000);

  static const char *const kKindNames[] = {"output", "log-sum-exp", "partial", "other"};
  for (int kind = 0; kind < WriteWaitWatch::kKinds; kind++)
    TB_INFO("%s bursts: %llu, longest AW to wlast %llu cycles", kKindNames[kind],
            static_cast<unsigned long long>(watch.bursts[kind]), static_cast<unsigned long long>(watch.longest[kind]));
  for (uint64_t aw : watch.lse_aw)
    TB_INFO("log-sum-exp AW in cycle %llu, scratch reads issued from cycle %llu to %llu",
            static_cast<unsigned long long>(aw), static_cast<unsigned long long>(watch.first_scratch_read),
            static_cast<unsigned long long>(watch.last_scratch_read));
  TB_CHECK(watch.bursts[WriteWaitWatch::kLse] > 0, "no log-sum-exp burst of the combining job was written");
  TB_CHECK(watch.bursts[WriteWaitWatch::kPartial] >= kCombineParts, "only %llu partial bursts were written",
           static_cast<unsigned long long>(watch.bursts[WriteWaitWatch::kPartial]));
  env.finish();
}

namespace {

// write addresses and responses that touch the K or V lines of one position
struct RewriteWatch : AxiObserver {
  RewriteWatch(uint64_t k_line, uint64_t v_line) : k_line(k_line), v_line(v_line) {}

  bool touches(const WriteBurst &burst) const {
    return (burst.addr < k_line + kTokenBytes && burst.end() > k_line) ||
           (burst.addr < v_line + kTokenBytes && burst.end() > v_line);
  }

  void on_write_address(WriteBurst &burst) override {
    if (touches(burst)) addresses.push_back(burst.accept_cycle);
  }

  void on_write_response(const WriteBurst &burst) override {
    if (touches(burst)) responses.push_back(burst.accept_cycle);
  }

  uint64_t k_line;
  uint64_t v_line;
  std::vector<uint64_t> addresses;
  std::vector<uint64_t> responses;
};

}  // namespace

// An append and a younger rewrite of the same position, the older write answered 5,000
// cycles late. The younger write must not hold the write channel while it waits, so the
// jobs of other sequences behind it complete during the wait.
TB_TEST(append_rewrite_write_hold, 0x5EED0D03, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_write_log = true;
  env.start();

  const uint32_t pos = 37;
  Sequence &sequence = env.work.sequence(1, pos, pos + 16);
  const uint64_t k_line = env.work.token_addr(sequence, 0, pos, false);
  const uint64_t v_line = env.work.token_addr(sequence, 0, pos, true);
  constexpr int kLateResponse = 5000;
  bench.axi.latency_rules.push_back(LatencyRule{k_line, k_line + kTokenBytes, kLateResponse, Transfers::kWrites});
  bench.axi.latency_rules.push_back(LatencyRule{v_line, v_line + kTokenBytes, kLateResponse, Transfers::kWrites});
  RewriteWatch watch(k_line, v_line);
  bench.axi.add_observer(&watch);

  bench.sw.submit(env.work.job(1, 0, pos + 1, 1, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, pos + 1, 1, true), expect_append_ok());
  std::vector<uint16_t> others;
  for (uint8_t s = 2; s < 10; s++) {
    const uint32_t len = 60 + 40 * s;
    env.work.sequence(s, len);
    others.push_back(bench.sw.submit(env.work.job(s, 0, len, 1, false), expect_ok()));
  }
  bench.sw.doorbell();

  // every write to the position before the first response is the older append's
  bench.wait([&] { return !watch.responses.empty(); }, kJobTimeout, "the older append's first write response");
  const uint64_t first_response = bench.cycle();
  const size_t older_bursts = watch.addresses.size();
  const uint64_t older_aw = older_bursts ? watch.addresses.front() : 0;
  int done_before = 0;
  for (uint16_t index : others) {
    const Job *job = bench.sb.find(index);
    if (job && job->done) done_before++;
  }
  bench.sw.wait_done(kJobTimeout);

  const uint64_t younger_aw = watch.addresses.size() > older_bursts ? watch.addresses[older_bursts] : 0;
  TB_INFO("older writes accepted from cycle %llu, first answered in cycle %llu, younger writes accepted from cycle "
          "%llu, %d of %zu jobs of other sequences done before the first answer",
          static_cast<unsigned long long>(older_aw), static_cast<unsigned long long>(first_response),
          static_cast<unsigned long long>(younger_aw), done_before, others.size());
  TB_CHECK(older_bursts > 0 && watch.addresses.size() == 2 * older_bursts,
           "%zu write bursts to the position before its first response and %zu after it", older_bursts,
           watch.addresses.size() - older_bursts);
  TB_CHECK(done_before == static_cast<int>(others.size()),
           "only %d of %zu jobs of other sequences completed while the younger write waited", done_before,
           others.size());

  uint8_t stored[kTokenBytes];
  uint8_t expected[kTokenBytes];
  for (uint64_t line : {k_line, v_line}) {
    bench.mem.read(line, stored, kTokenBytes);
    bench.ref.read(line, expected, kTokenBytes);
    TB_CHECK(std::equal(stored, stored + kTokenBytes, expected), "0x%" PRIx64 " does not hold the younger token", line);
  }
  env.finish();
}

}  // namespace tb
