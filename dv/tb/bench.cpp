#include "bench.h"

#include <verilated.h>
#if VM_TRACE
#include <verilated_fst_c.h>
#endif
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

#include <array>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vbza_top.h"

namespace tb {

BenchOptions bench_options;

namespace {

template <typename Wide>
void bytes_to_wide(const uint8_t *bytes, Wide &wide) {
  for (int w = 0; w < 16; w++) {
    uint32_t word;
    std::memcpy(&word, bytes + 4 * w, 4);
    wide[w] = word;
  }
}

template <typename Wide>
void wide_to_bytes(const Wide &wide, uint8_t *bytes) {
  for (int w = 0; w < 16; w++) {
    const uint32_t word = wide[w];
    std::memcpy(bytes + 4 * w, &word, 4);
  }
}

}  // namespace

#define BZA_DRIVE_READ_PORT(K)                      \
  top.m_axi_rd##K##_arready = read_in[K].arready;   \
  top.m_axi_rd##K##_rvalid = read_in[K].rvalid;     \
  top.m_axi_rd##K##_rid = read_in[K].rid;           \
  top.m_axi_rd##K##_rresp = read_in[K].rresp;       \
  top.m_axi_rd##K##_rlast = read_in[K].rlast;       \
  bytes_to_wide(read_in[K].rdata, top.m_axi_rd##K##_rdata)

#define BZA_SAMPLE_READ_PORT(K)                     \
  read_out[K].arvalid = top.m_axi_rd##K##_arvalid;  \
  read_out[K].arid = top.m_axi_rd##K##_arid;        \
  read_out[K].araddr = top.m_axi_rd##K##_araddr;    \
  read_out[K].arlen = top.m_axi_rd##K##_arlen;      \
  read_out[K].arsize = top.m_axi_rd##K##_arsize;    \
  read_out[K].arburst = top.m_axi_rd##K##_arburst;  \
  read_out[K].rready = top.m_axi_rd##K##_rready

int Bench::built_ = 0;

namespace {

#if VM_COVERAGE
// the list runner starts every test as a process of its own, so each writes its own file
void write_coverage(VerilatedContext &context) {
  std::string path = context.coverageFilename();
  const size_t suffix = path.rfind(".dat");
  path.insert(suffix == std::string::npos ? path.size() : suffix, "_" + bench_options.test_name);
  context.coveragep()->write(path);
}
#endif

}  // namespace

void Bench::write_empty_coverage() {
#if VM_COVERAGE
  VerilatedContext context;
  if (bench_options.argc > 0) context.commandArgs(bench_options.argc, bench_options.argv);
  write_coverage(context);
#endif
}

Bench::Bench(uint64_t seed)
    : rng(seed),
      mem(splitmix64(seed ^ 0x3E3)),
      ref(splitmix64(seed ^ 0x3E3)),
      axi(mem, splitmix64(seed ^ 0xA41)),
      regs(splitmix64(seed ^ 0xA11)),
      sb(mem, ref, axi, cycle_),
      sw(*this) {
  built_++;
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed & 0x7FFFFFFF) | 1);
  if (bench_options.argc > 0) context_->commandArgs(bench_options.argc, bench_options.argv);
  context_->fatalOnError(false);
  context_->errorLimit(1 << 30);
  top_ = std::make_unique<Vbza_top>(context_.get(), "TOP");
  if (bench_options.trace) {
#if VM_TRACE
    context_->traceEverOn(true);
    trace_ = std::make_unique<VerilatedFstC>();
    top_->trace(trace_.get(), 99);
    trace_->open(bench_options.trace_path.c_str());
#else
    fprintf(stderr, "+trace needs a model built with TB_TRACE=1\n");
    std::exit(1);
#endif
  }

  axi.add_observer(&sb);
  regs.on_write_accepted = [this](const AxilOp &op) {
    if (op.addr == reg::kDescProd) sb.doorbell(static_cast<uint16_t>(op.data));
    if (op.addr == reg::kCplCons) sb.completion_consumed(static_cast<uint16_t>(op.data));
  };
  sb.on_lost_record = [this](uint64_t) { sw.lost_record(static_cast<uint16_t>(sb.cpl_prod() - 1)); };
  Report::get().set_cycle_source(&cycle_);

