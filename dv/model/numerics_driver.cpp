#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <exception>
#include <filesystem>
#include <random>
#include <string>
#include <thread>
#include <vector>

#include "bza_formats.h"
#include "bza_model.h"
#include "bza_numerics.h"
#include "numerics_case.h"
#include "numerics_data.h"
#include "sparse_memory.h"

using namespace bza_model;

namespace {

constexpr int kJobs = 64;
constexpr uint32_t kPoolPages = numerics_pool_pages(kJobs);

constexpr NumericsLayout kLayout{0x0100'0000, 0x0200'0000, 0x0300'0000, 0x0400'0000,
                                 0x0900'0000, 0x0800'0000, 0x1000'0000};

bool run_data_set(SparseMemory &memory, const NumericsSet &set, const std::vector<std::array<uint8_t, 64>> &descs,
                  uint32_t part_len, const std::filesystem::path &dir) {
  const Config cfg{part_len, 0x3DB504F3, kLayout.pool, kPoolPages, kLayout.scale, kNumericsHeads};
  const ReadFn read = [&memory](uint64_t addr, uint8_t *dst, size_t len) { memory.read(addr, dst, len); };
  const ErrorFn no_error = [](uint64_t, size_t, bool) { return false; };
  SequenceState seqs;

  for (int job = 0; job < kJobs; job++) {
    const JobResult result = run_job(read, no_error, cfg, descs[job].data(), static_cast<uint16_t>(job), seqs);
    if (result.status != kOk) {
      std::printf("%s job %d ended with status 0x%02x\n", set.name, job, result.status);
      return false;
    }
    for (const auto &write : result.writes) memory.write(write.addr, write.data.data(), write.data.size());
    char name[32];
    std::snprintf(name, sizeof name, "case_%02d", job);
    write_numerics_case((dir / name).string(), gather_case(read, cfg, descs[job].data()));
  }
  return true;
}

void write_tables(const std::filesystem::path &dir) {
  std::filesystem::create_directories(dir);
  write_npy(dir / "exp2.npy", "<u4", {64}, exp2_table().data(), 4 * 64);
  write_npy(dir / "recip.npy", "<u8", {256}, recip_table().data(), 8 * 256);
  write_npy(dir / "log.npy", "<u8", {256}, log_table().data(), 8 * 256);
}

}  // namespace

int main(int argc, char **argv) {
  if (argc != 2) {
    std::fprintf(stderr, "usage: %s OUTPUT_DIR\n", argv[0]);
    return 2;
  }
  const std::filesystem::path out(argv[1]);
  std::filesystem::remove_all(out);
  write_tables(out / "tables");

  // the four runs share no memory, so each gets a thread
  struct Run {
    const NumericsSet *set;
    uint32_t part_len;
    const char *folder;
    SparseMemory memory;
    std::vector<std::array<uint8_t, 64>> descs;
    bool ok = false;
    std::string failure;
  };
  std::vector<Run> runs;
  for (const NumericsSet &set : kNumericsSets) {
    runs.push_back(Run{&set, kNumericsUnsplitPartLen, "unsplit", {}, {}, false, {}});
    runs.push_back(Run{&set, kNumericsSplitPartLen, "split", {}, {}, false, {}});
  }
  std::vector<std::thread> threads;
  for (Run &run : runs) {
    threads.emplace_back([&run, &out] {
      try {
        const NumericsWriteFn write = [&run](uint64_t addr, const uint8_t *src, size_t len) {
          run.memory.write(addr, src, len);
        };
        run.descs = build_numerics_set(write, *run.set, kLayout, kJobs);
        run.ok = run_data_set(run.memory, *run.set, run.descs, run.part_len, out / run.set->name / run.folder);
      } catch (const std::exception &failure) {
        run.failure = failure.what();
      }
    });
  }
  for (auto &thread : threads) thread.join();

  bool ok = true;
  for (const Run &run : runs) {
    if (!run.failure.empty()) std::fprintf(stderr, "numerics driver: %s\n", run.failure.c_str());
    ok &= run.ok;
    std::printf("%s, PART_LEN %u: %d jobs of %u or %u tokens with n = %u, %s\n", run.set->name, run.part_len, kJobs,
                kNumericsLen, kNumericsAppendLen, kNumericsQueryTokens, run.ok ? "written" : "failed");
  }
  return ok ? 0 : 1;
}
