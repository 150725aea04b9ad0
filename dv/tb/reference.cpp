#include "reference.h"

#include <cinttypes>
#include <cmath>
#include <vector>

#include "fp.h"
#include "report.h"

namespace tb {

namespace {

constexpr int kDim = 128;

struct RowState {
  double max = -INFINITY;
  double sum = 0.0;
  double acc[kDim] = {};
  double magnitude[kDim] = {};
};

}  // namespace

void check_attention(const Memory &mem, const Job &job) {
  const Descriptor &desc = job.desc;
  const Config &cfg = job.cfg;
  const int n = desc.n();
  const int rows = 8 * n;
  const uint32_t len = desc.len;
  const double softmax_scale = f32_value(cfg.softmax_scale);

  std::vector<double> query(rows * kDim);
  for (int r = 0; r < rows; r++)
    for (int d = 0; d < kDim; d++)
      query[r * kDim + d] = bf16_query_value(mem.read16(desc.query_ptr + kQueryRowBytes * r + 2 * d));

  std::vector<RowState> state(rows);
  double key[kDim];
  double value[kDim];
  uint8_t raw[kTokenBytes];
  for (uint32_t pos = 0; pos < len; pos++) {
    const uint32_t entry = job.entries[pos / kPageTokens];
    const uint64_t k_page = entry + 2 * desc.kv_head;
    const double k_scale = f32_value(mem.read32(cfg.scale_base + 4 * k_page));
    const double v_scale = f32_value(mem.read32(cfg.scale_base + 4 * (k_page + 1)));
    const uint64_t offset = kTokenBytes * (pos % kPageTokens);
    mem.read(page_addr(cfg, k_page) + offset, raw, kTokenBytes);
    for (int d = 0; d < kDim; d++) key[d] = e4m3_value(raw[d]) * k_scale;
    mem.read(page_addr(cfg, k_page + 1) + offset, raw, kTokenBytes);
    for (int d = 0; d < kDim; d++) value[d] = e4m3_value(raw[d]) * v_scale;

    for (int r = 0; r < rows; r++) {
      const int token = r / 8;
      if (pos > len - n + token) continue;
      double dot = 0.0;
      for (int d = 0; d < kDim; d++) dot += query[r * kDim + d] * key[d];
      const double score = softmax_scale * dot;
      RowState &row = state[r];
      if (score > row.max) {
        const double factor = std::exp(row.max - score);
        row.sum *= factor;
        for (int d = 0; d < kDim; d++) {
          row.acc[d] *= factor;
          row.magnitude[d] *= factor;
        }
        row.max = score;
      }
      const double p = std::exp(score - row.max);
      row.sum += p;
      for (int d = 0; d < kDim; d++) {
        row.acc[d] += p * value[d];
        row.magnitude[d] += p * std::fabs(value[d]);
      }
    }
  }

  int bad = 0;
  int bad_lse = 0;
  double worst = 0.0;
  for (int r = 0; r < rows; r++) {
    const RowState &row = state[r];
    for (int d = 0; d < kDim; d++) {
      const double want = row.acc[d] / row.sum;
      const double got = bf16_value(mem.read16(desc.out_ptr + kQueryRowBytes * r + 2 * d));
      const double tolerance = 3.0 * bf16_ulp(want) + 0x1.0p-24 * row.magnitude[d] / row.sum;
      const double error = std::fabs(got - want);
      if (std::isfinite(error) && error / bf16_ulp(want) > worst) worst = error / bf16_ulp(want);
      if (!(error <= tolerance) && ++bad <= 4)
        TB_ERROR("job %u row %d dim %d: output %.8g, float64 attention %.8g (%.1f ulp)", job.index, r, d,
                 got, want, error / bf16_ulp(want));
    }
    const double want = row.max + std::log(row.sum);
    const double got = f32_value(mem.read32(desc.out_ptr + kLseOffset + 4 * r));
    if (!(std::fabs(got - want) <= 0x1.0p-18 * std::fmax(1.0, std::fabs(want))) && ++bad_lse <= 4)
      TB_ERROR("job %u row %d: log-sum-exp %.9g, float64 %.9g", job.index, r, got, want);
  }
  if (bad > 4) TB_ERROR("job %u: %d output elements outside tolerance (worst %.1f ulp)", job.index, bad, worst);
  if (bad_lse > 4) TB_ERROR("job %u: %d log-sum-exp values outside tolerance", job.index, bad_lse);
}

void check_append(const Memory &mem, const Job &job) {
  const Descriptor &desc = job.desc;
  const Config &cfg = job.cfg;
  const int n = desc.n();
  uint32_t saturated = 0;
  bool ambiguous = false;
  int bad = 0;

  for (int t = 0; t < n; t++) {
    const uint32_t pos = desc.len - n + t;
    const uint32_t entry = job.entries[pos / kPageTokens];
    for (int part = 0; part < 2; part++) {
      const uint64_t page = entry + 2 * desc.kv_head + part;
      const uint32_t scale_bits = mem.read32(cfg.scale_base + 4 * page);
      const double scale = f32_value(scale_bits);
      double source[kDim];
      uint16_t source_bits[kDim];
      double amax = 0.0;
      for (int d = 0; d < kDim; d++) {
        source_bits[d] = mem.read16(desc.source_ptr + kSourceTokenBytes * t + 256 * part + 2 * d);
        source[d] = bf16_value(source_bits[d]);
        amax = std::fmax(amax, std::fabs(source[d]));
      }
      const char *which = part ? "V" : "K";
      if (!f32_positive_normal(scale_bits)) {
        TB_ERROR("job %u position %u: %s page %" PRIu64 " scale 0x%08x is not a positive normal", job.index,
                 pos, which, page, scale_bits);
        continue;
      }
      if (pos % kPageTokens == 0) {
        const double want = std::fmax(amax / 448.0, 0x1.0p-126);
        if (std::fabs(scale - want) > 0x1.0p-23 * want)
          TB_ERROR("job %u position %u opens %s page %" PRIu64 " with scale %.9g, amax / 448 is %.9g",
                   job.index, pos, which, page, scale, want);
      }
      uint8_t stored[kDim];
      mem.read(page_addr(cfg, page) + kTokenBytes * (pos % kPageTokens), stored, kDim);
      for (int d = 0; d < kDim; d++) {
        const double ideal = source[d] / scale;
        const double magnitude = std::fabs(ideal);
        const uint8_t sign = (source_bits[d] & 0x8000) ? 0x80 : 0x00;
        bool good = (stored[d] & 0x80) == sign;
        if (magnitude > 464.0 * (1 + 0x1.0p-18)) {
          saturated++;
          good = good && (stored[d] & 0x7F) == 0x7E;
        } else if (magnitude >= 464.0 * (1 - 0x1.0p-18)) {
          ambiguous = true;
          good = good && (stored[d] & 0x7F) == 0x7E;
        } else {
          const double error = std::fabs(e4m3_value(stored[d]) - ideal);
          good = good && (stored[d] & 0x7F) != 0x7F &&
                 error <= 0.5 * e4m3_ulp(ideal) + magnitude * 0x1.0p-18;
        }
        if (!good && ++bad <= 4)
          TB_ERROR("job %u position %u %s dim %d: stored 0x%02x (%.6g), source %.6g / scale %.6g = %.6g",
                   job.index, pos, which, d, stored[d], e4m3_value(stored[d]) * scale, source[d], scale,
                   ideal);
      }
    }
  }
  if (bad > 4) TB_ERROR("job %u: %d appended elements wrong", job.index, bad);
  if (!ambiguous && job.record.saturations != saturated)
    TB_ERROR("job %u reports %u saturations, the source gives %u", job.index, job.record.saturations,
             saturated);
}

}  // namespace tb