  // the first edge loads reset into registers that start random
  context_->assertOn(false);
  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
  edge();
  context_->assertOn(true);
}

Bench::~Bench() {
  const auto &waits = axi.write_waits();
  uint64_t rready_low = 0;
  for (int p = 0; p < kReadPorts; p++) rready_low += axi.rready_low_cycles(p);
  TB_INFO("write channel: %llu bursts, longest AW to wlast %llu cycles (0x%llx, awlen %d, AW in cycle %llu), "
          "bready low in %llu cycles (%llu with bvalid high), rready low in %llu port cycles",
          static_cast<unsigned long long>(waits.bursts), static_cast<unsigned long long>(waits.longest),
          static_cast<unsigned long long>(waits.longest_addr), waits.longest_len,
          static_cast<unsigned long long>(waits.longest_cycle),
          static_cast<unsigned long long>(waits.bready_low_cycles),
          static_cast<unsigned long long>(waits.bready_held_cycles), static_cast<unsigned long long>(rready_low));
#if VM_TRACE
  if (trace_) trace_->close();
#endif
  top_->final();
#if VM_COVERAGE
  write_coverage(*context_);
#endif
  Report::get().set_cycle_source(nullptr);
}

void Bench::set_reset(bool asserted) {
  if (asserted && rst_n_) {
    axi.reset();
    regs.reset();
    sb.reset();
    sw.on_block_reset();
  }
  rst_n_ = !asserted;
}

void Bench::reset(int cycles) {
  set_reset(true);
  tick(cycles);
  set_reset(false);
}

void Bench::tick(uint64_t count) {
  for (uint64_t i = 0; i < count; i++) edge();
}

