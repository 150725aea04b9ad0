#include "bza_model.h"

#include <algorithm>
#include <cstring>
#include <limits>
#include <map>
#include <stdexcept>
#include <string>
#include <utility>

#include "bza_formats.h"
#include "bza_numerics.h"

namespace bza_model {

namespace {

struct PageScales {
  uint32_t k;
  uint32_t v;
};

void store32(std::vector<uint8_t> &bytes, size_t at, uint32_t value) { std::memcpy(bytes.data() + at, &value, 4); }
void store_double(std::vector<uint8_t> &bytes, size_t at, double value) { std::memcpy(bytes.data() + at, &value, 8); }

double load_double(const uint8_t *bytes) {
  double value;
  std::memcpy(&value, bytes, 8);
  return value;
}

class JobRun {
 public:
  JobRun(const ReadFn &read, const ErrorFn &error, const Config &cfg, const Descriptor &desc)
      : read_(read),
        error_(error),
        cfg_(cfg),
        desc_(desc),
        rows_(8 * desc.qtok),
        parts_(partition_count(desc.len, cfg.part_len)) {}

  JobResult run(SequenceState &seqs);

 private:
  bool fail(uint8_t status) {
    if (status_ == kOk) status_ = status;
    return false;
  }
  bool read_bytes(uint64_t addr, uint8_t *dst, size_t len);
  bool write_bytes(std::vector<Write> &list, uint64_t addr, std::vector<uint8_t> data);

  uint64_t page_addr(uint64_t page) const { return cfg_.pool_base + kPageBytes * page; }
  uint64_t k_page(uint32_t entry) const { return uint64_t{entry} + 2 * uint64_t{desc_.kv_head}; }
  uint64_t scale_addr(uint32_t entry) const { return cfg_.scale_base + 4 * k_page(entry); }
  uint32_t first_appended() const { return desc_.append ? desc_.len - desc_.qtok : desc_.len; }

  bool table_entry(uint32_t block, uint32_t &entry);
  bool scale_pair(uint32_t entry, PageScales &scales);
  bool run_append();
  bool load_query();
  bool run_partition(uint32_t index, std::array<PartialRow, kMaxRows> &parts);
  bool write_partial(uint32_t index, const std::array<PartialRow, kMaxRows> &parts);
  bool read_scratch(uint64_t offset, uint8_t *dst, size_t len);
  bool combine_rows(std::array<PartialRow, kMaxRows> &rows);
  bool write_outputs(const std::array<PartialRow, kMaxRows> &rows);

  const ReadFn &read_;
  const ErrorFn &error_;
  const Config &cfg_;
  const Descriptor &desc_;
  const int rows_;
  const uint32_t parts_;

  uint8_t status_ = kOk;
  std::map<uint64_t, std::array<uint32_t, kTableLineEntries>> table_lines_;
  std::map<uint32_t, PageScales> opened_;
  std::vector<uint8_t> appended_k_;
  std::vector<uint8_t> appended_v_;
  std::array<std::array<Element, kHeadDim>, kMaxRows> query_{};
  Scaled prescale_{};

  bool committed_ = false;
  uint32_t saturations_ = 0;
  std::vector<Write> append_writes_;
  std::vector<Write> result_writes_;

