#include "software.h"

#include <array>

#include "bench.h"

namespace tb {

Software::Software(Bench &bench) : bench_(bench) {
  cfg.part_len = 4096;
  cfg.softmax_scale = kDefaultSoftmaxScale;
  cfg.pool_base = 0;
  cfg.pool_pages = 0;
  cfg.scale_base = 0;
  cfg.kv_heads = 1;
}

void Software::init(bool enable_after) {
  bench_.write(reg::kCtrl, 0);
  bench_.write(reg::kDescBaseLo, static_cast<uint32_t>(rings.desc_base));
  bench_.write(reg::kDescBaseHi, static_cast<uint32_t>(rings.desc_base >> 32));
  bench_.write(reg::kDescSize, rings.desc_log2);
  bench_.write(reg::kCplBaseLo, static_cast<uint32_t>(rings.cpl_base));
  bench_.write(reg::kCplBaseHi, static_cast<uint32_t>(rings.cpl_base >> 32));
  bench_.write(reg::kCplSize, rings.cpl_log2);
  bench_.fill(rings.cpl_base, size_t{16} << rings.cpl_log2, 0);
  running_ = true;
  bench_.sb.set_rings(rings.desc_base, rings.desc_log2, rings.cpl_base, rings.cpl_log2);
  configure(cfg);
  bench_.write(reg::kIrqCoalCount, coal_count);
  bench_.write(reg::kIrqCoalTimer, coal_timer);
  bench_.write(reg::kIrqEnable, irq_enable);
  if (enable_after) enable(true);
}

void Software::configure(const Config &config) {
  cfg = config;
  bench_.write(reg::kPartLen, cfg.part_len);
  bench_.write(reg::kSoftmaxScale, cfg.softmax_scale);
  bench_.write(reg::kPoolBaseLo, static_cast<uint32_t>(cfg.pool_base));
  bench_.write(reg::kPoolBaseHi, static_cast<uint32_t>(cfg.pool_base >> 32));
  bench_.write(reg::kPoolPages, cfg.pool_pages);
  bench_.write(reg::kScaleBaseLo, static_cast<uint32_t>(cfg.scale_base));
  bench_.write(reg::kScaleBaseHi, static_cast<uint32_t>(cfg.scale_base >> 32));
  bench_.write(reg::kKvHeads, cfg.kv_heads);
  bench_.sb.set_pool(cfg);
}

void Software::enable(bool on) { bench_.write(reg::kCtrl, on ? reg::kEnable : 0); }

uint16_t Software::submit(const Descriptor &desc, const Expect &expect) {
  const uint32_t size = 1u << rings.desc_log2;
  const uint64_t limit = bench_.cycle() + 200000;
  while (static_cast<uint16_t>(prod_ - hw_cons_) >= size) {
    hw_cons_ = static_cast<uint16_t>(bench_.read(reg::kDescCons));
    if (static_cast<uint16_t>(prod_ - hw_cons_) < size) break;
    if (bench_.cycle() > limit) {
      TB_INFO("DESC_PROD %u, DESC_CONS %u, software producer %u, ring of %u, STATUS 0x%x, CPL_PROD %u, CPL_CONS %u",
              bench_.read(reg::kDescProd), hw_cons_, prod_, size, bench_.read(reg::kStatus), bench_.read(reg::kCplProd),
              bench_.read(reg::kCplCons));
      for (int i = 0; i < 64; i++) {
        const uint32_t entry = bench_.read(static_cast<uint16_t>(reg::kJobStatus + 4 * i));
        if (entry >> 31)
          TB_INFO("job table %d: descriptor %u, status %u, state %u", i, entry & 0xFFFF, (entry >> 16) & 0xFF,
                  (entry >> 24) & 7);
      }
      const uint32_t tokens = bench_.read(reg::counter(reg::kKvTokens));
      std::array<PortStats, kReadPorts> before;
      for (int p = 0; p < kReadPorts; p++) before[p] = bench_.axi.stats(p);
      bench_.tick(20000);
      for (int p = 0; p < kReadPorts; p++) {
        const PortStats &after = bench_.axi.stats(p);
        TB_INFO("port %d in 20000 cycles: %llu KV, %llu metadata, %llu stalled, %llu held, %llu idle", p,
                static_cast<unsigned long long>(after.use[kUseKv] - before[p].use[kUseKv]),
                static_cast<unsigned long long>(after.use[kUseMetadata] - before[p].use[kUseMetadata]),
                static_cast<unsigned long long>(after.use[kUseStalled] - before[p].use[kUseStalled]),
                static_cast<unsigned long long>(after.use[kUseHeld] - before[p].use[kUseHeld]),
                static_cast<unsigned long long>(after.use[kUseIdle] - before[p].use[kUseIdle]));
      }
      const auto &reads = bench_.sb.reads;
      for (size_t i = reads.size() > 12 ? reads.size() - 12 : 0; i < reads.size(); i++)
        TB_INFO("read burst @%llu port %d id %u 0x%llx to 0x%llx", static_cast<unsigned long long>(reads[i].cycle),
                reads[i].port, reads[i].id, static_cast<unsigned long long>(reads[i].addr),
                static_cast<unsigned long long>(reads[i].end));
      TB_INFO("KV tokens read in 20000 cycles: %u, DESC_CONS %u, CPL_PROD %u",
              bench_.read(reg::counter(reg::kKvTokens)) - tokens, bench_.read(reg::kDescCons), bench_.read(reg::kCplProd));
      for (int p = 0; p < kReadPorts; p++) TB_INFO("port %d: %d bursts outstanding", p, bench_.axi.outstanding(p));
      TB_FATAL("descriptor ring stays full (DESC_CONS %u)", hw_cons_);
    }
    bench_.tick(32);
  }
  const uint16_t index = prod_;
  uint8_t bytes[64];
  desc.encode(bytes);
  bench_.poke(rings.desc_base + 64 * (index & (size - 1)), bytes, 64);
  bench_.sb.register_job(index, desc, cfg, expect);
  prod_++;
  return index;
}

void Software::doorbell() { bench_.write(reg::kDescProd, prod_); }

uint16_t Software::run(const Descriptor &desc, const Expect &expect) {
  const uint16_t index = submit(desc, expect);
  doorbell();
  return index;
}

void Software::wait_done(uint64_t timeout) {
  bench_.wait(
      [this] {
        if (!bench_.sb.all_done()) return false;
        if (mode == Consume::Hold) return true;
        consume_now();
        return cons_ == bench_.sb.cpl_prod() && !bench_.regs.busy();
      },
      timeout, "every job's completion record");
  if (mode != Consume::Hold && cons_written_ != cons_) {
    write_cons();
    bench_.wait([this] { return !bench_.regs.busy(); }, bench_.register_timeout, "CPL_CONS update");
  }
}

void Software::consume_now() {
  const uint32_t size = 1u << rings.cpl_log2;
  for (;;) {
    if (lost_.erase(cons_)) {
      cons_++;
      unreported_++;
      continue;
    }
    const uint64_t slot = rings.cpl_base + 16 * (cons_ & (size - 1));
    uint8_t bytes[16];
    bench_.mem.read(slot, bytes, 16);
    const bool want_phase = ((cons_ >> rings.cpl_log2) & 1) == 0;
    if (((bytes[3] >> 7) != 0) != want_phase) break;
    consumed.push_back(Record::decode(bytes));
    cons_++;
    unreported_++;
  }
  if (unreported_ >= consume_batch) write_cons();
}

void Software::write_cons() {
  bench_.regs.enqueue_write(reg::kCplCons, cons_);
  cons_written_ = cons_;
  unreported_ = 0;
}

void Software::abort(uint16_t index) { bench_.write(reg::kAbort, index); }

void Software::seq_clear(uint8_t seq) {
  bench_.write(reg::kSeqClear, seq);
  bench_.sb.seq_clear(seq);
}

void Software::ring_reset() {
  bench_.write(reg::kCtrl, 0);
  bench_.wait([this] { return (bench_.read(reg::kStatus) & reg::kIdle) != 0; }, 100000,
              "STATUS.IDLE before the ring reset");
  bench_.write(reg::kCtrl, reg::kRingReset);
  bench_.fill(rings.cpl_base, size_t{16} << rings.cpl_log2, 0);
  prod_ = cons_ = cons_written_ = hw_cons_ = 0;
  unreported_ = 0;
  lost_.clear();
  bench_.sb.ring_reset();
}

void Software::on_block_reset() {
  running_ = false;
  prod_ = cons_ = cons_written_ = hw_cons_ = 0;
  unreported_ = 0;
  handler_read_ = 0;
  handler_write_ = 0;
  lost_.clear();
}

void Software::on_cycle() {
  const bool irq = bench_.irq();
  if (irq && !irq_last_) irq_rises.push_back(bench_.cycle());
  irq_last_ = irq;
  if (bench_.in_reset() || !running_) return;

  switch (mode) {
    case Consume::Poll:
      if (bench_.cycle() % poll_interval == 0) consume_now();
      break;
    case Consume::Interrupt:
      if (handler_write_ != 0) {
        if (!bench_.regs.done(handler_write_)) break;
        handler_write_ = 0;
      }
      if (handler_read_ == 0 && irq) handler_read_ = bench_.regs.enqueue_read(reg::kIrqStatus);
      if (handler_read_ != 0 && bench_.regs.done(handler_read_)) {
        const uint32_t status = bench_.regs.op(handler_read_).result;
        irq_statuses.push_back(status);
        if (status) handler_write_ = bench_.regs.enqueue_write(reg::kIrqStatus, status);
        handler_read_ = 0;
        consume_now();
      }
      break;
    case Consume::Hold:
      break;
  }
}

}  // namespace tb
