#include <algorithm>

#include "tests.h"

namespace tb {

namespace {

Expect expect_append_ok() {
  Expect expect = expect_ok();
  expect.committed = 1;
  return expect;
}

uint64_t writes_in(const Bench &bench, uint64_t lo, uint64_t hi) {
  uint64_t count = 0;
  for (const auto &write : bench.sb.writes)
    if (write.strobe != 0 && write.addr < hi && write.addr + 64 > lo) count++;
  return count;
}

// Two one-token appends write position pos, the older one answered late, so the younger write waits
// for the older reservation of the same lines. A read job then sees the younger token.
void rewrite_one_token(uint64_t seed, uint32_t pos, int rewrites) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sb.keep_write_log = true;
  env.start();
  Sequence &sequence = env.work.sequence(1, pos, pos + 16);

  const uint64_t k_line = env.work.token_addr(sequence, 0, pos, false);
  const uint64_t v_line = env.work.token_addr(sequence, 0, pos, true);
  const uint64_t scale_pair = env.work.scale_addr(env.work.k_page(sequence, 0, pos));
  bench.axi.latency_rules.push_back(LatencyRule{k_line, k_line + kTokenBytes, 1500});
  bench.axi.latency_rules.push_back(LatencyRule{v_line, v_line + kTokenBytes, 1500});
  bench.axi.latency_rules.push_back(LatencyRule{scale_pair, scale_pair + 8, 1500});
  for (int j = 0; j <= rewrites; j++) bench.sw.submit(env.work.job(1, 0, pos + 1, 1, true), expect_append_ok());
  bench.sw.submit(env.work.job(1, 0, pos + 1, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  // the youngest token is the one in memory, after one write per append
  uint8_t stored[kTokenBytes];
  uint8_t expected[kTokenBytes];
  for (uint64_t line : {k_line, v_line}) {
    bench.mem.read(line, stored, kTokenBytes);
    bench.ref.read(line, expected, kTokenBytes);
    TB_CHECK(std::equal(stored, stored + kTokenBytes, expected), "position %u does not hold the youngest token at 0x%" PRIx64,
             pos, line);
    TB_CHECK(writes_in(bench, line, line + kTokenBytes) == 2 * static_cast<uint64_t>(rewrites + 1),
             "position %u was written %" PRIu64 " times at 0x%" PRIx64, pos, writes_in(bench, line, line + kTokenBytes),
             line);
  }
  env.finish();
}

}  // namespace

TB_TEST(append_rewrite_one_token, 0x5EED0520, 8) { rewrite_one_token(seed, 37, 1); }

// position 48 opens page 3, so the scale pair is rewritten as well
TB_TEST(append_rewrite_opened_page, 0x5EED0521, 8) { rewrite_one_token(seed, 48, 2); }

}  // namespace tb
