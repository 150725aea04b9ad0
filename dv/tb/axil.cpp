#include "axil.h"

#include "report.h"

namespace tb {

uint64_t AxilDriver::enqueue_write(uint16_t addr, uint32_t data, uint8_t strobe) {
  AxilOp op;
  op.id = next_id_++;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.strobe = strobe;
  queue_.push_back(op);
  return op.id;
}

uint64_t AxilDriver::enqueue_read(uint16_t addr) {
  AxilOp op;
  op.id = next_id_++;
  op.addr = addr;
  queue_.push_back(op);
  return op.id;
}

uint64_t AxilDriver::enqueue_side_read(uint16_t addr) {
  AxilOp op;
  op.id = next_id_++;
  op.addr = addr;
  side_.push_back(op);
  return op.id;
}

bool AxilDriver::started(uint64_t id) const {
  return done(id) || (!queue_.empty() && queue_.front().id == id && active_.started);
}

void AxilDriver::reset() {
  queue_.clear();
  active_ = Active{};
  awvalid_ = wvalid_ = arvalid_ = bready_ = rready_ = false;
  side_.clear();
  side_active_ = Active{};
  side_arvalid_ = side_rready_ = false;
}

void AxilDriver::drive(AxilIn &in, bool in_reset, uint64_t cycle) {
  in = AxilIn{};
  awvalid_ = wvalid_ = arvalid_ = bready_ = rready_ = false;
  side_arvalid_ = side_rready_ = false;
  if (in_reset) return;

  const bool queued_read = !queue_.empty() && !queue_.front().write;
  const bool side_runs = !side_.empty() && !(queued_read && active_.started);
  if (side_runs) {
    AxilOp &side = side_.front();
    if (!side_active_.started) {
      side_active_.started = true;
      side.first_cycle = cycle;
    }
    side_arvalid_ = !side_active_.address_done;
    side_rready_ = side_active_.address_done && !rng_.chance(ready_stall);
    in.araddr = side.addr;
    in.arvalid = side_arvalid_;
    in.rready = side_rready_;
  }
  if (queue_.empty() || (queued_read && side_runs)) return;

  AxilOp &op = queue_.front();
  if (!active_.started) {
    active_.started = true;
    active_.skew = data_skew_max > 0 ? static_cast<int>(rng_.range(0, data_skew_max)) : 0;
    op.first_cycle = cycle;
  }
  if (op.write) {
    awvalid_ = !active_.address_done;
    if (active_.skew > 0)
      active_.skew--;
    else
      wvalid_ = !active_.data_done;
    bready_ = active_.address_done && active_.data_done && !rng_.chance(ready_stall);
    in.awaddr = op.addr;
    in.awvalid = awvalid_;
    in.wdata = op.data;
    in.wstrb = op.strobe;
    in.wvalid = wvalid_;
    in.bready = bready_;
  } else {
    arvalid_ = !active_.address_done;
    rready_ = active_.address_done && !rng_.chance(ready_stall);
    in.araddr = op.addr;
    in.arvalid = arvalid_;
    in.rready = rready_;
  }
}

void AxilDriver::sample(const AxilOut &out, bool in_reset, uint64_t cycle) {
  if (in_reset) return;
  const bool write_open = !queue_.empty() && queue_.front().write && active_.address_done &&
                          active_.data_done;
  const bool read_open = !queue_.empty() && !queue_.front().write && active_.address_done;
  const bool side_open = !side_.empty() && side_active_.address_done;
  if (out.bvalid && !write_open) TB_ERROR("axil: bvalid without a write awaiting its response");
  if (out.rvalid && !read_open && !side_open) TB_ERROR("axil: rvalid without a read awaiting its data");

  if (!side_.empty()) {
    AxilOp &side = side_.front();
    if (side_arvalid_ && out.arready) {
      side_active_.address_done = true;
      side.accept_cycle = cycle;
    }
    if (side_open && side_rready_ && out.rvalid) {
      if (out.rresp != 0) TB_ERROR("axil: read of 0x%03x answered with rresp %d", side.addr, out.rresp);
      side.result = out.rdata;
      side.done_cycle = cycle;
      finished_[side.id] = side;
      side_.pop_front();
      side_active_ = Active{};
    }
  }
  if (queue_.empty()) return;

  AxilOp &op = queue_.front();
  if (op.write) {
    const bool was_accepted = active_.address_done && active_.data_done;
    if (awvalid_ && out.awready) active_.address_done = true;
    if (wvalid_ && out.wready) active_.data_done = true;
    if (!was_accepted && active_.address_done && active_.data_done) {
      op.accept_cycle = cycle;
      if (on_write_accepted) on_write_accepted(op);
    }
    if (write_open && bready_ && out.bvalid) {
      if (out.bresp != 0) TB_ERROR("axil: write to 0x%03x answered with bresp %d", op.addr, out.bresp);
      op.done_cycle = cycle;
      finished_[op.id] = op;
      queue_.pop_front();
      active_ = Active{};
    }
  } else {
    if (arvalid_ && out.arready) {
      active_.address_done = true;
      op.accept_cycle = cycle;
    }
    if (read_open && rready_ && out.rvalid) {
      if (out.rresp != 0) TB_ERROR("axil: read of 0x%03x answered with rresp %d", op.addr, out.rresp);
      op.result = out.rdata;
      op.done_cycle = cycle;
      finished_[op.id] = op;
      queue_.pop_front();
      active_ = Active{};
    }
  }
}

}  // namespace tb
