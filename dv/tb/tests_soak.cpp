#include <algorithm>
#include <map>

#include "tests.h"

namespace tb {

namespace {

// faults that fail exactly one job, or the appends of one sequence
enum class JobFault { None, QueryRead, QueryNan, OutputWrite, ScratchWrite, ScratchRead };
enum class AppendFault { None, SourceRead, SourceNan, TokenWrite, ScaleWrite };
enum class SequenceFault { None, KvRead, TableRead, ScaleRead, BadScale, BadEntry };

struct PlannedJob {
  uint8_t seq = 0;
  uint8_t head = 0;
  uint32_t len = 1;
  int n = 1;
  bool append = false;
  bool rewrite = false;
  bool invalid = false;
  JobFault fault = JobFault::None;
  JobFault second = JobFault::None;
  AppendFault append_fault = AppendFault::None;
  bool abort = false;
  uint64_t abort_delay = 0;
};

struct PlannedSequence {
  uint8_t id = 0;
  bool appends = false;
  uint32_t length = 0;
  uint32_t capacity = 0;
  SequenceFault fault = SequenceFault::None;
  int shares_from = -1;   // index of the sequence whose leading pages it reads
  uint32_t shared_pages = 0;
  std::vector<PlannedJob> jobs;
};

uint8_t job_fault_status(JobFault fault) {
  switch (fault) {
    case JobFault::QueryNan:
      return kQueryInvalid;
    case JobFault::OutputWrite:
    case JobFault::ScratchWrite:
      return kWriteError;
    default:
      return kReadError;
  }
}

uint32_t initial_length(Rng &rng) {
  switch (rng.range(0, 3)) {
    case 0:
      return static_cast<uint32_t>(16 * rng.range(1, 24) - rng.range(0, 3));
    case 1:
      return static_cast<uint32_t>(rng.range(1, 40));
    case 2:
      return static_cast<uint32_t>(rng.range(1, 700));
    default:
      return static_cast<uint32_t>(rng.range(700, 2600));
  }
}

void plan_decode(Rng &rng, PlannedSequence &sequence, int max_n, uint32_t heads) {
  const int count = static_cast<int>(rng.range(1, 6));
  for (int j = 0; j < count; j++) {
    PlannedJob job;
    job.seq = sequence.id;
    job.head = static_cast<uint8_t>(rng.range(0, heads - 1));
    job.n = static_cast<int>(rng.range(1, std::min<uint32_t>(max_n, sequence.length)));
    job.len = rng.chance(0.5) ? sequence.length
                              : static_cast<uint32_t>(rng.range(job.n, sequence.length));
    job.invalid = rng.chance(0.04);
    sequence.jobs.push_back(job);
  }
}

// appends of new tokens, rewrites of the last draft and reads, one job per head or all on one head
void plan_appends(Rng &rng, PlannedSequence &sequence, int max_n, uint32_t heads) {
  const bool every_head = heads > 1 && rng.chance(0.5);
  const auto chain_head = static_cast<uint8_t>(rng.range(0, heads - 1));
  const int steps = static_cast<int>(rng.range(2, 7));
  uint32_t current = sequence.length;
  uint32_t last_len = 0;
  int last_n = 0;
  bool last_was_append = false;
  auto emit = [&](uint32_t len, int n, bool append, bool rewrite) {
    for (uint32_t h = 0; h < heads; h++) {
      if (!every_head && h != chain_head) continue;
      PlannedJob job;
      job.seq = sequence.id;
      job.head = static_cast<uint8_t>(h);
      job.len = len;
      job.n = n;
      job.append = append;
      job.rewrite = rewrite;
      sequence.jobs.push_back(job);
    }
  };
  for (int step = 0; step < steps; step++) {
    const double draw = rng.uniform();
    // a rewrite may only follow its own draft, so that no older read sees the line change
    if (draw < 0.2 && last_was_append) {
      const int n = static_cast<int>(rng.range(1, last_n));
      emit(last_len, n, true, true);
      last_was_append = false;
    } else if (draw < 0.75) {
      const int n = static_cast<int>(rng.range(1, max_n));
      current += n;
      emit(current, n, true, false);
      last_len = current;
      last_n = n;
      last_was_append = true;
    } else {
      const int n = static_cast<int>(rng.range(1, std::min<uint32_t>(max_n, current)));
      const uint32_t len = rng.chance(0.5) ? current : static_cast<uint32_t>(rng.range(n, current));
      PlannedJob job;
      job.seq = sequence.id;
      job.head = static_cast<uint8_t>(every_head ? rng.range(0, heads - 1) : chain_head);
      job.len = len;
      job.n = n;
      sequence.jobs.push_back(job);
      last_was_append = false;
    }
  }
  sequence.capacity = current;
}

uint32_t bad_scale(Rng &rng) {
  const uint32_t values[] = {0x00000000, 0x80000000, 0x7F800000, 0x7FC00000, 0x00000001, 0x007FFFFF, 0xBC000000};
  return values[rng.range(0, 6)];
}

uint32_t bad_entry(Rng &rng, uint32_t entry, uint32_t pool_pages) {
  switch (rng.range(0, 2)) {
    case 0:
      return entry | 0x80000000u;
    case 1:
      return entry | 1u;
    default:
      return pool_pages - 1 - 2 * static_cast<uint32_t>(rng.range(0, 3));
  }
}

void add_rule(Bench &bench, Rng &rng, uint64_t lo, uint64_t len, bool write) {
  ErrorRule rule;
  rule.lo = lo;
  rule.hi = lo + len;
  rule.write = write;
  rule.resp = rng.chance(0.5) ? kRespSlverr : kRespDecerr;
  rule.whole_burst = rng.chance(0.2);
  bench.axi.error_rules.push_back(rule);
}

void draw_bus(Bench &bench, Rng &rng) {
  AxiConfig &config = bench.axi.config;
  if (rng.chance(0.25)) {
    heavy_backpressure(bench);
  } else {
    config.r_stall = 0.3 * rng.uniform();
    config.ar_stall = 0.2 * rng.uniform();
    config.aw_stall = 0.2 * rng.uniform();
    config.w_stall = 0.2 * rng.uniform();
    config.b_stall = 0.2 * rng.uniform();
    config.interleave = rng.uniform();
    bench.regs.ready_stall = 0.3 * rng.uniform();
  }
  config.latency_min = static_cast<int>(rng.range(1, 120));
  config.latency_max = config.latency_min + static_cast<int>(rng.range(0, 400));
}

void draw_software(Bench &bench, Rng &rng) {
  Software &sw = bench.sw;
  const uint32_t part_lengths[] = {16, 32, 48, 64, 128, 256, 1024, 4096};
  sw.cfg.part_len = part_lengths[rng.range(0, 7)];
  const int desc_sizes[] = {1, 2, 3, 4, 6, 8};
  const int cpl_sizes[] = {1, 2, 3, 5, 8};
  sw.rings.desc_log2 = desc_sizes[rng.range(0, 5)];
  sw.rings.cpl_log2 = cpl_sizes[rng.range(0, 4)];
  sw.consume_batch = static_cast<int>(rng.range(1, std::min(4, 1 << sw.rings.cpl_log2)));
  sw.poll_interval = static_cast<uint32_t>(rng.range(1, 64));
  sw.coal_count = static_cast<uint32_t>(rng.range(1, 4));

  // an interrupt-driven consumer needs the timer, because a small ring can hold fewer records than the count
  if (rng.chance(0.3)) {
    sw.mode = Consume::Interrupt;
    sw.coal_timer = static_cast<uint32_t>(rng.range(16, 600));
  } else {
    sw.coal_timer = rng.chance(0.5) ? static_cast<uint32_t>(rng.range(16, 600)) : 0;
  }
}

struct Abort {
  uint16_t index;
  uint64_t cycle;
};

}  // namespace

// randomized workload of one seed: mixed decode and draft jobs, split partitions, appends with
// rewrites, prefix-shared pages, faults, invalid descriptors and aborts at random times
TB_TEST(soak_random, 0x5EED0A01, 8) {
  Rng rng(seed ^ 0x50A4);
  const auto heads = static_cast<uint32_t>(rng.range(1, 3));
  Env env(seed, heads);
  Bench &bench = env.bench;
  draw_bus(bench, rng);
  draw_software(bench, rng);
  env.start();
  const AxiConfig &bus = bench.axi.config;
  TB_INFO("latency %d to %d, stalls R %.2f AR %.2f AW %.2f W %.2f B %.2f, rings %d and %d, %s consumer, batch %d, "
          "coalescing %u and %u",
          bus.latency_min, bus.latency_max, bus.r_stall, bus.ar_stall, bus.aw_stall, bus.w_stall, bus.b_stall,
          1 << bench.sw.rings.desc_log2, 1 << bench.sw.rings.cpl_log2,
          bench.sw.mode == Consume::Interrupt ? "interrupt" : "polling", bench.sw.consume_batch, bench.sw.coal_count,
          bench.sw.coal_timer);
  const int max_n = std::min(4, Bench::rows() / 8);
  const uint32_t part_len = bench.sw.cfg.part_len;

  // sequences and their jobs in descriptor order
  std::vector<PlannedSequence> sequences(rng.range(3, 10));
  for (size_t s = 0; s < sequences.size(); s++) {
    PlannedSequence &sequence = sequences[s];
    sequence.id = static_cast<uint8_t>(16 + s);
    sequence.appends = rng.chance(0.5);
    sequence.length = initial_length(rng);
    sequence.capacity = sequence.length;
    if (sequence.appends)
      plan_appends(rng, sequence, max_n, heads);
    else
      plan_decode(rng, sequence, max_n, heads);
  }

  // faults: a sequence fault goes to a decode sequence, an append fault to one append of a chain, and a
  // job fault to a decode job or the last job of a chain, so that no job meets two faults by chance
  const bool faults = rng.chance(0.6);
  const int fault_count = faults ? static_cast<int>(rng.range(1, 5)) : 0;
  for (int f = 0; f < fault_count; f++) {
    PlannedSequence &sequence = sequences[rng.range(0, sequences.size() - 1)];
    const double kind = rng.uniform();
    if (!sequence.appends && kind < 0.35) {
      bool clean = true;
      for (const auto &job : sequence.jobs) clean = clean && job.fault == JobFault::None;
      if (clean && sequence.fault == SequenceFault::None)
        sequence.fault = static_cast<SequenceFault>(rng.range(1, 5));
    } else if (sequence.appends && kind < 0.6) {
      bool clean = true;
      for (const auto &job : sequence.jobs) clean = clean && job.append_fault == AppendFault::None;
      std::vector<size_t> candidates;
      for (size_t j = 0; j + 1 < sequence.jobs.size(); j++)
        if (sequence.jobs[j].append) candidates.push_back(j);
      // a rewrite shares its lines with the older draft, whose writes would meet a write fault too
      if (clean && !candidates.empty()) {
        PlannedJob &job = sequence.jobs[candidates[rng.range(0, candidates.size() - 1)]];
        job.append_fault = static_cast<AppendFault>(rng.range(1, job.rewrite ? 2 : 4));
      }
    } else if (sequence.fault == SequenceFault::None) {
      PlannedJob &job = sequence.appends ? sequence.jobs.back()
                                         : sequence.jobs[rng.range(0, sequence.jobs.size() - 1)];
      if (job.append_fault != AppendFault::None || job.invalid) continue;
      const auto drawn = static_cast<JobFault>(rng.range(1, 5));
      if (job.fault == JobFault::None)
        job.fault = drawn;
      else if (job.second == JobFault::None && drawn != job.fault)
        job.second = drawn;
    }
  }

  // Aborts go to any job of a decode sequence and to one job of a chain. An abort of an append before its
  // reservation fails the younger jobs of the chain, which are then checked against the committed bit.
  for (auto &sequence : sequences) {
    bool chain_abort = false;
    for (size_t j = 0; j < sequence.jobs.size(); j++) {
      if (!rng.chance(0.1) || chain_abort) continue;
      PlannedJob &job = sequence.jobs[j];
      if (sequence.appends && (job.fault != JobFault::None || job.append_fault != AppendFault::None)) continue;
      job.abort = true;
      job.abort_delay = rng.range(0, 4000);
      chain_abort = sequence.appends;
    }
  }

  // pages, with leading pages shared between clean decode sequences
  for (size_t s = 0; s < sequences.size(); s++) {
    PlannedSequence &sequence = sequences[s];
    env.work.sequence(sequence.id, sequence.length, sequence.capacity);
    if (sequence.appends || sequence.fault != SequenceFault::None || !rng.chance(0.4)) continue;
    for (size_t o = 0; o < s; o++) {
      const PlannedSequence &owner = sequences[o];
      if (owner.appends || owner.fault != SequenceFault::None || owner.shares_from >= 0) continue;
      const uint32_t pages = std::min(owner.length, sequence.length) / kPageTokens;
      if (pages == 0) continue;
      sequence.shares_from = static_cast<int>(o);
      sequence.shared_pages = static_cast<uint32_t>(rng.range(1, pages));
      Sequence &reader = env.work.seq(sequence.id);
      const Sequence &source = env.work.seq(owner.id);
      for (uint32_t b = 0; b < sequence.shared_pages; b++) {
        reader.entries[b] = source.entries[b];
        bench.poke32(reader.table + 4 * b, source.entries[b]);
      }
      break;
    }
  }

  // sequence faults, in place before any job of the sequence is submitted
  for (auto &planned : sequences) {
    if (planned.fault == SequenceFault::None) continue;
    Sequence &sequence = env.work.seq(planned.id);
    const auto head = static_cast<uint8_t>(rng.range(0, heads - 1));
    const auto pos = static_cast<uint32_t>(rng.range(0, planned.length - 1));
    const uint32_t block = pos / kPageTokens;
    switch (planned.fault) {
      case SequenceFault::KvRead:
        add_rule(bench, rng, env.work.token_addr(sequence, head, pos, rng.chance(0.5)) + 64 * rng.range(0, 1), 64,
                 false);
        break;
      case SequenceFault::TableRead:
        add_rule(bench, rng, sequence.table + 64 * (block / 16), 64, false);
        break;
      case SequenceFault::ScaleRead:
        add_rule(bench, rng, env.work.scale_addr(sequence.entries[block] + 2 * head), 8, false);
        break;
      case SequenceFault::BadScale:
        env.work.set_scale(sequence.entries[block] + 2 * head + rng.range(0, 1), bad_scale(rng));
        break;
      default:
        sequence.entries[block] = bad_entry(rng, sequence.entries[block], env.work.layout.pool_pages);
        bench.poke32(sequence.table + 4 * block, sequence.entries[block]);
        break;
    }
  }

  // descriptor order within each sequence, sequences interleaved at random
  std::vector<size_t> next(sequences.size(), 0);
  std::vector<size_t> order;
  for (size_t s = 0; s < sequences.size(); s++)
    for (size_t j = 0; j < sequences[s].jobs.size(); j++) order.push_back(s);
  for (size_t i = order.size(); i > 1; i--) std::swap(order[i - 1], order[rng.range(0, i - 1)]);

  std::multimap<uint64_t, uint16_t> aborts;
  int abort_writes = 0;
  bench.on_cycle = [&] {
    while (!aborts.empty() && aborts.begin()->first <= bench.cycle()) {
      bench.regs.enqueue_write(reg::kAbort, aborts.begin()->second);
      aborts.erase(aborts.begin());
      abort_writes++;
    }
  };

  int submitted = 0;
  int unannounced = 0;
  std::vector<std::vector<uint16_t>> indices(sequences.size());
  for (size_t s : order) {
    const PlannedJob &plan = sequences[s].jobs[next[s]++];
    const Sequence &sequence = env.work.seq(plan.seq);
    Descriptor desc = env.work.job(plan.seq, plan.head, plan.len, plan.n, plan.append);
    if (plan.invalid) {
      switch (rng.range(0, 3)) {
        case 0:
          desc.qtok = 0;
          break;
        case 1:
          desc.qtok = 5;
          break;
        case 2:
          desc.kv_head = static_cast<uint8_t>(heads);
          break;
        default:
          desc.len = kMaxContext + 1;
          break;
      }
    }

    const int n = plan.n;
    const uint32_t parts = partition_count(plan.len, part_len);
    for (JobFault fault : {plan.fault, plan.second}) {
      switch (fault) {
        case JobFault::QueryRead:
          add_rule(bench, rng, desc.query_ptr + 64 * rng.range(0, 32 * n - 1), 64, false);
          break;
        case JobFault::QueryNan:
          bench.poke16(desc.query_ptr + 2 * rng.range(0, 128 * 8 * n - 1), rng.chance(0.5) ? 0x7FC0 : 0xFF80);
          break;
        case JobFault::OutputWrite:
          if (rng.chance(0.2))
            add_rule(bench, rng, desc.out_ptr + kLseOffset, 64, true);
          else
            add_rule(bench, rng, desc.out_ptr + 64 * rng.range(0, 32 * n - 1), 64, true);
          break;
        case JobFault::ScratchWrite:
        case JobFault::ScratchRead: {
          // one partition writes no partials, so the fault goes to the output instead
          const bool write = fault == JobFault::ScratchWrite;
          if (parts < 2) {
            add_rule(bench, rng, desc.out_ptr + 64 * rng.range(0, 32 * n - 1), 64, true);
          } else {
            const auto part = static_cast<uint32_t>(rng.range(0, parts - 1));
            const auto line = static_cast<uint32_t>(rng.range(0, kScratchRecordBeats * 8 * n - 1));
            const uint64_t record = scratch_record(desc, parts, part, line / kScratchRecordBeats);
            add_rule(bench, rng, record + 64 * (line % kScratchRecordBeats), 64, write);
          }
          break;
        }
        default:
          break;
      }
    }

    switch (plan.append_fault) {
      case AppendFault::SourceRead:
        add_rule(bench, rng, desc.source_ptr + 64 * rng.range(0, 8 * n - 1), 64, false);
        break;
      case AppendFault::SourceNan:
        bench.poke16(desc.source_ptr + 2 * rng.range(0, 256 * n - 1), rng.chance(0.5) ? 0x7F80 : 0xFFC1);
        break;
      case AppendFault::TokenWrite: {
        const auto pos = static_cast<uint32_t>(plan.len - n + rng.range(0, n - 1));
        add_rule(bench, rng, env.work.token_addr(sequence, plan.head, pos, rng.chance(0.5)) + 64 * rng.range(0, 1),
                 64, true);
        break;
      }
      case AppendFault::ScaleWrite: {
        // the scale pair of an opened page, else a token line
        uint32_t pos = plan.len - n;
        for (uint32_t p = plan.len - n; p < plan.len; p++)
          if (p % kPageTokens == 0) pos = p;
        if (pos % kPageTokens == 0)
          add_rule(bench, rng, env.work.scale_addr(env.work.k_page(sequence, plan.head, pos)), 8, true);
        else
          add_rule(bench, rng, env.work.token_addr(sequence, plan.head, pos, false), 64, true);
        break;
      }
      default:
        break;
    }

    const uint16_t index = bench.sw.submit(desc);
    submitted++;

    // After a failed append write the younger jobs may already run, and one that meets its own fault
    // first may report it instead of DEPENDENCY.
    bool failed_write = false;
    for (const auto &older : sequences[s].jobs)
      failed_write = failed_write || older.append_fault == AppendFault::TokenWrite ||
                     older.append_fault == AppendFault::ScaleWrite;
    if (plan.fault != JobFault::None && failed_write) bench.sb.allow_status(index, job_fault_status(plan.fault));
    if (plan.second != JobFault::None) {
      bench.sb.allow_status(index, job_fault_status(plan.fault));
      bench.sb.allow_status(index, job_fault_status(plan.second));
    }
    if (plan.abort) {
      bench.sb.allow_status(index, kAborted);
      aborts.emplace(bench.cycle() + plan.abort_delay, index);
    }
    indices[s].push_back(index);
    for (size_t older = 0; older + 1 < next[s]; older++)
      if (sequences[s].jobs[older].abort && sequences[s].jobs[older].append) {
        bench.sb.allow_status(index, kDependency);
        break;
      }
    // a full ring of unannounced descriptors would never drain
    if (++unannounced >= (1 << bench.sw.rings.desc_log2) || rng.chance(0.4)) {
      bench.sw.doorbell();
      unannounced = 0;
    }
    if (rng.chance(0.25)) bench.tick(rng.range(1, 600));
  }
  bench.sw.doorbell();
  bench.sw.wait_done(8 * kJobTimeout);
  bench.on_cycle = nullptr;

  // counters against the records
  uint32_t ok = 0;
  uint32_t failed = 0;
  uint32_t read_errors = 0;
  uint32_t write_errors = 0;
  uint32_t aborted = 0;
  uint32_t saturations = 0;
  for (const Record &record : bench.sw.consumed) {
    ok += record.status == kOk;
    failed += record.status != kOk;
    read_errors += record.status == kReadError;
    write_errors += record.status == kWriteError;
    aborted += record.status == kAborted;
    saturations += record.saturations;
  }
  TB_INFO("%d jobs in %zu sequences: %u OK, %u failed, %u aborted of %d abort writes, part length %u, %d heads",
          submitted, sequences.size(), ok, failed, aborted, abort_writes, part_len, static_cast<int>(heads));
  TB_CHECK(static_cast<int>(bench.sw.consumed.size()) == submitted, "%zu records for %d jobs",
           bench.sw.consumed.size(), submitted);
  check_counter(bench, reg::kJobsDone, ok, "jobs done");
  check_counter(bench, reg::kJobsFailed, failed, "jobs failed");
  check_counter(bench, reg::kReadErrors, read_errors, "read errors");
  check_counter(bench, reg::kWriteErrors, write_errors, "write errors");
  check_counter(bench, reg::kSaturations, saturations, "saturations");
  // an append failed by its abort fails every younger job of the chain, and one that went on fails none
  for (size_t s = 0; s < sequences.size(); s++) {
    bool append_faults = false;
    for (const auto &plan : sequences[s].jobs) append_faults = append_faults || plan.append_fault != AppendFault::None;
    for (size_t j = 0; j < indices[s].size() && !append_faults; j++) {
      const PlannedJob &plan = sequences[s].jobs[j];
      const Job *job = bench.sb.find(indices[s][j]);
      if (!plan.abort || !plan.append || !job || !job->done || job->record.status != kAborted) continue;
      const bool failed_append = !job->record.committed();
      for (size_t y = j + 1; y < indices[s].size(); y++) {
        const Job *younger = bench.sb.find(indices[s][y]);
        if (!younger || !younger->done) continue;
        const bool dependent = younger->record.status == kDependency;
        TB_CHECK(dependent == failed_append, "job %u ended %s after the aborted append of job %u (committed %d)",
                 younger->index, status_name(younger->record.status), job->index, failed_append ? 0 : 1);
      }
    }
  }

  const uint32_t taken = bench.read(reg::counter(reg::kAborts));
  TB_CHECK(taken >= aborted && taken <= static_cast<uint32_t>(abort_writes),
           "abort counter %u outside [%u, %d]: records ABORTED and abort writes", taken, aborted, abort_writes);
  TB_CHECK(bench.read(reg::kCplProd) == static_cast<uint32_t>(submitted & 0xFFFF), "CPL_PROD reads %u",
           bench.read(reg::kCplProd));
  env.finish();
}

}  // namespace tb
