#include "tests.h"

namespace tb {

namespace {

// an append whose tail page has a bad scale in its pair fails with the address of that scale
void tail_scale_fault(uint64_t seed, bool v_bad) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();
  Sequence &sequence = env.work.sequence(1, 20, 64);
  const uint64_t pair = env.work.scale_addr(env.work.k_page(sequence, 0, 20));
  bench.poke32(v_bad ? pair + 4 : pair, 0x7FC00000);

  Expect expect = expect_status({kScaleFault});
  expect.committed = 0;
  const uint16_t index = bench.sw.run(env.work.job(1, 0, 21, 1, true), expect);
  bench.sw.wait_done(kJobTimeout);
  check_first_error(bench, kScaleFault, index, v_bad ? pair + 4 : pair, v_bad ? pair + 4 : pair);
  env.finish();
}

}  // namespace

TB_TEST(append_tail_k_scale_fault_address, 0x5EED0801, 8) { tail_scale_fault(seed, false); }
TB_TEST(append_tail_v_scale_fault_address, 0x5EED0802, 8) { tail_scale_fault(seed, true); }

}  // namespace tb
