#pragma once

#include <algorithm>
#include <cstdint>
#include <cstring>
#include <filesystem>
#include <fstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "bza_formats.h"
#include "bza_model.h"

namespace bza_model {

// One finished job for the float64 check. K and V are listed by context
// position with the scales of their pages, so the check needs no block table.
struct NumericsCase {
  uint32_t n = 0;
  uint32_t softmax_scale = 0;
  uint32_t part_len = 0;  // written only when known
  std::vector<uint16_t> q;  // [8n][128] BF16
  std::vector<uint8_t> k;   // [L][128] E4M3
  std::vector<uint8_t> v;
  std::vector<float> k_scale;  // [L]
  std::vector<float> v_scale;
  std::vector<uint16_t> out;  // [8n][128] BF16
  std::vector<float> lse;     // [8n]
};

inline void write_npy(const std::filesystem::path &path, const char *descr, const std::vector<size_t> &shape,
                      const void *data, size_t bytes) {
  std::string dims;
  for (size_t i = 0; i < shape.size(); i++) dims += (i == 0 ? "" : ", ") + std::to_string(shape[i]);
  if (shape.size() == 1) dims += ",";
  std::string header = "{'descr': '" + std::string(descr) + "', 'fortran_order': False, 'shape': (" + dims + "), }";

  // magic, version and length take 10 bytes, and the whole header is padded to 64
  const size_t padded = (10 + header.size() + 1 + 63) / 64 * 64;
  header.append(padded - 10 - header.size() - 1, ' ');
  header.push_back('\n');

  std::ofstream file(path, std::ios::binary);
  const uint16_t length = static_cast<uint16_t>(header.size());
  file.write("\x93NUMPY\x01\x00", 8);
  file.put(static_cast<char>(length & 0xFF));
  file.put(static_cast<char>(length >> 8));
  file.write(header.data(), static_cast<std::streamsize>(header.size()));
  file.write(static_cast<const char *>(data), static_cast<std::streamsize>(bytes));
  if (!file) throw std::runtime_error("cannot write " + path.string());
}

inline void write_numerics_case(const std::string &dir, const NumericsCase &c) {
  const std::filesystem::path root(dir);
  std::filesystem::create_directories(root);
  const size_t rows = 8 * size_t{c.n};
  const size_t len = c.k_scale.size();
  if (c.q.size() != rows * kHeadDim || c.out.size() != rows * kHeadDim || c.lse.size() != rows ||
      c.k.size() != len * kHeadDim || c.v.size() != len * kHeadDim || c.v_scale.size() != len)
    throw std::invalid_argument("numerics case with inconsistent sizes");

  const float scale = [&] {
    float value;
    std::memcpy(&value, &c.softmax_scale, 4);
    return value;
  }();
  const int32_t n = static_cast<int32_t>(c.n);
  write_npy(root / "q.npy", "<u2", {rows, kHeadDim}, c.q.data(), 2 * c.q.size());
  write_npy(root / "k.npy", "|u1", {len, kHeadDim}, c.k.data(), c.k.size());
  write_npy(root / "v.npy", "|u1", {len, kHeadDim}, c.v.data(), c.v.size());
  write_npy(root / "k_scale.npy", "<f4", {len}, c.k_scale.data(), 4 * len);
  write_npy(root / "v_scale.npy", "<f4", {len}, c.v_scale.data(), 4 * len);
  write_npy(root / "softmax_scale.npy", "<f4", {}, &scale, 4);
  write_npy(root / "n.npy", "<i4", {}, &n, 4);
  if (c.part_len != 0) {
    const int32_t part_len = static_cast<int32_t>(c.part_len);
    write_npy(root / "part_len.npy", "<i4", {}, &part_len, 4);
  }
  write_npy(root / "out.npy", "<u2", {rows, kHeadDim}, c.out.data(), 2 * c.out.size());
  write_npy(root / "lse.npy", "<f4", {rows}, c.lse.data(), 4 * rows);
}

// Reads a job back from memory after it ended OK. Memory must hold its
// appended tokens by then, so append jobs can be gathered too.
inline NumericsCase gather_case(const ReadFn &read, const Config &cfg, const uint8_t desc[64]) {
  const Descriptor d = parse_descriptor(desc);
  const size_t rows = 8 * size_t{d.qtok};
  NumericsCase c;
  c.n = d.qtok;
  c.softmax_scale = cfg.softmax_scale;
  c.part_len = cfg.part_len;

  c.q.resize(rows * kHeadDim);
  read(d.query_ptr, reinterpret_cast<uint8_t *>(c.q.data()), 2 * c.q.size());
  c.out.resize(rows * kHeadDim);
  read(d.out_ptr, reinterpret_cast<uint8_t *>(c.out.data()), 2 * c.out.size());
  c.lse.resize(rows);
  read(d.out_ptr + kLseOffset, reinterpret_cast<uint8_t *>(c.lse.data()), 4 * rows);

  c.k.resize(size_t{d.len} * kHeadDim);
  c.v.resize(size_t{d.len} * kHeadDim);
  c.k_scale.resize(d.len);
  c.v_scale.resize(d.len);
  for (uint32_t block = 0; block * kPageTokens < d.len; block++) {
    uint8_t bytes[8];
    read(d.table_ptr + 4 * uint64_t{block}, bytes, 4);
    const uint64_t k_page = uint64_t{load32(bytes)} + 2 * uint64_t{d.kv_head};
    read(cfg.scale_base + 4 * k_page, bytes, 8);
    float scales[2];
    std::memcpy(scales, bytes, 8);

    const uint32_t first = block * kPageTokens;
    const uint32_t count = std::min<uint32_t>(kPageTokens, d.len - first);
    read(cfg.pool_base + kPageBytes * k_page, c.k.data() + size_t{first} * kHeadDim, kTokenBytes * count);
    read(cfg.pool_base + kPageBytes * (k_page + 1), c.v.data() + size_t{first} * kHeadDim, kTokenBytes * count);
    for (uint32_t t = 0; t < count; t++) {
      c.k_scale[first + t] = scales[0];
      c.v_scale[first + t] = scales[1];
    }
  }
  return c;
}

}  // namespace bza_model
