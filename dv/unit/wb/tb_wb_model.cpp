#include <svdpi.h>

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <random>
#include <unordered_map>
#include <vector>

namespace {

using u128 = unsigned __int128;
using i128 = __int128;

constexpr int kRows = 32;
constexpr int kLanes = 128;
constexpr uint64_t kFrac = (1ull << 52) - 1;
constexpr uint8_t kFill = 0xA5;

struct Acc {
  bool empty = true;
  int64_t value = 0;
  int32_t exp = 0;
};

struct RowState {
  bool empty = true;
  int32_t ref_max = 0;
  uint32_t offset = 0;
  Acc sum;
  std::array<Acc, kLanes> acc;
};

struct Partition {
  bool kill = false;
  std::array<RowState, kRows> rows;
};

enum Kind { kRandom, kTies, kSubnormal, kOverflow, kZeros, kLseRange, kLseFine, kSkip, kUnderflow, kBelowNormal };

struct Job {
  int qtok = 1;
  uint64_t out_ptr = 0;
  uint64_t scratch_ptr = 0;
  std::vector<Partition> parts;
  int kill_part = -1;       // first partition drained as a kill drain
  int abort_delay = -1;     // job_kill this many cycles after its first drain
  int abort_read = -1;      // job_kill this many cycles after its first scratch read
  uint64_t write_error = 0; // a write covering this address answers SLVERR
  bool write_error_all = false;  // and so does every later output write of the job
  uint64_t read_error = 0;  // a scratch read covering this address answers SLVERR
  int read_hold = 0;        // scratch reads wait for release step read_hold of the testbench
  // expectations
  std::array<std::array<uint16_t, kLanes>, kRows> out{};
  std::array<uint32_t, kRows> lse{};
  std::vector<std::array<std::array<uint64_t, 2 + kLanes>, kRows>> scratch;
  std::array<uint64_t, kRows> job_max{};  // M*, in word +16 of each row's last record
  // row r of partition p, records by row
  uint64_t record(int part, int row) const {
    return scratch_ptr + 1088 * ((uint64_t)parts.size() * row + part);
  }
};

std::mt19937_64 rng;
int max_qtok = 4;
std::vector<Job> jobs;
std::unordered_map<uint64_t, std::array<uint8_t, 64>> memory;
uint64_t recip_table[256];
int64_t log_table[256];
long long checks_passed = 0;

uint64_t bits_of(double value) {
  uint64_t bits;
  std::memcpy(&bits, &value, 8);
  return bits;
}

double double_of(uint64_t bits) {
  double value;
  std::memcpy(&value, &bits, 8);
  return value;
}

uint64_t draw(uint64_t low, uint64_t high) {
  return low + rng() % (high - low + 1);
}

// tables of the log-sum-exp, from their definitions
void build_tables() {
  for (int index = 0; index < 256; index++) {
    uint64_t divisor = 513 + 2 * index;
    recip_table[index] = ((1ull << 42) + divisor) / (2 * divisor);
    long double ratio = 4294967296.0L / (long double)recip_table[index];
    long double scaled = log1pl(ratio - 1.0L) / logl(2.0L) * 1125899906842624.0L;
    long double whole = floorl(scaled);
    // the long double result is good to a few units in 2^-63 of its value
    if (fabsl(scaled - whole - 0.5L) < ldexpl(scaled, -60)) {
      std::fprintf(stderr, "tb_wb: log table entry %d too close to a tie\n", index);
      std::abort();
    }
    log_table[index] = (int64_t)floorl(scaled + 0.5L);
  }
}

// rounded to 53 bits, and +0 below the smallest normal value
double to_double(const Acc& acc, uint32_t offset) {
  if (acc.empty || acc.value == 0) return 0.0;
  int top;
  const double fraction = std::frexp((double)acc.value, &top);
  const int scale = acc.exp - (int)offset;
  if (top - 1 + scale < -1022) return 0.0;
  return std::ldexp(fraction, top + scale);
}

// exact quotient rounded once to BF16
uint16_t bf16_quotient(double acc, double sum) {
  if (acc == 0.0) return 0;
  uint64_t a_bits = bits_of(acc);
  uint64_t s_bits = bits_of(sum);
  uint16_t sign = (uint16_t)((a_bits >> 63) << 15);
  int ea = (int)((a_bits >> 52) & 0x7FF);
  int es = (int)((s_bits >> 52) & 0x7FF);
  uint64_t a = (a_bits & kFrac) | (1ull << 52);
  uint64_t s = (s_bits & kFrac) | (1ull << 52);
  if (ea == 0) {
    // subnormal accumulator, normalized here
    a = a_bits & kFrac;
    ea = 1;
    while (!(a >> 52)) {
      a <<= 1;
      ea--;
    }
  }
  int e = ea - es - (a < s ? 1 : 0);
  int ulp = e - 7 > -133 ? e - 7 : -133;
  int shift = ea - es - ulp;
  u128 quotient = 0;
  if (shift >= 0) {
    u128 num = (u128)a << shift;
    quotient = num / s;
    u128 rem = num % s;
    if (2 * rem > s || (2 * rem == s && (quotient & 1))) quotient++;
  } else if (-shift <= 64) {
    u128 den = (u128)s << -shift;
    quotient = a / den;
    u128 rem = a % den;
    if (2 * rem > den || (2 * rem == den && (quotient & 1))) quotient++;
  }
  uint32_t steps = (uint32_t)quotient;
  uint32_t magnitude;
  if (e >= -126) {
    int64_t packed = ((int64_t)(e + 127) << 7) + steps - 128;
    magnitude = (e > 127 || packed >= 0x7F80) ? 0x7F80 : (uint32_t)packed;
  } else {
    magnitude = steps;
  }
  return sign | (uint16_t)magnitude;
}

i128 floor_shift(i128 value, int amount) { return value >> amount; }

uint32_t log_sum_exp(double sum, int64_t max) {
  uint64_t bits = bits_of(sum);
  int e = (int)((bits >> 52) & 0x7FF) - 1023;
  uint64_t frac = bits & kFrac;
  uint64_t x = (1ull << 52) | frac;
  int index = (int)(frac >> 44);
  i128 u = (i128)(((u128)x * recip_table[index]) >> 34) - ((i128)1 << 50);
  i128 u2 = floor_shift(u * u, 50);
  i128 u3 = floor_shift(u2 * u, 50);
  i128 ln1p = u - (u2 >> 1) + floor_shift(u3 * (i128)0x1555555555555LL, 50);
  i128 lg = floor_shift(ln1p * (i128)0x5C551D94AE0C0LL, 50);
  i128 total = (i128)(max + e) * ((i128)1 << 50) + log_table[index] + lg;
  if (total == 0) return 0;
  uint32_t sign = total < 0 ? 0x80000000u : 0;
  u128 product = (u128)(total < 0 ? -total : total) * (u128)0x2C5C85FDF473ELL;
  int top = 127;
  while (!((product >> top) & 1)) top--;
  u128 sig = product;
  if (top > 23) {
    int drop = top - 23;
    sig = product >> drop;
    u128 rest = product & (((u128)1 << drop) - 1);
    u128 half = (u128)1 << (drop - 1);
    if (rest > half || (rest == half && (sig & 1))) sig++;
    if (sig >> 24) {
      sig >>= 1;
      top++;
    }
  } else {
    sig = product << (23 - top);
  }
  uint32_t exponent = (uint32_t)(top - 100 + 127);
  return sign | (exponent << 23) | ((uint32_t)sig & 0x7FFFFF);
}

// value with the given bit length at value * 2^(exp - offset) = about 2^target
Acc make_value(int length, int target, uint32_t offset, bool negative) {
  Acc acc;
  acc.empty = false;
  uint64_t magnitude = (1ull << (length - 1)) | (rng() & ((1ull << (length - 1)) - 1));
  acc.value = negative ? -(int64_t)magnitude : (int64_t)magnitude;
  acc.exp = (int32_t)offset + target - (length - 1);
  return acc;
}

// far below 2^-1022, on either side of it, or normal
Acc make_below_normal(int sum_target, uint32_t offset) {
  const bool negative = draw(0, 1) != 0;
  switch (draw(0, 3)) {
    case 0:
      return make_value((int)draw(1, 55), -(int)(draw(0, 1) ? draw(1023, 1080) : draw(1081, 60000)), offset, negative);
    case 1:
      return make_value((int)draw(40, 55), -1022 - (int)draw(0, 1), offset, negative);
    case 2: {
      // all ones just below 2^-1022, which only 54 and 55 bits round up to it
      const int length = (int)draw(50, 55);
      Acc acc = make_value(length, -1023, offset, negative);
      acc.value = (int64_t)((1ull << length) - 1) * (negative ? -1 : 1);
      return acc;
    }
    default:
      return make_value((int)draw(1, 55), sum_target + (int)draw(0, 40) - 20, offset, negative);
  }
}

Acc make_exact(int64_t value, int power, uint32_t offset) {
  Acc acc;
  acc.empty = value == 0;
  acc.value = value;
  acc.exp = (int32_t)offset + power;
  return acc;
}

void fill_row(RowState& row, Kind kind, bool allow_empty) {
  row = RowState();
  row.offset = (uint32_t)draw(0, 100000);
  if (allow_empty && draw(0, 4) == 0) {
    row.empty = true;
    return;
  }
  row.empty = false;
  row.ref_max = kind == kLseRange ? (int32_t)draw(0, 131071) - 65536 : (int32_t)draw(0, 400) - 200;
  int sum_target = kind == kLseRange ? (int)draw(0, 120) - 60 : (int)draw(0, 18) - 1;
  if (kind == kTies) {
    // a sum with few significant bits, so that midpoint multiples are exact
    int length = (int)draw(8, 30);
    int64_t sum = (int64_t)((1ull << (length - 1)) | (rng() & ((1ull << (length - 1)) - 1)) | 1);
    int power = sum_target - (length - 1);
    row.sum = make_exact(sum, power, row.offset);
    for (int lane = 0; lane < kLanes; lane++) {
      int choice = (int)draw(0, 5);
      int64_t mid;
      int scale;
      if (choice == 4) {
        mid = (int64_t)(2 * draw(0, 127) + 1);
        scale = -134;
      } else if (choice == 5) {
        mid = 511;
        scale = 119;
      } else {
        mid = (int64_t)(2 * draw(128, 255) + 1);
        scale = (int)draw(0, 60) - 30;
      }
      int64_t value = mid * sum;
      int power_acc = power + scale;
      if (choice == 1 || choice == 2) {
        value = value * 1024 + (choice == 1 ? 1 : -1);
        power_acc -= 10;
      }
      if (draw(0, 1)) value = -value;
      row.acc[lane] = make_exact(value, power_acc, row.offset);
    }
    return;
  }
  row.sum = make_value((int)draw(20, 55), sum_target, row.offset, false);
  if (kind == kLseFine) {
    // M + e = 0 leaves only the table and series terms in the log-sum-exp
    row.sum = make_value(55, sum_target, row.offset, false);
    if (draw(0, 1)) row.sum.value &= ~(0x7Full << 47);
    int exponent;
    std::frexp(to_double(row.sum, row.offset), &exponent);
    row.ref_max = 1 - exponent;
  }
  for (int lane = 0; lane < kLanes; lane++) {
    if (kind == kBelowNormal) {
      row.acc[lane] = make_below_normal(sum_target, row.offset);
      continue;
    }
    int target;
    switch (kind) {
      case kSubnormal:
        target = sum_target + (int)draw(0, 18) - 142;
        break;
      case kOverflow:
        target = sum_target + (int)draw(0, 5) + 125;
        break;
      case kUnderflow:
        target = -(int)draw(322, 424);
        break;
      default:
        target = sum_target + (int)draw(0, 40) - 20;
        break;
    }
    if ((kind == kZeros && draw(0, 2) != 0) || (kind == kUnderflow && draw(0, 1) != 0)) {
      row.acc[lane] = Acc();
      row.acc[lane].empty = draw(0, 1) != 0;
      continue;
    }
    row.acc[lane] = make_value((int)draw(1, 55), target, row.offset, draw(0, 1) != 0);
  }
}

void expect_job(Job& job) {
  int rows = 8 * job.qtok;
  int count = (int)job.parts.size();
  job.scratch.assign(count, {});
  for (int row = 0; row < rows; row++) {
    std::vector<double> max(count), sum(count);
    std::vector<std::array<double, kLanes>> acc(count);
    for (int part = 0; part < count; part++) {
      const RowState& state = job.parts[part].rows[row];
      auto& words = job.scratch[part][row];
      if (state.empty) {
        max[part] = -INFINITY;
        sum[part] = 0.0;
        acc[part].fill(0.0);
      } else {
        max[part] = (double)state.ref_max;
        sum[part] = to_double(state.sum, state.offset);
        for (int lane = 0; lane < kLanes; lane++) acc[part][lane] = to_double(state.acc[lane], state.offset);
      }
      words[0] = bits_of(max[part]);
      words[1] = bits_of(sum[part]);
      for (int lane = 0; lane < kLanes; lane++) words[2 + lane] = bits_of(acc[part][lane]);
    }
    double best = -INFINITY;
    for (int part = 0; part < count; part++) best = std::max(best, max[part]);
    job.job_max[row] = bits_of(best);
    double total = 0.0;
    std::array<double, kLanes> merged;
    merged.fill(0.0);
    for (int part = 0; part < count; part++) {
      if (max[part] == -INFINITY || max[part] - best < -700) continue;
      int scale = (int)(max[part] - best);
      total += std::ldexp(sum[part], scale);
      for (int lane = 0; lane < kLanes; lane++) merged[lane] += std::ldexp(acc[part][lane], scale);
    }
    for (int lane = 0; lane < kLanes; lane++) job.out[row][lane] = bf16_quotient(merged[lane], total);
    job.lse[row] = log_sum_exp(total, (int64_t)best);
  }
}

void build_job(int index, int count, Kind kind, int qtok = 0) {
  Job job;
  job.qtok = std::min(qtok != 0 ? qtok : (int)draw(1, 4), max_qtok);
  uint64_t base = 0x100000000ull + (uint64_t)index * 0x100000ull;
  // some buffers start just below a 4 KB boundary
  job.out_ptr = base + (draw(0, 2) == 0 ? 4096 - 64 * draw(1, 8) : 64 * draw(0, 63));
  job.scratch_ptr = base + 0x40000 + (draw(0, 2) == 0 ? 4096 - 64 * draw(1, 8) : 64 * draw(0, 127));
  job.parts.resize(count);
  for (int part = 0; part < count; part++) {
    for (int row = 0; row < kRows; row++) {
      Kind row_kind = kind;
      if (kind == kSkip) row_kind = kRandom;
      fill_row(job.parts[part].rows[row], row_kind, count > 1 && row < 8 * job.qtok);
    }
  }
  if (count > 1) {
    // every row keeps one partition with data, some partials fall under the -700 rule
    for (int row = 0; row < 8 * job.qtok; row++) {
      int keep = (int)draw(0, count - 1);
      if (job.parts[keep].rows[row].empty) fill_row(job.parts[keep].rows[row], kind == kSkip ? kRandom : kind, false);
      int32_t top = job.parts[keep].rows[row].ref_max;
      for (int part = 0; part < count; part++) {
        RowState& state = job.parts[part].rows[row];
        if (state.empty || part == keep) continue;
        int choice = (int)draw(0, kind == kSkip ? 5 : 9);
        if (kind == kUnderflow) state.ref_max = top - (int32_t)draw(640, 700);
        else if (choice == 0) state.ref_max = top - 700;
        else if (choice == 1) state.ref_max = top - 701;
        else if (choice == 2) state.ref_max = top - (int32_t)draw(702, 5000);
        else state.ref_max = top - (int32_t)draw(0, 60);
        if (state.ref_max < -65536) state.ref_max = top;
      }
    }
  }
  jobs.push_back(job);
}

}  // namespace

