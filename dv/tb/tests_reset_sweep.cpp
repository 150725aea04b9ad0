#include <algorithm>
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

#include "tests.h"

namespace tb {

namespace {

// One append job (n = 1, L = 21, one partition) alone on its sequence, with a memory that
// answers every read and write after 20 cycles with every ready high. rst_n is low from the
// cycle K cycles after the one in which the doorbell was accepted (the edge of cycle A + K is the
// first that samples it low, as the edge of cycle A took the doorbell), and is held low for 8
// cycles (Interface, Clock and reset, Reset in mid-operation).
constexpr int kSweepLo = 60;
constexpr int kSweepHi = 120;
constexpr int kLatency = 20;
constexpr int kResetEdges = 8;
constexpr uint8_t kSeq = 7;
constexpr uint32_t kLength = 20;     // tokens in memory before the append
constexpr uint32_t kCapacity = 32;

Expect expect_append_committed() {
  Expect expect = expect_ok();
  expect.committed = 1;
  return expect;
}

// every handshake on the manager ports, with its cycle
struct Timeline : AxiObserver {
  explicit Timeline(Bench &bench) : bench(bench) {}

  struct Event {
    uint64_t cycle;
    std::string text;
  };

  void add(const char *format, int port, unsigned id, uint64_t addr, int len) {
    char text[96];
    snprintf(text, sizeof text, format, port, id, static_cast<unsigned long long>(addr), len);
    events.push_back({bench.cycle() + 1, text});
  }
  void on_read_address(const ReadBurst &b) override { add("AR port %d id %u 0x%llx len %d", b.port, b.id, b.addr, b.len); }
  void on_read_beat(const ReadBurst &b, int beat, uint8_t) override {
    if (beat == b.len) add("R last port %d id %u 0x%llx len %d", b.port, b.id, b.addr, b.len);
  }
  void on_write_address(WriteBurst &b) override { add("AW port %d id %u 0x%llx len %d", 4, b.id, b.addr, b.len); }
  void on_write_response(const WriteBurst &b) override { add("B port %d id %u 0x%llx len %d", 4, b.id, b.addr, b.len); }

  // the events from the doorbell's handshake on, as offsets from it
  std::vector<std::pair<int64_t, std::string>> since(uint64_t doorbell) const {
    std::vector<std::pair<int64_t, std::string>> out;
    for (const Event &e : events)
      if (e.cycle >= doorbell) out.emplace_back(static_cast<int64_t>(e.cycle - doorbell), e.text);
    return out;
  }