  // scratch area as written, and M* of each row over the partitions so far
  std::vector<uint8_t> scratch_;
  std::array<double, kMaxRows> overall_max_{};
};

bool JobRun::read_bytes(uint64_t addr, uint8_t *dst, size_t len) {
  if (error_(addr, len, false)) return fail(kReadError);
  read_(addr, dst, len);
  return true;
}

bool JobRun::write_bytes(std::vector<Write> &list, uint64_t addr, std::vector<uint8_t> data) {
  if (error_(addr, data.size(), true)) return fail(kWriteError);
  list.push_back(Write{addr, std::move(data)});
  return true;
}

bool JobRun::table_entry(uint32_t block, uint32_t &entry) {
  const uint64_t line = block / kTableLineEntries;
  auto found = table_lines_.find(line);
  if (found == table_lines_.end()) {
    std::array<uint8_t, kTableLineBytes> bytes{};
    if (!read_bytes(desc_.table_ptr + kTableLineBytes * line, bytes.data(), bytes.size())) return false;
    std::array<uint32_t, kTableLineEntries> entries{};
    for (int e = 0; e < kTableLineEntries; e++) entries[e] = load32(bytes.data() + 4 * e);
    found = table_lines_.emplace(line, entries).first;
  }
  entry = found->second[block % kTableLineEntries];

  const bool invalid_bit = (entry >> 31) != 0;
  const bool odd = (entry & 1) != 0;
  const bool beyond = uint64_t{entry} + 2 * uint64_t{cfg_.kv_heads} - 1 >= cfg_.pool_pages;
  if (invalid_bit || odd || beyond) return fail(kTableFault);
  return true;
}

bool JobRun::scale_pair(uint32_t entry, PageScales &scales) {
  uint8_t bytes[8];
  if (!read_bytes(scale_addr(entry), bytes, sizeof bytes)) return false;
  scales.k = load32(bytes);
  scales.v = load32(bytes + 4);
  if (!scale_valid(scales.k) || !scale_valid(scales.v)) return fail(kScaleFault);
  return true;
}

bool JobRun::run_append() {
  const uint32_t n = desc_.qtok;
  const uint32_t first = first_appended();

  // source tokens
  std::vector<uint8_t> source(kSourceTokenBytes * n);
  if (!read_bytes(desc_.source_ptr, source.data(), source.size())) return false;
  std::vector<uint16_t> values(source.size() / 2);
  std::memcpy(values.data(), source.data(), source.size());
  for (uint16_t value : values)
    if (bf16_special(value)) return fail(kSourceInvalid);

  // pages and scales
  std::map<uint32_t, uint32_t> entries;
  std::map<uint32_t, PageScales> scales;
  for (uint32_t t = 0; t < n; t++) {
    const uint32_t block = (first + t) / kPageTokens;
    if (entries.count(block) != 0) continue;
    uint32_t entry;
    if (!table_entry(block, entry)) return false;
    entries[block] = entry;
  }
  for (const auto &[block, entry] : entries) {
    const uint32_t opener = block * kPageTokens;
    if (opener >= first) {
      const uint16_t *token = values.data() + (kSourceTokenBytes / 2) * (opener - first);
      opened_[block] = PageScales{page_scale(token), page_scale(token + kHeadDim)};
      scales[block] = opened_[block];
    } else if (!scale_pair(entry, scales[block])) {
      return false;
    }
  }

  // quantization
  appended_k_.assign(kTokenBytes * n, 0);
  appended_v_.assign(kTokenBytes * n, 0);
  uint32_t saturations = 0;
  for (uint32_t t = 0; t < n; t++) {
    const PageScales &page = scales[(first + t) / kPageTokens];
    const uint32_t recip_k = reciprocal(page.k);
    const uint32_t recip_v = reciprocal(page.v);
    const uint16_t *token = values.data() + (kSourceTokenBytes / 2) * t;
    for (int d = 0; d < kHeadDim; d++) {
      bool saturated;
      appended_k_[kTokenBytes * t + d] = quantize_e4m3(token[d], recip_k, saturated);
      saturations += saturated ? 1 : 0;
      appended_v_[kTokenBytes * t + d] = quantize_e4m3(token[kHeadDim + d], recip_v, saturated);
      saturations += saturated ? 1 : 0;
    }
  }

  // writes, every one issued even after an error response
  bool all_okay = true;
  for (const auto &[block, entry] : entries) {
    if (opened_.count(block) == 0) continue;
    std::vector<uint8_t> pair(8);
    store32(pair, 0, opened_[block].k);
    store32(pair, 4, opened_[block].v);
    all_okay &= write_bytes(append_writes_, scale_addr(entry), std::move(pair));
  }
  for (uint32_t t = 0; t < n; t++) {
    const uint32_t position = first + t;
    const uint32_t entry = entries[position / kPageTokens];
    const uint64_t offset = uint64_t{kTokenBytes} * (position % kPageTokens);
    const auto k_begin = appended_k_.begin() + kTokenBytes * t;
    const auto v_begin = appended_v_.begin() + kTokenBytes * t;
    all_okay &= write_bytes(append_writes_, page_addr(k_page(entry)) + offset,
                            std::vector<uint8_t>(k_begin, k_begin + kTokenBytes));
    all_okay &= write_bytes(append_writes_, page_addr(k_page(entry) + 1) + offset,
                            std::vector<uint8_t>(v_begin, v_begin + kTokenBytes));
  }
  saturations_ = saturations;
  committed_ = all_okay;
  return all_okay;
}

bool JobRun::load_query() {
  std::vector<uint8_t> bytes(kQueryRowBytes * rows_);
  if (!read_bytes(desc_.query_ptr, bytes.data(), bytes.size())) return false;
  for (int r = 0; r < rows_; r++) {
    for (int d = 0; d < kHeadDim; d++) {
      uint16_t bits;
      std::memcpy(&bits, bytes.data() + kQueryRowBytes * r + 2 * d, 2);
      if (bf16_special(bits)) return fail(kQueryInvalid);
      query_[r][d] = decode_query(bits);
    }
  }
  prescale_ = prescale_factor(cfg_.softmax_scale);
  return true;
}

bool JobRun::run_partition(uint32_t index, std::array<PartialRow, kMaxRows> &parts) {
  const uint32_t begin = index * cfg_.part_len;
  const uint32_t end = static_cast<uint32_t>(std::min<uint64_t>(uint64_t{begin} + cfg_.part_len, desc_.len));
  const uint32_t appended = first_appended();
  const int64_t mask_base = int64_t{desc_.len} - desc_.qtok;

  std::vector<RowState> rows(rows_);
  std::vector<uint8_t> k_bytes(kPageBytes);
  std::vector<uint8_t> v_bytes(kPageBytes);
  std::array<Element, kHeadDim> key{};
  std::array<Element, kHeadDim> value{};

  for (uint32_t block_start = begin; block_start < end; block_start += kPageTokens) {
    const uint32_t block = block_start / kPageTokens;
    const uint32_t block_end = std::min<uint32_t>(block_start + kPageTokens, end);
    const uint32_t fetched_end = std::clamp(appended, block_start, block_end);

    uint32_t entry;
    if (!table_entry(block, entry)) return false;
    PageScales scales;
    if (fetched_end > block_start) {
      if (!scale_pair(entry, scales)) return false;
      const size_t len = size_t{kTokenBytes} * (fetched_end - block_start);
      if (!read_bytes(page_addr(k_page(entry)), k_bytes.data(), len)) return false;
      if (!read_bytes(page_addr(k_page(entry) + 1), v_bytes.data(), len)) return false;
    } else {
      const auto found = opened_.find(block);
      if (found == opened_.end()) throw std::logic_error("appended block without an opened page");
      scales = found->second;
    }
    const Scaled factor = page_factor(prescale_, scales.k);

    for (uint32_t position = block_start; position < block_end; position++) {
      const uint8_t *k_codes;
      const uint8_t *v_codes;
      if (position < fetched_end) {
        k_codes = k_bytes.data() + kTokenBytes * (position - block_start);
        v_codes = v_bytes.data() + kTokenBytes * (position - block_start);
      } else {
        k_codes = appended_k_.data() + kTokenBytes * (position - appended);
        v_codes = appended_v_.data() + kTokenBytes * (position - appended);
      }
      for (int d = 0; d < kHeadDim; d++) {
        key[d] = decode_e4m3(k_codes[d]);
        value[d] = decode_e4m3(v_codes[d]);
      }
      for (int r = 0; r < rows_; r++) {
        if (int64_t{position} > mask_base + r / kGroupHeads) continue;
        rows[r].step(score(query_[r].data(), key.data(), factor), value.data(), scales.v);
      }
    }
  }

  for (int r = 0; r < rows_; r++) parts[r] = partition_result(rows[r]);
  return true;
}

bool JobRun::write_partial(uint32_t index, const std::array<PartialRow, kMaxRows> &parts) {
  const bool last = index + 1 == parts_;
  for (int r = 0; r < rows_; r++) {
    overall_max_[r] = std::max(overall_max_[r], parts[r].max);
    std::vector<uint8_t> record(kScratchRecordBytes, 0);
    store_double(record, 0, parts[r].max);
    store_double(record, kScratchSumOffset, parts[r].sum);
    if (last) store_double(record, kScratchOverallMaxOffset, overall_max_[r]);
    for (int d = 0; d < kHeadDim; d++) store_double(record, kScratchAccOffset + 8 * d, parts[r].acc[d]);

    const uint64_t offset = scratch_record(parts_, index, r);
    std::copy(record.begin(), record.end(), scratch_.begin() + static_cast<ptrdiff_t>(offset));
    if (!write_bytes(result_writes_, desc_.scratch_ptr + offset, std::move(record))) return false;
  }
  return true;
}

bool JobRun::read_scratch(uint64_t offset, uint8_t *dst, size_t len) {
  if (error_(desc_.scratch_ptr + offset, len, false)) return fail(kReadError);
  std::memcpy(dst, scratch_.data() + offset, len);
  return true;
}

// per row, the M* beat of the last record, then the P records in address order
bool JobRun::combine_rows(std::array<PartialRow, kMaxRows> &rows) {
  std::array<uint8_t, kBeatBytes> first_beat{};
  std::vector<uint8_t> records(kScratchRecordBytes * parts_);
  std::vector<PartialRow> column(parts_);
  for (int r = 0; r < rows_; r++) {
    if (!read_scratch(scratch_record(parts_, parts_ - 1, r), first_beat.data(), first_beat.size())) return false;
    if (!read_scratch(scratch_record(parts_, 0, r), records.data(), records.size())) return false;

    for (uint32_t p = 0; p < parts_; p++) {
      const uint8_t *record = records.data() + kScratchRecordBytes * p;
      column[p].max = load_double(record);
      column[p].sum = load_double(record + kScratchSumOffset);
      for (int d = 0; d < kHeadDim; d++) column[p].acc[d] = load_double(record + kScratchAccOffset + 8 * d);
    }
    const double top = load_double(first_beat.data() + kScratchOverallMaxOffset);
    rows[r] = combine(column.data(), static_cast<int>(parts_), top);
  }
  return true;
}

bool JobRun::write_outputs(const std::array<PartialRow, kMaxRows> &rows) {
  std::vector<uint8_t> out(kOutRowBytes * rows_);
  std::vector<uint8_t> lse(4 * rows_);
  for (int r = 0; r < rows_; r++) {
    for (int d = 0; d < kHeadDim; d++) {
      const uint16_t bits = divide_bf16(rows[r].acc[d], rows[r].sum);
      std::memcpy(out.data() + kOutRowBytes * r + 2 * d, &bits, 2);
    }
    store32(lse, 4 * r, log_sum_exp(rows[r].sum, static_cast<int64_t>(rows[r].max)));
  }
  if (!write_bytes(result_writes_, desc_.out_ptr, std::move(out))) return false;
  return write_bytes(result_writes_, desc_.out_ptr + kLseOffset, std::move(lse));
}

JobResult JobRun::run(SequenceState &seqs) {
  bool ok = true;

  if (seqs.append_failed[desc_.seq]) {
    ok = fail(kDependency);
  } else if (desc_.append) {
    ok = run_append();
    if (!ok) seqs.append_failed[desc_.seq] = true;
  }

  ok = ok && load_query();

  std::array<PartialRow, kMaxRows> rows{};
  if (ok && parts_ == 1) {
    ok = run_partition(0, rows);
  } else if (ok) {
    scratch_.assign(scratch_bytes(rows_, parts_), 0);
    overall_max_.fill(-std::numeric_limits<double>::infinity());
    std::array<PartialRow, kMaxRows> partial{};
    for (uint32_t p = 0; ok && p < parts_; p++) ok = run_partition(p, partial) && write_partial(p, partial);
    ok = ok && combine_rows(rows);
  }
  ok = ok && write_outputs(rows);

  JobResult result{status_, committed_, saturations_, std::move(append_writes_)};
  result.append_undecided = committed_ && status_ != kOk;
  if (ok)
    for (auto &write : result_writes_) result.writes.push_back(std::move(write));
  return result;
}

bool descriptor_valid(const Descriptor &d, const Config &cfg) {
  constexpr uint64_t kAlign = 63;
  if (d.qtok == 0 || d.qtok > kMaxQueryTokens) return false;
  if (d.len < d.qtok || d.len > kMaxContext) return false;
  if (d.kv_head >= cfg.kv_heads) return false;
  if ((d.table_ptr | d.query_ptr | d.out_ptr) & kAlign) return false;
  if (partition_count(d.len, cfg.part_len) > 1 && (d.scratch_ptr & kAlign)) return false;
  if (d.append && (d.source_ptr & kAlign)) return false;
  return scale_valid(cfg.softmax_scale);
}

}  // namespace

JobResult run_job(const ReadFn &read, const ErrorFn &error, const Config &cfg, const uint8_t desc[64], uint16_t,
                  SequenceState &seqs) {
  if (cfg.part_len < 16 || cfg.part_len > kMaxContext || cfg.part_len % 16 != 0)
    throw std::invalid_argument("PART_LEN " + std::to_string(cfg.part_len) + " cannot be programmed");
  if (cfg.kv_heads < 1 || cfg.kv_heads > 255)
    throw std::invalid_argument("KV_HEADS " + std::to_string(cfg.kv_heads) + " cannot be programmed");

  const Descriptor d = parse_descriptor(desc);
  if (!descriptor_valid(d, cfg)) return JobResult{kDescInvalid, false, 0, {}};
  JobRun job(read, error, cfg, d);
  return job.run(seqs);
}

}  // namespace bza_model