extern "C" {

int wb_build(int seed, int qtok_limit) {
  rng.seed((uint64_t)seed);
  max_qtok = qtok_limit;
  build_tables();
  jobs.clear();
  memory.clear();
  const Kind single[] = {kRandom, kRandom, kTies, kTies, kSubnormal, kOverflow, kZeros, kLseRange, kLseFine, kLseFine};
  int index = 0;
  for (int round = 0; round < 2; round++) {
    for (Kind kind : single) build_job(index++, 1, kind);
  }
  for (int count = 2; count <= 5; count++) {
    build_job(index++, count, kRandom);
    build_job(index++, count, kSkip);
    build_job(index++, count, kTies);
    build_job(index++, count, kLseRange);
  }
  build_job(index++, 3, kSubnormal);
  build_job(index++, 2, kZeros);
  build_job(index++, 3, kLseFine);
  build_job(index++, 4, kUnderflow);
  build_job(index++, 5, kUnderflow);
  // errors, kills and aborts
  int first_special = index;
  build_job(index++, 1, kRandom);
  build_job(index++, 3, kRandom);
  build_job(index++, 4, kRandom);
  build_job(index++, 3, kRandom);
  build_job(index++, 1, kRandom);
  build_job(index++, 3, kRandom);
  build_job(index++, 2, kRandom);
  build_job(index++, 1, kRandom);
  build_job(index++, 2, kRandom);
  build_job(index++, 1, kRandom);
  build_job(index++, 1, kRandom);
  build_job(index++, 3, kRandom);
  // a long combine followed by short split jobs fills the combine queue and the ready list
  build_job(index++, 5, kRandom, 4);
  for (int job = 0; job < 5; job++) build_job(index++, 2, kRandom, 1);
  for (Job& job : jobs) expect_job(job);
  Job* special = &jobs[first_special];
  // write error on an output row
  special[0].write_error = special[0].out_ptr + 256 * (uint64_t)draw(0, 8 * special[0].qtok - 1) + 64 * draw(0, 3);
  // write error on a partial of the middle partition
  const int error_row = (int)draw(0, 8 * special[1].qtok - 1);
  special[1].write_error = special[1].record(1, error_row) + 64 * draw(0, 16);
  // read error on a partial during the combine
  special[2].read_error = special[2].record(2, 0) + 64 * draw(0, 16);
  // kill drain from the second partition on
  special[3].kill_part = 1;
  // aborts of a direct job, a split job mid-partition and a split job during its combine
  special[4].abort_delay = 40;
  special[5].abort_delay = 200;
  special[6].abort_read = 60;
  // write error on the log-sum-exp of a direct job
  special[7].write_error = special[7].out_ptr + 8192;
  // write error on the last partial, answered just before the combine would start
  special[8].write_error = special[8].record(1, 8 * special[8].qtok - 1) + 64 * 16;
  // repeated errors of one job while its report waits, and a second job close behind
  special[9].write_error = special[9].out_ptr;
  special[9].write_error_all = true;
  special[10].write_error = special[10].out_ptr;
  // write error on an output row of a combined job
  const int output_row = (int)draw(0, 8 * special[11].qtok - 1);
  special[11].write_error = special[11].out_ptr + 256 * (uint64_t)output_row + 64 * draw(0, 3);
  // accumulators below the fp64 normal range, direct and combined, drawn last so that
  // the jobs above keep their data
  for (int count : {1, 3}) {
    build_job(index++, count, kBelowNormal);
    expect_job(jobs.back());
  }
  return (int)jobs.size();
}

// The first job holds combine entry 0 until the next three fill the others, so the long job
// behind them takes entry 0 last. Two short jobs and a long one then wait in both lists, and the
// held error report of the direct job at the end keeps the entries from retiring until all are due.
int wb_build_ready(int seed, int qtok_limit) {
  rng.seed((uint64_t)seed);
  max_qtok = qtok_limit;
  build_tables();
  jobs.clear();
  memory.clear();
  const int long_qtok = std::min(4, max_qtok);
  const int long_count = 16 / long_qtok;
  int index = 0;
  for (int job = 0; job < 4; job++) {
    build_job(index++, 2, kRandom, 1);
    jobs.back().read_hold = job == 0 ? 1 : 2;
  }
  build_job(index++, long_count, kRandom, long_qtok);
  build_job(index++, 2, kRandom, 1);
  build_job(index++, long_count, kRandom, long_qtok);
  build_job(index++, 2, kRandom, 1);
  build_job(index++, 1, kRandom, 1);
  for (Job& job : jobs) expect_job(job);
  jobs.back().write_error = jobs.back().out_ptr;
  return (int)jobs.size();
}

int wb_job_qtok(int job) { return jobs[job].qtok; }
int wb_job_read_hold(int job) { return jobs[job].read_hold; }
int wb_job_parts(int job) { return (int)jobs[job].parts.size(); }
long long wb_job_out(int job) { return (long long)jobs[job].out_ptr; }
long long wb_job_scratch(int job) { return (long long)jobs[job].scratch_ptr; }
int wb_job_kill_part(int job) { return jobs[job].kill_part; }
int wb_job_abort_delay(int job) { return jobs[job].abort_delay; }
int wb_job_abort_read(int job) { return jobs[job].abort_read; }
long long wb_job_write_error(int job) { return (long long)jobs[job].write_error; }
long long wb_job_read_error(int job) { return (long long)jobs[job].read_error; }
int wb_job_write_error_all(int job) { return jobs[job].write_error_all; }

void wb_acc(int job, int part, int row, int lane, svBit* empty, long long* value, int* exp) {
  const Acc& acc = jobs[job].parts[part].rows[row].acc[lane];
  *empty = acc.empty;
  *value = acc.value;
  *exp = acc.exp;
}

void wb_state(int job, int part, int row, svBit* empty, int* ref_max, int* offset, svBit* sum_empty,
              long long* sum_value, int* sum_exp) {
  const RowState& state = jobs[job].parts[part].rows[row];
  *empty = state.empty;
  *ref_max = state.ref_max;
  *offset = (int)state.offset;
  *sum_empty = state.sum.empty;
  *sum_value = state.sum.value;
  *sum_exp = state.sum.exp;
}

void wb_mem_write(long long addr, const svBitVecVal* data, const svBitVecVal* strb) {
  auto found = memory.find((uint64_t)addr);
  if (found == memory.end()) {
    std::array<uint8_t, 64> line;
    line.fill(kFill);
    found = memory.emplace((uint64_t)addr, line).first;
  }
  for (int byte = 0; byte < 64; byte++) {
    if ((strb[byte / 32] >> (byte % 32)) & 1) found->second[byte] = (uint8_t)(data[byte / 4] >> (8 * (byte % 4)));
  }
}

void wb_mem_read(long long addr, svBitVecVal* data) {
  std::array<uint8_t, 64> line;
  line.fill(kFill);
  auto found = memory.find((uint64_t)addr);
  if (found != memory.end()) line = found->second;
  for (int word = 0; word < 16; word++) {
    data[word] = (uint32_t)line[4 * word] | ((uint32_t)line[4 * word + 1] << 8) |
                 ((uint32_t)line[4 * word + 2] << 16) | ((uint32_t)line[4 * word + 3] << 24);
  }
}

// compares a finished job with the model and returns the number of mismatches
int wb_check_job(int index) {
  const Job& job = jobs[index];
  int rows = 8 * job.qtok;
  int errors = 0;
  auto byte_at = [](uint64_t addr) -> uint8_t {
    auto found = memory.find(addr & ~63ull);
    return found == memory.end() ? kFill : found->second[addr & 63];
  };
  auto word_at = [&](uint64_t addr, int size) -> uint64_t {
    uint64_t value = 0;
    for (int byte = size - 1; byte >= 0; byte--) value = (value << 8) | byte_at(addr + byte);
    return value;
  };
  auto report = [&](const char* what, int row, int lane, uint64_t got, uint64_t want) {
    if (errors < 10) {
      std::printf("tb_wb: job %d %s row %d lane %d: got %llx expected %llx\n", index, what, row, lane,
                  (unsigned long long)got, (unsigned long long)want);
    }
    errors++;
  };
  for (int row = 0; row < rows; row++) {
    for (int lane = 0; lane < kLanes; lane++) {
      uint64_t got = word_at(job.out_ptr + 256 * row + 2 * lane, 2);
      if (got == job.out[row][lane]) checks_passed++;
      else report("output", row, lane, got, job.out[row][lane]);
    }
    uint64_t got = word_at(job.out_ptr + 8192 + 4 * row, 4);
    if (got == job.lse[row]) checks_passed++;
    else report("log-sum-exp", row, 0, got, job.lse[row]);
  }
  // nothing past the last row or the last log-sum-exp word
  for (int byte = 0; byte < 4; byte++) {
    if (rows < kRows && byte_at(job.out_ptr + 256 * rows + byte) != kFill) report("row past the end", rows, byte, 0, 0);
    if (byte_at(job.out_ptr + 8192 + 4 * rows + byte) != kFill && (rows * 4) % 64 != 0)
      report("log-sum-exp past the end", rows, byte, 0, 0);
  }
  if (job.parts.size() > 1) {
    for (size_t part = 0; part < job.parts.size(); part++) {
      const bool last = part + 1 == job.parts.size();
      for (int row = 0; row < rows; row++) {
        uint64_t at = job.record((int)part, row);
        const auto& words = job.scratch[part][row];
        if (word_at(at, 8) == words[0]) checks_passed++;
        else report("partial maximum", row, (int)part, word_at(at, 8), words[0]);
        if (word_at(at + 8, 8) == words[1]) checks_passed++;
        else report("partial sum", row, (int)part, word_at(at + 8, 8), words[1]);
        const uint64_t job_max = last ? job.job_max[row] : 0;
        if (word_at(at + 16, 8) == job_max) checks_passed++;
        else report("row maximum", row, (int)part, word_at(at + 16, 8), job_max);
        for (int pad = 3; pad < 8; pad++) {
          if (word_at(at + 8 * pad, 8) == 0) checks_passed++;
          else report("partial padding", row, pad, word_at(at + 8 * pad, 8), 0);
        }
        for (int lane = 0; lane < kLanes; lane++) {
          uint64_t got = word_at(at + 64 + 8 * lane, 8);
          if (got == words[2 + lane]) checks_passed++;
          else report("partial accumulator", row, lane, got, words[2 + lane]);
        }
      }
    }
  }
  return errors;
}

long long wb_checks_passed() { return checks_passed; }

// operand pairs for the fp64 adder alone: random, near ties, cancellation and every
// alignment distance
void wb_add_operands(int index, long long* a, long long* b, long long* sum) {
  uint64_t sign_a = (uint64_t)draw(0, 1) << 63;
  uint64_t sign_b = (uint64_t)draw(0, 1) << 63;
  int exp_a = index % 7 == 0 ? (int)draw(1, 60) : (int)draw(900, 1100);
  int distance = index % 64 == 63 ? (int)draw(0, 1500) : index % 64;
  uint64_t frac_a = rng() & kFrac;
  uint64_t frac_b = rng() & kFrac;
  switch (index % 5) {
    case 1:
      // a few set bits near the alignment edge make guard, round and sticky decisive
      frac_b = (1ull << draw(0, 51)) | (draw(0, 1) ? 1ull << draw(0, 51) : 0);
      break;
    case 2:
      frac_a &= ~((1ull << draw(0, 52)) - 1);
      frac_b = frac_a ^ (1ull << draw(0, 51));
      break;
    case 3:
      frac_b = frac_a;
      break;
    default:
      break;
  }
  int exp_b = exp_a - distance;
  uint64_t a_bits = sign_a | ((uint64_t)exp_a << 52) | frac_a;
  uint64_t b_bits = exp_b >= 1 ? sign_b | ((uint64_t)exp_b << 52) | frac_b
                               : sign_b | (frac_b >> std::min(63, 1 - exp_b));
  if (index % 2) std::swap(a_bits, b_bits);
  if (index % 97 == 0) a_bits = 0;
  *a = (long long)a_bits;
  *b = (long long)b_bits;
  *sum = (long long)bits_of(double_of(a_bits) + double_of(b_bits));
}

}  // extern "C"