  Bench &bench;
  std::vector<Event> events;
};

uint64_t doorbell_accepted(Bench &bench) {
  const uint64_t id = bench.regs.enqueue_write(reg::kDescProd, bench.sw.prod());
  bench.wait([&] { return bench.regs.done(id); }, bench.register_timeout, "the doorbell");
  return bench.regs.op(id).accept_cycle;
}

struct ResetValue {
  uint16_t addr;
  uint32_t value;
  const char *name;
};

// every register whose reset value the specification gives (Registers), WO ones reading 0
const std::vector<ResetValue> &reset_values() {
  static const std::vector<ResetValue> values = [] {
    std::vector<ResetValue> v = {
        {reg::kId, reg::kIdValue, "ID"},
        {reg::kCtrl, 0, "CTRL"},
        {reg::kStatus, reg::kIdle, "STATUS"},
        {reg::kDescBaseLo, 0, "DESC_BASE_LO"},
        {reg::kDescBaseHi, 0, "DESC_BASE_HI"},
        {reg::kDescSize, 1, "DESC_SIZE"},
        {reg::kDescProd, 0, "DESC_PROD"},
        {reg::kDescCons, 0, "DESC_CONS"},
        {reg::kCplBaseLo, 0, "CPL_BASE_LO"},
        {reg::kCplBaseHi, 0, "CPL_BASE_HI"},
        {reg::kCplSize, 1, "CPL_SIZE"},
        {reg::kCplProd, 0, "CPL_PROD"},
        {reg::kCplCons, 0, "CPL_CONS"},
        {reg::kIrqStatus, 0, "IRQ_STATUS"},
        {reg::kIrqEnable, 0, "IRQ_ENABLE"},
        {reg::kIrqCoalCount, 1, "IRQ_COAL_COUNT"},
        {reg::kIrqCoalTimer, 0, "IRQ_COAL_TIMER"},
        {reg::kPartLen, 4096, "PART_LEN"},
        {reg::kSoftmaxScale, kDefaultSoftmaxScale, "SOFTMAX_SCALE"},
        {reg::kPoolBaseLo, 0, "POOL_BASE_LO"},
        {reg::kPoolBaseHi, 0, "POOL_BASE_HI"},
        {reg::kPoolPages, 0, "POOL_PAGES"},
        {reg::kScaleBaseLo, 0, "SCALE_BASE_LO"},
        {reg::kScaleBaseHi, 0, "SCALE_BASE_HI"},
        {reg::kKvHeads, 1, "KV_HEADS"},
        {reg::kAbort, 0, "ABORT"},
        {reg::kSeqClear, 0, "SEQ_CLEAR"},
        {reg::kErrCode, 0, "ERR_CODE"},
        {reg::kErrDesc, 0, "ERR_DESC"},
        {reg::kErrAddrLo, 0, "ERR_ADDR_LO"},
        {reg::kErrAddrHi, 0, "ERR_ADDR_HI"},
        {reg::kErrClear, 0, "ERR_CLEAR"},
    };
    static const char *const counters[8] = {"counter JOBS_OK",     "counter JOBS_FAILED", "counter KV_TOKENS",
                                            "counter BUSY_CYCLES", "counter SATURATIONS", "counter READ_ERRORS",
                                            "counter WRITE_ERRORS", "counter ABORTS"};
    static const char *const flags[8] = {"SEQ_FAILED0", "SEQ_FAILED1", "SEQ_FAILED2", "SEQ_FAILED3",
                                         "SEQ_FAILED4", "SEQ_FAILED5", "SEQ_FAILED6", "SEQ_FAILED7"};
    for (int c = 0; c < 8; c++) v.push_back({reg::counter(c), 0, counters[c]});
    for (int f = 0; f < 8; f++) v.push_back({static_cast<uint16_t>(reg::kSeqFailed + 4 * f), 0, flags[f]});
    return v;
  }();
  return values;
}

// the state after the reset, read before software programs anything
void check_reset_state(Bench &bench, int k) {
  for (const ResetValue &r : reset_values()) {
    const uint32_t got = bench.read(r.addr);
    TB_CHECK(got == r.value, "K %d: %s reads 0x%08x after reset, reset value 0x%08x", k, r.name, got, r.value);
  }
  for (int entry = 0; entry < 64; entry++) {
    const uint32_t got = bench.read(static_cast<uint16_t>(reg::kJobStatus + 4 * entry));
    TB_CHECK(got == 0, "K %d: JOB_STATUS%d reads 0x%08x after reset, expected 0", k, entry, got);
  }
  bench.tick(100);
  TB_CHECK(bench.axi.idle(), "K %d: the block started a transfer after reset without a job", k);
  TB_CHECK(!bench.irq(), "K %d: irq high after reset", k);
}

std::string join(const std::vector<int> &values) {
  std::string text;
  for (int v : values) text += " " + std::to_string(v);
  return text.empty() ? " none" : text;
}

}  // namespace

// The append job is reset at K = 60 to 120 cycles after its doorbell, one model instance and one
// reset per K. Each round starts from a reset of the idle block and submits the same descriptor
// with the same memory, so that every round repeats the schedule of the calibration run up to its
// reset, which the test checks. After each reset the registers must read their reset values, and
// the append, submitted again as software must after a reset, and a reader of its position must
// complete against the reference model, with their outputs and appended lines poisoned first so
// that bytes left by an earlier round cannot pass for new ones.
TB_TEST(reset_sweep_append, 0x5EED1201, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  // whole bursts in the order of their latencies, so that the schedule repeats in every round
  bench.axi.config.policy = ReturnPolicy::kWholeBurst;
  bench.axi.config.latency_min = kLatency;
  bench.axi.config.latency_max = kLatency;
  bench.axi.config.r_stall = 0.0;
  bench.axi.config.interleave = 0.0;
  bench.axi.config.ar_stall = 0.0;
  bench.axi.config.aw_stall = 0.0;
  bench.axi.config.w_stall = 0.0;
  bench.axi.config.b_stall = 0.0;
  Timeline timeline(bench);
  bench.axi.add_observer(&timeline);
  env.start();

  Sequence &sequence = env.work.sequence(kSeq, kLength, kCapacity);
  const Descriptor append = env.work.job(kSeq, 0, kLength + 1, 1, true);
  const Descriptor reader = env.work.job(kSeq, 0, kLength + 1, 1, false);
  // used when the append's record was in the ring before the reset, so the next append follows it
  const Descriptor next_append = env.work.job(kSeq, 0, kLength + 2, 1, true);
  const Descriptor next_reader = env.work.job(kSeq, 0, kLength + 2, 1, false);
  const uint64_t slot0 = bench.sw.rings.cpl_base;

  // from a reset of the idle block: rings, configuration, the append and its doorbell
  auto launch = [&] {
    bench.reset(kResetEdges);
    bench.sw.init();
    const uint16_t index = bench.sw.submit(append, expect_append_committed());
    if (index != 0) TB_FATAL("the append has descriptor index %u after reset", index);
    timeline.events.clear();
    return doorbell_accepted(bench);
  };
  auto poison = [&](const Descriptor &desc) {
    bench.mem.fill(desc.out_ptr, 8 * desc.n() * kQueryRowBytes, 0xEE);
    bench.mem.fill(desc.out_ptr + kLseOffset, 64, 0xEE);
    if (desc.append())
      for (uint32_t pos = desc.len - desc.n(); pos < desc.len; pos++)
        for (bool value : {false, true}) bench.mem.fill(env.work.token_addr(sequence, 0, pos, value), kTokenBytes, 0xEE);
  };

  // calibration: the round without a reset
  const uint64_t calibration_doorbell = launch();
  bench.sw.wait_done(kJobTimeout);
  const auto calibration = timeline.since(calibration_doorbell);
  for (const auto &[offset, text] : calibration) TB_INFO("calibration: +%lld %s", static_cast<long long>(offset), text.c_str());

  std::vector<int> reset_errors;   // K at which an error was reported during the reset
  std::vector<int> after_errors;   // K at which an error was reported after it
  std::vector<int> committed_before;
  std::vector<int> diverged;
  for (int k = kSweepLo; k <= kSweepHi; k++) {
    const uint64_t doorbell = launch();
    const uint64_t first_low = doorbell + static_cast<uint64_t>(k);
    if (bench.cycle() + 1 > first_low) TB_FATAL("K %d: the doorbell's response came after the reset point", k);
    bench.tick(first_low - 1 - bench.cycle());

    // the round so far against the calibration run
    const auto seen = timeline.since(doorbell);
    std::vector<std::pair<int64_t, std::string>> want;
    for (const auto &event : calibration)
      if (event.first < k) want.push_back(event);
    if (seen != want) {
      diverged.push_back(k);
      TB_INFO("K %d: %zu handshakes before the reset, the calibration run had %zu by then", k, seen.size(), want.size());
      for (size_t i = 0; i < std::max(seen.size(), want.size()); i++) {
        const std::string a = i < seen.size() ? "+" + std::to_string(seen[i].first) + " " + seen[i].second : "-";
        const std::string b = i < want.size() ? "+" + std::to_string(want[i].first) + " " + want[i].second : "-";
        if (a != b) TB_INFO("K %d: handshake %zu is %s, in the calibration run %s", k, i, a.c_str(), b.c_str());
      }
    }
    int outstanding = 0;
    for (int p = 0; p < kReadPorts; p++) outstanding += bench.axi.outstanding(p);
    std::string last = seen.empty() ? "none" : "+" + std::to_string(seen.back().first) + " " + seen.back().second;
    TB_INFO("K %d: rst_n low from cycle %llu (doorbell %llu), %d reads and %zu writes in flight, last handshake %s", k,
            static_cast<unsigned long long>(first_low), static_cast<unsigned long long>(doorbell), outstanding,
            bench.axi.writes_in_flight(), last.c_str());

    const int errors_before = Report::get().errors();
    bench.set_reset(true);
    bench.tick(kResetEdges);
    const uint64_t status_id = bench.regs.enqueue_read(reg::kStatus);
    bench.set_reset(false);
    const uint64_t release = bench.cycle() + 1;
    bench.wait([&] { return bench.regs.done(status_id); }, 200, "the STATUS read in the first cycle after reset");
    const int errors_reset = Report::get().errors();
    if (errors_reset != errors_before) reset_errors.push_back(k);
    const AxilOp &status = bench.regs.op(status_id);
    TB_CHECK(status.first_cycle == release && status.accept_cycle == release,
             "K %d: STATUS read presented in cycle %llu and accepted in %llu, rst_n high from %llu", k,
             static_cast<unsigned long long>(status.first_cycle), static_cast<unsigned long long>(status.accept_cycle),
             static_cast<unsigned long long>(release));
    TB_CHECK(status.result == reg::kIdle, "K %d: STATUS reads 0x%08x in the first cycle after reset", k, status.result);
    check_reset_state(bench, k);

    // software takes the record that the ring may hold (Reset in mid-operation, step 1)
    uint8_t bytes[16];
    bench.mem.read(slot0, bytes, 16);
    const Record found = Record::decode(bytes);
    const bool in_ring = found.phase() && found.index == 0;
    if (in_ring) {
      TB_CHECK(found.tag == append.tag && found.status == kOk && found.committed(),
               "K %d: the ring holds a record of tag 0x%x, status %u, committed %d for the append of tag 0x%x", k,
               found.tag, found.status, found.committed() ? 1 : 0, append.tag);
      committed_before.push_back(k);
    }

    // rings, configuration and interrupts again, descriptors from index 0, the append again
    // unless its record reports it committed, and a reader of the appended position
    bench.sw.init();
    const Descriptor &again = in_ring ? next_append : append;
    const Descriptor &after = in_ring ? next_reader : reader;
    poison(again);
    poison(after);
    bench.sw.submit(again, expect_append_committed());
    bench.sw.submit(after, expect_ok());
    bench.sw.doorbell();
    bench.sw.wait_done(kJobTimeout);
    const uint32_t done = bench.read(reg::counter(reg::kJobsDone));
    TB_CHECK(done == 2, "K %d: %u OK records counted after the reset, expected 2", k, done);
    if (Report::get().errors() != errors_reset) after_errors.push_back(k);
  }

  TB_INFO("K (rst_n low from the doorbell's cycle + K) with an error during the reset:%s",
          join(reset_errors).c_str());
  TB_INFO("K with an error after the reset:%s", join(after_errors).c_str());
  TB_INFO("K at which the append's record was in the ring before the reset:%s", join(committed_before).c_str());
  TB_INFO("K at which the round left the calibration schedule before the reset:%s", join(diverged).c_str());
  TB_CHECK(diverged.empty(), "%zu rounds left the calibration schedule before their reset", diverged.size());
  env.finish();
}

}  // namespace tb
