#include <limits>

#include "tests.h"

namespace tb {

// every read beat and write response is EXOKAY, which the block must treat as OKAY
TB_TEST(exokay_everywhere, 0x5EED0430, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = 32;
  for (bool write : {false, true}) {
    ErrorRule rule;
    rule.lo = 0;
    rule.hi = std::numeric_limits<uint64_t>::max();
    rule.write = write;
    rule.resp = kRespExokay;
    bench.axi.error_rules.push_back(rule);
  }
  env.start();

  Sequence &decode = env.work.sequence(1, 90);
  env.work.sequence(2, 47, 64);
  Expect append_ok = expect_ok();
  append_ok.committed = 1;
  bench.sw.submit(env.work.job(1, 0, 17, 1, false), expect_ok());
  bench.sw.submit(env.work.job(1, 0, decode.length, 1, false), expect_ok());
  bench.sw.submit(env.work.job(2, 0, 48, 1, true), append_ok);
  bench.sw.submit(env.work.job(2, 0, 49, 1, true), append_ok);
  bench.sw.submit(env.work.job(2, 0, 49, 1, false), expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  TB_CHECK(bench.sb.lost_records == 0, "%llu records lost", static_cast<unsigned long long>(bench.sb.lost_records));
  TB_CHECK((bench.read(reg::kIrqStatus) & (reg::kIrqJobError | reg::kIrqRingError)) == 0,
           "IRQ_STATUS 0x%x after EXOKAY responses", bench.read(reg::kIrqStatus));
  check_counter(bench, reg::kJobsDone, 5, "jobs done");
  check_counter(bench, reg::kReadErrors, 0, "read errors");
  check_counter(bench, reg::kWriteErrors, 0, "write errors");
  TB_CHECK(bench.read(reg::kErrCode) == 0, "ERR_CODE %u after EXOKAY responses", bench.read(reg::kErrCode));
  env.finish();
}

}  // namespace tb
