#include <cstdlib>
#include <filesystem>
#include <string>

#include "numerics_case.h"
#include "numerics_data.h"
#include "tests.h"

namespace tb {

namespace {

// 16 of the 64 jobs of each data set keep each test near two minutes
constexpr int kNumericsJobs = 16;

Descriptor from_bytes(const std::array<uint8_t, 64> &bytes) {
  const bza_model::Descriptor fields = bza_model::parse_descriptor(bytes.data());
  Descriptor desc;
  desc.seq = fields.seq;
  desc.kv_head = fields.kv_head;
  desc.qtok = fields.qtok;
  desc.flags = fields.append ? 1 : 0;
  desc.len = fields.len;
  desc.tag = fields.tag;
  desc.table_ptr = fields.table_ptr;
  desc.query_ptr = fields.query_ptr;
  desc.out_ptr = fields.out_ptr;
  desc.scratch_ptr = fields.scratch_ptr;
  desc.source_ptr = fields.source_ptr;
  return desc;
}

// runs the jobs and writes each one that ended OK as a case of the block's outputs
void run_pass(Bench &bench, const std::vector<Descriptor> &descs, const std::filesystem::path &folder) {
  std::vector<uint16_t> indices;
  for (const Descriptor &desc : descs) indices.push_back(bench.sw.submit(desc));
  bench.sw.doorbell();
  bench.sw.wait_done(20 * kJobTimeout);

  const bza_model::ReadFn read = [&bench](uint64_t addr, uint8_t *dst, size_t len) { bench.mem.read(addr, dst, len); };
  int written = 0;
  for (size_t j = 0; j < descs.size(); j++) {
    const Job *job = bench.sb.find(indices[j]);
    if (!job || !job->done || job->record.status != kOk) continue;
    char name[32];
    snprintf(name, sizeof name, "case_%02zu", j);
    bza_model::write_numerics_case((folder / name).string(), bza_model::gather_case(read, bench.sw.cfg, job->desc_bytes));
    written++;
  }
  TB_CHECK(written == static_cast<int>(descs.size()), "%d of %zu jobs written as cases to %s", written, descs.size(),
           folder.c_str());
}

// the float64 check of both passes and the split check between them, run by
// the test itself so that its verdict is the test's
void check_cases(const std::filesystem::path &root) {
  const std::string script = "dv/numerics/check_numerics.py";
  if (!std::filesystem::exists(script)) {
    TB_ERROR("%s not found from %s", script.c_str(), std::filesystem::current_path().c_str());
    return;
  }
  const std::string unsplit = (root / "unsplit").string();
  const std::string split = (root / "split").string();
  for (const std::string &arguments : {unsplit + " --split " + split, split}) {
    const std::string command = "python3 " + script + " " + arguments;
    printf("%s\n", command.c_str());
    fflush(stdout);
    const int status = std::system(command.c_str());
    TB_CHECK(status == 0, "%s exited with status %d", command.c_str(), status);
  }
}

void numerics_set(uint64_t seed, const bza_model::NumericsSet &set) {
  Env env(seed, bza_model::kNumericsHeads);
  Bench &bench = env.bench;
  bench.sb.keep_read_log = false;
  bench.sw.cfg.part_len = bza_model::kNumericsUnsplitPartLen;
  env.start();

  const std::filesystem::path root = std::filesystem::path(bench_options.numerics_dir) / set.name;
  std::filesystem::remove_all(root);

  // buffers sit in the upper half of each area of the workload layout
  const Layout &layout = env.work.layout;
  constexpr uint64_t kUpper = 0x8000'0000;
  const bza_model::NumericsLayout at{layout.table_area + kUpper,   layout.query_area + kUpper,
                                     layout.output_area + kUpper,  layout.scratch_area + kUpper,
                                     layout.source_area + kUpper,  layout.scale_base,
                                     layout.pool_base};
  const bza_model::NumericsWriteFn write = [&bench](uint64_t addr, const uint8_t *src, size_t len) {
    bench.poke(addr, src, len);
  };
  std::vector<Descriptor> descs;
  for (const auto &bytes : bza_model::build_numerics_set(write, set, at, kNumericsJobs))
    descs.push_back(from_bytes(bytes));
  run_pass(bench, descs, root / "unsplit");

  // the split pass reads back the tokens that the first pass appended
  Config split = bench.sw.cfg;
  split.part_len = bza_model::kNumericsSplitPartLen;
  bench.sw.configure(split);
  for (Descriptor &desc : descs) {
    desc.flags = 0;
    desc.source_ptr = 0;
    desc.out_ptr += kUpper / 2;
    desc.tag |= 0x100;
  }
  run_pass(bench, descs, root / "split");
  env.finish();
  check_cases(root);
}

}  // namespace

TB_TEST(numerics_zero_mean, 0x5EED0701, 32) { numerics_set(seed, bza_model::kNumericsSets[0]); }
TB_TEST(numerics_positive, 0x5EED0702, 32) { numerics_set(seed, bza_model::kNumericsSets[1]); }

}  // namespace tb