void Bench::edge() {
  Vbza_top &top = *top_;
  const bool in_reset = !rst_n_;
  const uint64_t now = cycle_ + 1;

  // read data stays in read_in_ while a beat waits for rready
  auto &read_in = read_in_;
  WritePortIn write_in{};
  AxilIn axil_in{};
  axi.drive(read_in, write_in, in_reset);
  regs.drive(axil_in, in_reset, now);

  top.rst_n = rst_n_;
  BZA_DRIVE_READ_PORT(0);
  BZA_DRIVE_READ_PORT(1);
  BZA_DRIVE_READ_PORT(2);
  BZA_DRIVE_READ_PORT(3);
  top.m_axi_wr_awready = write_in.awready;
  top.m_axi_wr_wready = write_in.wready;
  top.m_axi_wr_bvalid = write_in.bvalid;
  top.m_axi_wr_bid = write_in.bid;
  top.m_axi_wr_bresp = write_in.bresp;
  top.s_axil_awaddr = axil_in.awaddr;
  top.s_axil_awvalid = axil_in.awvalid;
  top.s_axil_wdata = axil_in.wdata;
  top.s_axil_wstrb = axil_in.wstrb;
  top.s_axil_wvalid = axil_in.wvalid;
  top.s_axil_bready = axil_in.bready;
  top.s_axil_araddr = axil_in.araddr;
  top.s_axil_arvalid = axil_in.arvalid;
  top.s_axil_rready = axil_in.rready;
  top.clk = 0;
  top.eval();
#if VM_TRACE
  if (trace_) trace_->dump(context_->time());
#endif
  context_->timeInc(1);

  std::array<ReadPortOut, kReadPorts> read_out{};
  BZA_SAMPLE_READ_PORT(0);
  BZA_SAMPLE_READ_PORT(1);
  BZA_SAMPLE_READ_PORT(2);
  BZA_SAMPLE_READ_PORT(3);
  WritePortOut write_out;
  write_out.awvalid = top.m_axi_wr_awvalid;
  write_out.awid = top.m_axi_wr_awid;
  write_out.awaddr = top.m_axi_wr_awaddr;
  write_out.awlen = top.m_axi_wr_awlen;
  write_out.awsize = top.m_axi_wr_awsize;
  write_out.awburst = top.m_axi_wr_awburst;
  write_out.wvalid = top.m_axi_wr_wvalid;
  wide_to_bytes(top.m_axi_wr_wdata, write_out.wdata);
  write_out.wstrb = top.m_axi_wr_wstrb;
  write_out.wlast = top.m_axi_wr_wlast;
  write_out.bready = top.m_axi_wr_bready;
  AxilOut axil_out;
  axil_out.awready = top.s_axil_awready;
  axil_out.wready = top.s_axil_wready;
  axil_out.bvalid = top.s_axil_bvalid;
  axil_out.bresp = top.s_axil_bresp;
  axil_out.arready = top.s_axil_arready;
  axil_out.rvalid = top.s_axil_rvalid;
  axil_out.rdata = top.s_axil_rdata;
  axil_out.rresp = top.s_axil_rresp;
  irq_ = top.irq;

  // outputs are checked from the second cycle of reset on, because a synchronous
  // reset has not reached the output registers before its first edge
  if (in_reset && reset_seen_) {
    bool active = irq_ || axil_out.awready || axil_out.wready || axil_out.arready ||
                  axil_out.bvalid || axil_out.rvalid || write_out.awvalid || write_out.wvalid ||
                  write_out.bready;
    for (const auto &port : read_out) active = active || port.arvalid || port.rready;
    if (active && !reset_output_reported_) {
      TB_ERROR("a ready, valid or irq output is high during reset");
      reset_output_reported_ = true;
    }
  }
  if (!in_reset) reset_output_reported_ = false;
  reset_seen_ = in_reset;

  axi.sample(read_out, write_out, in_reset, now);
  regs.sample(axil_out, in_reset, now);

  top.clk = 1;
  top.eval();
#if VM_TRACE
  if (trace_) trace_->dump(context_->time());
#endif
  context_->timeInc(1);
  cycle_ = now;

  const auto fetch_states = fetch_reports.take();
  if (!in_reset) axi.account(fetch_states);

  if (context_->errorCount() != assert_errors_) {
    assert_errors_ = context_->errorCount();
    TB_ERROR("assertion failed in the bound checkers (message above)");
  }
  if (context_->gotFinish()) TB_FATAL("the design called $finish");

  sw.on_cycle();
  if (on_cycle) on_cycle();
}

void Bench::wait(const std::function<bool()> &pred, uint64_t timeout, const char *what) {
  const uint64_t limit = cycle_ + timeout;
  while (!pred()) {
    if (cycle_ >= limit) TB_FATAL("timeout after %llu cycles waiting for %s",
                                  static_cast<unsigned long long>(timeout), what);
    edge();
  }
}

uint32_t Bench::read(uint16_t addr) {
  const uint64_t id = regs.enqueue_read(addr);
  char what[64];
  snprintf(what, sizeof what, "the read of register 0x%03x", addr);
  wait([&] { return regs.done(id); }, register_timeout, what);
  return regs.op(id).result;
}

void Bench::write(uint16_t addr, uint32_t data, uint8_t strobe) {
  const uint64_t id = regs.enqueue_write(addr, data, strobe);
  char what[64];
  snprintf(what, sizeof what, "the write of register 0x%03x", addr);
  wait([&] { return regs.done(id); }, register_timeout, what);
}

void Bench::poke(uint64_t addr, const void *data, size_t len) {
  mem.write(addr, static_cast<const uint8_t *>(data), len);
  ref.write(addr, static_cast<const uint8_t *>(data), len);
}

void Bench::poke32(uint64_t addr, uint32_t value) {
  mem.write32(addr, value);
  ref.write32(addr, value);
}

void Bench::poke16(uint64_t addr, uint16_t value) {
  mem.write16(addr, value);
  ref.write16(addr, value);
}

void Bench::fill(uint64_t addr, size_t len, uint8_t value) {
  mem.fill(addr, len, value);
  ref.fill(addr, len, value);
}

void Bench::finish() {
  sb.finish();
  tick(4);
}

}  // namespace tb
