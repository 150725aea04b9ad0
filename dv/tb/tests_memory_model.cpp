#include <algorithm>
#include <vector>

#include "tests.h"

namespace tb {

namespace {

struct BeatLog : AxiObserver {
  struct Beat {
    uint64_t serial;
    uint64_t ready_cycle;
    uint64_t cycle;
    int index;
  };

  const uint64_t *cycle = nullptr;
  std::vector<Beat> beats;

  void on_read_beat(const ReadBurst &burst, int index, uint8_t) override {
    beats.push_back(Beat{burst.serial, burst.ready_cycle, *cycle, index});
  }
};

struct PolicyRun {
  int interleaved_bursts = 0;
  int out_of_order_starts = 0;
  int early_beats = 0;
  int missing_beats = 0;
  uint64_t open_cycles = 0;
  uint64_t gap_cycles = 0;
};

// rounds of eight 32-beat bursts on port 0 of a bare memory model, rready and bready always high
PolicyRun run_policy(uint64_t seed, ReturnPolicy policy) {
  constexpr int kRounds = 16;
  constexpr int kBursts = 8;
  constexpr int kBeats = 32;

  Memory memory(seed);
  AxiMemory axi(memory, seed);
  axi.config.policy = policy;
  uint64_t cycle = 0;
  BeatLog log;
  log.cycle = &cycle;
  axi.add_observer(&log);

  std::array<ReadPortIn, kReadPorts> read_in{};
  std::array<ReadPortOut, kReadPorts> read_out{};
  WritePortIn write_in{};
  WritePortOut write_out{};
  for (auto &out : read_out) out.rready = true;
  write_out.bready = true;

  PolicyRun run;
  for (int round = 0; round < kRounds; round++) {
    const size_t first = log.beats.size();
    int issued = 0;
    const uint64_t limit = cycle + 2000;
    while (cycle < limit && (issued < kBursts || axi.outstanding(0) > 0)) {
      axi.drive(read_in, write_in, false);
      ReadPortOut &out = read_out[0];
      out.arvalid = issued < kBursts;
      out.arid = static_cast<uint8_t>(issued);
      out.araddr = 0x1000'0000ull + 0x1000ull * static_cast<uint64_t>(round * kBursts + issued);
      out.arlen = kBeats - 1;
      out.arsize = 6;
      out.arburst = 1;
      if (out.arvalid && read_in[0].arready) issued++;
      cycle++;
      axi.sample(read_out, write_out, false, cycle);
    }

    std::vector<BeatLog::Beat> beats(log.beats.begin() + static_cast<long>(first), log.beats.end());
    if (beats.size() != static_cast<size_t>(kBursts * kBeats)) run.missing_beats++;
    std::vector<BeatLog::Beat> starts;
    for (size_t i = 0; i < beats.size(); i++) {
      const BeatLog::Beat &beat = beats[i];
      if (beat.cycle < beat.ready_cycle) run.early_beats++;
      if (beat.index == 0) starts.push_back(beat);
      if (beat.index == kBeats - 1) continue;
      size_t next = i + 1;
      while (next < beats.size() && beats[next].serial != beat.serial) next++;
      if (next == beats.size()) continue;
      if (next != i + 1) run.interleaved_bursts++;
      run.open_cycles += beats[next].cycle - beat.cycle;
      run.gap_cycles += beats[next].cycle - beat.cycle - 1;
    }
    for (size_t i = 1; i < starts.size(); i++) {
      const BeatLog::Beat &before = starts[i - 1];
      const BeatLog::Beat &after = starts[i];
      if (after.ready_cycle < before.ready_cycle ||
          (after.ready_cycle == before.ready_cycle && after.serial < before.serial))
        run.out_of_order_starts++;
    }
  }
  return run;
}

}  // namespace

// the memory model alone: whole bursts stream back to back in the order their latencies expire
TB_TEST(axi_mem_return_policies, 0x5EED0700, 8) {
  const PolicyRun whole = run_policy(seed, ReturnPolicy::kWholeBurst);
  const PolicyRun interleaved = run_policy(seed, ReturnPolicy::kInterleaved);
  const double whole_gaps = whole.open_cycles ? static_cast<double>(whole.gap_cycles) / whole.open_cycles : 0.0;
  printf("whole burst: %d interleaved, %d started out of latency order, %.3f of in-burst cycles stalled\n",
         whole.interleaved_bursts, whole.out_of_order_starts, whole_gaps);
  printf("interleaved: %d interleaved, %d started out of latency order\n", interleaved.interleaved_bursts,
         interleaved.out_of_order_starts);

  for (const PolicyRun *run : {&whole, &interleaved}) {
    TB_CHECK(run->missing_beats == 0, "%d rounds ended without every beat", run->missing_beats);
    TB_CHECK(run->early_beats == 0, "%d beats returned before their burst's latency", run->early_beats);
  }
  TB_CHECK(whole.interleaved_bursts == 0, "whole burst: %d bursts interleaved with another",
           whole.interleaved_bursts);
  TB_CHECK(whole.out_of_order_starts == 0, "whole burst: %d bursts started ahead of an earlier latency",
           whole.out_of_order_starts);
  TB_CHECK(whole_gaps > 0.05 && whole_gaps < 0.15, "whole burst: %.3f of in-burst cycles stalled, expected about 0.1",
           whole_gaps);
  TB_CHECK(interleaved.interleaved_bursts > 0, "interleaved: no burst interleaved with another");
}

}  // namespace tb
